"""Bench builds and cases for the measurement scripts outside pytest."""

from conftest import BUILD, BUILDS, CASE_SPECS, ROOT, _digest, run_logged, verilate

# tb_top on sm_top, or on sm_rot_top through tb_rot.f, each with the perf monitor
FILE_LISTS = {
    "multiply": ["rtl/sm_top.f", "rtl/sm_chk.f", "dv/perf/perf.f", "dv/tb/tb.f"],
    "rotation": ["rtl/sm_rot_top.f", "rtl/sm_chk.f", "dv/perf/perf.f", "dv/tb/tb_rot.f"],
}
PATTERNS = ("rtl/**/*.v", "rtl/**/*.vh", "rtl/**/*.sv", "dv/tb/*.sv", "dv/tb/*.svh", "dv/tb/*.f",
            "dv/perf/*.sv")
DIRECTORIES = {"multiply": "perf", "rotation": "perf_rot"}


def build_bench(build, engine="multiply"):
    return verilate(BUILD / f"{DIRECTORIES[engine]}_{build}", "tb_top", FILE_LISTS[engine],
                    BUILDS[build], PATTERNS)


def make_case(name, seed):
    directory = BUILD / "perf_cases" / f"{name}_s{seed}"
    # regenerate when the spec or the model changed since the last run
    sources = [CASE_SPECS / f"{name}.json"] + sorted((ROOT / "dv" / "model").rglob("*.py"))
    digest = _digest(sources, [str(seed)])
    stamp = directory.parent / f"{name}_s{seed}.stamp"
    if (directory / "case.cfg").exists() and stamp.exists() and stamp.read_text() == digest:
        return directory
    directory.mkdir(parents=True, exist_ok=True)
    log = directory.parent / f"{name}_s{seed}.gen.log"
    code, out = run_logged(["python3", ROOT / "dv/model/gen_case.py", "--case", name,
                            "--out", directory, "--seed", seed], log, timeout=3600)
    if code != 0:
        raise RuntimeError(f"case generation failed for {name} seed {seed}, see {log}")
    stamp.write_text(digest)
    return directory
