"""The directed model cases still reach the corners that they stand for."""

import json
import sys

from conftest import ROOT, case_spec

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
