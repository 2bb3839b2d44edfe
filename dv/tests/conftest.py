"""Fixtures of the top-level bench: Verilator builds and generated cases."""

import fcntl
import hashlib
import json
import os
import pathlib
import resource
import shlex
import subprocess
import time

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD = pathlib.Path(os.environ.get("SM_BUILD", ROOT / "build")).resolve()
CASE_SPECS = ROOT / "dv" / "tests" / "cases"

# parameter builds of tb_top: BUTTERFLIES, LOGN_MAX, L_MAX, AXI_DATA_W
BUILDS = {
    "default": dict(BUTTERFLIES=16, LOGN_MAX=14, L_MAX=8, AXI_DATA_W=256),
    "narrow": dict(BUTTERFLIES=16, LOGN_MAX=14, L_MAX=8, AXI_DATA_W=128),
    "small": dict(BUTTERFLIES=4, LOGN_MAX=12, L_MAX=2, AXI_DATA_W=128),
    "mid": dict(BUTTERFLIES=8, LOGN_MAX=13, L_MAX=4, AXI_DATA_W=256),
    # the other L_MAX values, each run on one MUL_RELIN
    "lmax3": dict(BUTTERFLIES=16, LOGN_MAX=12, L_MAX=3, AXI_DATA_W=256),
    "lmax5": dict(BUTTERFLIES=8, LOGN_MAX=12, L_MAX=5, AXI_DATA_W=128),
    "lmax6": dict(BUTTERFLIES=16, LOGN_MAX=13, L_MAX=6, AXI_DATA_W=256),
    "lmax7": dict(BUTTERFLIES=4, LOGN_MAX=12, L_MAX=7, AXI_DATA_W=128),
    # four and eight butterflies at the largest N, for the acceptance tests
    "b4": dict(BUTTERFLIES=4, LOGN_MAX=14, L_MAX=8, AXI_DATA_W=256),
    "b8": dict(BUTTERFLIES=8, LOGN_MAX=14, L_MAX=8, AXI_DATA_W=256),
}

# The models' C++ is compiled at -O1 in place of Verilator's -Os, because a
# 16-butterfly tb_top with coverage then builds in 243 CPU seconds instead of
# 655 and simulates as fast. At -O0 it simulates about seven times slower.

VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-j", "2",
             "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
VERILATOR += shlex.split(os.environ.get("SM_VERILATOR_FLAGS", ""))

# unit benches by CPU time, longest first
UNIT_ORDER = ["ntt", "mac", "bconv", "spad", "seq", "cmd", "dma"]


def regress_unless(kept):
    """The marks of an item that CI runs only when kept, and make regress always."""
    return [] if kept else [pytest.mark.regress]


def pytest_addoption(parser):
    group = parser.getgroup("tb", "top-level bench")
    group.addoption("--tb-seed", type=int, default=1, help="seed of the bench and the cases")
    group.addoption("--tb-sim-timeout", type=int, default=4 * 3600,
                    help="wall-clock limit of one simulation in seconds")


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long simulation (N = 2^14 or eight q primes)")
    config.addinivalue_line("markers", "regress: run by make regress only, not by CI")
    # the CPU record starts afresh with each run, in the process that runs the workers
    if not hasattr(config, "workerinput"):
        for path in (BUILD / "cpu").glob("*.jsonl"):
            path.unlink()


def children_cpu():
    """User plus system seconds of every child process waited for so far."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def note_cpu(kind, name, cpu, wall):
    """Appends one line to this process's CPU record under BUILD/cpu."""
    folder = BUILD / "cpu"
    folder.mkdir(parents=True, exist_ok=True)
    record = dict(kind=kind, name=str(name), cpu=round(cpu, 2), wall=round(wall, 2),
                  end=round(time.time(), 1))
    with open(folder / f"{os.getpid()}.jsonl", "a") as handle:
        handle.write(json.dumps(record) + "\n")


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_call(item):
    cpu, wall = children_cpu(), time.monotonic()
    yield
    note_cpu("item", item.nodeid, children_cpu() - cpu, time.monotonic() - wall)


def _case_weight(name):
    """Rough simulation cost of a case: polynomial words over its commands."""
    spec = json.loads((CASE_SPECS / f"{name}.json").read_text())
    size = max((1 << s["logn"]) * (s["l"] + 1) * (s.get("dnum", 1) + 2) for s in spec["sets"])
    commands = len(spec.get("commands", [])) or 1
    if "circuit" in spec:
        commands = 16 * spec["circuit"].get("depth", 1)
    return size * commands


def _shape_weight(build, shape):
    """Rough simulation cost of an acceptance run, from the shape its case is drawn from."""
    if "l" in shape:
        l = max(shape["l"])
    else:
        l = (min(BUILDS[build]["L_MAX"], shape.get("l_max", 8)) + 1) / 2
    size = (1 << max(shape["logn"])) * (l + 1) * ((l + 1) / 2 + 2)
    return int(size * shape.get("commands", 2))


def _weight(item):
    """Sort key that puts model builds first and then the longest runs."""
    name = item.originalname or item.name
    params = getattr(item, "callspec", None)
    params = params.params if params else {}
    if name.startswith(("test_build", "test_rot_build")):
        return (0, 0)
    if name == "test_unit":
        return (1, UNIT_ORDER.index(params["unit"]) if params["unit"] in UNIT_ORDER else 99)
    weight = 0
    if "name" in params and (CASE_SPECS / f"{params['name']}.json").exists():
        weight = _case_weight(params["name"])
    elif "shape" in params:
        weight = _shape_weight(params["build"], params["shape"])
    elif name in ("test_slverr_column", "test_slverr_last_output_write"):
        weight = _case_weight("mulrelin_l4_d3" if name == "test_slverr_column" else "mulrelin_l1")
    if params.get("build", "default") not in ("default", "narrow"):
        weight //= 2
    if item.get_closest_marker("slow"):
        weight *= 4
    return (2, -weight)


def _build_cost(item):
    """Rough compile time of a model: its butterfly count."""
    build = item.callspec.params.get("build")
    return BUILDS[build]["BUTTERFLIES"] if build in BUILDS else 1


def pytest_collection_modifyitems(config, items):
    # Long items go first, so that no long run starts when the other
    # workers are about to finish. The order is the same on every worker.
    items.sort(key=_weight)

    # xdist hands each worker two items at the start, so the builds are
    # paired as largest with smallest. The two 16-butterfly builds then land
    # on different workers instead of one after the other on the same one.
    builds = [item for item in items if _weight(item) == (0, 0)]
    builds.sort(key=_build_cost, reverse=True)
    paired = []
    while builds:
        paired.append(builds.pop(0))
        if builds:
            paired.append(builds.pop())
    items[:len(paired)] = paired


def _no_core_dumps():
    resource.setrlimit(resource.RLIMIT_CORE, (0, 0))


def run_logged(command, log, timeout, cwd=ROOT, kind=None):
    """Runs command with its output in log and returns (returncode, output)."""
    cpu, wall = children_cpu(), time.monotonic()
    # each simulation writes its own coverage file next to its log
    if pathlib.Path(str(command[0])).name.startswith("V"):
        data = pathlib.Path(log).with_suffix(".cov.dat")
        command = list(command) + [f"+verilator+coverage+file+{data}"]
    with open(log, "w") as handle:
        handle.write(" ".join(str(part) for part in command) + "\n")
        handle.flush()
        try:
            result = subprocess.run([str(part) for part in command], cwd=cwd, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout,
                                    preexec_fn=_no_core_dumps)
            code = result.returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nkilled after {timeout} s\n")
            code = None
    if kind is None:
        kind = "sim" if pathlib.Path(str(command[0])).name.startswith("V") else "script"
    name = pathlib.Path(log)
    note_cpu(kind, name.relative_to(BUILD) if name.is_relative_to(BUILD) else name,
             children_cpu() - cpu, time.monotonic() - wall)
    return code, pathlib.Path(log).read_text(errors="replace")


def _file_list(name):
    files = []
    for line in (ROOT / name).read_text().split():
        if not line.startswith(("+", "-")):
            files.append(ROOT / line)
    return files


def _sources(file_lists, patterns):
    paths = []
    for name in file_lists:
        paths += _file_list(name)
    for pattern in patterns:
        paths += sorted(ROOT.glob(pattern))
    return sorted(set(paths))


def _digest(paths, flags):
    digest = hashlib.sha256(" ".join(flags).encode())
    for path in paths:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def verilate(directory, top, file_lists, parameters, patterns):
    """Builds top into directory once for a given set of sources and flags."""
    directory.mkdir(parents=True, exist_ok=True)
    flags = [f"-G{key}={value}" for key, value in parameters.items()]
    command = list(VERILATOR)
    command += [arg for name in file_lists for arg in ("-f", name)]
    command += ["--top-module", top, "--Mdir", directory / "obj"] + flags
    stamp = directory / "stamp"
    binary = directory / "obj" / f"V{top}"
    digest = _digest(_sources(file_lists, patterns), [str(c) for c in command])
    # parallel test workers share the build: the first one builds, the others wait
    with open(directory / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if binary.exists() and stamp.exists() and stamp.read_text() == digest:
            return binary
        code, output = run_logged(command, directory / "build.log", timeout=3 * 3600,
                                  kind="build")
        if code != 0:
            pytest.fail(f"build of {top} in {directory} failed:\n{output[-4000:]}")
        stamp.write_text(digest)
    return binary


_binaries = {}


@pytest.fixture(scope="session")
def bench():
    """Returns a function that builds tb_top for a named parameter build."""

    def get(build):
        if build not in _binaries:
            _binaries[build] = verilate(BUILD / f"tb_{build}", "tb_top",
                                        ["rtl/sm_top.f", "rtl/sm_chk.f", "dv/tb/tb.f"],
                                        BUILDS[build],
                                        ("rtl/**/*.v", "rtl/**/*.vh", "rtl/**/*.sv",
                                         "dv/tb/*.sv", "dv/tb/*.svh"))
        return _binaries[build]

    return get


# tb_top on sm_rot_top
ROT_FILE_LISTS = ["rtl/sm_rot_top.f", "rtl/sm_chk.f", "dv/tb/tb_rot.f"]
ROT_PATTERNS = ("rtl/**/*.v", "rtl/**/*.vh", "rtl/**/*.sv", "dv/tb/*.sv", "dv/tb/*.svh",
                "dv/tb/*.f")


@pytest.fixture(scope="session")
def rot_bench():
    """Returns a function that builds tb_top on sm_rot_top for a named parameter build."""

    def get(build):
        key = f"rot_{build}"
        if key not in _binaries:
            missing = [name for name in ROT_FILE_LISTS if not (ROOT / name).exists()]
            if missing:
                pytest.fail(f"cannot build tb_rot_{build}: no {', '.join(missing)}")
            _binaries[key] = verilate(BUILD / f"tb_rot_{build}", "tb_top", ROT_FILE_LISTS,
                                      BUILDS[build], ROT_PATTERNS)
        return _binaries[key]

    return get


@pytest.fixture(scope="session")
def selftest_bench():
    """Returns a function that builds the BFM self-test for one data width."""

    def get(width):
        key = f"selftest_{width}"
        if key not in _binaries:
            _binaries[key] = verilate(BUILD / f"tb_{key}", "tb_selftest",
                                      ["dv/tb/selftest/selftest.f"], dict(AXI_DATA_W=width),
                                      ("dv/tb/*.svh",))
        return _binaries[key]

    return get


def case_spec(name):
    with open(CASE_SPECS / f"{name}.json") as handle:
        return json.load(handle)


@pytest.fixture(scope="session")
def make_case():
    """Returns a function that generates a case directory once per name and seed."""
    made = {}

    def get(name, seed):
        key = (name, seed)
        if key not in made:
            directory = BUILD / "tb_cases" / f"{name}_s{seed}"
            spec = CASE_SPECS / f"{name}.json"
            if not spec.exists():
                pytest.fail(f"no case specification {spec}")
            generator = ROOT / "dv" / "model" / "gen_case.py"
            directory.mkdir(parents=True, exist_ok=True)
            log = directory.parent / f"{name}_s{seed}.gen.log"
            sources = [spec] + sorted((ROOT / "dv" / "model").rglob("*.py"))
            digest = _digest(sources, [str(seed)])
            stamp = directory.parent / f"{name}_s{seed}.stamp"
            # parallel workers share the case: the first one writes it
            with open(directory.parent / f"{name}_s{seed}.lock", "w") as lock:
                fcntl.flock(lock, fcntl.LOCK_EX)
                if not (stamp.exists() and stamp.read_text() == digest):
                    command = ["python3", generator, "--case", name, "--out", directory,
                               "--seed", seed]
                    code, output = run_logged(command, log, timeout=3600)
                    if code != 0:
                        pytest.fail(f"case generation failed for {name}:\n{output[-4000:]}")
                    stamp.write_text(digest)
            made[key] = directory
        return made[key]

    return get


@pytest.fixture
def tb_seed(request):
    return request.config.getoption("--tb-seed")


@pytest.fixture
def sim_timeout(request):
    return request.config.getoption("--tb-sim-timeout")


def case_config(directory):
    """Reads case.cfg into a dict of strings, wr_window_hex lines left out."""
    config = {}
    for line in (directory / "case.cfg").read_text().splitlines():
        parts = line.split()
        if len(parts) >= 2 and not parts[0].startswith("#") and parts[0] != "wr_window_hex":
            config[parts[0]] = parts[1]
    return config
