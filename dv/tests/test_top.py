"""Top-level bench runs: model cases, directed scenarios and BFM self-tests."""

import pytest

from conftest import BUILD, BUILDS, CASE_SPECS, ROOT, case_config, case_spec, regress_unless, run_logged

FAIL_MARKS = ("TB FAIL", "Assertion failed", "%Error", "%Fatal")


def check_output(code, output, log):
    """A run passes with exit code 0, TB PASS and no failure line."""
    if code is None:
        pytest.fail(f"simulation killed on its wall-clock limit, see {log}")
    bad = [line for line in output.splitlines() if any(mark in line for mark in FAIL_MARKS)]
    if bad:
        pytest.fail("\n".join(bad[:10]) + f"\nsee {log}")
    assert code == 0, f"exit code {code}, see {log}"
    assert "TB PASS" in output, f"no TB PASS, see {log}"


def simulate(binary, log, plusargs, timeout):
    command = [binary] + plusargs
    code, output = run_logged(command, log, timeout)
    check_output(code, output, log)
    return output


def seed_args(seed):
    # every 4-state variable without a declared value starts random, drawn from the seed
    return [f"+seed={seed}", f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]


def is_slow(name):
    sets = case_spec(name)["sets"]
    return any(s["logn"] >= 14 or s["l"] >= 8 for s in sets)


def fits(name, build):
    limits = BUILDS[build]
    sets = case_spec(name)["sets"]
    return all(s["logn"] <= limits["LOGN_MAX"] and s["l"] <= limits["L_MAX"] for s in sets)


def decrypt(case_dir, log):
    if "dump " not in (case_dir / "ops.txt").read_text():
        return
    command = ["python3", ROOT / "dv" / "model" / "decrypt_check.py", "--case-dir", case_dir]
    code, _ = run_logged(command, log, timeout=3600)
    assert code == 0, f"decryption check failed, see {log}"


# CI simulates the default build and the small one, which also has the 128-bit
# port. The other builds run in make regress.
CI_BUILDS = ("default", "small")


# Every model is built by an item of its own, and these items run first, so
# that the workers build different models side by side instead of waiting on
# one another's build.
@pytest.mark.parametrize("build", [pytest.param(build, marks=regress_unless(build in CI_BUILDS))
                                   for build in BUILDS])
def test_build(build, bench):
    assert bench(build).is_file()


@pytest.mark.parametrize("width", [256, 128])
def test_build_selftest(width, selftest_bench):
    assert selftest_bench(width).is_file()


# the rotation engine's cases (rot_*) run in test_rot.py
CASE_NAMES = sorted(path.stem for path in CASE_SPECS.glob("*.json") if not path.stem.startswith("rot_"))

# every case on the default build, the small ones on the narrower builds too
CASE_RUNS = [(name, "default") for name in CASE_NAMES]
CASE_RUNS += [(name, build) for build in ("narrow", "mid", "small") for name in CASE_NAMES
              if fits(name, build) and not is_slow(name)]
CASE_RUNS += [("mulrelin_l1", build) for build in ("lmax3", "lmax5", "lmax6", "lmax7")]

# CI keeps l = dnum = 1 on both of its builds, and the cases of the requirement
# corners (extreme primes, fractions next to one half, set changes)
CI_CASE_RUNS = {("mulrelin_l1", "default"), ("mulrelin_l1", "small"), ("prime_high", "default"),
                ("prime_low", "default"), ("scale_edge", "default"), ("two_sets", "default")}


def case_param(name, build):
    marks = [pytest.mark.slow] if is_slow(name) else []
    marks += regress_unless((name, build) in CI_CASE_RUNS)
    return pytest.param(name, build, id=f"{name}-{build}", marks=marks)


@pytest.mark.parametrize("name,build", [case_param(n, b) for n, b in CASE_RUNS])
def test_case(name, build, bench, make_case, tb_seed, sim_timeout):
    binary = bench(build)
    case_dir = make_case(name, tb_seed)
    log = BUILD / f"tb_{build}" / f"{name}_s{tb_seed}.log"
    simulate(binary, log, [f"+case={case_dir}"] + seed_args(tb_seed), sim_timeout)
    decrypt(case_dir, log.with_suffix(".decrypt.log"))


# memory behaviour variants on cases that run quickly
STRESS = {
    "slow_memory": ["+lat_min=150", "+lat_max=450", "+stall_pct=30", "+blat_max=300"],
    "fast_in_order": ["+lat_min=1", "+lat_max=4", "+stall_pct=0", "+blat_max=2",
                      "+no_interleave", "+in_order"],
    "heavy_stalls": ["+stall_pct=60", "+axil_skew_pct=80", "+axil_ready_delay=6"],
}


@pytest.mark.parametrize("variant", sorted(STRESS))
@pytest.mark.parametrize("name", ["mulrelin_l1",
                                  pytest.param("mulrelin_l4_d3", marks=pytest.mark.regress)])
def test_case_stress(name, variant, bench, make_case, tb_seed, sim_timeout):
    binary = bench("default")
    case_dir = make_case(name, tb_seed)
    log = BUILD / "tb_default" / f"{name}_{variant}_s{tb_seed}.log"
    simulate(binary, log, [f"+case={case_dir}"] + STRESS[variant] + seed_args(tb_seed + 7),
             sim_timeout)


@pytest.mark.parametrize("name", ["mulrelin_l1", pytest.param("two_sets", marks=pytest.mark.regress)])
def test_workspace_slow_stores(name, bench, make_case, tb_seed, sim_timeout):
    """Workspace write responses held back by thousands of cycles."""
    binary = bench("default")
    case_dir = make_case(name, tb_seed)
    config = case_config(case_dir)
    low = int(config["ws_base_hex"], 16)
    high = low + int(config["ws_bytes_hex"], 16)
    log = BUILD / "tb_default" / f"{name}_bdelay_s{tb_seed}.log"
    plusargs = [f"+case={case_dir}", f"+bdelay_lo={low:x}", f"+bdelay_hi={high:x}",
                "+bdelay_cycles=5000"]
    simulate(binary, log, plusargs + seed_args(tb_seed), sim_timeout)


# directed scenarios that bring their own setup
PLAIN_TESTS = ["axil_first_cycle_after_reset", "bad_param", "err_desc_fetch", "err_record_fatal",
               "ring_wrap64", "cpl_ring_page_end", "ring_resize"]


@pytest.mark.parametrize("build", ["default", "small",
                                   pytest.param("narrow", marks=pytest.mark.regress)])
@pytest.mark.parametrize("test", PLAIN_TESTS)
def test_directed_plain(test, build, bench, tb_seed, sim_timeout):
    binary = bench(build)
    log = BUILD / f"tb_{build}" / f"{test}_s{tb_seed}.log"
    simulate(binary, log, [f"+test={test}"] + seed_args(tb_seed), sim_timeout)


@pytest.mark.parametrize("test", ["err_desc_fetch", "err_record_fatal"])
def test_directed_decerr(test, bench, tb_seed, sim_timeout):
    binary = bench("default")
    log = BUILD / "tb_default" / f"{test}_decerr_s{tb_seed}.log"
    simulate(binary, log, [f"+test={test}", "+err_resp=3"] + seed_args(tb_seed), sim_timeout)


# directed scenarios on a model case: test, case, extra plusargs
CASE_TESTS = [
    ("reset_mid_traffic", "mulrelin_l1", []),
    ("slverr_key_fetch", "mulrelin_l1", ["+err_resp=2"]),
    ("slverr_key_fetch", "mulrelin_l4_d3", ["+err_resp=3", "+err_after=5"]),
    ("slverr_input_fetch", "mulrelin_l1", ["+err_after=3"]),
    # the error on a later beat only, which leaves the first beats of the burst good
    ("slverr_input_fetch", "mulrelin_l4_d3", ["+err_after=4", "+err_beat=9"]),
    ("slverr_output_write", "mulrelin_l1", []),
    ("slverr_workspace_read", "mulrelin_l1", ["+err_after=20"]),
    ("slverr_workspace_write", "mulrelin_l1", ["+err_after=12", "+err_resp=3"]),
    ("ring_wrap", "mulrelin_l1", ["+iterations=5"]),
    ("cpl_ring_full", "mulrelin_l1", []),
    ("table_write_while_active", "mulrelin_l1", []),
    ("chained_commands", "two_sets", []),
    ("chained_commands", "e2e_seed01", []),
    ("in_place", "mulrelin_l1", ["+in_place=a"]),
    ("in_place", "mulrelin_l4_d3", ["+in_place=b"]),
]


# the same scenarios on the 128-bit port, where every limb moves in twice the beats
NARROW_CASE_TESTS = [entry for entry in CASE_TESTS if entry[0] != "chained_commands"]
NARROW_CASE_TESTS += [("chained_commands", "two_sets", []), ("chained_commands", "e2e_seed01", [])]

# MUL over a, whose c2 also covers the start of b, on the default build only
CASE_TESTS += [("in_place", "mul_l8", ["+in_place=a"])]


# CI keeps every scenario on mulrelin_l1 at the default build, on
# mulrelin_l4_d3 the error on a late beat of a burst and the output over b, and
# the chained commands of two_sets, which read earlier results from memory
CI_CASE_TESTS = {("slverr_input_fetch", "mulrelin_l4_d3"), ("in_place", "mulrelin_l4_d3"),
                 ("chained_commands", "two_sets")}


def case_test_param(test, name, extra, build="default"):
    marks = [pytest.mark.slow] if is_slow(name) else []
    kept = name == "mulrelin_l1" or (test, name) in CI_CASE_TESTS
    marks += regress_unless(build == "default" and kept)
    suffix = "" if build == "default" else f"-{build}"
    return pytest.param(test, name, extra, build, id=f"{test}-{name}{suffix}", marks=marks)


@pytest.mark.parametrize("test,name,extra,build",
                         [case_test_param(*entry) for entry in CASE_TESTS]
                         + [case_test_param(*entry, "narrow") for entry in NARROW_CASE_TESTS])
def test_directed_case(test, name, extra, build, bench, make_case, tb_seed, sim_timeout):
    binary = bench(build)
    case_dir = make_case(name, tb_seed)
    log = BUILD / f"tb_{build}" / f"{test}_{name}_s{tb_seed}.log"
    simulate(binary, log, [f"+test={test}", f"+case={case_dir}"] + extra + seed_args(tb_seed),
             sim_timeout)


# SLVERR on one workspace limb that only a column pass reads, so that the abort
# lands while sm_bconv streams tiles and its scratchpad requests wait on banks
# that the DMA fills. Region, polynomial, limb, failing burst of that limb, memory.
COLUMN_ERRORS = [
    ("TEN", 2, 1, 5, "default"),          # SCALE_A of c2, q limb
    ("TEN", 2, 7, 17, "fast_in_order"),   # SCALE_A of c2, B limb
    ("Z", 2, 3, 9, "slow_memory"),        # SCALE_B of c2
    ("CP", 2, 0, 3, "fast_in_order"),     # MODUP of digit 0
    ("CP", 2, 3, 22, "heavy_stalls"),     # MODUP of the last digit
    ("TEN", 0, 2, 12, "fast_in_order"),   # SCALE_A of c0, behind the key NTTs
    ("Z", 1, 5, 30, "default"),           # SCALE_B of c1
    ("ACCP", 0, 0, 8, "fast_in_order"),   # PCONV 0, while q limbs are finished
    ("ACCP", 1, 1, 25, "slow_memory"),    # PCONV 1
]


# CI keeps one error for each kind of column pass
CI_COLUMN_ERRORS = (0, 2, 3, 7)


@pytest.mark.parametrize("index", [pytest.param(index, id="{}{}.{}-b{}-{}".format(*entry),
                                                marks=regress_unless(index in CI_COLUMN_ERRORS))
                                   for index, entry in enumerate(COLUMN_ERRORS)])
def test_slverr_column(index, bench, make_case, tb_seed, sim_timeout):
    region, poly, limb, burst, memory = COLUMN_ERRORS[index]
    binary = bench("default")
    case_dir = make_case("mulrelin_l4_d3", tb_seed)
    log = BUILD / "tb_default" / f"slverr_column_{region}{poly}.{limb}_b{burst}_s{tb_seed}.log"
    plusargs = [f"+test=slverr_column", f"+case={case_dir}", f"+ws_region={region}",
                f"+ws_poly={poly}", f"+ws_limb={limb}", f"+err_after={burst}", "+err_resp=2"]
    plusargs += STRESS.get(memory, [])
    code, output = run_logged([binary] + plusargs + seed_args(tb_seed + index), log, sim_timeout)
    check_output(code, output, log)


# bench self-test against a register model and a random AXI4 master
def selftest_case(width, seed, name):
    """Each test gets its own case folder, because parallel workers run them."""
    directory = BUILD / f"tb_selftest_{width}" / f"case_{name}_s{seed}"
    command = ["python3", ROOT / "dv" / "tb" / "selftest" / "make_case.py", "--out", directory,
               "--seed", seed]
    code, output = run_logged(command, directory.parent / f"make_case_{name}.log", timeout=600)
    assert code == 0, output
    return directory


@pytest.mark.parametrize("width", [256, 128])
def test_bfm_selftest(width, selftest_bench, tb_seed):
    binary = selftest_bench(width)
    case_dir = selftest_case(width, tb_seed, "bfm")
    log = case_dir.parent / f"selftest_s{tb_seed}.log"
    output = simulate(binary, log, [f"+case={case_dir}"] + seed_args(tb_seed), 1800)
    assert "reads reordered" in output


# each violation must be caught by the named checker or memory message
VIOLATIONS = {
    "len": "a_ar_len",
    "cross4k": "a_ar_4k",
    "size": "a_ar_size",
    "drop_valid": "a_ar_hold",
    "wlast": "a_wlast_beat",
    "strobe": "a_w_strobes",
    "raw": "overlaps a write without response",
    "window": "outside every writable window",
}


@pytest.mark.parametrize("violation", sorted(VIOLATIONS))
def test_checker_catches(violation, selftest_bench, tb_seed):
    binary = selftest_bench(256)
    case_dir = selftest_case(256, tb_seed, violation)
    log = case_dir.parent / f"violate_{violation}.log"
    code, output = run_logged([binary, f"+case={case_dir}", f"+violate={violation}"]
                              + seed_args(tb_seed), log, timeout=600)
    assert code not in (0, None), f"violation {violation} not reported, see {log}"
    assert VIOLATIONS[violation] in output, f"violation {violation} reported otherwise, see {log}"
    assert "TB PASS" not in output
