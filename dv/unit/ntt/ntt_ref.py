#!/usr/bin/env python3
"""Reference NTT passes and test vectors for the sm_ntt unit bench."""

import argparse
import os
import random
import sys

MASK32 = (1 << 32) - 1


def is_prime(n):
    if n < 2:
        return False
    for q in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % q == 0:
            return n == q
    d = n - 1
    r = 0
    while d % 2 == 0:
        d //= 2
        r += 1
    for a in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(r - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def primes_near(logn_max, high, count):
    """Primes with p = 1 mod 2^(logn_max+1), walking down from 2^31 or up from 2^30."""
    step = 2 << logn_max
    if high:
        cand = (1 << 31) - step + 1
    else:
        cand = (1 << 30) + step + 1
    found = []
    while len(found) < count:
        assert (1 << 30) < cand < (1 << 31)
        if is_prime(cand):
            found.append(cand)
        cand += -step if high else step
    return found


def factors(n):
    out = []
    d = 2
    while d * d <= n:
        if n % d == 0:
            out.append(d)
            while n % d == 0:
                n //= d
        d += 1
    if n > 1:
        out.append(n)
    return out


def root_of_unity(p, order):
    """A primitive root of unity of the given power-of-two order."""
    fs = factors(p - 1)
    g = 2
    while any(pow(g, (p - 1) // f, p) == 1 for f in fs):
        g += 1
    w = pow(g, (p - 1) // order, p)
    assert pow(w, order // 2, p) == p - 1
    return w


def brv(x, bits):
    y = 0
    for _ in range(bits):
        y = (y << 1) | (x & 1)
        x >>= 1
    return y


def barrett(a, b, p, mu):
    """Barrett product as written in the interface specification."""
    x = a * b
    qhat = ((x >> 30) * mu) >> 32
    r = x - qhat * p
    assert 0 <= r < 3 * p
    while r >= p:
        r -= p
    return r


def ntt_forward(a, p, psi, logn):
    n = 1 << logn
    a = list(a)
    t = n
    m = 1
    while m < n:
        t //= 2
        for i in range(m):
            s = pow(psi, brv(m + i, logn), p)
            for j in range(2 * i * t, 2 * i * t + t):
                u = a[j]
                v = a[j + t] * s % p
                a[j] = (u + v) % p
                a[j + t] = (u - v) % p
        m *= 2
    return a


def ntt_inverse(a, p, psi_inv, n_inv, logn):
    n = 1 << logn
    a = list(a)
    t = 1
    m = n
    while m >= 2:
        h = m // 2
        for i in range(h):
            s = pow(psi_inv, brv(h + i, logn), p)
            for j in range(2 * i * t, 2 * i * t + t):
                u = a[j]
                v = a[j + t]
                a[j] = (u + v) % p
                a[j + t] = (u - v) * s % p
        t *= 2
        m //= 2
    return [x * n_inv % p for x in a]


def self_check(rng):
    """Small-size check that the two transforms invert and match a direct evaluation."""
    logn = 4
    n = 1 << logn
    p = primes_near(logn, True, 1)[0]
    psi = root_of_unity(p, 2 * n)
    psi_inv = pow(psi, p - 2, p)
    x = [rng.randrange(p) for _ in range(n)]
    y = ntt_forward(x, p, psi, logn)
    for k in range(n):
        e = 2 * brv(k, logn) + 1
        assert y[k] == sum(x[j] * pow(psi, e * j, p) for j in range(n)) % p
    assert ntt_inverse(y, p, psi_inv, pow(n, p - 2, p), logn) == x
    mu = (1 << 62) // p
    for _ in range(1000):
        a = rng.randrange(p)
        b = rng.randrange(p)
        assert barrett(a, b, p, mu) == a * b % p


def project_model():
    """The project model's transforms."""
    root = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", "model"))
    sys.path.insert(0, root)
    try:
        from smmodel import arith
    except ImportError as err:
        sys.exit(f"project model not available ({err}), the cross-check can't run")
    return arith


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--logn-max", type=int, required=True)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--out", required=True)
    args = ap.parse_args()

    rng = random.Random(args.seed)
    self_check(rng)

    lmax = args.logn_max
    nmax = 1 << lmax
    slots = 16
    high = primes_near(lmax, True, 2)
    low = primes_near(lmax, False, 2)
    # every data slot keeps one prime, so its content stays a valid input
    slot_prime = {}
    for s in range(14):
        slot_prime[s] = (high + low)[s % 4]

    mem = [[0] * nmax for _ in range(slots)]
    for s in range(14):
        mem[s] = [rng.randrange(slot_prime[s]) for _ in range(nmax)]
    init = [list(row) for row in mem]

    # pass list: (slot, inverse, logn, abort)
    plan = []
    for logn in range(12, lmax + 1):
        plan += [(0, 0, logn, 0), (3, 0, logn, 0), (0, 1, logn, 0), (3, 1, logn, 0)]
        plan += [(7, 0, logn, 0), (7, 1, logn, 0), (9, 1, logn, 0), (9, 0, logn, 0)]
        plan += [(2, 0, logn, 0), (13, 0, logn, 0), (2, 1, logn, 0), (13, 1, logn, 0)]
    plan += [(5, 0, lmax, 0), (6, 1, 12, 0), (5, 1, lmax, 0), (6, 0, 12, 0)]
    # sizes below the supported range, where a stage reads for fewer cycles
    # than the twiddle warm-up, back to back and next to full-size passes
    for logn in range(5, 12):
        plan += [(1, 0, logn, 0), (8, 0, logn, 0), (1, 1, logn, 0), (8, 1, logn, 0)]
    plan += [(10, 0, lmax, 0), (10, 1, 5, 0), (12, 0, 6, 0), (10, 0, 5, 0), (12, 1, 6, 0)]
    plan += [(10, 1, lmax, 0)]
    # random tail: any data slot, size and direction, sometimes the same slot twice
    for _ in range(10):
        slot = rng.choice([0, 1, 2, 3, 8, 9, 10, 12, 13])
        plan.append((slot, rng.randrange(2), rng.randrange(12, lmax + 1), 0))
        if rng.randrange(3) == 0:
            plan.append((slot, rng.randrange(2), rng.randrange(12, lmax + 1), 0))
    plan += [(11, 0, lmax, 1), (4, 0, lmax, 0), (4, 1, lmax, 0)]

    model = project_model()
    agreed = 0

    dirty = set()
    pass_words = []
    expect = []
    for slot, inverse, logn, abort in plan:
        n = 1 << logn
        p = slot_prime[slot]
        mu = (1 << 62) // p
        psi = root_of_unity(p, 2 * n)
        psi_inv = pow(psi, p - 2, p)
        n_inv = pow(n, p - 2, p)
        root = psi_inv if inverse else psi
        pass_words.append([slot, inverse, logn, p, mu, root, n_inv, abort])
        if abort:
            dirty.add(slot)
            expect.append(list(mem[slot]))
            continue
        head = mem[slot][:n]
        if inverse:
            out = ntt_inverse(head, p, psi_inv, n_inv, logn)
        else:
            out = ntt_forward(head, p, psi, logn)
        if inverse:
            other = model.ntt_inverse(head, p, psi_inv, n_inv)
        else:
            other = model.ntt_forward(head, p, psi)
        if [int(v) for v in other] != out:
            raise SystemExit(f"reference and project model differ on pass {len(expect)}")
        agreed += 1
        mem[slot] = out + mem[slot][n:]
        expect.append(list(mem[slot]))

    print(f"project model agrees on {agreed} transforms")

    with open(f"{args.out}/passes.mem", "w") as f:
        for words in pass_words:
            for w in words:
                f.write(f"{w & MASK32:08x}\n")
    with open(f"{args.out}/init.mem", "w") as f:
        for row in init:
            for v in row:
                f.write(f"{v:08x}\n")
    with open(f"{args.out}/expect.mem", "w") as f:
        for row in expect:
            for v in row:
                f.write(f"{v:08x}\n")
    with open(f"{args.out}/final.mem", "w") as f:
        for row in mem:
            for v in row:
                f.write(f"{v:08x}\n")
    with open(f"{args.out}/count.txt", "w") as f:
        mask = sum(1 << s for s in range(16) if s not in dirty and s < 14)
        f.write(f"{len(plan)} {mask}\n")


if __name__ == "__main__":
    main()
