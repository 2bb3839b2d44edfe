"""BFV keys, encryption and decryption, and the MUL and MUL_RELIN datapath."""

from math import prod

import numpy as np

from .arith import column, intt_limbs, ntt_limbs
from .layout import (KIND_LIFT, KIND_MODUP, KIND_PCONV, KIND_SCALE_A, KIND_SCALE_B,
                     OP_MUL, OP_MUL_RELIN, parse_block, set_blocks)
from .rns import (centered, conv_apply, from_int, scale_apply, scale_band, scale_exact,
                  small_to_rns, to_int)

ERROR_ETA = 8


class SetView:
    """What a command sees of one parameter set: primes, per-prime constants and blocks."""

    def __init__(self, logn, l, k, dnum, t, q_entry, b_entry, p_entry, entry_words, blocks):
        self.logn = logn
        self.n = 1 << logn
        self.l = l
        self.k = k
        self.dnum = dnum
        self.alpha = -(-l // dnum)
        self.t = t
        self.entries = dict(entry_words)
        self.q_entries = list(range(q_entry, q_entry + l))
        self.b_entries = list(range(b_entry, b_entry + k))
        self.p_entries = list(range(p_entry, p_entry + self.alpha))
        self.q_primes = [self.entries[e][0] for e in self.q_entries]
        self.b_primes = [self.entries[e][0] for e in self.b_entries]
        self.p_primes = [self.entries[e][0] for e in self.p_entries]
        self.blocks = [None if block is None else self._resolve(block) for block in blocks]

    def _resolve(self, words):
        block = parse_block(words)
        block["in_primes"] = [self.entries[e][0] for e in block["in_entries"]]
        block["out_primes"] = [self.entries[e][0] for e in block["out_entries"]]
        return block

    def psis(self, primes_entries):
        return [self.entries[e][2] for e in primes_entries]

    def field(self, entries, index):
        return [self.entries[e][index] for e in entries]

    @classmethod
    def from_param_set(cls, ps, entry_words=None):
        from .layout import prime_entry_words
        if entry_words is None:
            entry_words = {}
            roles = [(ps.q_entries, ps.q_primes, "q"), (ps.b_entries, ps.b_primes, "b"),
                     (ps.p_entries, ps.p_primes, "p")]
            for entries, primes, role in roles:
                for e, p in zip(entries, primes):
                    entry_words[e] = prime_entry_words(p, ps.logn, ps.psi(p), ps.big_p, role)
        return cls(ps.logn, ps.l, ps.k, ps.dnum, ps.t, ps.q_entry, ps.b_entry, ps.p_entry,
                   entry_words, set_blocks(ps))


def convert(view, kind, limbs, mode, digit=0):
    """Run one conversion block of the view on (n, N) residues."""
    block = view.blocks[kind + digit]
    return conv_apply(limbs, block["in_primes"], block["out_primes"], block["pre"],
                      block["fractions"], block["matrix"], block["wrap"], mode)


def _mulmod(x, y, primes):
    return x * y % column(primes)


def _addmod(x, y, primes):
    return (x + y) % column(primes)


def _submod(x, y, primes):
    return (x + column(primes) - y) % column(primes)


def execute(view, opcode, a, b, key=None, check=False):
    """Run MUL or MUL_RELIN on ciphertexts a, b (2, l, N); return (result, workspace trace)."""
    l, k, alpha = view.l, view.k, view.alpha
    q_primes = view.q_primes
    qb_entries = view.q_entries + view.b_entries
    qb_primes = q_primes + view.b_primes
    qb_psis = view.psis(qb_entries)
    trace = {}

    # lift to B
    inputs = [a[0], a[1], b[0], b[1]]
    lifted = [convert(view, KIND_LIFT, poly, "round") for poly in inputs]
    trace["LIFT"] = np.concatenate(lifted)

    # tensor, Karatsuba in the NTT domain
    spectra = [ntt_limbs(np.concatenate([poly, extra]), qb_primes, qb_psis)
               for poly, extra in zip(inputs, lifted)]
    a0, a1, b0, b1 = spectra
    c0 = _mulmod(a0, b0, qb_primes)
    c2 = _mulmod(a1, b1, qb_primes)
    cross = _mulmod(_addmod(a0, a1, qb_primes), _addmod(b0, b1, qb_primes), qb_primes)
    c1 = _submod(_submod(cross, c0, qb_primes), c2, qb_primes)
    tensor = [intt_limbs(c, qb_primes, qb_psis) for c in (c0, c1, c2)]
    trace["TEN"] = np.concatenate(tensor)

    # scale by t/q into B, then back to q
    block = view.blocks[KIND_SCALE_A]
    scaled = [scale_apply(c[:l], c[l:], q_primes, view.b_primes, block["fractions"],
                          block["matrix"], block["wrap"]) for c in tensor]
    trace["Z"] = np.concatenate(scaled)
    cprime = [convert(view, KIND_SCALE_B, z, "round") for z in scaled]
    if check:
        check_scale(view, tensor, scaled, cprime)
    if opcode == OP_MUL:
        return np.stack(cprime), trace
    if opcode != OP_MUL_RELIN:
        raise ValueError(f"bad opcode {opcode}")
    trace["CP"] = np.concatenate(cprime)

    return key_switch(view, cprime[2], key, cprime[:2], trace, check), trace


def key_switch(view, poly, key, base, trace, check=False):
    """Hybrid key switching of poly (l, N) with key, added to the two polynomials of base."""
    l, alpha = view.l, view.alpha
    q_primes = view.q_primes

    # ModUp of every digit
    qp_entries = view.q_entries + view.p_entries
    qp_primes = q_primes + view.p_primes
    qp_psis = view.psis(qp_entries)
    extended = []
    for d in range(view.dnum):
        block = view.blocks[KIND_MODUP + d]
        first = view.q_entries.index(block["in_entries"][0])
        digit = poly[first:first + block["n"]]
        extended.append(convert(view, KIND_MODUP, digit, "round", d))
    trace["EXT"] = np.concatenate(extended)

    # key inner product
    acc = [np.zeros((l + alpha, view.n), dtype=np.uint64) for _ in range(2)]
    for d in range(view.dnum):
        ext_ntt = ntt_limbs(extended[d], qp_primes, qp_psis)
        for m in range(2):
            key_ntt = ntt_limbs(key[d][m], qp_primes, qp_psis)
            acc[m] = _addmod(acc[m], _mulmod(ext_ntt, key_ntt, qp_primes), qp_primes)
    acc = [intt_limbs(x, qp_primes, qp_psis) for x in acc]
    trace["ACCP"] = np.concatenate([x[l:] for x in acc])

    # ModDown by P with rounding
    p_half = column(view.field(view.p_entries, 6))
    q_half = column(view.field(view.q_entries, 6))
    p_inv = column(view.field(view.q_entries, 5))
    qcol = column(q_primes)
    converted = []
    out = []
    for m in range(2):
        shifted = (acc[m][l:] + p_half) % column(view.p_primes)
        conv_q = convert(view, KIND_PCONV, shifted, "floor")
        converted.append(conv_q)
        difference = (acc[m][:l] + q_half + qcol - conv_q) % qcol
        out.append((base[m] + difference * p_inv) % qcol)
    trace["CONV"] = np.concatenate(converted)
    if check:
        check_moddown(view, acc, base, out)
    return np.stack(out)


def check_scale(view, tensor, scaled, cprime):
    """Compare SCALE_A and SCALE_B with big-integer round(t c / q)."""
    q = prod(view.q_primes)
    big_b = prod(view.b_primes)
    modulus = q * big_b
    qb_primes = view.q_primes + view.b_primes
    band_total = 0
    for c, z, cq in zip(tensor, scaled, cprime):
        exact_c = centered(to_int(c, qb_primes), modulus)
        expected = scale_exact(exact_c, q, view.t)
        got = centered(to_int(z, view.b_primes), big_b)
        band = scale_band(exact_c, q, view.t)
        band_total += int(band.sum())
        delta = got - expected
        assert all(delta[~band] == 0), "SCALE_A differs from round(t c / q)"
        assert all(abs(v) <= 1 for v in delta[band]), "SCALE_A off by more than one"
        assert np.array_equal(from_int(got, view.q_primes), cq), "SCALE_B differs from z mod q"
    return band_total


def check_moddown(view, acc, cprime, out):
    """Compare ModDown with big-integer c' + round(acc / P) mod q."""
    qp_primes = view.q_primes + view.p_primes
    big_p = prod(view.p_primes)
    half = big_p // 2
    band = big_p >> 50
    for m in range(2):
        value = to_int(acc[m], qp_primes)
        remainder = (value + half) % big_p
        rounded = (value + half - remainder) // big_p
        expected = (from_int(rounded, view.q_primes) + cprime[m]) % column(view.q_primes)
        near_zero = np.array([int(r) <= band or int(r) >= big_p - band for r in remainder])
        mismatch = np.any(expected != out[m], axis=0)
        assert not np.any(mismatch & ~near_zero), "ModDown differs from round(acc / P)"


# keys, encryption, decryption

def poly_mul(x, y, primes, psis):
    """Negacyclic product of two (L, N) residue polynomials."""
    return intt_limbs(_mulmod(ntt_limbs(x, primes, psis), ntt_limbs(y, primes, psis), primes),
                      primes, psis)


def uniform(rng, primes, n):
    """Uniform residues (L, N)."""
    return np.stack([rng.integers(0, p, size=n, dtype=np.uint64) for p in primes])


def small_error(rng, n, eta=ERROR_ETA):
    """Centered binomial polynomial with parameter eta."""
    bits = rng.integers(0, 2, size=(2, eta, n), dtype=np.int64).sum(axis=1)
    return bits[0] - bits[1]


def ternary(rng, n):
    """Uniform ternary secret."""
    return rng.integers(-1, 2, size=n, dtype=np.int64)


def delta_residues(ps):
    """Delta = floor(q / t) reduced per q prime."""
    delta = ps.q // ps.t
    return column([delta % p for p in ps.q_primes])


def encrypt(ps, secret, message, rng):
    """Symmetric BFV encryption of a plaintext (N ints in [0, t)); returns (2, l, N)."""
    primes = ps.q_primes
    psis = ps.psi_list(primes)
    a = uniform(rng, primes, ps.n)
    s = small_to_rns(secret, primes)
    e = small_to_rns(small_error(rng, ps.n), primes)
    m = small_to_rns(message, primes)
    body = _addmod(e, _mulmod(m, delta_residues(ps), primes), primes)
    c0 = _submod(body, poly_mul(a, s, primes, psis), primes)
    return np.stack([c0, a])


def decrypt(ps, secret, polys):
    """Decrypt 2 or 3 polynomials; return (message mod t, noise budget in bits)."""
    primes = ps.q_primes
    psis = ps.psi_list(primes)
    s = small_to_rns(secret, primes)
    power = s
    total = polys[0].copy()
    for poly in polys[1:]:
        total = _addmod(total, poly_mul(poly, power, primes, psis), primes)
        power = poly_mul(power, s, primes, psis)
    q = ps.q
    x = centered(to_int(total, primes), q)
    rounded = np.array([(2 * ps.t * int(v) + q) // (2 * q) for v in x], dtype=object)
    worst = max(abs(ps.t * int(v) - q * int(r)) for v, r in zip(x, rounded))
    budget = (q.bit_length() - max(worst, 1).bit_length()) - 1
    message = np.array([int(r) % ps.t for r in rounded], dtype=np.int64)
    return message, budget


def relin_key(ps, secret, rng):
    """Hybrid key-switching key for s^2, coefficient form, shape (dnum, 2, l + alpha, N)."""
    primes = ps.q_primes + ps.p_primes
    psis = ps.psi_list(primes)
    s = small_to_rns(secret, primes)
    return switching_key(ps, secret, poly_mul(s, s, primes, psis), rng)


def switching_key(ps, secret, source, rng):
    """Key that switches from source (residues over q then P) to the secret."""
    primes = ps.q_primes + ps.p_primes
    psis = ps.psi_list(primes)
    s = small_to_rns(secret, primes)
    q = ps.q
    key = np.zeros((ps.dnum, 2, len(primes), ps.n), dtype=np.uint64)
    for d in range(ps.dnum):
        q_d = prod(ps.digit_primes(d))
        cofactor = q // q_d
        factor = ps.big_p * pow(cofactor, -1, q_d) * cofactor
        a = uniform(rng, primes, ps.n)
        e = small_to_rns(small_error(rng, ps.n), primes)
        body = _addmod(e, _mulmod(source, column([factor % p for p in primes]), primes), primes)
        key[d, 0] = _submod(body, poly_mul(a, s, primes, psis), primes)
        key[d, 1] = a
    return key


def plain_mul(x, y, t):
    """Negacyclic product of two plaintexts mod t."""
    n = len(x)
    full = np.convolve(np.asarray(x, dtype=np.int64) % t, np.asarray(y, dtype=np.int64) % t)
    full = np.concatenate([full, [0]])
    return (full[:n] - full[n:]) % t


def plain_add(x, y, t):
    """Sum of two plaintexts mod t."""
    return (np.asarray(x, dtype=np.int64) + np.asarray(y, dtype=np.int64)) % t


def add_ciphertexts(x, y, primes):
    """Limb-wise sum mod the q primes of two ciphertexts (2, l, N)."""
    return (x + y) % column(primes).reshape(1, -1, 1)
