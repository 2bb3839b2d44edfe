"""Release acceptance tests: random model cases on fixed seeds, and ring control scenarios."""

import fcntl
import json
import random
import re

import pytest

import accept_cases
from conftest import BUILD, BUILDS, ROOT, _digest, case_spec, regress_unless, run_logged
from test_top import check_output, seed_args

OP_MUL = 1
OP_MUL_RELIN = 2

# Runs that CI keeps, by test id, mostly on the small build. Every other run of
# this file is marked regress.
CI_RUNS = {
    "small-s301", "small-s302", "default-s111",
    "enable_clear-mulrelin_l1-default", "set_write_while_halted-mulrelin_l1-default",
    "fatal_after_command-mulrelin_l1-default", "enable_clear-mulrelin_l1-small",
    "reset_mid_traffic-mulrelin_l1-small",
    "slverr_output_write-small-s321", "slverr_key_fetch-small-s322",
    "reset_halted", "axil_write_read", "w1c_same_cycle", "rw_error", "stop_same_cycle", "ring4096",
    "fatal_rules", "key_middle_small", "reset_running_small", "memory_order_small",
    "output_error-default", "output_error-small",
}


def ci_param(*values, ident):
    return pytest.param(*values, id=ident, marks=regress_unless(ident in CI_RUNS))


def memory_profile(seed):
    """Memory and register-port timing drawn from the seed."""
    rng = random.Random(seed * 7919)
    lat_min = rng.choice([1, 1, 40, 150, 290])
    lat_max = lat_min + rng.choice([3, 60, 320, 600])
    args = [f"+lat_min={lat_min}", f"+lat_max={lat_max}",
            f"+stall_pct={rng.choice([0, 10, 30, 60, 90])}",
            f"+blat_max={rng.choice([1, 8, 64, 400])}",
            f"+axil_skew_pct={rng.choice([0, 30, 80, 100])}",
            f"+axil_ready_delay={rng.choice([0, 2, 9])}",
            f"+poll_gap={rng.choice([1, 32, 500])}"]
    if rng.random() < 0.3:
        args.append("+no_interleave")
    if rng.random() < 0.5:
        args.append("+axil_strobe_random")
    return args


# build, seed, shape: logn choices, l choices or l_max, sets, commands, and the chance
# that the rings and the workspace move between two doorbells. Every region is placed at
# a random address of the 40-bit space (accept_cases.Case.pick_address).
RANDOM_RUNS = [
    ("default", 101, dict(logn=[12, 13], sets=3, commands=3)),
    ("default", 102, dict(logn=[12, 13], sets=3, commands=3)),
    ("default", 103, dict(logn=[12, 13], l_max=5, sets=2, commands=4, move=1.0)),
    ("default", 111, dict(logn=[12], l_max=4, sets=2, commands=2)),
    ("default", 501, dict(logn=[14], l_max=2, sets=1, commands=1, first_op=OP_MUL)),
    ("default", 502, dict(logn=[14], l_max=3, sets=1, commands=1, first_op=OP_MUL_RELIN)),
    ("narrow", 401, dict(logn=[12, 13], l_max=4, sets=2, commands=2)),
    ("mid", 201, dict(logn=[12, 13], sets=2, commands=3)),
    ("mid", 202, dict(logn=[13], l=[4], sets=1, commands=2)),
    ("small", 301, dict(logn=[12], l=[2], sets=2, commands=3, move=1.0)),
    ("small", 302, dict(logn=[12], l=[2], sets=1, commands=2)),
    ("b4", 701, dict(logn=[13], l=[2], sets=1, commands=1, first_op=OP_MUL_RELIN)),
    ("b4", 702, dict(logn=[14], l=[1], sets=1, commands=1, first_op=OP_MUL)),
    ("b8", 711, dict(logn=[14], l=[1], sets=1, commands=1, first_op=OP_MUL_RELIN)),
    ("b8", 712, dict(logn=[13], l_max=3, sets=2, commands=2)),
    # l = L_MAX on the builds that otherwise run only l = 1
    ("lmax3", 601, dict(logn=[12], l=[3], sets=1, commands=2)),
    ("lmax5", 602, dict(logn=[12], l=[5], sets=1, commands=1, first_op=OP_MUL_RELIN)),
    ("lmax6", 603, dict(logn=[13], l=[6], sets=1, commands=1, first_op=OP_MUL_RELIN)),
    ("lmax7", 604, dict(logn=[12], l=[7], sets=1, commands=1, first_op=OP_MUL_RELIN)),
]


def random_case(build, seed, shape):
    """Generates the case once per build, seed and shape; parallel workers share it."""
    limits = BUILDS[build]
    name = f"{build}_s{seed}"
    directory = BUILD / "accept_cases" / name
    directory.parent.mkdir(parents=True, exist_ok=True)
    sources = [ROOT / "dv" / "tests" / "accept_cases.py"]
    sources += sorted((ROOT / "dv" / "model").rglob("*.py"))
    digest = _digest(sources, [str(seed), json.dumps(shape, sort_keys=True), json.dumps(limits)])
    stamp = directory.parent / f"{name}.stamp"
    with open(directory.parent / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (stamp.exists() and stamp.read_text() == digest):
            accept_cases.generate(seed, limits, shape, directory)
            stamp.write_text(digest)
    return directory


def run(binary, log, plusargs, timeout):
    code, output = run_logged([binary] + plusargs, log, timeout)
    check_output(code, output, log)
    return output


def run_on_case(test, name, build, extra, stem, bench, make_case, tb_seed, timeout):
    """A bench test on a model case that must fit the build, or on none when name is None."""
    binary = bench(build)
    plusargs = [f"+test={test}"] + extra + seed_args(tb_seed)
    if name is not None:
        limits = BUILDS[build]
        for spec in case_spec(name)["sets"]:
            assert spec["logn"] <= limits["LOGN_MAX"] and spec["l"] <= limits["L_MAX"]
        plusargs.append(f"+case={make_case(name, tb_seed)}")
    run(binary, BUILD / f"tb_{build}" / f"accept_{stem}_s{tb_seed}.log", plusargs, timeout)


def host_noise(seed):
    """Unaligned register offsets and CTRL writes of RESUME and FATAL_CLEAR while running."""
    rng = random.Random(seed * 7919 + 1)
    return [f"+axil_unaligned_pct={rng.choice([0, 10, 30, 60])}",
            f"+ctrl_noise_pct={rng.choice([0, 5, 20])}"]


def random_param(build, seed, shape):
    ident = f"{build}-s{seed}"
    marks = [pytest.mark.slow] if 14 in shape["logn"] else []
    return pytest.param(build, seed, shape, id=ident, marks=marks + regress_unless(ident in CI_RUNS))


@pytest.mark.parametrize("build,seed,shape", [random_param(*run) for run in RANDOM_RUNS])
def test_random_case(build, seed, shape, bench, sim_timeout):
    """Random sets, table placement, constant layout, rings and memory timing, bit-exact."""
    binary = bench(build)
    case_dir = random_case(build, seed, shape)
    plusargs = [f"+case={case_dir}"] + memory_profile(seed) + host_noise(seed) + seed_args(seed)
    run(binary, BUILD / f"tb_{build}" / f"accept_s{seed}.log", plusargs, sim_timeout)


# directed scenarios: test, model case, build, extra plusargs
DIRECTED_RUNS = [
    ("enable_clear", "mulrelin_l1", "default", []),
    ("enable_clear", "mulrelin_l1", "small", []),
    ("set_write_while_halted", "mulrelin_l1", "default", []),
    ("set_write_while_halted", "mulrelin_l4_d3", "mid", []),
    ("fatal_after_command", "mulrelin_l1", "default", []),
    ("fatal_after_command", "mulrelin_l4_d3", "mid", []),
    ("reset_mid_traffic", "mulrelin_l1", "small", ["+resets=3"]),
    ("reset_mid_traffic", "mulrelin_l4_d3", "mid", ["+resets=3"]),
    ("slverr_key_fetch", "mulrelin_l4_d3", "mid", ["+err_after=7"]),
]


@pytest.mark.parametrize("test,name,build,extra",
                         [ci_param(*run, ident="{}-{}-{}".format(*run)) for run in DIRECTED_RUNS])
def test_directed(test, name, build, extra, bench, make_case, tb_seed, sim_timeout):
    run_on_case(test, name, build, extra, f"{test}_{name}", bench, make_case, tb_seed,
                sim_timeout)


# AXI errors and resets at random points of random cases: build, seed, shape, test. The
# failed command runs again, so its output must not overlap its inputs.
ERROR_SHAPE = dict(logn=[12], l_max=4, sets=1, commands=2, first_op=OP_MUL_RELIN, overlap=0)
ERROR_RUNS = [
    ("default", 121, ERROR_SHAPE, "slverr_key_fetch"),
    ("default", 122, ERROR_SHAPE, "slverr_workspace_read"),
    ("default", 123, ERROR_SHAPE, "slverr_workspace_write"),
    ("default", 124, ERROR_SHAPE, "reset_mid_traffic"),
    ("mid", 221, dict(ERROR_SHAPE, logn=[13]), "slverr_input_fetch"),
    ("mid", 222, dict(ERROR_SHAPE, logn=[13]), "reset_mid_traffic"),
    ("small", 321, ERROR_SHAPE, "slverr_output_write"),
    ("small", 322, ERROR_SHAPE, "slverr_key_fetch"),
]


@pytest.mark.parametrize("build,seed,shape,test",
                         [ci_param(*run, ident=f"{run[3]}-{run[0]}-s{run[1]}") for run in ERROR_RUNS])
def test_random_error(build, seed, shape, test, bench, sim_timeout):
    """The first command fails on a burst drawn from the seed, then runs again bit-exact."""
    binary = bench(build)
    case_dir = random_case(build, seed, shape)
    rng = random.Random(seed)
    # every window below holds more than 60 bursts at N = 2^12 on either port width
    plusargs = [f"+test={test}", f"+case={case_dir}", f"+err_after={rng.randint(1, 60)}",
                f"+err_resp={rng.choice([2, 3])}", f"+resets={rng.randint(1, 3)}"]
    plusargs += memory_profile(seed) + seed_args(seed)
    run(binary, BUILD / f"tb_{build}" / f"accept_{test}_s{seed}.log", plusargs, sim_timeout)


# interface rules met at the top level: id, test, model case or None, build, extra plusargs
INTERFACE_RUNS = [
    ("reset_halted", "reset_while_stopped", "mulrelin_l1", "default", ["+stop=halted"]),
    ("reset_fatal", "reset_while_stopped", "mulrelin_l4_d3", "mid", ["+stop=fatal"]),
    ("axil_write_read", "axil_write_read_same_cycle", None, "default", []),
    ("w1c_same_cycle", "w1c_same_cycle", None, "default", []),
    ("rw_error", "rw_error_same_cycle", "mulrelin_l1", "default", []),
    ("rw_error_mid", "rw_error_same_cycle", "mulrelin_l4_d3", "mid", ["+arm_after=200"]),
    ("ring4096", "ring4096", "mulrelin_l1", "default",
     ["+lat_min=1", "+lat_max=24", "+blat_max=8", "+poll_gap=4"]),
    ("stop_same_cycle", "stop_same_cycle", None, "default", ["+axil_unaligned_pct=50"]),
]


@pytest.mark.parametrize("ident,test,name,build,extra",
                         [ci_param(*run, ident=run[0]) for run in INTERFACE_RUNS])
def test_interface_rule(ident, test, name, build, extra, bench, make_case, tb_seed, sim_timeout):
    """Resets while stopped, accesses that meet in one cycle, and a wrapped 4,096-entry ring."""
    run_on_case(test, name, build, extra, ident, bench, make_case, tb_seed, sim_timeout)


# RESUME, FATAL_CLEAR and the error registers on random cases: id, build, seed, shape, test,
# extra plusargs
RULE_RUNS = [
    ("error_rules_key", "default", 131, ERROR_SHAPE, "error_rules", ["+target=key"]),
    ("error_rules_ws_write", "mid", 231, dict(ERROR_SHAPE, logn=[13]), "error_rules",
     ["+target=ws", "+write"]),
    ("fatal_rules", "small", 331, ERROR_SHAPE, "fatal_rules", []),
]
@pytest.mark.parametrize("ident,build,seed,shape,test,extra",
                         [ci_param(*run, ident=run[0]) for run in RULE_RUNS])
def test_random_rule(ident, build, seed, shape, test, extra, bench, sim_timeout):
    """RESUME and FATAL_CLEAR outside their states and the clearing of the error registers."""
    binary = bench(build)
    case_dir = random_case(build, seed, shape)
    rng = random.Random(seed)
    plusargs = [f"+test={test}", f"+case={case_dir}", f"+err_after={rng.randint(1, 60)}",
                f"+err_resp={rng.choice([2, 3])}", f"+axil_unaligned_pct={rng.choice([10, 40])}"]
    plusargs += extra + memory_profile(seed) + seed_args(seed)
    run(binary, BUILD / f"tb_{build}" / f"accept_{ident}_s{seed}.log", plusargs, sim_timeout)


# SLVERR on the write response of the output burst at ADDR_OUT of mulrelin_l1, one cycle
# after its last data beat, with the checks of error_rules: build
OUTPUT_ERROR_BUILDS = ["default", "small"]


@pytest.mark.parametrize("build", [ci_param(build, ident=f"output_error-{build}")
                                   for build in OUTPUT_ERROR_BUILDS])
def test_output_error(build, bench, make_case, tb_seed, sim_timeout):
    """The record names ADDR_OUT, and the bursts after the error keep the abort rule."""
    extra = ["+target=out_first", "+write", "+err_resp=2", "+err_after=1", "+blat_min=1",
             "+blat_max=1"]
    run_on_case("error_rules", "mulrelin_l1", build, extra, "output_error", bench, make_case,
                tb_seed, sim_timeout)


# SLVERR on the key read that follows a given share of the key's full bursts, so that
# the error lands in the middle of the key fetch: id, build, seed, shape, percent
KEY_SHAPE = dict(ERROR_SHAPE, l=[4])
KEY_MIDDLE_RUNS = [
    ("key_middle_55", "default", 141, KEY_SHAPE, 55),
    ("key_middle_70", "default", 142, dict(KEY_SHAPE, l=[6]), 70),
    ("key_middle_mid", "mid", 242, dict(KEY_SHAPE, logn=[13]), 40),
    ("key_middle_small", "small", 346, dict(KEY_SHAPE, l=[2]), 60),
]
KEY_LINE = re.compile(r"error on read burst (\d+) of the key window .*, (\d+) in the clean copy")


@pytest.mark.parametrize("ident,build,seed,shape,percent",
                         [ci_param(*run, ident=run[0]) for run in KEY_MIDDLE_RUNS])
def test_key_fetch_middle(ident, build, seed, shape, percent, bench, sim_timeout):
    """The failing key read comes between a quarter and three quarters of the key's bursts."""
    binary = bench(build)
    case_dir = random_case(build, seed, shape)
    rng = random.Random(seed)
    plusargs = ["+test=error_rules", f"+case={case_dir}", "+target=key",
                f"+key_percent={percent}", f"+err_resp={rng.choice([2, 3])}"]
    plusargs += memory_profile(seed) + seed_args(seed)
    log = BUILD / f"tb_{build}" / f"accept_{ident}_s{seed}.log"
    output = run(binary, log, plusargs, sim_timeout)
    found = KEY_LINE.search(output)
    assert found, f"no key burst count in {log}"
    failing, clean = int(found.group(1)), int(found.group(2))
    assert 4 * failing >= clean and 4 * failing <= 3 * clean, \
        f"key read {failing} of {clean} is not in the middle of the fetch, see {log}"


# Resets at points drawn over a whole command, and one command under three memory
# behaviours with the port order counted: id, test, model case, build, extra plusargs
TRAFFIC_RUNS = [
    ("reset_running", "reset_running", "mulrelin_l1", "default", ["+resets=4"]),
    ("reset_running_mid", "reset_running", "mulrelin_l4_d3", "mid", ["+resets=3"]),
    ("reset_running_small", "reset_running", "mulrelin_l1", "small", ["+resets=3"]),
    ("memory_order", "memory_order", "mulrelin_l1", "default", []),
    ("memory_order_mid", "memory_order", "mulrelin_l4_d3", "mid", []),
    ("memory_order_small", "memory_order", "mulrelin_l1", "small", []),
]


@pytest.mark.parametrize("ident,test,name,build,extra",
                         [ci_param(*run, ident=run[0]) for run in TRAFFIC_RUNS])
def test_in_traffic(ident, test, name, build, extra, bench, make_case, tb_seed, sim_timeout):
    """Resets in mid-command with an access in the first cycle after, and memory order."""
    run_on_case(test, name, build, extra, ident, bench, make_case, tb_seed, sim_timeout)
