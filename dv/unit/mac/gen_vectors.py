#!/usr/bin/env python3
"""Random sm_mac passes and the scratchpad images they must leave behind."""

import argparse
import random

TENSOR, KEYIP, FINISH = 0, 1, 2
SLOTS = 16
COEFS = 8


def is_prime(n):
    """Deterministic Miller-Rabin for n below 2^64."""
    if n < 2:
        return False
    bases = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37)
    for b in bases:
        if n % b == 0:
            return n == b
    d, r = n - 1, 0
    while d % 2 == 0:
        d //= 2
        r += 1
    for b in bases:
        x = pow(b, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(r - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def primes(count, high, step=1 << 15):
    """Primes p = 1 mod step walking down from 2^31 (high) or up from 2^30."""
    found = []
    candidate = (1 << 31) - step + 1 if high else (1 << 30) + 1
    while len(found) < count:
        if is_prime(candidate):
            found.append(candidate)
        candidate += -step if high else step
    return found


def residue(rng, p):
    """A residue below p, with the edges of the range now and then."""
    pick = rng.random()
    if pick < 0.04:
        return 0
    if pick < 0.08:
        return p - 1
    if pick < 0.10:
        return 1
    return rng.randrange(p)


def word_hex(coefs):
    return "".join(f"{c:08x}" for c in reversed(coefs))


class Chain:
    """Passes on one limb-sized image under one prime."""

    def __init__(self, rng, logn, p, ready_mode):
        self.rng = rng
        self.logn = logn
        self.words = 1 << (logn - 3)
        self.p = p
        self.ready_mode = ready_mode
        self.image = [[[residue(rng, p) for _ in range(COEFS)] for _ in range(self.words)]
                      for _ in range(SLOTS)]
        self.initial = [[list(w) for w in slot] for slot in self.image]
        self.passes = []

    def run(self, op, slots, ndig=1, acc_in=0, abort_delay=None, skip_c=0):
        rng, p, img = self.rng, self.p, self.image
        half_p = residue(rng, p)
        p_inv = residue(rng, p)
        reads, writes = set(), set()
        for w in range(self.words):
            for c in range(COEFS):
                if op == TENSOR:
                    a0, a1, b0, b1 = (img[slots[i]][w][c] for i in range(4))
                    c0 = a0 * b0 % p
                    c2 = a1 * b1 % p
                    c1 = ((a0 + a1) * (b0 + b1) - c0 - c2) % p
                    img[slots[4]][w][c] = c0
                    img[slots[5]][w][c] = c1
                    img[slots[6]][w][c] = c2
                elif op == KEYIP:
                    acc = [0, 0]
                    for m in range(2):
                        if acc_in:
                            acc[m] = img[slots[6 + m]][w][c]
                        for d in range(ndig):
                            acc[m] += img[slots[3 * d]][w][c] * img[slots[3 * d + 1 + m]][w][c]
                    img[slots[6]][w][c] = acc[0] % p
                    img[slots[7]][w][c] = acc[1] % p
                else:
                    acc, conv, cprime = (img[slots[i]][w][c] for i in range(3))
                    if skip_c:
                        cprime = 0
                    img[slots[3]][w][c] = (cprime + (acc + half_p - conv) * p_inv) % p
        if op == TENSOR:
            reads, writes = set(slots[:4]), set(slots[4:7])
        elif op == KEYIP:
            reads = {slots[3 * d + i] for d in range(ndig) for i in range(3)}
            if acc_in:
                reads |= {slots[6], slots[7]}
            writes = {slots[6], slots[7]}
        else:
            reads, writes = set(slots[:2 if skip_c else 3]), {slots[3]}
        self.passes.append({
            "op": op, "slots": slots, "ndig": ndig, "acc_in": acc_in, "skip_c": skip_c,
            "half_p": half_p, "p_inv": p_inv, "reads": reads, "writes": writes,
            "abort": abort_delay is not None, "abort_delay": abort_delay or 0,
            "image": [[list(w) for w in slot] for slot in img],
        })

    def random_pass(self, abort_rate, ops, skip_rng):
        rng = self.rng
        skip_c = 0
        op = rng.choice(ops)
        order = rng.sample(range(SLOTS), SLOTS)
        if op == KEYIP:
            slots = order[:8]
            ndig = rng.choice((1, 2))
            acc_in = rng.choice((0, 1))
        elif op == TENSOR:
            slots = order[:4] + rng.sample(range(SLOTS), 3) + [0]
            ndig, acc_in = 1, 0
        else:
            slots = order[:4] + [rng.randrange(SLOTS) for _ in range(4)]
            ndig, acc_in = 1, 0
            skip_c = int(skip_rng.random() < 0.4)
        delay = None
        if rng.random() < abort_rate:
            delay = rng.randrange(2, 4 * self.words + 8)
        self.run(op, slots, ndig, acc_in, delay, skip_c)

    def lines(self, mu):
        out = [word_hex([self.logn, len(self.passes), self.ready_mode, self.p, 0, 0, 0, 0])]
        out += [word_hex(w) for slot in self.initial for w in slot]
        previous = None
        for ps in self.passes:
            independent = previous is not None and not (
                ps["reads"] & previous["writes"] or ps["writes"] & previous["reads"]
                or ps["writes"] & previous["writes"])
            flags = (ps["op"] | ps["ndig"] << 4 | ps["acc_in"] << 8 |
                     int(independent) << 12 | int(ps["abort"]) << 16 | ps["skip_c"] << 20)
            nibbles = sum(s << (4 * i) for i, s in enumerate(ps["slots"]))
            out.append(word_hex([flags, nibbles, self.p, mu, ps["half_p"], ps["p_inv"],
                                 ps["abort_delay"], self.logn]))
            out += [word_hex(w) for slot in ps["image"] for w in slot]
            previous = ps
        return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--chains", type=int, default=24)
    parser.add_argument("--out", required=True)
    parser.add_argument("--ops", default="0,1,2", help="operations of the random chains")
    parser.add_argument("--no-tensor", action="store_true",
                        help="leave TENSOR out of the directed chains too, for the rotation build")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    # FINISH without c' draws from a generator of its own, so the other
    # chains keep the values they had before it existed
    skip_rng = random.Random(args.seed * 1000003 + 11)
    ops = [int(op) for op in args.ops.split(",")]
    pool = primes(3, high=True) + primes(3, high=False)
    chains = []

    # full-rate chain at N = 2^12 for the throughput figures
    tensor = not args.no_tensor
    chain = Chain(rng, 12, rng.choice(pool), 0)
    if tensor:
        chain.run(TENSOR, [0, 2, 4, 6, 1, 3, 5, 7])
    chain.run(KEYIP, [8, 10, 12, 9, 11, 13, 0, 2], ndig=2, acc_in=0)
    chain.run(KEYIP, [9, 11, 13, 8, 10, 12, 0, 2], ndig=2, acc_in=1)
    chain.run(KEYIP, [9, 11, 13, 8, 10, 12, 0, 2], ndig=1, acc_in=0)
    chain.run(KEYIP, [9, 11, 13, 8, 10, 12, 0, 2], ndig=1, acc_in=1)
    chain.run(FINISH, [0, 4, 6, 8, 0, 0, 0, 0])
    chains.append(chain)

    # the edges of both prime ranges with every operand at p - 1
    for p in (pool[0], pool[3]):
        chain = Chain(rng, 4, p, 1)
        chain.image = [[[p - 1] * COEFS for _ in range(chain.words)] for _ in range(SLOTS)]
        chain.initial = [[list(w) for w in slot] for slot in chain.image]
        chain.run(KEYIP, [0, 2, 4, 6, 8, 10, 12, 14], ndig=2, acc_in=1)
        if tensor:
            chain.run(TENSOR, [1, 3, 5, 7, 3, 5, 7, 0])
        chain.run(FINISH, [9, 11, 13, 15, 0, 0, 0, 0])
        chains.append(chain)

    for index in range(args.chains):
        logn = rng.choice((3, 4, 5, 6, 7))
        chain = Chain(rng, logn, rng.choice(pool), rng.randrange(4))
        for _ in range(rng.randrange(4, 10)):
            chain.random_pass(0.25 if index % 3 == 2 else 0.0, ops, skip_rng)
        chains.append(chain)

    # key switching of one limb as the rotation engine ends it: FINISH of
    # acc0 adds c', FINISH of acc1 adds nothing, and the c' slot is read by
    # neither the second FINISH nor anything after it
    for p, logn, mode in ((pool[0], 5, 0), (pool[4], 4, 3)):
        chain = Chain(rng, logn, p, mode)
        chain.run(KEYIP, [0, 1, 2, 3, 4, 5, 6, 7], ndig=2, acc_in=0)
        chain.run(FINISH, [6, 8, 9, 10, 0, 0, 0, 0])
        chain.run(FINISH, [7, 11, 9, 12, 0, 0, 0, 0], skip_c=1)
        chain.run(FINISH, [7, 11, 13, 14, 0, 0, 0, 0], skip_c=1, abort_delay=3)
        chain.run(FINISH, [6, 8, 9, 15, 0, 0, 0, 0])
        chains.append(chain)

    lines = [word_hex([len(chains), 0, 0, 0, 0, 0, 0, 0])]
    for chain in chains:
        lines += chain.lines((1 << 62) // chain.p)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
