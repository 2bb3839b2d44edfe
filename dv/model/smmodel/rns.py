"""RNS conversion constants, base conversion, scale and round, ModDown."""

from math import prod

import numpy as np

from .arith import MASK32, column

HALF64 = 1 << 31


def digits(l, dnum):
    """Return (first index, count) of each digit of the l q primes."""
    size, extra = divmod(l, dnum)
    result = []
    first = 0
    for d in range(dnum):
        count = size + (1 if d < extra else 0)
        result.append((first, count))
        first += count
    return result


def alpha_of(l, dnum):
    """Return alpha = ceil(l / dnum)."""
    return -(-l // dnum)


def to_int(limbs, primes):
    """CRT of (L, N) residues to an object array of integers in [0, X)."""
    big = prod(primes)
    total = np.zeros(limbs.shape[-1], dtype=object)
    for limb, p in zip(limbs, primes):
        cofactor = big // p
        weight = pow(cofactor, -1, p) * cofactor
        total = total + limb.astype(object) * weight
    return total % big


def centered(values, modulus):
    """Map integers mod X to the centered range (-X/2, X/2]."""
    values = np.asarray(values, dtype=object) % modulus
    return np.where(values > modulus // 2, values - modulus, values)


def from_int(values, primes):
    """Residues (L, N) of an object or int array of integers."""
    values = np.asarray(values, dtype=object)
    return np.stack([(values % p).astype(np.uint64) for p in primes])


def small_to_rns(values, primes):
    """Residues (L, N) of a small signed int64 polynomial."""
    values = np.asarray(values, dtype=np.int64)
    return np.stack([np.mod(values, p).astype(np.uint64) for p in primes])


def conv_constants(in_primes, out_primes):
    """Return pre_j, F_j, M_jm (list per m) and C_m of a base conversion."""
    big = prod(in_primes)
    pre = [pow(big // x, -1, x) for x in in_primes]
    fractions = [(1 << 96) // x for x in in_primes]
    matrix = [[(big // x) % y for x in in_primes] for y in out_primes]
    wrap = [big % y for y in out_primes]
    return pre, fractions, matrix, wrap


def fraction_sum(values, fractions, mode):
    """Return floor((S + 2^63) / 2^64) or floor(S / 2^64), S = sum floor(y_j F_j / 2^32)."""
    # S reaches 2^99 for SCALE_A, so it is carried in three 32-bit columns
    shape = np.shape(values[0])
    low = np.zeros(shape, dtype=np.uint64)
    middle = np.zeros(shape, dtype=np.uint64)
    high = np.zeros(shape, dtype=np.uint64)
    mask = np.uint64(MASK32)
    shift = np.uint64(32)
    for y, fraction in zip(values, fractions):
        if not 0 <= fraction < 1 << 96:
            raise ValueError("fraction constant wider than 96 bits")
        y = np.asarray(y, dtype=np.uint64)
        word0 = np.uint64(fraction & MASK32)
        word1 = np.uint64((fraction >> 32) & MASK32)
        word2 = np.uint64(fraction >> 64)
        part0 = (y * word0) >> shift
        part1 = y * word1
        part2 = y * word2
        low += part0 + (part1 & mask)
        middle += (part1 >> shift) + (part2 & mask)
        high += part2 >> shift
    middle += low >> shift
    if mode == "round":
        middle += np.uint64(HALF64)
    elif mode != "floor":
        raise ValueError(f"unknown mode {mode!r}")
    return high + (middle >> shift)


def conv_apply(limbs, in_primes, out_primes, pre, fractions, matrix, wrap, mode):
    """Run a base conversion with given constants on (n, N) residues."""
    ys = [np.asarray(u, dtype=np.uint64) * np.uint64(c) % np.uint64(x)
          for u, c, x in zip(limbs, pre, in_primes)]
    v = fraction_sum(ys, fractions, mode)
    out = []
    for y_m, row, c_m in zip(out_primes, matrix, wrap):
        pu = np.uint64(y_m)
        acc = np.zeros_like(v)
        for y, m_jm in zip(ys, row):
            acc = (acc + y * np.uint64(m_jm)) % pu
        correction = (v % pu) * np.uint64(c_m) % pu
        out.append((acc + pu - correction) % pu)
    return np.stack(out)


def add_half(limbs, primes):
    """Return [u_j + floor(X / 2)]_{x_j} over the primes x_j of X."""
    half = column([(prod(primes) // 2) % p for p in primes])
    return (np.asarray(limbs, dtype=np.uint64) + half) % column(primes)


def conv(limbs, in_primes, out_primes, mode, half=False):
    """Base conversion of (n, N) residues in mode 'round' or 'floor', half-X add first if half."""
    if half:
        limbs = add_half(limbs, in_primes)
    return conv_apply(limbs, in_primes, out_primes, *conv_constants(in_primes, out_primes), mode)


def pconv(acc_p, p_primes, q_primes):
    """PCONV: floor-mode conversion of [acc + floor(P/2)]_P from P to q."""
    return conv(acc_p, p_primes, q_primes, "floor", half=True)


def scale_constants(q_primes, b_primes, t):
    """Return F_i, w_im (list per m) and lambda_m of SCALE_A."""
    q = prod(q_primes)
    b = prod(b_primes)
    big = q * b
    fractions = []
    whole = []
    for x in q_primes:
        g = pow(big // x, -1, x)
        integer, remainder = divmod(t * b * g, x)
        whole.append(integer)
        fractions.append((remainder << 96) // x)
    matrix = [[w % y for w in whole] for y in b_primes]
    lambdas = [t * (b // y) * pow(big // y, -1, y) % y for y in b_primes]
    return fractions, matrix, lambdas


def scale_apply(q_limbs, b_limbs, q_primes, b_primes, fractions, matrix, lambdas):
    """Run SCALE_A with given constants."""
    xs = [np.asarray(x, dtype=np.uint64) for x in q_limbs]
    r = fraction_sum(xs, fractions, "round")
    out = []
    for m, y_m in enumerate(b_primes):
        pu = np.uint64(y_m)
        acc = r % pu
        for x, w in zip(xs, matrix[m]):
            acc = (acc + x * np.uint64(w)) % pu
        acc = (acc + np.asarray(b_limbs[m], dtype=np.uint64) * np.uint64(lambdas[m])) % pu
        out.append(acc)
    return np.stack(out)


def scale_a(q_limbs, b_limbs, q_primes, b_primes, t):
    """SCALE_A: z = round(t c / q) over B from c over q and B."""
    constants = scale_constants(q_primes, b_primes, t)
    return scale_apply(q_limbs, b_limbs, q_primes, b_primes, *constants)


def scale_b(z_limbs, b_primes, q_primes):
    """SCALE_B: round-mode conversion of z from B to q."""
    return conv(z_limbs, b_primes, q_primes, "round")


def moddown(c_q, acc_q, conv_q, q_primes, p_primes):
    """out_i = [c'_i + (acc_i + H_i - conv_i) P_INV_i]_{q_i} per q prime."""
    big_p = prod(p_primes)
    q = column(q_primes)
    half = column([(big_p // 2) % p for p in q_primes])
    p_inv = column([pow(big_p, -1, p) for p in q_primes])
    difference = (acc_q + half + q - conv_q) % q
    return (c_q + difference * p_inv) % q


def scale_exact(c, q, t):
    """Big-integer round(t c / q), half up, of centered integers c."""
    return np.array([(2 * t * int(v) + q) // (2 * q) for v in c], dtype=object)


def scale_band(c, q, t, band=2.0 ** -50):
    """Boolean mask of coefficients whose fraction of t c / q lies within band of one half."""
    limit = int(band * (1 << 64))
    out = np.zeros(len(c), dtype=bool)
    for index, v in enumerate(c):
        remainder = (t * int(v)) % q
        distance = abs(2 * remainder - q) << 63
        out[index] = distance <= limit * q
    return out
