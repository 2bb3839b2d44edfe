"""Bench builds and cases for the measurement scripts outside pytest."""
import subprocess

from conftest import BUILD, BUILDS, CASE_SPECS, ROOT, run_logged, verilate

FILE_LISTS = ["rtl/sm_top.f", "rtl/sm_chk.f", "dv/perf/perf.f", "dv/tb/tb.f"]


def build_bench(build):
    return verilate(BUILD / f"perf_{build}", "tb_top", FILE_LISTS, BUILDS[build],
                    ("rtl/**/*.v", "rtl/**/*.vh", "rtl/**/*.sv", "dv/tb/*.svh", "dv/perf/*.sv"))


def make_case(name, seed):
    directory = BUILD / "perf_cases" / f"{name}_s{seed}"
    if (directory / "case.cfg").exists():
        return directory
    directory.mkdir(parents=True, exist_ok=True)
    code, out = run_logged(["python3", ROOT / "dv/model/gen_case.py", "--case", name,
                            "--out", directory, "--seed", seed],
                           directory.parent / f"{name}_s{seed}.gen.log", timeout=3600)
    if code != 0:
        raise RuntimeError(f"case generation failed for {name} seed {seed}")
    return directory
