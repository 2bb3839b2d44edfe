"""End-to-end target: the depth-5 circuit on twenty fixed seeds, as parallel jobs.

Each seed's ANDs run as MUL_RELIN commands chained through memory, the XORs are
additions in the testbench, and the model decrypts the final ciphertexts. The
target is at least 19 of 20 seeds decrypting to the plaintext evaluation.
"""
import os
import sys
from concurrent.futures import ThreadPoolExecutor

from conftest import BUILD, ROOT, run_logged
from benches import build_bench, make_case

SEEDS = range(1, 21)
TARGET = 19


def run_seed(binary, seed):
    case_dir = make_case("e2e_seed01", seed)
    log = BUILD / "e2e" / f"seed{seed:02d}.log"
    code, out = run_logged([binary, f"+case={case_dir}", f"+seed={seed}",
                            f"+verilator+seed+{seed}"], log, timeout=4 * 3600)
    if code != 0 or "TB PASS" not in out:
        return seed, f"bench failed, see {log}"
    code, out = run_logged(["python3", ROOT / "dv/model/decrypt_check.py", "--case-dir", case_dir],
                           log.with_suffix(".decrypt.log"), timeout=3600)
    if code != 0 or "FAIL" in out:
        return seed, "wrong decryption"
    return seed, None


def main():
    (BUILD / "e2e").mkdir(parents=True, exist_ok=True)
    binary = build_bench("default")
    jobs = int(os.environ.get("JOBS", max(1, (os.cpu_count() or 2) // 2)))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda seed: run_seed(binary, seed), SEEDS))
    misses = [(seed, why) for seed, why in results if why]
    good = len(results) - len(misses)
    print(f"e2e: {good} of {len(results)} seeds decrypt to the plaintext evaluation "
          f"(target at least {TARGET})")
    for seed, why in misses:
        print(f"e2e: miss seed {seed}: {why}")
    met = good >= TARGET
    print(f"{good} passed, {len(misses)} failed")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
