"""Rotation engine end-to-end target: the rotate-and-sum circuit on twenty fixed seeds.

Each seed's ROTATE and CONJ commands run on sm_rot_top chained through memory,
the additions run in the testbench, and the model decrypts and decodes every
output and the final sum. The target is at least 19 of 20 seeds whose final
sum decodes to the plaintext evaluation. A seed whose case cannot be generated,
whose simulation fails, crashes or times out, or whose decryption or decoding
is wrong or missing is a miss.

Usage: run_rot_e2e.py [SEED or FIRST-LAST ...], twenty seeds (1-20) by default.
"""
import os
import re
import sys
import time
import traceback
from concurrent.futures import ThreadPoolExecutor

from conftest import BUILD, BUILDS, ROOT, ROT_FILE_LISTS, ROT_PATTERNS, run_logged, verilate
from benches import make_case
from run_e2e import DECRYPT_SUMMARY, FAIL_MARKS, SEEDS, TARGET, parse_seeds

CASE = "rot_e2e_seed01"
SIM_TIMEOUT = int(os.environ.get("E2E_TIMEOUT", 4 * 3600))
CYCLES = re.compile(r"TB (\d+) records, (\d+) command cycles, (\d+) bench cycles")


def judge(binary, seed):
    """Returns (why it missed or None, bench cycles or None)."""
    try:
        case_dir = make_case(CASE, seed)
    except RuntimeError as error:
        return str(error), None
    log = BUILD / "rot_e2e" / f"seed{seed:02d}.log"
    code, out = run_logged([binary, f"+case={case_dir}", f"+seed={seed}",
                            f"+verilator+seed+{seed}"], log, timeout=SIM_TIMEOUT)
    counts = CYCLES.findall(out)
    cycles = int(counts[-1][2]) if counts else None
    if code is None:
        return f"simulation timed out after {SIM_TIMEOUT} s, see {log}", cycles
    failures = [line for line in out.splitlines() if any(mark in line for mark in FAIL_MARKS)]
    if failures:
        return f"simulation failed: {failures[0].strip()}, see {log}", cycles
    if code != 0 or "TB PASS" not in out:
        return f"simulation ended with code {code} and no TB PASS, see {log}", cycles

    decrypt_log = log.with_suffix(".decrypt.log")
    code, out = run_logged(["python3", ROOT / "dv/model/decrypt_check.py", "--case-dir", case_dir],
                           decrypt_log, timeout=3600)
    summary = DECRYPT_SUMMARY.findall(out)
    if code is None:
        return f"decryption check timed out, see {decrypt_log}", cycles
    if not summary:
        return f"decryption check printed no summary (code {code}), see {decrypt_log}", cycles
    passed, failed = (int(count) for count in summary[-1])
    if failed != 0 or code != 0:
        return f"wrong decryption, {passed} passed and {failed} failed, see {decrypt_log}", cycles
    # a case without the final sum among its outputs would otherwise count as a pass
    if not re.search(r"^PASS final\.hex: .*plaintext evaluation$", out, re.M):
        return f"the final sum was not checked against the plaintext evaluation, see {decrypt_log}", cycles
    return None, cycles


def run_seed(binary, seed):
    start = time.time()
    try:
        why, cycles = judge(binary, seed)
    except Exception:
        why, cycles = "crash: " + traceback.format_exc().strip().splitlines()[-1], None
    seconds = time.time() - start
    print(f"rot_e2e: seed {seed} {'miss' if why else 'pass'} in {seconds:.0f} s, "
          f"{cycles if cycles is not None else 'no'} simulated cycles", flush=True)
    return seed, why, seconds


def main():
    seeds = parse_seeds(sys.argv[1:])
    start = time.time()
    (BUILD / "rot_e2e").mkdir(parents=True, exist_ok=True)
    jobs = int(os.environ.get("JOBS", 2))

    # the same model as rot_bench's default build, so the two share one compile
    try:
        binary = verilate(BUILD / "tb_rot_default", "tb_top", ROT_FILE_LISTS, BUILDS["default"],
                          ROT_PATTERNS)
    except BaseException as error:
        # verilate reports a failed build through pytest.fail, which is no Exception
        if isinstance(error, KeyboardInterrupt):
            raise
        reason = (str(error) or type(error).__name__).splitlines()[0]
        results = [(seed, f"bench build failed: {reason}", 0)
                   for seed in seeds]
    else:
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            results = list(pool.map(lambda seed: run_seed(binary, seed), seeds))

    misses = [(seed, why) for seed, why, _ in results if why]
    good = len(results) - len(misses)
    print(f"rot_e2e: {good} of {len(results)} seeds decrypt and decode to the plaintext "
          f"evaluation (target at least {TARGET} of 20)")
    for seed, why in misses:
        print(f"rot_e2e: miss seed {seed}: {why}")
    print(f"rot_e2e: {jobs} parallel jobs, wall time {time.time() - start:.0f} s")
    met = len(results) == len(SEEDS) and good >= TARGET
    if len(results) != len(SEEDS):
        print(f"rot_e2e: {len(results)} seeds run, the target needs all {len(SEEDS)}")
    print(f"{good} passed, {len(misses)} failed")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
