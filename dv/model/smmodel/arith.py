"""Modular arithmetic, prime search and the negacyclic NTT."""

from functools import lru_cache

import numpy as np

PRIME_LOW = 1 << 30
PRIME_HIGH = 1 << 31
MASK32 = (1 << 32) - 1


def is_prime(n):
    """Deterministic Miller-Rabin for n below 2^64."""
    if n < 2:
        return False
    small = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37)
    for p in small:
        if n % p == 0:
            return n == p
    d = n - 1
    s = 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for a in small:
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def find_primes(logn, count, side="high", skip=0):
    """Return count primes 2^30 < p < 2^31, p = 1 mod 2N, walking down ("high") or up ("low")."""
    step = 2 << logn
    if side == "high":
        candidate = PRIME_HIGH - step + 1
        step = -step
    elif side == "low":
        candidate = PRIME_LOW + 1
    else:
        raise ValueError(f"unknown prime side {side!r}")
    primes = []
    while len(primes) < count + skip:
        if not PRIME_LOW < candidate < PRIME_HIGH:
            raise ValueError(f"not enough primes for log2 N = {logn}")
        if is_prime(candidate):
            primes.append(candidate)
        candidate += step
    return primes[skip:]


def factorize(n):
    """Return the distinct prime factors of n by trial division."""
    factors = []
    d = 2
    while d * d <= n:
        if n % d == 0:
            factors.append(d)
            while n % d == 0:
                n //= d
        d += 1 if d == 2 else 2
    if n > 1:
        factors.append(n)
    return factors


@lru_cache(maxsize=None)
def primitive_root(p):
    """Return the smallest generator of the multiplicative group mod p."""
    factors = factorize(p - 1)
    g = 2
    while any(pow(g, (p - 1) // f, p) == 1 for f in factors):
        g += 1
    return g


def find_psi(p, logn):
    """Return psi = g^((p-1)/2N) mod p, g the smallest primitive root: a primitive 2N-th root."""
    two_n = 2 << logn
    if (p - 1) % two_n:
        raise ValueError(f"{p} is not 1 mod 2N")
    psi = pow(primitive_root(p), (p - 1) // two_n, p)
    assert pow(psi, two_n // 2, p) == p - 1
    return psi


def barrett_mu(p):
    """Return mu = floor(2^62 / p)."""
    return (1 << 62) // p


def barrett_mul(a, b, p, mu):
    """Barrett product a b mod p with the engine's 30/32-bit shifts, on ints or uint64 arrays."""
    if isinstance(a, np.ndarray) or isinstance(b, np.ndarray):
        a = np.asarray(a, dtype=np.uint64)
        b = np.asarray(b, dtype=np.uint64)
        x = a * b
        qhat = ((x >> np.uint64(30)) * np.uint64(mu)) >> np.uint64(32)
        r = x - qhat * np.uint64(p)
        r = np.where(r >= np.uint64(p), r - np.uint64(p), r)
        r = np.where(r >= np.uint64(p), r - np.uint64(p), r)
        return r
    x = a * b
    qhat = ((x >> 30) * mu) >> 32
    r = x - qhat * p
    assert 0 <= r < 3 * p
    while r >= p:
        r -= p
    return r


def bit_reverse(x, bits):
    """Return the bits-wide bit reversal of x."""
    return int(format(x, f"0{bits}b")[::-1], 2) if bits else 0


@lru_cache(maxsize=None)
def bit_reverse_table(logn):
    """Return brv(k) for k below N as an int64 array."""
    n = 1 << logn
    table = np.zeros(n, dtype=np.int64)
    for bit in range(logn):
        table |= ((np.arange(n) >> bit) & 1) << (logn - 1 - bit)
    return table


@lru_cache(maxsize=None)
def twiddles(p, root, logn):
    """Return root^brv(k) mod p for k below N as a uint64 array."""
    n = 1 << logn
    powers = np.zeros(n, dtype=np.uint64)
    value = 1
    for k in range(n):
        powers[k] = value
        value = value * root % p
    table = powers[bit_reverse_table(logn)]
    table.setflags(write=False)
    return table


def _log2(n):
    logn = n.bit_length() - 1
    if n != 1 << logn:
        raise ValueError("length must be a power of two")
    return logn


def ntt_forward(a, p, psi):
    """Negacyclic Cooley-Tukey NTT of the last axis, output in bit-reversed order."""
    a = np.array(a, dtype=np.uint64)
    n = a.shape[-1]
    table = twiddles(p, psi, _log2(n))
    pu = np.uint64(p)
    lead = a.shape[:-1]
    t = n
    m = 1
    while m < n:
        t //= 2
        view = a.reshape(lead + (m, 2, t))
        factor = table[m:2 * m].reshape(m, 1)
        upper = view[..., 0, :].copy()
        lower = view[..., 1, :] * factor % pu
        view[..., 0, :] = (upper + lower) % pu
        view[..., 1, :] = (upper + pu - lower) % pu
        m *= 2
    return a


def ntt_inverse(a, p, psi_inv, n_inv):
    """Gentleman-Sande inverse NTT of the last axis with the final N^-1 scaling."""
    a = np.array(a, dtype=np.uint64)
    n = a.shape[-1]
    table = twiddles(p, psi_inv, _log2(n))
    pu = np.uint64(p)
    lead = a.shape[:-1]
    t = 1
    m = n
    while m > 1:
        h = m // 2
        view = a.reshape(lead + (h, 2, t))
        factor = table[h:2 * h].reshape(h, 1)
        upper = view[..., 0, :].copy()
        lower = view[..., 1, :].copy()
        view[..., 0, :] = (upper + lower) % pu
        view[..., 1, :] = (upper + pu - lower) * factor % pu
        t *= 2
        m = h
    return a * np.uint64(n_inv) % pu


def ntt_limbs(limbs, primes, psis):
    """Forward NTT of each limb of a (L, N) array with its own prime."""
    return np.stack([ntt_forward(limb, p, psi) for limb, p, psi in zip(limbs, primes, psis)])


def intt_limbs(limbs, primes, psis):
    """Inverse NTT of each limb of a (L, N) array with its own prime."""
    n = limbs.shape[-1]
    return np.stack([ntt_inverse(limb, p, pow(psi, -1, p), pow(n, -1, p))
                     for limb, p, psi in zip(limbs, primes, psis)])


def column(primes):
    """Return the primes as a uint64 column vector for broadcasting over (L, N)."""
    return np.array(primes, dtype=np.uint64).reshape(-1, 1)
