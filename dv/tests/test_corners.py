"""Directed model cases: their corners, and buffers right after a reserved workspace."""

import json
import sys

import pytest

from conftest import BUILD, ROOT, case_config, case_spec
from test_top import decrypt, seed_args, simulate

sys.path.insert(0, str(ROOT / "dv" / "model"))

from smmodel.case import build_sets  # noqa: E402

LOW = 1 << 30
HIGH = 1 << 31


def is_prime(n):
    """Trial division, independent of the model's Miller-Rabin test."""
    if n % 2 == 0:
        return n == 2
    d = 3
    while d * d <= n:
        if n % d == 0:
            return False
        d += 2
    return True


def extreme_prime(logn, side):
    """The smallest or largest prime of the table's range with 2N dividing p - 1."""
    step = 2 << logn
    candidate = LOW + 1 if side == "low" else HIGH - step + 1
    while not is_prime(candidate):
        candidate += step if side == "low" else -step
    return candidate


def test_prime_corners():
    """prime_low holds the smallest allowed prime and prime_high the largest."""
    # N = 2^12 is the smallest N, so its smallest prime is the smallest of every N
    low = build_sets(case_spec("prime_low")["sets"])[0]
    high = build_sets(case_spec("prime_high")["sets"])[0]
    assert low.logn == 12 and high.logn == 12
    assert extreme_prime(12, "low") in low.q_primes
    assert extreme_prime(12, "high") in high.q_primes
    assert max(high.q_primes) == extreme_prime(12, "high")


def read_image(path):
    """Words of mem.hex by word address."""
    words = {}
    address = 0
    for token in path.read_text().split():
        if token.startswith("@"):
            address = int(token[1:], 16)
        else:
            words[address] = int(token, 16)
            address += 1
    return words


def crt(residues, primes):
    total = 1
    for p in primes:
        total *= p
    value = 0
    for r, p in zip(residues, primes):
        part = total // p
        value += r * part * pow(part, -1, p)
    return value % total, total


def test_scale_edge_band(make_case, tb_seed):
    """The crafted a of scale_edge puts t c / q within 2^-50 of one half, and c next to q / 2.

    With b = (1, 0) the tensor gives c0 = a0 and c1 = a1, so the fraction is that of
    t a / q. q is odd, so the fraction is never exactly one half and the nearest it can
    come is 1 / (2q).
    """
    case_dir = make_case("scale_edge", tb_seed)
    expect = json.loads((case_dir / "expect.json").read_text())
    image = read_image(case_dir / "mem.hex")
    spec = expect["sets"][0]
    primes, t, n, l = spec["q_primes"], spec["t"], 1 << spec["logn"], spec["l"]
    for command in expect["commands"]:
        base = int(command["a_hex"], 16) // 4
        in_band = 0
        nearest = None
        next_to_half = 0
        for poly in range(2):
            for j in range(n):
                residues = [image.get(base + (poly * l + i) * n + j, 0) for i in range(l)]
                c, q = crt(residues, primes)
                distance = abs(2 * (t * c % q) - q)
                in_band += distance << 49 <= q
                nearest = distance if nearest is None else min(nearest, distance)
                next_to_half += abs(c - q // 2) <= 2
        assert q % 2 == 1
        assert in_band >= 12, f"command {command['index']}: {in_band} coefficients in the band"
        assert nearest == 1, f"command {command['index']}: nearest fraction is {nearest} / (2q)"
        assert next_to_half >= 4, f"command {command['index']}: {next_to_half} values near q / 2"


def test_set_changes(make_case, tb_seed):
    """two_sets changes set, N, l and dnum between commands rung with one doorbell."""
    case_dir = make_case("two_sets", tb_seed)
    expect = json.loads((case_dir / "expect.json").read_text())
    order = [command["set"] for command in expect["commands"]]
    sets = expect["sets"]
    changes = [(a, b) for a, b in zip(order, order[1:]) if a != b]
    assert len(changes) == len(order) - 1
    for field in ("logn", "l", "dnum"):
        assert any(sets[a][field] != sets[b][field] for a, b in changes), field
    submits = [line for line in (case_dir / "ops.txt").read_text().splitlines()
               if line.startswith("submit")]
    assert submits == [f"submit {len(order):x}"]


# Buffers placed right after a workspace reserved for a larger parameter set

PAGE = 4096


def multiply_workspace_limbs(l, k, dnum):
    alpha = -(-l // dnum)
    return 4 * k + 3 * (l + k) + 3 * k + 3 * l + dnum * (l + alpha) + 2 * alpha + 2 * l


def rotation_workspace_limbs(l, dnum):
    alpha = -(-l // dnum)
    return 4 * l + dnum * (l + alpha) + 2 * alpha


def register_value(case_dir, offset):
    """The last value that regs.hex writes to a register."""
    value = None
    for line in (case_dir / "regs.hex").read_text().splitlines():
        address, data = line.split()
        if int(address, 16) == offset:
            value = int(data, 16)
    return value


def check_placement(name, case_dir, reserved_limbs, first, rotation):
    """Checks that the reserved workspace has the expected size, that the named buffer
    starts on the first page after it and that no buffer starts inside it, and returns
    its size in bytes."""
    spec = case_spec(name)
    shape = spec["workspace_reserve"]
    if rotation:
        limbs = rotation_workspace_limbs(shape["l"], shape["dnum"])
        own = max(rotation_workspace_limbs(s["l"], s["dnum"]) << s["logn"] for s in spec["sets"])
    else:
        limbs = multiply_workspace_limbs(shape["l"], shape["k"], shape["dnum"])
        sets = json.loads((case_dir / "expect.json").read_text())["sets"]
        own = max(multiply_workspace_limbs(s["l"], s["k"], s["dnum"]) << s["logn"] for s in sets)
    assert limbs == reserved_limbs, f"{name}: the formula gives {limbs} limbs"
    assert own <= limbs << shape["logn"], f"{name}: a set needs more than the reserved workspace"

    ws_base = register_value(case_dir, 0x80) | register_value(case_dir, 0x84) << 32
    assert ws_base == int(case_config(case_dir)["ws_base_hex"], 16)
    assert ws_base % PAGE == 0
    end = ws_base + limbs * (4 << shape["logn"])
    after = -(-end // PAGE) * PAGE

    for command in json.loads((case_dir / "expect.json").read_text())["commands"]:
        fields = ("a", "key", "out") if rotation else ("a", "b", "key", "out")
        addresses = {field: int(command[f"{field}_hex"], 16) for field in fields}
        assert addresses[first] == after, \
            f"{name}: {first} at {addresses[first]:#x}, the page after the workspace at {after:#x}"
        for field, address in addresses.items():
            assert address >= after, f"{name}: {field} at {address:#x} is inside the workspace"
    return end - ws_base


# case, build, reserved workspace in limbs, buffer on the first page after it
AFTER_WORKSPACE_RUNS = [
    ("mulrelin_n14_after_ws", "default", 196, "a"),
    ("mulrelin_n12_after_ws", "small", 64, "a"),
    ("mulrelin_n12_out_after_ws", "small", 64, "out"),
]


def after_workspace_param(name, build, limbs, first):
    marks = [pytest.mark.slow] if "n14" in name else []
    return pytest.param(name, build, limbs, first, id=f"{name}-{build}", marks=marks)


@pytest.mark.parametrize("name,build,limbs,first",
                         [after_workspace_param(*run) for run in AFTER_WORKSPACE_RUNS])
def test_buffers_after_workspace(name, build, limbs, first, bench, make_case, tb_seed,
                                 sim_timeout):
    """A host reserves the workspace of a larger set and places the command's buffers
    right after it. The output must be bit-exact and every assertion quiet."""
    binary = bench(build)
    case_dir = make_case(name, tb_seed)
    check_placement(name, case_dir, limbs, first, rotation=False)
    log = BUILD / f"tb_{build}" / f"{name}_s{tb_seed}.log"
    simulate(binary, log, [f"+case={case_dir}"] + seed_args(tb_seed), sim_timeout)
    decrypt(case_dir, log.with_suffix(".decrypt.log"))


def test_rot_input_after_workspace(rot_bench, make_case, tb_seed, sim_timeout):
    """ROTATE by step 0 at N = 2^13 with its input right after a 4 MiB workspace,
    the size for l = 8 and dnum = 1 at N = 2^14."""
    name = "rot_n13_after_ws"
    binary = rot_bench("default")
    case_dir = make_case(name, tb_seed)
    reserved = check_placement(name, case_dir, 64, "a", rotation=True)
    assert reserved == 4 << 20, f"the reserved workspace is {reserved:#x} bytes"
    log = BUILD / "tb_rot_default" / f"{name}_s{tb_seed}.log"
    simulate(binary, log, [f"+case={case_dir}"] + seed_args(tb_seed), sim_timeout)
    decrypt(case_dir, log.with_suffix(".decrypt.log"))
