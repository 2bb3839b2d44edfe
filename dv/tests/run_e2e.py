"""End-to-end target: the depth-5 circuit on twenty fixed seeds, as parallel jobs.

Each seed's ANDs run as MUL_RELIN commands chained through memory, the XORs are
additions in the testbench, and the model decrypts the final ciphertexts. The
target is at least 19 of 20 seeds decrypting to the plaintext evaluation. A seed
whose case cannot be generated, whose simulation fails, crashes or times out, or
whose decryption is wrong or missing is a miss.

Usage: run_e2e.py [SEED or FIRST-LAST ...], twenty seeds (1-20) by default.
"""
import os
import re
import sys
import time
import traceback
from concurrent.futures import ThreadPoolExecutor

from conftest import BUILD, ROOT, run_logged
from benches import build_bench, make_case

SEEDS = range(1, 21)
TARGET = 19
SIM_TIMEOUT = int(os.environ.get("E2E_TIMEOUT", 4 * 3600))
FAIL_MARKS = ("TB FAIL", "Assertion failed", "%Error", "%Fatal")
DECRYPT_SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$", re.M)


def parse_seeds(arguments):
    seeds = []
    for argument in arguments:
        first, _, last = argument.partition("-")
        seeds += range(int(first), int(last or first) + 1)
    return seeds or list(SEEDS)


def judge(binary, seed):
    try:
        case_dir = make_case("e2e_seed01", seed)
    except RuntimeError as error:
        return str(error)
    log = BUILD / "e2e" / f"seed{seed:02d}.log"
    code, out = run_logged([binary, f"+case={case_dir}", f"+seed={seed}",
                            f"+verilator+seed+{seed}"], log, timeout=SIM_TIMEOUT)
    if code is None:
        return f"simulation timed out after {SIM_TIMEOUT} s, see {log}"
    failures = [line for line in out.splitlines() if any(mark in line for mark in FAIL_MARKS)]
    if failures:
        return f"simulation failed: {failures[0].strip()}, see {log}"
    if code != 0 or "TB PASS" not in out:
        return f"simulation ended with code {code} and no TB PASS, see {log}"
    decrypt_log = log.with_suffix(".decrypt.log")
    code, out = run_logged(["python3", ROOT / "dv/model/decrypt_check.py", "--case-dir", case_dir],
                           decrypt_log, timeout=3600)
    summary = DECRYPT_SUMMARY.findall(out)
    if code is None:
        return f"decryption check timed out, see {decrypt_log}"
    if not summary:
        return f"decryption check printed no summary (code {code}), see {decrypt_log}"
    passed, failed = (int(count) for count in summary[-1])
    # a case with no plaintext to compare would otherwise count as a pass
    if passed == 0 or failed != 0 or code != 0:
        return f"wrong decryption, {passed} passed and {failed} failed, see {decrypt_log}"
    return None


def run_seed(binary, seed):
    start = time.time()
    try:
        why = judge(binary, seed)
    except Exception:
        why = "crash: " + traceback.format_exc().strip().splitlines()[-1]
    seconds = time.time() - start
    print(f"e2e: seed {seed} {'miss' if why else 'pass'} in {seconds:.0f} s", flush=True)
    return seed, why, seconds


def main():
    seeds = parse_seeds(sys.argv[1:])
    start = time.time()
    (BUILD / "e2e").mkdir(parents=True, exist_ok=True)
    binary = build_bench("default")
    jobs = int(os.environ.get("JOBS", 2))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda seed: run_seed(binary, seed), seeds))
    misses = [(seed, why) for seed, why, _ in results if why]
    good = len(results) - len(misses)
    print(f"e2e: {good} of {len(results)} seeds decrypt to the plaintext evaluation "
          f"(target at least {TARGET} of 20)")
    for seed, why in misses:
        print(f"e2e: miss seed {seed}: {why}")
    print(f"e2e: {jobs} parallel jobs, wall time {time.time() - start:.0f} s")
    met = len(results) == len(SEEDS) and good >= TARGET
    if len(results) != len(SEEDS):
        print(f"e2e: {len(results)} seeds run, the target needs all {len(SEEDS)}")
    print(f"{good} passed, {len(misses)} failed")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
