"""Self-tests of the reference model against big-integer arithmetic."""

import json
import os
import subprocess
import sys
from math import prod

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from smmodel import arith, batch, bfv, case, galois, layout, rns, rotation  # noqa: E402
from smmodel.engine import Machine  # noqa: E402

BAND = 2.0 ** -50


def trial_prime(n):
    if n < 2 or n % 2 == 0:
        return n == 2
    d = 3
    while d * d <= n:
        if n % d == 0:
            return False
        d += 2
    return True


def brv(x, bits):
    return int(format(x, f"0{bits}b")[::-1], 2)


def random_residues(rng, primes, n):
    return np.stack([rng.integers(0, p, size=n, dtype=np.uint64) for p in primes])


def crt(limbs, primes):
    big = prod(primes)
    out = []
    for column in np.asarray(limbs).T:
        value = 0
        for u, p in zip(column, primes):
            cofactor = big // p
            value += int(u) * pow(cofactor, -1, p) * cofactor
        out.append(value % big)
    return out


def small_set(logn, l, dnum, t, side="high"):
    pool = arith.find_primes(logn, 32, side)
    alpha = rns.alpha_of(l, dnum)
    q = pool[:l]
    k = layout.choose_k(t, logn, q, pool[l:])
    return layout.ParamSet(logn, l, k, dnum, t, q, pool[l:l + k], pool[l + k:l + k + alpha],
                           0, l, l + k)


# primes and Barrett

@pytest.mark.parametrize("logn", [4, 12, 13, 14])
@pytest.mark.parametrize("side", ["high", "low"])
def test_find_primes(logn, side):
    primes = arith.find_primes(logn, 12, side)
    assert len(set(primes)) == 12
    assert primes == sorted(primes, reverse=side == "high")
    for p in primes:
        assert (1 << 30) < p < (1 << 31) and p % (2 << logn) == 1 and trial_prime(p)

    # nothing skipped between the range edge and the first prime
    step = 2 << logn
    start = (1 << 30) + 1 if side == "low" else (1 << 31) - step + 1
    direction = step if side == "low" else -step
    candidate = start
    while candidate != primes[0]:
        assert not trial_prime(candidate)
        candidate += direction


def test_psi_is_primitive():
    for logn in (4, 12, 14):
        for p in arith.find_primes(logn, 3, "low") + arith.find_primes(logn, 3, "high"):
            psi = arith.find_psi(p, logn)
            n = 1 << logn
            assert pow(psi, n, p) == p - 1
            assert pow(psi, 2 * n, p) == 1
            g = arith.primitive_root(p)
            assert psi == pow(g, (p - 1) // (2 * n), p)
            factors = [f for f in range(2, 1 << 16) if (p - 1) % f == 0 and trial_prime(f)]
            rest = p - 1
            for f in factors:
                while rest % f == 0:
                    rest //= f
            if rest > 1:
                factors.append(rest)
            assert all(pow(g, (p - 1) // f, p) != 1 for f in factors)
            for h in range(2, g):
                assert any(pow(h, (p - 1) // f, p) == 1 for f in factors)


def test_barrett_matches_mod():
    rng = np.random.default_rng(3)
    primes = arith.find_primes(12, 4, "high") + arith.find_primes(12, 4, "low")
    for p in primes:
        mu = arith.barrett_mu(p)
        assert mu < 1 << 32
        edges = [0, 1, 2, p - 1, p - 2, p // 2, (p + 1) // 2]
        for a in edges:
            for b in edges:
                assert arith.barrett_mul(a, b, p, mu) == a * b % p
        a = rng.integers(0, p, size=20000, dtype=np.uint64)
        b = rng.integers(0, p, size=20000, dtype=np.uint64)
        expected = np.array([int(x) * int(y) % p for x, y in zip(a, b)], dtype=np.uint64)
        assert np.array_equal(arith.barrett_mul(a, b, p, mu), expected)


# NTT

def naive_ntt(a, p, psi, logn):
    n = 1 << logn
    out = []
    for k in range(n):
        point = pow(psi, 2 * brv(k, logn) + 1, p)
        out.append(sum(int(c) * pow(point, j, p) for j, c in enumerate(a)) % p)
    return out


@pytest.mark.parametrize("side", ["high", "low"])
def test_ntt_small_against_naive(side):
    logn = 4
    rng = np.random.default_rng(5)
    for p in arith.find_primes(logn, 3, side):
        psi = arith.find_psi(p, logn)
        for _ in range(4):
            a = rng.integers(0, p, size=16, dtype=np.uint64)
            forward = arith.ntt_forward(a, p, psi)
            assert [int(v) for v in forward] == naive_ntt(a, p, psi, logn)
            back = arith.ntt_inverse(forward, p, pow(psi, -1, p), pow(16, -1, p))
            assert np.array_equal(back, a)


def test_ntt_small_convolution():
    logn = 4
    n = 16
    rng = np.random.default_rng(6)
    p = arith.find_primes(logn, 1)[0]
    psi = arith.find_psi(p, logn)
    a = rng.integers(0, p, size=n, dtype=np.uint64)
    b = rng.integers(0, p, size=n, dtype=np.uint64)
    expected = [0] * n
    for i in range(n):
        for j in range(n):
            term = int(a[i]) * int(b[j])
            if i + j < n:
                expected[i + j] += term
            else:
                expected[i + j - n] -= term
    product = arith.ntt_forward(a, p, psi) * arith.ntt_forward(b, p, psi) % np.uint64(p)
    got = arith.ntt_inverse(product, p, pow(psi, -1, p), pow(n, -1, p))
    assert [int(v) for v in got] == [v % p for v in expected]


def test_ntt_4096_against_naive():
    logn = 12
    n = 1 << logn
    rng = np.random.default_rng(7)
    p = arith.find_primes(logn, 1, "high")[0]
    psi = arith.find_psi(p, logn)
    a = rng.integers(0, p, size=n, dtype=np.uint64)
    forward = arith.ntt_forward(a, p, psi)

    # Horner at every point psi^(2 brv(k) + 1) in parallel
    pu = np.uint64(p)
    points = np.array([pow(psi, 2 * brv(k, logn) + 1, p) for k in range(n)], dtype=np.uint64)
    acc = np.zeros(n, dtype=np.uint64)
    for coefficient in a[::-1]:
        acc = (acc * points + coefficient) % pu
    assert np.array_equal(forward, acc)

    back = arith.ntt_inverse(forward, p, pow(psi, -1, p), pow(n, -1, p))
    assert np.array_equal(back, a)


# base conversion

def conv_reference(limbs, in_primes, out_primes, mode):
    """Expected outputs and a mask of coefficients inside the estimate band."""
    big = prod(in_primes)
    values = crt(limbs, in_primes)
    outputs = []
    band = []
    for x in values:
        if mode == "round":
            near = abs(2 * x - big) * (1 << 50) <= big
            value = x - big if 2 * x >= big else x
        else:
            near = x * (1 << 50) <= big or (big - x) * (1 << 50) <= big
            value = x
        outputs.append(value)
        band.append(near)
    return values, outputs, np.array(band)


def assert_conv(got, limbs, in_primes, out_primes, mode):
    big = prod(in_primes)
    _, expected, band = conv_reference(limbs, in_primes, out_primes, mode)
    for index, y in enumerate(out_primes):
        want = np.array([v % y for v in expected], dtype=np.uint64)
        mismatch = got[index] != want
        assert not np.any(mismatch & ~band), f"conversion wrong outside the band at prime {y}"
        for position in np.nonzero(mismatch)[0]:
            alternatives = {(expected[position] + big) % y, (expected[position] - big) % y}
            assert int(got[index][position]) in alternatives


@pytest.mark.parametrize("mode", ["round", "floor"])
@pytest.mark.parametrize("n_in,n_out", [(1, 3), (4, 6), (8, 10), (10, 8), (16, 17)])
def test_conv_against_crt(mode, n_in, n_out):
    rng = np.random.default_rng(n_in * 100 + n_out)
    primes = arith.find_primes(12, n_in + n_out, "high" if n_in % 2 else "low")
    in_primes, out_primes = primes[:n_in], primes[n_in:]
    limbs = random_residues(rng, in_primes, 512)
    got = rns.conv(limbs, in_primes, out_primes, mode)
    assert_conv(got, limbs, in_primes, out_primes, mode)


@pytest.mark.parametrize("n_in", [1, 2, 4, 8])
def test_conv_crafted_corners(n_in):
    primes = arith.find_primes(12, n_in + 5, "high")
    in_primes, out_primes = primes[:n_in], primes[n_in:]
    big = prod(in_primes)
    values = [0, 1, 2, big - 1, big - 2, big // 2, big // 2 + 1, big // 2 - 1, big // 2 + 2,
              big // 3, 2 * big // 3]
    limbs = rns.from_int(values, in_primes)
    for mode in ("round", "floor"):
        got = rns.conv(limbs, in_primes, out_primes, mode)
        assert_conv(got, limbs, in_primes, out_primes, mode)
        if n_in == 1:
            # one prime puts every corner at least 2^-32 from the decision point
            _, expected, _ = conv_reference(limbs, in_primes, out_primes, mode)
            for index, y in enumerate(out_primes):
                assert [int(v) for v in got[index]] == [v % y for v in expected]


def test_pconv_half_add():
    rng = np.random.default_rng(11)
    primes = arith.find_primes(12, 7, "high")
    p_primes, q_primes = primes[:3], primes[3:]
    big_p = prod(p_primes)
    limbs = random_residues(rng, p_primes, 512)
    got = rns.pconv(limbs, p_primes, q_primes)
    shifted = [(v + big_p // 2) % big_p for v in crt(limbs, p_primes)]
    for index, y in enumerate(q_primes):
        want = [v % y for v in shifted]
        near = [v * (1 << 50) <= big_p or (big_p - v) * (1 << 50) <= big_p for v in shifted]
        assert all(int(g) == w or n for g, w, n in zip(got[index], want, near))


def test_conv_block_round_trip():
    primes = arith.find_primes(12, 12, "high")
    in_primes, out_primes = primes[:4], primes[4:]
    words = layout.conv_block(in_primes, out_primes, layout.KIND_LIFT, [0, 1, 2, 3],
                              list(range(4, 12)))
    assert len(words) == 16 + 4 * 4 + 8 * 5
    assert words[0] == 4 | 8 << 8
    assert words[1] == 0x03020100 and words[5] == 0x07060504 and words[6] == 0x0B0A0908
    assert words[7:16] == [0] * 9
    block = layout.parse_block(words)
    pre, fractions, matrix, wrap = rns.conv_constants(in_primes, out_primes)
    assert block["pre"] == pre and block["fractions"] == fractions
    assert block["matrix"] == matrix and block["wrap"] == wrap
    assert block["in_entries"] == [0, 1, 2, 3] and block["out_entries"] == list(range(4, 12))
    x = in_primes[0]
    assert words[16] == pow(prod(in_primes) // x, -1, x)
    f = (1 << 96) // x
    assert words[17:20] == [f & 0xFFFFFFFF, (f >> 32) & 0xFFFFFFFF, f >> 64]
    assert words[32] == prod(in_primes) % out_primes[0]
    assert words[33] == (prod(in_primes) // in_primes[0]) % out_primes[0]


def test_scale_block_words():
    ps = small_set(12, 3, 1, 65537)
    words = layout.conv_block(ps.q_primes, ps.b_primes, "SCALE_A", ps.q_entries, ps.b_entries,
                              ps.t)
    n = ps.l
    assert len(words) == 16 + 4 * n + ps.k * (n + 1)
    big = ps.q * ps.big_b
    for j, x in enumerate(ps.q_primes):
        assert words[16 + 4 * j] == 0
        g = pow(big // x, -1, x)
        theta_num = ps.t * ps.big_b * g % x
        f = words[17 + 4 * j] | words[18 + 4 * j] << 32 | words[19 + 4 * j] << 64
        assert f == (theta_num << 96) // x
        assert f * x <= theta_num << 96 < (f + 1) * x
    for m, y in enumerate(ps.b_primes):
        base = 16 + 4 * n + m * (n + 1)
        assert words[base] == ps.t * (ps.big_b // y) * pow(big // y, -1, y) % y
        for j, x in enumerate(ps.q_primes):
            g = pow(big // x, -1, x)
            assert words[base + 1 + j] == (ps.t * ps.big_b * g // x) % y


# scale and round

def scale_case(l, t, logn=12, side="high"):
    ps = small_set(logn, l, 2 if l > 1 else 1, t, side)
    return ps, ps.q_primes, ps.b_primes


def run_scale(ps, c_values):
    qb = ps.q_primes + ps.b_primes
    limbs = rns.from_int(c_values, qb)
    z = rns.scale_a(limbs[:ps.l], limbs[ps.l:], ps.q_primes, ps.b_primes, ps.t)
    back = rns.scale_b(z, ps.b_primes, ps.q_primes)
    return rns.centered(crt(z, ps.b_primes), ps.big_b), crt(back, ps.q_primes)


def assert_scale(ps, c_values, require_band=None):
    q = ps.q
    z, back = run_scale(ps, c_values)
    band_seen = 0
    for c, got, got_q in zip(c_values, z, back):
        exact = (2 * ps.t * c + q) // (2 * q)
        remainder = ps.t * c % q
        in_band = abs(2 * remainder - q) * (1 << 50) <= q
        band_seen += in_band
        if in_band:
            assert abs(got - exact) <= 1
        else:
            assert got == exact, f"round(t c / q) wrong for c = {c}"
        assert got_q == got % q
    if require_band is not None:
        assert (band_seen > 0) == require_band
    return band_seen


@pytest.mark.parametrize("l,t", [(1, 2), (2, 65537), (4, 3), (8, 65537), (8, (1 << 17) + 1)])
def test_scale_random(l, t):
    ps, _, _ = scale_case(l, t)
    rng = np.random.default_rng(l * 7 + t)
    limit = ps.n * ps.q * ps.q
    values = [int(v) for v in rng.integers(0, 1 << 62, size=1024)]
    c_values = [(v * (limit >> 61)) % (2 * limit) - limit for v in values]
    assert_scale(ps, c_values)


@pytest.mark.parametrize("l,t", [(1, 2), (1, 65537), (2, 3), (4, 65537), (8, 2), (8, 65537),
                                 (8, (1 << 17) + 1)])
def test_scale_crafted_half(l, t):
    """Fractions one half plus or minus j / (2q), and exact integers."""
    ps, _, _ = scale_case(l, t)
    q = ps.q
    inverse = pow(t, -1, q)
    rng = np.random.default_rng(l + t)
    c_values = []
    for j in (1, 3, 5, 7):
        for target in ((q - j) // 2, (q + j) // 2, j, q - j, 0):
            base = target * inverse % q
            for wrap in (0, 1, -1, -2, int(rng.integers(1, 1 << 30))):
                c_values.append(base + wrap * q)
                c_values.append(base + wrap * q - q * ps.n)
    seen = assert_scale(ps, c_values)

    # 1/(2q) is under 2^-50 once q has two primes, so the corners above land in the band
    if l == 1:
        assert seen == 0
    else:
        assert seen > 0


# the datapath

@pytest.mark.parametrize("l,dnum,t,side", [(1, 1, 2, "high"), (2, 2, 17, "low"),
                                           (4, 3, 65537, "high"), (3, 1, 257, "low")])
def test_mul_relin_decrypts(l, dnum, t, side):
    ps = small_set(12, l, dnum, t, side)
    rng = np.random.default_rng(l * 10 + dnum)
    secret = bfv.ternary(rng, ps.n)
    m1 = rng.integers(0, t, size=ps.n)
    m2 = rng.integers(0, t, size=ps.n)
    a = bfv.encrypt(ps, secret, m1, rng)
    b = bfv.encrypt(ps, secret, m2, rng)
    key = bfv.relin_key(ps, secret, rng)
    view = bfv.SetView.from_param_set(ps)
    expected = bfv.plain_mul(m1, m2, t)

    out, trace = bfv.execute(view, layout.OP_MUL_RELIN, a, b, key, check=True)
    assert out.shape == (2, l, ps.n)
    plain, budget = bfv.decrypt(ps, secret, out)
    assert np.array_equal(plain, expected) and budget > 0

    out3, _ = bfv.execute(view, layout.OP_MUL, a, b, check=True)
    assert out3.shape == (3, l, ps.n)
    plain3, _ = bfv.decrypt(ps, secret, out3)
    assert np.array_equal(plain3, expected)
    assert np.array_equal(out3[:2], trace["CP"].reshape(3, l, ps.n)[:2])


def test_relin_key_identity():
    """key0 + key1 s equals e + P T_d s^2 with a small error."""
    ps = small_set(12, 4, 3, 65537)
    rng = np.random.default_rng(21)
    secret = bfv.ternary(rng, ps.n)
    key = bfv.relin_key(ps, secret, rng)
    primes = ps.q_primes + ps.p_primes
    psis = ps.psi_list(primes)
    s = rns.small_to_rns(secret, primes)
    s2 = bfv.poly_mul(s, s, primes, psis)
    modulus = prod(primes)
    for d in range(ps.dnum):
        q_d = prod(ps.digit_primes(d))
        cofactor = ps.q // q_d
        factor = ps.big_p * pow(cofactor, -1, q_d) * cofactor
        total = (key[d, 0] + bfv.poly_mul(key[d, 1], s, primes, psis)) % arith.column(primes)
        error = (total + arith.column(primes) - s2 * arith.column([factor % p for p in primes])
                 % arith.column(primes)) % arith.column(primes)
        values = rns.centered(rns.to_int(error, primes), modulus)
        assert max(abs(int(v)) for v in values) <= bfv.ERROR_ETA


def test_digits_and_counts():
    assert rns.digits(8, 5) == [(0, 2), (2, 2), (4, 2), (6, 1), (7, 1)]
    assert rns.alpha_of(8, 5) == 2
    assert rns.digits(8, 3) == [(0, 3), (3, 3), (6, 2)]
    ps = small_set(12, 8, 2, 65537)
    assert ps.k == 10
    assert layout.butterflies(ps, layout.OP_MUL_RELIN) == (7 * 18 + 8 * 12) * 2048 * 12
    assert layout.butterflies(ps, layout.OP_MUL) == 7 * 18 * 2048 * 12
    assert layout.workspace_bytes(ps) == (40 + 54 + 30 + 24 + 24 + 8 + 16) * 4 * 4096


def test_k_is_smallest():
    for t in (2, 65537, (1 << 17) + 1):
        for side in ("high", "low"):
            ps = small_set(12, 8, 2, t, side)
            bound = 256 * t * ps.n * ps.q
            assert ps.big_b >= bound and ps.big_b // ps.b_primes[-1] < bound


# case files

SMALL_CASE = {
    "seed": 9,
    "sets": [{"logn": 12, "l": 2, "dnum": 2, "t": 257, "primes": "low"},
             {"logn": 12, "l": 1, "dnum": 1, "t": 2, "primes": "low", "share_b": 0}],
    "commands": [{"op": "MUL_RELIN", "set": 0}, {"op": "MUL", "set": 1},
                 {"op": "MUL_RELIN", "set": 1}],
}


def load_check(path):
    with open(path) as handle:
        return [tuple(int(field, 16) for field in line.split()) for line in handle]


def replay(directory):
    """Run a case directory on a fresh machine that sees only the files."""
    lines = [line.split() for line in open(os.path.join(directory, "case.cfg"))]
    config = {fields[0]: fields[1] for fields in lines}
    windows = [(int(f[1], 16), int(f[2], 16)) for f in lines if f[0] == "wr_window_hex"]
    with open(os.path.join(directory, "expect.json")) as handle:
        engine = json.load(handle).get("engine")
    machine = Machine(1 << int(config["mem_words_log2"]), rotation=engine == "rotation")
    cpl_low = int(config["cpl_base_hex"], 16)
    cpl_high = cpl_low + layout.RECORD_BYTES * (1 << int(config["ring_log2size"]))
    address = 0
    for line in open(os.path.join(directory, "mem.hex")):
        if line.startswith("@"):
            address = int(line[1:], 16)
        else:
            machine.mem[address] = int(line, 16)
            address += 1
    for line in open(os.path.join(directory, "regs.hex")):
        offset, value = line.split()
        machine.write_reg(int(offset, 16), int(value, 16))
    primes = {}
    checked = 0
    counted = None
    for line in open(os.path.join(directory, "ops.txt")):
        fields = line.split()
        if fields[0] == "count":
            counted = (machine.mem.copy(), machine.records)
        elif fields[0] == "ring_traffic":
            # the model has no bursts to count, so only the records may have changed memory
            before, records = counted
            changed = np.nonzero(machine.mem != before)[0] * 4
            assert all(cpl_low <= word < cpl_high for word in changed)
            assert machine.records - records == int(fields[2])
        elif fields[0] == "submit":
            machine.write_reg(layout.REG_CMD_TAIL, int(fields[1], 16))
        elif fields[0] == "wait":
            assert machine.records == int(fields[1])
        elif fields[0] == "prime":
            primes[int(fields[1])] = int(fields[2], 16)
        elif fields[0] == "add":
            dst, src1, src2 = (int(v, 16) for v in fields[1:4])
            limbs, logn, entry = (int(v) for v in fields[4:7])
            n = 1 << logn
            for i in range(limbs):
                p = np.uint64(primes[entry + i])
                x = machine.read_words(src1 + 4 * n * i, n)
                y = machine.read_words(src2 + 4 * n * i, n)
                machine.write_words(dst + 4 * n * i, (x + y) % p)
        elif fields[0] == "resume":
            machine.resume()
        elif fields[0] == "check":
            for word, data, mask in load_check(os.path.join(directory, fields[1])):
                assert int(machine.mem[word]) & mask == data & mask, f"{fields[1]} word {word:x}"
                checked += 1
        elif fields[0] == "dump":
            start, count = int(fields[1], 16) // 4, int(fields[2])
            with open(os.path.join(directory, fields[3]), "w") as handle:
                handle.write("".join(f"{int(w):08x}\n" for w in machine.mem[start:start + count]))
        else:
            assert fields[0] == "end"

    # everything the model wrote lies inside a writable window
    initial = np.zeros_like(machine.mem)
    address = 0
    for line in open(os.path.join(directory, "mem.hex")):
        if line.startswith("@"):
            address = int(line[1:], 16)
        else:
            initial[address] = int(line, 16)
            address += 1
    changed = np.nonzero(machine.mem != initial)[0] * 4
    ops = open(os.path.join(directory, "ops.txt")).read().splitlines()
    adds = [line.split() for line in ops if line.startswith("add")]
    for fields in adds:
        low = int(fields[1], 16)
        windows.append((low, low + (4 * int(fields[4]) << int(fields[5]))))
    inside = np.zeros(len(changed), dtype=bool)
    for low, high in windows:
        inside |= (changed >= low) & (changed < high)
    assert inside.all(), f"write outside the windows at {changed[~inside][0]:x}"
    return checked


def decrypt_check(directory):
    return subprocess.run([sys.executable, os.path.join(HERE, "decrypt_check.py"), "--case-dir",
                           directory], capture_output=True, text=True)


def test_case_files_replay(tmp_path):
    builder = case.build(SMALL_CASE)
    case.write(builder, str(tmp_path), "small")
    assert builder.sets[1].b_entry == builder.sets[0].b_entry
    assert all(ok for _, ok, _ in case.decrypt_outputs(builder))

    checked = replay(str(tmp_path))
    assert checked > 3 * 2 * 4096
    result = decrypt_check(str(tmp_path))
    assert result.returncode == 0 and "3 passed, 0 failed" in result.stdout

    # a flipped coefficient must fail
    path = tmp_path / "out0.hex"
    lines = path.read_text().splitlines()
    lines[5] = f"{(int(lines[5], 16) + 12345) % builder.sets[0].q_primes[0]:08x}"
    path.write_text("\n".join(lines) + "\n")
    result = decrypt_check(str(tmp_path))
    assert result.returncode == 1 and "FAIL out0.hex" in result.stdout


def test_regs_image_order(tmp_path):
    builder = case.build(SMALL_CASE)
    writes = builder.register_writes(len(builder.commands))
    offsets = [offset for offset, _ in writes]
    prime_end = max(i for i, o in enumerate(offsets) if 0x400 <= o < 0x800)
    const_first = min(i for i, o in enumerate(offsets) if o >= 0x8000)
    set_first = min(i for i, o in enumerate(offsets) if 0x100 <= o < 0x200)
    assert prime_end < const_first < set_first
    assert offsets[-2:] == [layout.REG_IRQ_ENABLE, layout.REG_CTRL]
    assert writes[-1][1] == 1 and writes[-2][1] == 7
    assert layout.REG_CMD_TAIL not in offsets


def test_bad_param_record_halts():
    builder = case.build(SMALL_CASE)
    machine = Machine(1 << builder.mem_words_log2)
    for address, values in builder.regions:
        machine.write_words(address, values)
    for offset, value in builder.register_writes(3):
        if offset == layout.REG_SET:
            value &= 0x7FFFFFFF
        machine.write_reg(offset, value)
    machine.write_reg(layout.REG_CMD_TAIL, 3)
    assert machine.records == 1 and machine.halted
    record = machine.read_words(case.CPL_BASE, 8)
    assert int(record[0]) == builder.commands[0]["tag"]
    assert int(record[1]) == 0 | 2 << 16
    out = builder.commands[0]["out"]
    assert not machine.read_words(out, 2 * 2 * 4096).any()

    machine.resume()
    assert machine.records == 3 and not machine.halted
    assert int(machine.read_words(case.CPL_BASE + 32, 8)[1]) == 1


def test_circuit_case(tmp_path):
    spec = {"seed": 4, "sets": [{"logn": 12, "l": 3, "dnum": 2, "t": 2, "primes": "high"}],
            "circuit": {"depth": 2, "ands_per_level": 2, "inputs": 4, "encoding": "binary"}}
    builder = case.build(spec)
    case.write(builder, str(tmp_path), "circuit")
    assert any(line.startswith("add ") for line in builder.ops)
    replay(str(tmp_path))
    result = decrypt_check(str(tmp_path))
    assert result.returncode == 0, result.stdout


def test_reserved_workspace_too_small():
    spec = {"seed": 5, "workspace_reserve": {"logn": 12, "l": 1, "k": 1, "dnum": 1},
            "sets": [{"logn": 12, "l": 1, "dnum": 1, "t": 2}],
            "commands": [{"op": "MUL_RELIN"}]}
    with pytest.raises(ValueError, match="smaller than the workspace"):
        case.build(spec)


@pytest.mark.parametrize("path", sorted(os.listdir(os.path.join(HERE, "..", "tests", "cases"))))
def test_case_specs_are_valid(path):
    with open(os.path.join(HERE, "..", "tests", "cases", path)) as handle:
        spec = json.load(handle)
    rotating = spec.get("engine") == "rotation"
    assert rotating == path.startswith("rot_")
    sets = case.build_sets(spec["sets"], rotating)
    for ps in sets:
        ps.check(rotation=rotating)
    ram = layout.ConstRam()
    for ps in sets:
        ram.add_set(ps, rotating)
    assert len(ram.words) <= layout.CONST_WORDS
    case.table_image(sets)


# rotation engine

def rotation_set(logn, l, dnum, side="high"):
    pool = arith.find_primes(logn, l + rns.alpha_of(l, dnum), side)
    alpha = rns.alpha_of(l, dnum)
    ps = layout.ParamSet(logn, l, 0, dnum, batch.PLAIN_T, pool[:l], [], pool[l:l + alpha],
                         0, 0, l)
    ps.check(rotation=True)
    return ps


def rotated_rows(slots, step, swap):
    """Rows rotated left by step with plain loops, then swapped if swap."""
    half = len(slots) // 2
    rows = [[int(slots[row * half + (i + step) % half]) for i in range(half)] for row in (0, 1)]
    if swap:
        rows = rows[::-1]
    return np.array(rows[0] + rows[1], dtype=np.int64)


def test_automorphism_against_substitution():
    rng = np.random.default_rng(31)
    p = arith.find_primes(5, 1)[0]
    limb = rng.integers(0, p, size=32, dtype=np.uint64)
    limb[3] = 0
    for g in range(1, 64, 2):
        assert list(galois.automorphism(limb, g, p)) == galois.automorphism_direct(limb, g, p)
    p = arith.find_primes(12, 1)[0]
    limb = rng.integers(0, p, size=4096, dtype=np.uint64)
    for g in (1, 3, 5, 8191, pow(5, 2047, 8192), 4097):
        assert list(galois.automorphism(limb, g, p)) == galois.automorphism_direct(limb, g, p)

    # sigma_g sigma_h = sigma_gh, and the example of the specification at N = 8
    assert np.array_equal(galois.automorphism(galois.automorphism(limb, 5, p), 3, p),
                          galois.automorphism(limb, 15, p))
    a = np.arange(1, 9, dtype=np.uint64)
    assert galois.galois_inverse(3, 8) == 11
    assert int(galois.automorphism(a, 3, 97)[1]) == 97 - 4


@pytest.mark.parametrize("logn", [12, 13, 14])
def test_galois_elements_of_steps(logn):
    n = 1 << logn
    rotate, conj, free = galois.OP_ROTATE, galois.OP_CONJ, galois.OP_GALOIS
    expected = {0: 1, 1: 5, -1: pow(5, n // 2 - 1, 2 * n), n // 2 - 1: pow(5, n // 2 - 1, 2 * n),
                -(n // 2 - 1): 5}
    for step, g in expected.items():
        word = galois.step_word(step)
        assert galois.galois_valid(rotate, word, n)
        assert galois.galois_element(rotate, word, n) == g
        h = galois.galois_inverse(g, n)
        assert g * h % (2 * n) == 1
        assert galois.slot_rotation(g, n) == (step % (n // 2), False)
    assert galois.galois_element(conj, 0x1234, n) == 2 * n - 1
    assert galois.slot_rotation(2 * n - 1, n) == (0, True)
    assert galois.galois_inverse(2 * n - 1, n) == 2 * n - 1
    # 5 has order N/2 modulo 2N
    assert pow(5, n // 2, 2 * n) == 1 and pow(5, n // 4, 2 * n) != 1

    for word in (n // 2, galois.step_word(-(n // 2)), 0x7FFFFFFF, 0x80000000):
        assert not galois.galois_valid(rotate, word, n)
    for g in (0, 2, 2 * n - 2, 2 * n, 2 * n + 1, 0xFFFFFFFF):
        assert not galois.galois_valid(free, g, n)
    for g in (1, 3, 2 * n - 1):
        assert galois.galois_valid(free, g, n) and galois.galois_element(free, g, n) == g
    for opcode in (0, 1, 2, 6):
        assert not galois.galois_valid(opcode, 1, n)


@pytest.mark.parametrize("logn", [4, 12])
def test_batch_encode_decode(logn):
    n = 1 << logn
    t = batch.PLAIN_T
    rng = np.random.default_rng(logn)
    slots = rng.integers(0, t, size=n, dtype=np.int64)
    poly = batch.encode(slots)
    assert np.array_equal(batch.decode(poly), slots)
    assert poly.min() >= 0 and poly.max() < t

    # slots are values at psi^(5^i) and psi^(-5^i), psi the primitive 2N-th root of the model
    psi = batch.plain_psi(t, logn)
    assert pow(psi, n, t) == t - 1
    for i in sorted({0, 1, 2, n // 4, n // 2 - 1}):
        for row, sign in ((0, 1), (1, -1)):
            x = pow(psi, sign * pow(5, i, 2 * n) % (2 * n), t)
            value = 0
            for coefficient in poly[::-1]:
                value = (value * x + int(coefficient)) % t
            assert value == slots[row * n // 2 + i]

    # a negacyclic product multiplies slot by slot
    other = rng.integers(0, t, size=n, dtype=np.int64)
    product = bfv.plain_mul(poly, batch.encode(other), t)
    assert np.array_equal(batch.decode(product), slots * other % t)


@pytest.mark.parametrize("logn", [4, 12])
def test_rotation_direction_on_slots(logn):
    n = 1 << logn
    t = batch.PLAIN_T
    rng = np.random.default_rng(7 + logn)
    slots = rng.integers(0, t, size=n, dtype=np.int64)
    poly = batch.encode(slots)
    for step in (0, 1, -1, 3, n // 2 - 1, -(n // 2 - 1)):
        g = galois.galois_element(galois.OP_ROTATE, galois.step_word(step), n)
        moved = batch.decode(galois.automorphism(poly, g, t))
        assert np.array_equal(moved, rotated_rows(slots, step % (n // 2), False))
        assert np.array_equal(moved, batch.rotate_slots(slots, g))
    moved = batch.decode(galois.automorphism(poly, 2 * n - 1, t))
    assert np.array_equal(moved, rotated_rows(slots, 0, True))
    g = 2 * n - pow(5, 3, 2 * n)
    assert np.array_equal(batch.decode(galois.automorphism(poly, g, t)), rotated_rows(slots, 3, True))


def test_galois_key_identity():
    """key0 + key1 s equals e + P T_d sigma_g(s) with a small error."""
    ps = rotation_set(12, 4, 3)
    rng = np.random.default_rng(23)
    secret = bfv.ternary(rng, ps.n)
    g = 5
    key = rotation.galois_key(ps, secret, g, rng)
    primes = ps.q_primes + ps.p_primes
    psis = ps.psi_list(primes)
    s = rns.small_to_rns(secret, primes)
    # the ternary secret moved by substitution mod 3, taken back to -1, 0 and 1
    moved = np.array(galois.automorphism_direct(list(secret % 3), g, 3), dtype=np.int64)
    moved = rns.small_to_rns(np.where(moved == 2, -1, moved), primes)
    modulus = prod(primes)
    for d in range(ps.dnum):
        q_d = prod(ps.digit_primes(d))
        cofactor = ps.q // q_d
        factor = ps.big_p * pow(cofactor, -1, q_d) * cofactor
        total = (key[d, 0] + bfv.poly_mul(key[d, 1], s, primes, psis)) % arith.column(primes)
        target = moved * arith.column([factor % p for p in primes]) % arith.column(primes)
        error = (total + arith.column(primes) - target) % arith.column(primes)
        values = rns.centered(rns.to_int(error, primes), modulus)
        assert max(abs(int(v)) for v in values) <= bfv.ERROR_ETA


@pytest.mark.parametrize("l,dnum,side", [(1, 1, "high"), (2, 2, "low"), (3, 2, "high"),
                                         (8, 5, "low")])
def test_rotation_key_switching_decrypts(l, dnum, side):
    ps = rotation_set(12, l, dnum, side)
    n, t = ps.n, ps.t
    rng = np.random.default_rng(100 + 10 * l + dnum)
    secret = bfv.ternary(rng, n)
    # q is below t^2 at l = 1, where only small coefficients decrypt
    if l == 1:
        poly = rng.integers(-8, 9, size=n, dtype=np.int64)
    else:
        poly = batch.encode(rng.integers(0, t, size=n, dtype=np.int64))
    slots = batch.decode(poly % t)
    ct = bfv.encrypt(ps, secret, poly, rng)
    view = rotation.rotation_view(ps)
    for opcode, word in ((galois.OP_ROTATE, 1), (galois.OP_ROTATE, galois.step_word(-1)),
                         (galois.OP_CONJ, 0), (galois.OP_GALOIS, 1)):
        g = galois.galois_element(opcode, word, n)
        key = rotation.galois_key(ps, secret, g, rng)
        out, trace = rotation.rotate(view, g, ct, key, check=True)
        assert out.shape == (2, l, n)
        assert all(int(out[0, i].max()) < p and int(out[1, i].max()) < p
                   for i, p in enumerate(ps.q_primes))
        plain, budget = bfv.decrypt(ps, secret, out)
        assert budget > 0
        assert np.array_equal(plain, galois.automorphism(poly % t, g, t))
        step, swap = galois.slot_rotation(g, n)
        assert np.array_equal(batch.decode(plain), rotated_rows(slots, step, swap))
        assert set(trace) == {"AC1", "AC0", "EXT", "ACCP", "CONV"}


def test_rotation_workspace_and_butterflies():
    ps = rotation_set(14, 8, 2)
    assert [r[2] for r in rotation.workspace_limbs(ps)] == [8, 8, 24, 8, 16]
    assert rotation.workspace_bytes(ps) == (4 * 8 + 2 * 12 + 2 * 4) * 4 * (1 << 14)
    count = layout.butterflies(ps, galois.OP_ROTATE)
    assert count == 96 * (1 << 13) * 14 and -(-count // 16) == 688128


ROT_CASE = {
    "engine": "rotation", "seed": 5,
    "sets": [{"logn": 12, "l": 2, "dnum": 2, "primes": "low", "t_reg": 1, "k_reg": 15,
              "b_entry_reg": 31},
             {"logn": 12, "l": 1, "dnum": 1, "primes": "high"}],
    "commands": [{"op": "ROTATE", "step": 1}, {"op": "CONJ", "word": 6, "set": 1},
                 {"op": "GALOIS", "g": 8190}, {"op": "ROTATE", "step": -1, "out_offset": 1},
                 {"op": "MUL_RELIN"}, {"op": "ROTATE", "step": -2047, "set": 1, "out_offset": 0},
                 {"op": "ROTATE", "step": 2048}],
}


def test_rotation_case_files_replay(tmp_path):
    builder = case.build(ROT_CASE)
    case.write(builder, str(tmp_path), "rot_small")
    assert [c["bad"] for c in builder.commands] == [False, False, True, False, True, False, True]
    assert all(ok for _, ok, _ in case.decrypt_outputs(builder))
    ops = (tmp_path / "ops.txt").read_text().split("\n")
    assert ops.count("ring_traffic 1 1") == 3 and ops.count("resume") == 3

    # descriptors carry the GALOIS word at bytes 40-43
    for command in builder.commands:
        base = case.CMD_BASE + layout.DESCRIPTOR_BYTES * command["index"]
        assert int(builder.machine.read_words(base + 40, 1)[0]) == command["word"]
    assert builder.commands[0]["word"] == 1
    assert builder.commands[6]["word"] == 2048

    # every failing command has a BAD_PARAM record and nothing of its output written
    for command in builder.commands:
        record = builder.machine.read_words(case.CPL_BASE + 32 * command["index"], 2)
        assert int(record[1]) >> 16 == (2 if command["bad"] else 0)
        if command["bad"]:
            assert not builder.machine.read_words(command["out"], 2 * 4096).any()

    checked = replay(str(tmp_path))
    assert checked > 4 * 2 * 4096
    result = decrypt_check(str(tmp_path))
    assert result.returncode == 0 and "4 passed, 0 failed" in result.stdout, result.stdout
    assert "slots rotated left by 1" in result.stdout
    assert "rows swapped" in result.stdout

    # a result rotated the wrong way round must fail on its slots
    expect = json.loads((tmp_path / "expect.json").read_text())
    for output in expect["outputs"]:
        if output["file"] == "out0.hex":
            output["rotation"]["g"] = galois.galois_element(galois.OP_ROTATE,
                                                            galois.step_word(-1), 4096)
    (tmp_path / "expect.json").write_text(json.dumps(expect))
    result = decrypt_check(str(tmp_path))
    assert result.returncode == 1 and "FAIL out0.hex" in result.stdout and "slots wrong" in result.stdout


def test_rotation_validation():
    """The machine's rotation checks: t, k, the B run and ADDR_B are not checked."""
    builder = case.build(ROT_CASE)
    first = builder.commands[0]

    def run(opcode=None, word=None, cfg_mask=0, cfg_or=0, addr=None, bases=None):
        machine = Machine(1 << builder.mem_words_log2, rotation=True)
        for address, values in builder.regions:
            machine.write_words(address, values)
        for offset, value in builder.register_writes(1):
            if offset == layout.REG_SET:
                value = (value & ~cfg_mask) | cfg_or
            if offset == layout.REG_SET + 8 and bases is not None:
                value = bases
            machine.write_reg(offset, value)
        words = [int(w) for w in machine.read_words(case.CMD_BASE, 16)]
        if opcode is not None:
            words[0] = opcode | words[0] & ~0xFF
        if word is not None:
            words[10] = word
        if addr is not None:
            index, value = addr
            words[index] = value
        machine.write_words(case.CMD_BASE, words)
        machine.write_reg(layout.REG_CMD_TAIL, 1)
        return (int(machine.read_words(case.CPL_BASE + 4, 1)[0]) >> 16) & 0xFF

    assert run() == 0
    assert run(addr=(4, 0x123)) == 0 and run(addr=(5, 0xFFFFFFFF)) == 0
    assert run(cfg_mask=0xF000, cfg_or=0x0000) == 0
    assert run(bases=first["set"] | 31 << 8 | 2 << 16) == 0
    for opcode in (0, 1, 2, 6, 0x83):
        assert run(opcode=opcode) == 2
    for word in (2048, galois.step_word(-2048), 0x80000000):
        assert run(word=word) == 2
    assert run(opcode=galois.OP_GALOIS, word=4) == 2
    assert run(opcode=galois.OP_GALOIS, word=8193) == 2
    assert run(opcode=galois.OP_GALOIS, word=8191) == 0
    assert run(opcode=galois.OP_CONJ, word=8) == 0
    assert run(cfg_mask=1 << 31) == 2
    assert run(addr=(2, first["a"]["address"] + 0x800)) == 2
    assert run(addr=(6, first["key"] + 4)) == 2
    assert run(addr=(8, first["out"] + 0x100)) == 2
    assert run(bases=31 | 2 << 16) == 2


def test_rotate_sum_circuit(tmp_path):
    """The end-to-end rotation circuit at its own size replays from its files and decrypts
    after eleven ROTATE commands, one CONJ and twelve additions at l = 8."""
    with open(os.path.join(HERE, "..", "tests", "cases", "rot_e2e_seed01.json")) as handle:
        spec = json.load(handle)
    builder = case.build(spec)
    case.write(builder, str(tmp_path), "rot_e2e_seed01", model_dumps=True)
    ops = [builder.commands[i]["opcode"] for i in range(len(builder.commands))]
    assert ops == [galois.OP_ROTATE] * 11 + [galois.OP_CONJ]
    assert [c["word"] for c in builder.commands[:11]] == [1 << k for k in range(11)]
    assert sum(line.startswith("add ") for line in builder.ops) == 2 * 12
    rows = case.decrypt_outputs(builder)
    assert len(rows) == 13 and all(ok for _, ok, _ in rows)
    assert rows[-1][0] == "final.hex" and rows[-1][2] > 0
    final = builder.outputs[-1]
    assert len(set(final["slots"])) == 1
    replay(str(tmp_path))
    result = decrypt_check(str(tmp_path))
    assert result.returncode == 0 and "13 passed, 0 failed" in result.stdout, result.stdout
