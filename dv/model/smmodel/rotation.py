"""The rotation engine: Galois keys, ROTATE, CONJ and GALOIS, and its workspace."""

import numpy as np

from .bfv import SetView, key_switch, switching_key
from .galois import automorphism
from .layout import prime_entry_words, rotation_blocks
from .rns import small_to_rns


def galois_key(ps, secret, g, rng):
    """Key that switches from sigma_g(s) to s, with the layout of the relinearization key."""
    primes = ps.q_primes + ps.p_primes
    s = small_to_rns(secret, primes)
    source = np.stack([automorphism(limb, g, p) for limb, p in zip(s, primes)])
    return switching_key(ps, secret, source.astype(np.uint64), rng)


def rotation_view(ps):
    """The SetView of a rotation set, built from the parameter set instead of the registers."""
    entry_words = {}
    for entries, primes, role in ((ps.q_entries, ps.q_primes, "q"),
                                  (ps.p_entries, ps.p_primes, "p")):
        for e, p in zip(entries, primes):
            entry_words[e] = prime_entry_words(p, ps.logn, ps.psi(p), ps.big_p, role)
    return SetView(ps.logn, ps.l, 0, ps.dnum, ps.t, ps.q_entry, 0, ps.p_entry, entry_words,
                   rotation_blocks(ps))


def rotate(view, g, ct, key, check=False):
    """(sigma_g(c0) + ks0, ks1) with (ks0, ks1) the key switching of sigma_g(c1)."""
    primes = view.q_primes
    trace = {}
    moved = [np.stack([automorphism(limb, g, p) for limb, p in zip(poly, primes)])
             .astype(np.uint64) for poly in ct]
    trace["AC1"] = moved[1]
    trace["AC0"] = moved[0]
    zero = np.zeros_like(moved[0])
    out = key_switch(view, moved[1], key, [moved[0], zero], trace, check)
    return out, trace


def workspace_limbs(ps):
    """Workspace regions of the rotation engine as (name, first limb, limb count)."""
    l, alpha, dnum = ps.l, ps.alpha, ps.dnum
    sizes = [("AC1", l), ("AC0", l), ("EXT", dnum * (l + alpha)), ("ACCP", 2 * alpha),
             ("CONV", 2 * l)]
    regions = []
    first = 0
    for name, count in sizes:
        regions.append((name, first, count))
        first += count
    return regions


def workspace_bytes(ps):
    """(4 l + dnum (l + alpha) + 2 alpha) LB."""
    name, first, count = workspace_limbs(ps)[-1]
    return (first + count) * 4 * ps.n
