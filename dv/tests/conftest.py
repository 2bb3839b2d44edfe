"""Fixtures of the top-level bench: Verilator builds and generated cases."""

import fcntl
import hashlib
import json
import os
import pathlib
import resource
import shlex
import subprocess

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
}

VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-j", "2"]
VERILATOR += shlex.split(os.environ.get("SM_VERILATOR_FLAGS", ""))


def pytest_addoption(parser):
    group = parser.getgroup("tb", "top-level bench")
    group.addoption("--tb-seed", type=int, default=1, help="seed of the bench and the cases")
    group.addoption("--tb-sim-timeout", type=int, default=4 * 3600,
                    help="wall-clock limit of one simulation in seconds")


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long simulation (N = 2^14 or eight q primes)")


def _no_core_dumps():
    resource.setrlimit(resource.RLIMIT_CORE, (0, 0))


def run_logged(command, log, timeout, cwd=ROOT):
    """Runs command with its output in log and returns (returncode, output)."""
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
    command = VERILATOR + [arg for name in file_lists for arg in ("-f", name)]
    command += ["--top-module", top, "--Mdir", directory / "obj"] + flags
    stamp = directory / "stamp"
    binary = directory / "obj" / f"V{top}"
    digest = _digest(_sources(file_lists, patterns), [str(c) for c in command])
    # parallel test workers share the build: the first one builds, the others wait
    with open(directory / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if binary.exists() and stamp.exists() and stamp.read_text() == digest:
            return binary
        code, output = run_logged(command, directory / "build.log", timeout=3 * 3600)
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
