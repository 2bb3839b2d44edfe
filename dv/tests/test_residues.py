"""Workspace residues left by a command, each against the prime of its limb."""

import json
import os

import pytest

from conftest import BUILD, BUILDS, case_config, case_spec, regress_unless
from test_top import seed_args, simulate

# model case, build; each case has one parameter set, mulrelin_l1 on the highest
# primes and mulrelin_l4_d3 on the lowest
RUNS = [
    ("mulrelin_l1", "default"),
    ("mulrelin_l1", "small"),
    ("mulrelin_l4_d3", "mid"),
]


def workspace_primes(spec):
    """Prime of every workspace limb, region by region as the interface lays them out."""
    q, b, p = spec["q_primes"], spec["b_primes"], spec["p_primes"]
    dnum = spec["dnum"]
    return [("LIFT", 4 * b), ("TEN", 3 * (q + b)), ("Z", 3 * b), ("CP", 3 * q),
            ("EXT", dnum * (q + p)), ("ACCP", 2 * p), ("CONV", 2 * q)]


def residue_case(name, build, seed, make_case):
    """A copy of the model case whose steps end with a dump of the workspace."""
    source = make_case(name, seed)
    directory = BUILD / "residue_cases" / f"{name}_{build}_s{seed}"
    directory.mkdir(parents=True, exist_ok=True)
    for path in directory.iterdir():
        path.unlink()

    # inputs are shared read-only, dumps land in the copy
    for path in source.iterdir():
        dumped = path.suffix == ".hex" and path.name.startswith(("out", "final", "workspace"))
        if path.name == "ops.txt" or dumped:
            continue
        os.symlink(path, directory / path.name)
    config = case_config(source)
    base = int(config["ws_base_hex"], 16)
    words = int(config["ws_bytes_hex"], 16) // 4
    steps = (source / "ops.txt").read_text().splitlines()
    if steps[-1:] != ["end"]:
        pytest.fail(f"{source}/ops.txt does not end with its end step")
    steps.insert(len(steps) - 1, f"dump {base:x} {words} workspace.hex")
    (directory / "ops.txt").write_text("\n".join(steps) + "\n")
    return directory


def check_words(words, regions, n):
    """Limbs holding a word at or above their prime, and the non-zero words of each region."""
    bad = []
    written = {}
    limb = 0
    for region, primes in regions:
        written[region] = 0
        for index, prime in enumerate(primes):
            values = words[limb * n:(limb + 1) * n]
            written[region] += sum(1 for v in values if v != 0)
            for j, value in enumerate(values):
                if value >= prime:
                    bad.append(f"{region} limb {index} word {j}: 0x{value:08x} >= p = 0x{prime:08x}")
                    break
            limb += 1
    return bad, written


# CI keeps the runs on mulrelin_l1, whose primes are the highest
@pytest.mark.parametrize("name,build", [pytest.param(name, build, id=f"{name}-{build}",
                                                     marks=regress_unless(name == "mulrelin_l1"))
                                        for name, build in RUNS])
def test_workspace_residues(name, build, bench, make_case, tb_seed, sim_timeout):
    """Every word of every workspace limb lies in [0, p) once the case has run."""
    limits = BUILDS[build]
    sets = case_spec(name)["sets"]
    assert len(sets) == 1
    assert sets[0]["logn"] <= limits["LOGN_MAX"] and sets[0]["l"] <= limits["L_MAX"]
    binary = bench(build)
    case_dir = residue_case(name, build, tb_seed, make_case)
    log = BUILD / f"tb_{build}" / f"residues_{name}_s{tb_seed}.log"
    simulate(binary, log, [f"+case={case_dir}"] + seed_args(tb_seed), sim_timeout)

    spec = json.loads((case_dir / "expect.json").read_text())["sets"][0]
    n = 1 << spec["logn"]
    dump = case_dir / "workspace.hex"
    if not dump.exists():
        pytest.fail(f"no workspace dump, see {log}")
    words = [int(line, 16) for line in dump.read_text().split()]
    regions = workspace_primes(spec)
    limbs = sum(len(primes) for _, primes in regions)
    assert len(words) == limbs * n, f"{len(words)} words dumped for {limbs} limbs of {n}"

    bad, written = check_words(words, regions, n)
    print(f"{name} on {build}: non-zero words per region {written}")
    assert not bad, f"{len(bad)} limbs hold a value at or above p, first: {bad[0]}, see {log}"
    assert sum(written.values()) > 0, f"the workspace dump is all zero, see {log}"
