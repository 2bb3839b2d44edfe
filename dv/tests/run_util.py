"""Utilization: MUL_RELIN at N = 2^14, l = 8, dnum = 2 against the butterfly bound.

Reads take 300 cycles and every ready is deasserted 10 % of the time at random.
Prints the command's cycles, the model's butterfly count divided by the
butterfly units, their ratio against the 1.3 target and sm_ntt's idle cycles.
"""
import re
import sys

from conftest import BUILD, ROOT, run_logged
from benches import build_bench, make_case

TARGET = 1.3
MEMORY = ["+lat_min=300", "+lat_max=300", "+stall_pct=10"]


def main():
    binary = build_bench("default")
    case_dir = make_case("util_n14", 1)
    log = BUILD / "util" / "util_n14.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    code, out = run_logged([binary, f"+case={case_dir}", "+seed=1", "+verilator+seed+1",
                            "+verilator+rand+reset+2"] + MEMORY,
                           log, timeout=4 * 3600)
    if code != 0 or "TB PASS" not in out:
        print(f"util: the run failed, see {log}")
        return 1
    config = dict(line.split()[:2] for line in (case_dir / "case.cfg").read_text().splitlines()
                  if len(line.split()) >= 2)
    bound = int(config["butterfly_bound"])
    cycles = int(re.search(r"TB 1 records, (\d+) command cycles", out).group(1))
    busy = int(re.search(r"PERF ntt_passes \d+ ntt_busy_cycles (\d+)", out).group(1))
    ratio = cycles / bound
    print(f"util: MUL_RELIN N=2^14 l=8 dnum=2, 300-cycle reads, 10 % ready deassertion")
    print(f"util: command cycles {cycles}")
    print(f"util: butterfly bound {bound} (model butterflies / 16)")
    print(f"util: ratio {ratio:.3f} (target at most {TARGET})")
    print(f"util: sm_ntt busy {busy} cycles, idle {cycles - busy} cycles")
    met = ratio <= TARGET
    print(f"{int(met)} passed, {int(not met)} failed")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
