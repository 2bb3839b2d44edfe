#!/usr/bin/env python3
"""Pass plans, sample limbs and Galois elements for the sm_auto testbench."""

import argparse
import pathlib
import random
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

try:
    from smmodel.arith import find_primes
    from smmodel.galois import (OP_CONJ, OP_GALOIS, OP_ROTATE, automorphism,
                                automorphism_direct, galois_element, galois_inverse)
except ImportError as err:
    sys.exit(f"reference model not available ({err}), no vectors written")

SLOTS = 16
LOGN_MIN = 12

# pass flags, field 4 from bit 16
BACK_TO_BACK = 1 << 16
FILL = 1 << 17
MEASURE = 1 << 18

# abort and reset cases, field 5
NO_ABORT = 0
ABORT_FILL = 1
ABORT_DRAIN = 2
ABORT_ACCEPTED = 3
ABORT_SECOND = 4
RESET_DRAIN = 5
RESET_FILL = 6
ABORT_IDLE = 7

NO_LIMB = 0xFFFFFFFF


def word_hex(fields):
    """Eight 32-bit fields, field 0 in the low bits."""
    return "".join(f"{f & 0xFFFFFFFF:08x}" for f in reversed(fields))


def residue(rng, p):
    """A coefficient below p, with the edges of the range now and then."""
    pick = rng.random()
    if pick < 0.08:
        return 0
    if pick < 0.16:
        return p - 1
    if pick < 0.18:
        return 1
    return rng.randrange(p)


class Plan:
    def __init__(self, rng, logn_max):
        self.rng = rng
        self.logn_max = logn_max
        self.passes = []
        self.limbs = []
        self.primes = {}
        for logn in range(LOGN_MIN, logn_max + 1):
            self.primes[logn] = find_primes(logn, 3, "high") + find_primes(logn, 1, "low")

    def prime(self, logn):
        rng = self.rng
        high, low = self.primes[logn][:3], self.primes[logn][3]
        return low if rng.random() < 0.3 else rng.choice(high)

    def limb(self, logn, g, p):
        """Source and expected words of one sample pass, checked two ways."""
        rng = self.rng
        n = 1 << logn
        source = [residue(rng, p) for _ in range(n)]
        expected = automorphism(np.array(source, dtype=np.int64), g, p)
        direct = automorphism_direct(source, g, p)
        if [int(x) for x in expected] != direct:
            sys.exit(f"automorphism and automorphism_direct differ at N = {n}, g = {g}")
        index = len(self.limbs)
        words = [source[8 * w:8 * w + 8] for w in range(n // 8)]
        words += [[int(x) for x in expected[8 * w:8 * w + 8]] for w in range(n // 8)]
        self.limbs.extend(words)
        return index

    def add(self, logn, g, mode=0, flags=FILL, same=False, abort=NO_ABORT, count=0,
            sample=False, p=None):
        rng = self.rng
        n = 1 << logn
        p = self.prime(logn) if p is None else p
        h = galois_inverse(g, n)
        assert g * h % (2 * n) == 1 and h % 2 == 1 and h < 2 * n
        src = rng.randrange(SLOTS)
        dst = src if same else rng.choice([s for s in range(SLOTS) if s != src])
        if sample:
            flags |= FILL
        limb = self.limb(logn, g, p) if sample else NO_LIMB
        self.passes.append([logn, p, g, h, src | dst << 4 | mode << 8 | flags, abort, count, limb])

    def random_mode(self):
        pick = self.rng.random()
        if pick < 0.45:
            return 0
        if pick < 0.75:
            return 1
        if pick < 0.95:
            return 2
        return 3

    def random_flags(self):
        rng = self.rng
        flags = 0
        if rng.random() < 0.5:
            flags |= BACK_TO_BACK
        if rng.random() < 0.8:
            flags |= FILL
        return flags


def special_g(logn):
    n = 1 << logn
    return [1, 2 * n - 1, 5, pow(5, n // 2 - 1, 2 * n)]


def build_plan(rng, logn_max, every_g_logns, samples):
    plan = Plan(rng, logn_max)
    logns = list(range(LOGN_MIN, logn_max + 1))

    # isolated passes at full rate for the cycle counts
    for logn in logns:
        for g in special_g(logn)[:2]:
            plan.add(logn, g, flags=FILL | MEASURE, sample=logn == LOGN_MIN)

    # every odd g at the listed sizes, with a sample of larger N mixed in
    stream = []
    for logn in every_g_logns:
        if logn <= logn_max:
            odd = list(range(1, 2 << logn, 2))
            rng.shuffle(odd)
            stream += [(logn, g) for g in odd]
    for logn in logns:
        if logn in every_g_logns:
            continue
        picks = special_g(logn) + [2 * rng.randrange(1 << logn) + 1 for _ in range(12)]
        stream += [(logn, g) for g in picks]
    head = stream[:16]
    tail = stream[16:]
    rng.shuffle(tail)
    stream = head + tail

    sampled = set()
    for logn in logns:
        for g in special_g(logn):
            sampled.add((logn, g))
    extra = [item for item in stream if item not in sampled]
    for item in rng.sample(extra, min(len(extra), samples)):
        sampled.add(item)

    # abort and reset cases go in at fixed points of the stream
    cases = [ABORT_FILL] * 5 + [ABORT_DRAIN] * 5 + [ABORT_ACCEPTED, ABORT_SECOND] * 2
    cases += [RESET_DRAIN, RESET_FILL, ABORT_IDLE, ABORT_IDLE]
    rng.shuffle(cases)
    points = sorted(rng.sample(range(20, len(stream)), len(cases)))
    abort_at = dict(zip(points, cases))
    large_aborts = [ABORT_FILL, ABORT_DRAIN]

    for k, (logn, g) in enumerate(stream):
        words = 1 << (logn - 3)
        sample = (logn, g) in sampled
        if (logn, g) in sampled:
            sampled.discard((logn, g))
        flags = plan.random_flags()
        same = rng.random() < 0.25
        mode = plan.random_mode()
        abort = abort_at.get(k, NO_ABORT)
        if abort == NO_ABORT and logn > LOGN_MIN and large_aborts:
            abort = large_aborts.pop()
        count = 0
        if abort in (ABORT_FILL, RESET_FILL):
            count = rng.randrange(1, words)
        elif abort in (ABORT_DRAIN, RESET_DRAIN):
            count = rng.randrange(1, words)
        elif abort == ABORT_ACCEPTED:
            count = rng.randrange(0, 3)
        plan.add(logn, g, mode, flags, same, abort, count, sample)
    return plan


def galois_cases(rng, logn_max, step_samples, galois_samples):
    """(opcode, arg, logn) of every case, every ROTATE step at N = 2^12."""
    cases = []
    for logn in range(LOGN_MIN, logn_max + 1):
        n = 1 << logn
        if logn == LOGN_MIN:
            steps = list(range(-(n // 2 - 1), n // 2))
            rng.shuffle(steps)
        else:
            steps = [0, 1, -1, n // 2 - 1, -(n // 2 - 1)]
            steps += [rng.randrange(-(n // 2 - 1), n // 2) for _ in range(step_samples)]
        cases += [(OP_ROTATE, s & 0xFFFFFFFF, logn) for s in steps]
        cases += [(OP_CONJ, rng.getrandbits(32), logn) for _ in range(3)]
        odd = [1, 3, 5, 2 * n - 1, 2 * n - 3, n - 1, n + 1]
        odd += [2 * rng.randrange(n) + 1 for _ in range(galois_samples)]
        cases += [(OP_GALOIS, g, logn) for g in odd]
    rng.shuffle(cases)
    return cases


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--logn-max", type=int, default=14)
    ap.add_argument("--long", action="store_true", help="every odd g at 2^13 too, more samples")
    ap.add_argument("--out", required=True)
    args = ap.parse_args()

    rng = random.Random(args.seed)
    every_g = (12, 13) if args.long else (12,)
    plan = build_plan(rng, args.logn_max, every_g, 64 if args.long else 24)
    galois = galois_cases(rng, args.logn_max, 200 if args.long else 40, 200 if args.long else 40)

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "passes.hex", "w") as f:
        f.write(word_hex([len(plan.passes), len(galois), args.seed, args.logn_max, 0, 0, 0, 0]) + "\n")
        for fields in plan.passes:
            f.write(word_hex(fields) + "\n")
    with open(out / "limbs.hex", "w") as f:
        for words in plan.limbs:
            f.write(word_hex(words) + "\n")
    with open(out / "galois.hex", "w") as f:
        for op, arg, logn in galois:
            n = 1 << logn
            g = galois_element(op, arg, n)
            h = galois_inverse(g, n)
            f.write(word_hex([op, arg, logn, g, h, rng.randrange(4), 0, 0]) + "\n")
    print(f"{len(plan.passes)} passes, {len(plan.limbs)} limb words, {len(galois)} Galois cases")


if __name__ == "__main__":
    main()
