"""Utilization of MUL_RELIN and ROTATE at N = 2^14, l = 8, dnum = 2 against the butterfly bound."""
import os
import re
import sys
from concurrent.futures import ThreadPoolExecutor

import pytest

from conftest import BUILD, run_logged
from benches import build_bench, make_case

TARGET = 1.3
MEMORY = ["+lat_min=300", "+lat_max=300", "+stall_pct=10"]
SEED = 1

# command, engine, case
MEASUREMENTS = [
    ("MUL_RELIN", "multiply", "util_n14"),
    ("ROTATE", "rotation", "rot_util_n14"),
]


def prepare(command, engine, case):
    """Builds the bench and generates the case, or returns the reason it could not."""
    try:
        return build_bench("default", engine), make_case(case, SEED), None
    except (Exception, pytest.fail.Exception) as error:
        return None, None, f"{command}: no bench or case ({str(error).splitlines()[0]})"


def simulate(command, binary, case_dir, log):
    # from random initial state, as in make test
    code, out = run_logged([binary, f"+case={case_dir}", f"+seed={SEED}",
                            f"+verilator+seed+{SEED}", "+verilator+rand+reset+2"] + MEMORY,
                           log, timeout=4 * 3600)
    if code != 0 or "TB PASS" not in out:
        return None, f"{command}: the run failed, see {log}"
    return out, None


def report(command, case_dir, out):
    config = dict(line.split()[:2] for line in (case_dir / "case.cfg").read_text().splitlines()
                  if len(line.split()) >= 2)
    bound = int(config["butterfly_bound"])
    cycles = re.search(r"TB 1 records, (\d+) command cycles", out)
    busy = re.search(r"PERF ntt_passes \d+ ntt_busy_cycles (\d+)", out)
    if not cycles or not busy:
        print(f"util: {command}: no cycle count or no perf monitor line in the log")
        return False
    cycles, busy = int(cycles.group(1)), int(busy.group(1))
    ratio = cycles / bound
    met = ratio <= TARGET
    print(f"util: {command} N=2^14 l=8 dnum=2, 300-cycle reads, write responses after 1 to 64 "
          "cycles, ARREADY, AWREADY, WREADY, RVALID and BVALID each withheld in 10 % of cycles")
    print(f"util: {command} command cycles {cycles}")
    print(f"util: {command} butterfly bound {bound} (model butterflies / 16)")
    print(f"util: {command} ratio {ratio:.3f} (target at most {TARGET}), "
          f"{'met' if met else 'MISSED'}")
    print(f"util: {command} sm_ntt busy {busy} cycles, idle {cycles - busy} cycles")
    return met


def main(names):
    chosen = [entry for entry in MEASUREMENTS if not names or entry[0] in names]
    unknown = set(names) - {entry[0] for entry in MEASUREMENTS}
    if unknown or not chosen:
        print(f"util: unknown measurement {', '.join(sorted(unknown))}, "
              f"choose from {', '.join(entry[0] for entry in MEASUREMENTS)}")
        return 2

    # builds and cases one after the other, each build takes two jobs of its own
    prepared = [prepare(*entry) for entry in chosen]

    log_dir = BUILD / "util"
    log_dir.mkdir(parents=True, exist_ok=True)
    jobs = max(1, int(os.environ.get("JOBS", "1")))
    runs = {}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for (command, _, case), (binary, case_dir, _) in zip(chosen, prepared):
            if binary is not None:
                runs[command] = pool.submit(simulate, command, binary, case_dir,
                                            log_dir / f"{case}.log")

    passed = failed = 0
    for (command, _, _), (binary, case_dir, problem) in zip(chosen, prepared):
        out = None
        if binary is not None:
            out, problem = runs[command].result()
        if out is not None and report(command, case_dir, out):
            passed += 1
        else:
            if problem:
                print(f"util: {problem}")
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
