"""Galois elements and automorphisms of Z_p[X] / (X^N + 1)."""

import numpy as np

OP_ROTATE = 3
OP_CONJ = 4
OP_GALOIS = 5


def signed32(word):
    """A descriptor word read as a 32-bit two's complement number."""
    word &= 0xFFFFFFFF
    return word - (1 << 32) if word >> 31 else word


def galois_valid(op, word, n):
    """Whether the GALOIS descriptor word is in range for the opcode."""
    if op == OP_ROTATE:
        return abs(signed32(word)) < n // 2
    if op == OP_GALOIS:
        return word % 2 == 1 and word < 2 * n
    return op == OP_CONJ


def galois_element(op, word, n):
    """g of a command: 5^s for ROTATE (s < 0 taken as N/2 + s), 2N - 1 for CONJ, the word for GALOIS."""
    if not galois_valid(op, word, n):
        raise ValueError(f"opcode {op} with GALOIS word {word:#x} is out of range at N = {n}")
    if op == OP_ROTATE:
        step = signed32(word)
        return pow(5, step if step >= 0 else n // 2 + step, 2 * n)
    if op == OP_CONJ:
        return 2 * n - 1
    return word


def galois_inverse(g, n):
    """h = g^-1 mod 2N."""
    return pow(g, -1, 2 * n)


def automorphism(limb, g, p):
    """sigma_g of one limb: out[r] = a[e], or -a[e - N] mod p when e >= N, with e = r h mod 2N."""
    a = np.asarray(limb, dtype=np.int64)
    n = len(a)
    h = galois_inverse(g, n)
    e = (np.arange(n, dtype=np.int64) * h) % (2 * n)
    low = e < n
    out = np.where(low, a[np.where(low, e, 0)], (p - a[np.where(low, 0, e - n)]) % p)
    return out.astype(np.int64)


def automorphism_direct(limb, g, p):
    """sigma_g by substitution: coefficient i goes to i g mod 2N, negated past N."""
    n = len(limb)
    out = [0] * n
    for i, value in enumerate(limb):
        k = i * g % (2 * n)
        out[k % n] = int(value) % p if k < n else (p - int(value)) % p
    return out


def step_word(step):
    """A signed ROTATE step as the 32-bit GALOIS word."""
    return step & 0xFFFFFFFF


def slot_rotation(g, n):
    """(s, swap) with g = 5^s or -5^s mod 2N: sigma_g rotates both slot rows left by s, then swaps them if swap."""
    if g % 2 == 0 or not 0 < g < 2 * n:
        raise ValueError(f"{g} is not a Galois element at N = {n}")
    power = 1
    for s in range(n // 2):
        if power == g:
            return s, False
        if power == 2 * n - g:
            return s, True
        power = power * 5 % (2 * n)
    raise ValueError(f"{g} is not a power of 5 up to sign mod {2 * n}")
