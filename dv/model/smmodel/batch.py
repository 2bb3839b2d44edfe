"""Batch encoding: N plaintext slots in two rows of N/2 at a prime t = 1 mod 2N."""

from functools import lru_cache

import numpy as np

from .arith import bit_reverse_table, find_psi, ntt_forward, ntt_inverse
from .galois import slot_rotation

PLAIN_T = 65537


@lru_cache(maxsize=None)
def slot_order(logn):
    """NTT output index of every slot: row 0 then row 1, N/2 slots each.

    The forward NTT leaves a(psi^(2 brv(j) + 1)) at index j, and slot i of row
    0 is the value at psi^(5^i), of row 1 at psi^(-5^i).
    """
    n = 1 << logn
    brv = bit_reverse_table(logn)
    order = np.zeros(n, dtype=np.int64)
    power = 1
    for i in range(n // 2):
        for row, exponent in ((0, power), (1, 2 * n - power)):
            order[row * (n // 2) + i] = brv[(exponent - 1) // 2]
        power = power * 5 % (2 * n)
    order.setflags(write=False)
    return order


def plain_psi(t, logn):
    """The fixed primitive 2N-th root of unity mod t that defines the slots."""
    return find_psi(t, logn)


def decode(poly, t=PLAIN_T):
    """Slot values of a plaintext polynomial (N coefficients mod t)."""
    poly = np.asarray(poly, dtype=np.int64) % t
    logn = len(poly).bit_length() - 1
    values = ntt_forward(poly.astype(np.uint64), t, plain_psi(t, logn))
    return values[slot_order(logn)].astype(np.int64)


def encode(slots, t=PLAIN_T):
    """Plaintext polynomial whose slots are the given N values mod t."""
    slots = np.asarray(slots, dtype=np.int64) % t
    n = len(slots)
    logn = n.bit_length() - 1
    psi = plain_psi(t, logn)
    values = np.zeros(n, dtype=np.uint64)
    values[slot_order(logn)] = slots.astype(np.uint64)
    poly = ntt_inverse(values, t, pow(psi, -1, t), pow(n, -1, t))
    return poly.astype(np.int64)


def rotate_slots(slots, g):
    """Slots after sigma_g: rows rotated left by s, then swapped for g = -5^s."""
    slots = np.asarray(slots, dtype=np.int64)
    n = len(slots)
    step, swap = slot_rotation(g, n)
    rows = slots.reshape(2, n // 2)
    rows = np.roll(rows, -step, axis=1)
    if swap:
        rows = rows[::-1]
    return rows.reshape(n).copy()
