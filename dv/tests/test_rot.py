"""Rotation engine runs: tb_top built on sm_rot_top, model cases and directed scenarios."""

import re
import sys

import pytest

from conftest import BUILD, BUILDS, ROOT, case_spec, run_logged
from test_top import check_output, decrypt, seed_args, simulate

sys.path.insert(0, str(ROOT / "dv" / "model"))
from smmodel.galois import galois_valid, step_word  # noqa: E402
from smmodel.layout import ROTATION_OPCODES  # noqa: E402

ROT_BUILDS = ["default", "narrow", "small", "mid"]

# Runs that only the long regression needs. The marker belongs in conftest.py,
# because a test module cannot register one, and where it is missing pytest
# warns but still selects by it.
REGRESS = pytest.mark.regress

KEY_LINE = re.compile(r"error on read burst (\d+) of the key window .*, (\d+) in the clean copy")


def command_word(entry):
    if "step" in entry:
        return step_word(entry["step"])
    return entry.get("g", entry.get("word", 0)) & 0xFFFFFFFF


def estimated_cycles(name, build):
    """Simulated cycles of a case (a name or a spec): the butterfly bound of its valid
    commands at the build's butterflies, times 1.5 for the prologue and the memory, and
    2,000 for each rejected command."""
    spec = case_spec(name) if isinstance(name, str) else name
    total = 0
    for entry in spec["commands"]:
        params = spec["sets"][entry.get("set", 0)]
        opcode = entry.get("opcode", ROTATION_OPCODES.get(entry.get("op"), 0))
        n = 1 << params["logn"]
        if opcode not in ROTATION_OPCODES.values() or not galois_valid(opcode,
                                                                       command_word(entry), n):
            total += 2000
            continue
        l, dnum = params["l"], params["dnum"]
        alpha = -(-l // dnum)
        butterflies = (3 * dnum + 2) * (l + alpha) * n // 2 * params["logn"]
        total += int(1.5 * butterflies / BUILDS[build]["BUTTERFLIES"])
    return total


def fits(name, build):
    limits = BUILDS[build]
    return all(s["logn"] <= limits["LOGN_MAX"] and s["l"] <= limits["L_MAX"]
               for s in case_spec(name)["sets"])


# The small build has a 128-bit port too, so the narrow build serves the regression only.
@pytest.mark.parametrize("build", [pytest.param(b, marks=[REGRESS] if b == "narrow" else [])
                                   for b in ROT_BUILDS])
def test_rot_build(build, rot_bench):
    assert rot_bench(build).is_file()


# model cases: name, build, regression only
CASE_RUNS = [
    ("rot_l8_d2", "default", False),
    ("rot_steps", "small", False),
    ("rot_two_sets", "mid", False),
    ("rot_two_sets", "narrow", True),
    ("rot_l8_d1_d5", "default", False),
    ("rot_l8_d3_d8", "default", False),
    ("rot_overlap", "default", False),
    ("rot_steps", "default", True),
    ("rot_two_sets", "default", True),
    ("rot_overlap", "mid", True),
    ("rot_overlap_l8", "default", True),
    ("rot_l8_d2", "narrow", True),
]


def case_param(name, build, regress):
    assert fits(name, build), f"{name} does not fit the {build} build"
    return pytest.param(name, build, id=f"{name}-{build}", marks=[REGRESS] if regress else [])


@pytest.mark.parametrize("name,build", [case_param(*run) for run in CASE_RUNS])
def test_rot_case(name, build, rot_bench, make_case, tb_seed, sim_timeout, record_property):
    record_property("estimated_cycles", estimated_cycles(name, build))
    binary = rot_bench(build)
    case_dir = make_case(name, tb_seed)
    log = BUILD / f"tb_rot_{build}" / f"{name}_s{tb_seed}.log"
    simulate(binary, log, [f"+case={case_dir}"] + seed_args(tb_seed), sim_timeout)
    decrypt(case_dir, log.with_suffix(".decrypt.log"))


# scenarios without case data, with their cycle estimates
PLAIN_RUNS = [
    ("bad_param", "default", 60000, False),
    ("axil_first_cycle_after_reset", "default", 20000, False),
    ("bad_param", "small", 60000, True),
    ("ring_resize", "default", 20000, False),
    ("ring_resize", "small", 20000, False),
]


@pytest.mark.parametrize("test,build,cycles",
                         [pytest.param(t, b, c, id=f"{t}-{b}", marks=[REGRESS] if r else [])
                          for t, b, c, r in PLAIN_RUNS])
def test_rot_directed_plain(test, build, cycles, rot_bench, tb_seed, sim_timeout, record_property):
    record_property("estimated_cycles", cycles)
    binary = rot_bench(build)
    log = BUILD / f"tb_rot_{build}" / f"{test}_s{tb_seed}.log"
    simulate(binary, log, [f"+test={test}"] + seed_args(tb_seed), sim_timeout)


def first_cycles(name, build):
    """Estimated cycles of the first command of a case alone."""
    spec = case_spec(name)
    return estimated_cycles(dict(spec, commands=spec["commands"][:1]), build)


# scenarios on a model case: id, test, case, build, plusargs, the runs of the
# first command that the estimate counts (0 for the whole case), regression only
CASE_TESTS = [
    ("reset_mid_traffic", "reset_mid_traffic", "rot_steps", "default", [], 0, False),
    ("reset_running", "reset_running", "rot_two_sets", "mid", ["+resets=3"], 3, True),
    ("slverr_input_fetch", "slverr_input_fetch", "rot_steps", "default", ["+err_after=3"], 2,
     True),
    ("slverr_output_write", "slverr_output_write", "rot_steps", "narrow", [], 2, True),
    ("slverr_workspace_write", "slverr_workspace_write", "rot_two_sets", "default",
     ["+err_after=12", "+err_resp=3"], 2, True),
    ("slverr_column_ac1", "slverr_column", "rot_l8_d2", "default",
     ["+ws_region=AC1", "+ws_poly=0", "+ws_limb=5", "+err_after=7"], 2, True),
    ("slverr_column_accp", "slverr_column", "rot_l8_d2", "default",
     ["+ws_region=ACCP", "+ws_poly=1", "+ws_limb=2", "+err_after=11"], 2, True),
    ("chained_commands", "chained_commands", "rot_two_sets", "default", [], 0, True),
    ("in_place", "in_place", "rot_l8_d2", "default", ["+in_place=a"], 1, True),
]


@pytest.mark.parametrize("ident,test,name,build,extra,runs",
                         [pytest.param(*entry[:6], id=f"{entry[0]}-{entry[2]}-{entry[3]}",
                                       marks=[REGRESS] if entry[6] else [])
                          for entry in CASE_TESTS])
def test_rot_directed_case(ident, test, name, build, extra, runs, rot_bench, make_case, tb_seed,
                           sim_timeout, record_property):
    cycles = runs * first_cycles(name, build) if runs else estimated_cycles(name, build)
    record_property("estimated_cycles", cycles)
    binary = rot_bench(build)
    case_dir = make_case(name, tb_seed)
    log = BUILD / f"tb_rot_{build}" / f"{ident}_{name}_s{tb_seed}.log"
    simulate(binary, log, [f"+test={test}", f"+case={case_dir}"] + extra + seed_args(tb_seed),
             sim_timeout)


# SLVERR on the key read after half of the key's full bursts, with RESUME and
# FATAL_CLEAR written while the command runs: build, case, error response, regression only
KEY_MIDDLE_RUNS = [
    ("default", "rot_two_sets", 2, False),
    ("mid", "rot_two_sets", 3, True),
    ("default", "rot_l8_d2", 2, True),
]


@pytest.mark.parametrize("build,name,resp",
                         [pytest.param(b, n, r, id=f"{n}-{b}", marks=[REGRESS] if g else [])
                          for b, n, r, g in KEY_MIDDLE_RUNS])
def test_rot_key_fetch_middle(build, name, resp, rot_bench, make_case, tb_seed, sim_timeout,
                              record_property):
    """The failing Galois key read comes between a quarter and three quarters of its bursts."""
    record_property("estimated_cycles", 2 * first_cycles(name, build))
    binary = rot_bench(build)
    case_dir = make_case(name, tb_seed)
    plusargs = ["+test=error_rules", f"+case={case_dir}", "+target=key", "+key_percent=50",
                f"+err_resp={resp}"]
    log = BUILD / f"tb_rot_{build}" / f"key_middle_{name}_s{tb_seed}.log"
    code, output = run_logged([binary] + plusargs + seed_args(tb_seed), log, sim_timeout)
    check_output(code, output, log)
    found = KEY_LINE.search(output)
    assert found, f"no key burst count in {log}"
    failing, clean = int(found.group(1)), int(found.group(2))
    assert 4 * failing >= clean and 4 * failing <= 3 * clean, \
        f"key read {failing} of {clean} is not in the middle of the fetch, see {log}"


# rotate-and-sum circuit of run_rot_e2e.py, one seed
@pytest.mark.parametrize("name", [pytest.param("rot_e2e_seed01", marks=[REGRESS, pytest.mark.slow])])
def test_rot_e2e(name, rot_bench, make_case, tb_seed, sim_timeout, record_property):
    params = case_spec(name)["sets"][0]
    l, dnum, logn = params["l"], params["dnum"], params["logn"]
    alpha = -(-l // dnum)
    butterflies = (3 * dnum + 2) * (l + alpha) * (1 << logn) // 2 * logn
    rotations = logn - 1
    record_property("estimated_cycles", int(1.5 * (rotations + 1) * butterflies / 16))
    binary = rot_bench("default")
    case_dir = make_case(name, tb_seed)
    log = BUILD / "tb_rot_default" / f"{name}_s{tb_seed}.log"
    simulate(binary, log, [f"+case={case_dir}"] + seed_args(tb_seed), sim_timeout)
    decrypt_log = log.with_suffix(".decrypt.log")
    decrypt(case_dir, decrypt_log)
    assert re.search(r"^PASS final\.hex: .*plaintext evaluation$", decrypt_log.read_text(), re.M), \
        f"the final sum was not compared with the plaintext evaluation, see {decrypt_log}"
