#!/usr/bin/env python3
"""Vectors for the sm_bconv unit testbench, from the conversion formulas with Python integers."""

import argparse
import os
import random
from math import prod

LOGN = 12
N = 1 << LOGN
LB = 4 * N
WORD_BYTES = 32
MEM_BASE = 0x10_0000
CONST_WORDS = 8192
MEM_END = MEM_BASE + (1 << 18) * WORD_BYTES
TABLE_ENTRIES = 32
POISON = 0xDEADBEEF

KIND_LIFT = 0
KIND_SCALE_A = 1
KIND_SCALE_B = 2
KIND_PCONV = 3
KIND_MODUP = 4


def set_logn(logn):
    global LOGN, N, LB
    LOGN = logn
    N = 1 << logn
    LB = 4 * N


def is_prime(n):
    if n < 2:
        return False
    for p in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % p == 0:
            return n == p
    d, s = n - 1, 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for a in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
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


def primes_high(count, skip=0):
    """Primes p = 1 mod 2N walking down from 2^31."""
    step = 2 * N
    c = (1 << 31) - step + 1
    out = []
    while len(out) < count + skip:
        if is_prime(c):
            out.append(c)
        c -= step
    return out[skip:]


def primes_low(count, skip=0):
    """Primes p = 1 mod 2N walking up from 2^30."""
    step = 2 * N
    c = (1 << 30) + 1
    out = []
    while len(out) < count + skip:
        if is_prime(c):
            out.append(c)
        c += step
    return out[skip:]


# conversion formulas

def conv_block(inp, outp):
    big = prod(inp)
    pre = [pow(big // x % x, -1, x) for x in inp]
    frac = [(1 << 96) // x for x in inp]
    cm = [big % y for y in outp]
    mm = [[(big // x) % y for x in inp] for y in outp]
    return pre, frac, cm, mm


def scale_block(qp, bp, t):
    qbig = prod(qp)
    bbig = prod(bp)
    full = qbig * bbig
    frac, wrow = [], []
    for qi in qp:
        g = pow(full // qi % qi, -1, qi)
        w, rem = divmod(t * bbig * g, qi)
        frac.append((rem << 96) // qi)
        wrow.append(w)
    lam = []
    for b in bp:
        h = pow(full // b % b, -1, b)
        lam.append(t * (bbig // b) * h % b)
    mm = [[w % b for w in wrow] for b in bp]
    return [0] * len(qp), frac, lam, mm


def block_words(in_entries, out_entries, pre, frac, cm, mm):
    n, n2 = len(in_entries), len(out_entries)
    words = [0] * 16
    words[0] = n | (n2 << 8)
    for j, e in enumerate(in_entries):
        words[1 + j // 4] |= e << (8 * (j % 4))
    for m, e in enumerate(out_entries):
        words[5 + m // 4] |= e << (8 * (m % 4))
    for j in range(n):
        f = frac[j]
        words += [pre[j], f & 0xFFFFFFFF, (f >> 32) & 0xFFFFFFFF, f >> 64]
    for m in range(n2):
        words.append(cm[m])
        words += mm[m]
    assert len(words) == 16 + 4 * n + n2 * (n + 1)
    assert all(0 <= w < (1 << 32) for w in words)
    return words


def convert(u, inp, outp, pre, frac, cm, mm, floor_mode):
    """One coefficient through the specification's conversion."""
    y = [u[j] * pre[j] % x for j, x in enumerate(inp)]
    s = sum((y[j] * frac[j]) >> 32 for j in range(len(inp)))
    v = (s >> 64) if floor_mode else ((s + (1 << 63)) >> 64)
    return [(sum(y[j] * mm[m][j] for j in range(len(inp))) - v * cm[m]) % ym
            for m, ym in enumerate(outp)]


def scale(xq, xb, qp, bp, frac, lam, mm):
    s = sum((xq[i] * frac[i]) >> 32 for i in range(len(qp)))
    r = (s + (1 << 63)) >> 64
    return [(sum(xq[i] * mm[m][i] for i in range(len(qp))) + xb[m] * lam[m] + r) % b
            for m, b in enumerate(bp)]


def crt(res, primes):
    big = prod(primes)
    total = 0
    for r, p in zip(res, primes):
        c = big // p
        total += r * pow(c, -1, p) * c
    return total % big


class Scenario:
    def __init__(self, name, rng):
        self.name = name
        self.rng = rng
        self.const = [0] * CONST_WORDS
        self.const_top = 64
        self.table = [(0, 0, 0)] * TABLE_ENTRIES
        self.mem = {}
        self.exp = {}
        self.passes = []
        self.next_addr = MEM_BASE
        self.notes = []

    def add_block(self, words):
        base = self.const_top
        self.const[base:base + len(words)] = words
        self.const_top += len(words)
        assert self.const_top < CONST_WORDS
        return base

    def add_dir(self, base, words):
        self.const[base:base + len(words)] = words

    def alloc(self, limbs):
        addr = self.next_addr
        self.next_addr += limbs * LB
        assert self.next_addr <= MEM_END, "past the end of the bench memory"
        return addr

    def put_limbs(self, addr, limbs):
        for i, limb in enumerate(limbs):
            assert len(limb) == N
            for w in range(N // 8):
                value = 0
                for c in range(8):
                    value |= limb[8 * w + c] << (32 * c)
                self.mem[(addr + i * LB) // WORD_BYTES + w] = value

    def expect_limbs(self, addr, limbs):
        self.put_limbs(addr, [[POISON] * N] * len(limbs))
        for i, limb in enumerate(limbs):
            for w in range(N // 8):
                value = 0
                for c in range(8):
                    value |= limb[8 * w + c] << (32 * c)
                self.exp[(addr + i * LB) // WORD_BYTES + w] = value

    def add_pass(self, kind, digit, dirbase, inputs, outputs, abort=0, mode=0):
        in_addr = self.alloc(len(inputs))
        out_addr = self.alloc(len(outputs))
        self.put_limbs(in_addr, inputs)
        self.expect_limbs(out_addr, outputs)
        self.passes.append((kind, digit, dirbase, LOGN, in_addr, out_addr,
                            len(inputs), len(outputs), abort, mode))
        return in_addr, out_addr

    def repeat_pass(self, index, abort=0, mode=0, dropped=False):
        kind, digit, dirbase, logn, in_addr, out_addr, n_in, n_out, _, _ = self.passes[index]
        if dropped:
            # never compared, so it may write over the area of the first run
            self.passes.append((kind, digit, dirbase, logn, in_addr, out_addr, n_in, n_out,
                                abort, mode))
            return
        new_out = self.alloc(n_out)
        for i in range(n_out * LB // WORD_BYTES):
            self.mem[new_out // WORD_BYTES + i] = self.mem[out_addr // WORD_BYTES + i]
            self.exp[new_out // WORD_BYTES + i] = self.exp[out_addr // WORD_BYTES + i]
        self.passes.append((kind, digit, dirbase, logn, in_addr, new_out, n_in, n_out, abort, mode))

    def write(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        with open(os.path.join(outdir, "const.hex"), "w") as f:
            f.write("".join(f"{w:08x}\n" for w in self.const))
        with open(os.path.join(outdir, "table.hex"), "w") as f:
            for p, mu, half in self.table:
                f.write(f"{p:08x}\n{mu:08x}\n{half:08x}\n")
        for fname, image in (("mem.hex", self.mem), ("exp.hex", self.exp)):
            with open(os.path.join(outdir, fname), "w") as f:
                last = None
                for addr in sorted(image):
                    if addr != last:
                        f.write(f"@{addr - MEM_BASE // WORD_BYTES:x}\n")
                    f.write(f"{image[addr]:064x}\n")
                    last = addr + 1
        with open(os.path.join(outdir, "passes.txt"), "w") as f:
            for p in self.passes:
                f.write(" ".join(f"{v:x}" for v in p) + "\n")
        with open(os.path.join(outdir, "notes.txt"), "w") as f:
            f.write("\n".join(self.notes) + "\n")


def residues(values, primes):
    return [[v % p for v in values] for p in primes]


def transpose(limbs):
    return [list(col) for col in zip(*limbs)]


def digits_of(l, dnum):
    size, extra = divmod(l, dnum)
    digits = []
    first = 0
    for d in range(dnum):
        count = size + (1 if d < extra else 0)
        digits.append(list(range(first, first + count)))
        first += count
    return digits


def build(name, l, k, dnum, rng, aborts, logn=12, short=False, extra_dnums=(), late=()):
    set_logn(logn)
    sc = Scenario(name, rng)
    alpha = -(-l // dnum)
    highs = primes_high(24)
    lows = primes_low(24)
    # q and B mix the primes right below 2^31 with the smallest above 2^30
    qp = (highs[:(l + 1) // 2] + lows[:l // 2])[:l]
    bp = highs[(l + 1) // 2:(l + 1) // 2 + (k + 1) // 2] + lows[l // 2:l // 2 + k // 2]
    # a pool of eight P primes, the set's P is the first alpha of them
    pool = highs[12:20]
    pp = pool[:alpha]
    allp = qp + bp + pool
    assert len(set(allp)) == len(allp)
    qe = list(range(l))
    be = list(range(l, l + k))
    poole = list(range(l + k, l + k + len(pool)))
    pe = poole[:alpha]
    pbig = prod(pp)
    for e, p in zip(qe + be + poole, allp):
        sc.table[e] = (p, (1 << 62) // p, (pbig // 2) % p)
    qbig = prod(qp)
    bbig = prod(bp)
    assert bbig >= (1 << 8) * ((1 << 17) + 1) * N * qbig, "k too small"

    digits = digits_of(l, dnum)

    blocks = {}

    def cblock(ine, oute):
        inp = [sc.table[e][0] for e in ine]
        outp = [sc.table[e][0] for e in oute]
        consts = conv_block(inp, outp)
        return sc.add_block(block_words(ine, oute, *consts)), consts

    blocks["lift"] = cblock(qe, be)
    blocks["scale_b"] = cblock(be, qe)
    blocks["pconv"] = cblock(pe, qe)
    blocks["modup"] = [cblock([qe[i] for i in dg], qe + pe) for dg in digits]
    scale_blocks = {}
    for t in (2, (1 << 17) + 1):
        consts = scale_block(qp, bp, t)
        scale_blocks[t] = (sc.add_block(block_words(qe, be, *consts)), consts)

    dirs = {}
    dbase = 0
    for t in (2, (1 << 17) + 1):
        words = [blocks["lift"][0], scale_blocks[t][0], blocks["scale_b"][0],
                 blocks["pconv"][0]] + [b[0] for b in blocks["modup"]]
        sc.add_dir(dbase, words)
        dirs[t] = dbase
        dbase += 16
    # other digit counts, with the MODUP blocks of their own directory
    modup_sets = [(dnum, digits, pp, blocks["modup"], dirs[2], list(range(dnum)))]
    for dx in extra_dnums:
        dgx = digits_of(l, dx)
        ppx = pool[:-(-l // dx)]
        pex = poole[:len(ppx)]
        mbx = [cblock([qe[i] for i in dg], qe + pex) for dg in dgx]
        words = [blocks["lift"][0], scale_blocks[2][0], blocks["scale_b"][0],
                 blocks["pconv"][0]] + [b[0] for b in mbx]
        sc.add_dir(dbase, words)
        picks = sorted({0, dx - 1})
        modup_sets.append((dx, [dgx[d] for d in picks], ppx, [mbx[d] for d in picks], dbase,
                           picks))
        dbase += 16

    # LIFT: special coefficients mixed with random ones
    special = [0, 1, qbig - 1, qbig // 2, qbig // 2 + 1, qbig // 2 - 1, qbig // 2 + 2,
               (qbig - 1) // 2, (qbig + 1) // 2, 2, qbig - 2]
    coeffs = [rng.randrange(qbig) for _ in range(N)]
    for i, v in enumerate(special):
        for pos in (i, N // 2 + 37 * i + 5, N - 1 - i):
            coeffs[pos] = v
    inputs = residues(coeffs, qp)
    inp, outp = qp, bp
    pre, frac, cm, mm = blocks["lift"][1]
    outs = transpose([convert([inputs[j][c] for j in range(l)], inp, outp, pre, frac, cm, mm,
                              False) for c in range(N)])
    mism = 0
    for c in range(N):
        centered = coeffs[c] - qbig if coeffs[c] > qbig // 2 else coeffs[c]
        ref = [centered % b for b in bp]
        got = [outs[m][c] for m in range(k)]
        if ref != got:
            # only a coefficient within 2^-55 of q/2 may take the other representative
            assert (abs(2 * coeffs[c] - qbig) << 55) < qbig, (c, coeffs[c])
            assert got == [(centered + (qbig if centered < 0 else -qbig)) % b for b in bp]
            mism += 1
    sc.notes.append(f"LIFT: {mism} coefficients at q/2 took the other representative")
    lift_pass = len(sc.passes)
    sc.add_pass(KIND_LIFT, 0, dirs[2], inputs, outs)

    # SCALE_A: fractions near one half, at both t
    for t in ((2,) if short else (2, (1 << 17) + 1)):
        consts = scale_blocks[t][1]
        deltas = [2.0 ** -45, -2.0 ** -45, 2.0 ** -49, -2.0 ** -49, 2.0 ** -52, -2.0 ** -52,
                  2.0 ** -60, -2.0 ** -60, 0.0]
        cvals = []
        tinv = pow(t, -1, qbig)
        for c in range(N):
            if c % 4 == 3:
                cvals.append(rng.randrange(qbig * bbig))
                continue
            delta = deltas[(c // 4 + c) % len(deltas)]
            if delta == 0.0:
                rho = (qbig + 1) // 2
            else:
                rho = (qbig // 2 + ((int(delta * (1 << 200)) * qbig) >> 200)) % qbig
            cq = rho * tinv % qbig
            cvals.append(cq + rng.randrange(bbig) * qbig)
        xq = residues(cvals, qp)
        xb = residues(cvals, bp)
        zs = transpose([scale([xq[i][c] for i in range(l)], [xb[m][c] for m in range(k)],
                              qp, bp, consts[1], consts[2], consts[3]) for c in range(N)])
        inband = outband = 0
        for c in range(N):
            full = qbig * bbig
            cc = cvals[c] - full if cvals[c] > full // 2 else cvals[c]
            num = t * cc
            ref = (2 * num + qbig) // (2 * qbig)
            dist2 = abs(2 * (num % qbig) - qbig)
            got = [zs[m][c] for m in range(k)]
            if (dist2 << 49) > qbig:
                assert got == [ref % b for b in bp], (t, c)
                outband += 1
            else:
                assert any(got == [(ref + e) % b for b in bp] for e in (-1, 0, 1)), (t, c)
                inband += 1
        sc.notes.append(f"SCALE_A t={t}: {outband} checked exactly, {inband} within one")
        sc.add_pass(KIND_SCALE_A, 0, dirs[t], xq + xb, zs)

    # SCALE_B: z centered in B
    zvals = [rng.randrange(-(bbig >> 10), bbig >> 10) for _ in range(N)]
    zvals[:4] = [0, 1, -1, bbig // 4]
    inputs = residues(zvals, bp)
    pre, frac, cm, mm = blocks["scale_b"][1]
    outs = transpose([convert([inputs[j][c] for j in range(k)], bp, qp, pre, frac, cm, mm,
                              False) for c in range(N)])
    for c in range(N):
        assert [outs[i][c] for i in range(l)] == [zvals[c] % q for q in qp]
    sc.add_pass(KIND_SCALE_B, 0, dirs[2], inputs, outs)

    # MODUP of every digit
    for dx, dgs, ppx, mbs, dirx, picks in modup_sets:
        for dg, mb, d in zip(dgs, mbs, picks):
            if short and d > 0:
                continue
            modup_pass(sc, rng, qp, ppx, dg, mb[1], d, dirx)

    pconv_pass(sc, rng, qp, pp, blocks["pconv"][1], dirs[2])

    # an aborted pass, then the same pass again; mode 1 and 2 abort while a
    # tile read or a tile write is held against a busy bank
    for cycles, mode in aborts:
        sc.repeat_pass(lift_pass, abort=cycles, mode=mode)
        sc.repeat_pass(lift_pass)

    # Mode 3 aborts for three cycles and mode 4 resets for one, a number of
    # cycles after the last tile read, while the last groups of the pass are
    # still in the elements. A stale group shows only in the pass after it.
    for cycles, mode in late:
        sc.repeat_pass(lift_pass, abort=cycles, mode=mode, dropped=True)
        sc.repeat_pass(lift_pass)
    return sc


def modup_pass(sc, rng, qp, pp, dg, consts, d, dirbase):
    """MODUP of digit d (q entries dg) to q and P."""
    dprimes = [qp[i] for i in dg]
    dbig = prod(dprimes)
    vals = [rng.randrange(dbig) for _ in range(N)]
    vals[:3] = [0, dbig - 1, dbig // 2]
    inputs = residues(vals, dprimes)
    pre, frac, cm, mm = consts
    outp = qp + pp
    outs = transpose([convert([inputs[j][c] for j in range(len(dg))], dprimes, outp,
                              pre, frac, cm, mm, False) for c in range(N)])
    for c in range(N):
        for pos, i in enumerate(dg):
            assert outs[i][c] == inputs[pos][c]
        if (abs(2 * vals[c] - dbig) << 55) > dbig:
            centered = vals[c] - dbig if vals[c] > dbig // 2 else vals[c]
            assert [outs[m][c] for m in range(len(outp))] == [centered % p for p in outp]
    return sc.add_pass(KIND_MODUP, d, dirbase, inputs, outs)


def pconv_pass(sc, rng, qp, pp, consts, dirbase):
    """PCONV in floor mode after adding HALF_P, with zero residues."""
    l = len(qp)
    alpha = len(pp)
    pbig = prod(pp)
    acc = [[rng.randrange(p) for _ in range(N)] for p in pp]
    for c in range(0, N, 97):
        for j in range(alpha):
            acc[j][c] = 0
    for c in range(5, N, 89):
        for j, p in enumerate(pp):
            acc[j][c] = (p - (pbig // 2) % p) % p
    for c in range(11, N, 101):
        acc[c % alpha][c] = 0
    # y = acc + HALF_P just above zero, where the floor estimate may miss
    for c in range(13, N, 211):
        for j, p in enumerate(pp):
            acc[j][c] = (c % 5 + 1 - (pbig // 2) % p) % p
    pre, frac, cm, mm = consts
    half = [(pbig // 2) % p for p in pp]
    outs = transpose([convert([(acc[j][c] + half[j]) % pp[j] for j in range(alpha)], pp, qp,
                              pre, frac, cm, mm, True) for c in range(N)])
    near_zero = 0
    for c in range(N):
        yv = crt([(acc[j][c] + half[j]) % pp[j] for j in range(alpha)], pp)
        got = [outs[i][c] for i in range(l)]
        if got != [yv % q for q in qp]:
            assert (yv << 50) < pbig and got == [(yv + pbig) % q for q in qp], c
            near_zero += 1
    sc.notes.append(f"PCONV {l} from {alpha}: {near_zero} coefficients near zero took y + P")
    return sc.add_pass(KIND_PCONV, 0, dirbase, acc, outs)


def build_rotation(name, l, dnums, rng, aborts, logn=12):
    """The column passes of the rotation engine: MODUP of every digit and PCONV,
    for each digit count, and then a LIFT, which the rotation build leaves out."""
    set_logn(logn)
    sc = Scenario(name, rng)
    highs = primes_high(24)
    lows = primes_low(24)
    qp = (highs[:(l + 1) // 2] + lows[:l // 2])[:l]
    pool = highs[12:20]
    assert not set(qp) & set(pool)
    qe = list(range(l))
    for e, p in zip(qe, qp):
        sc.table[e] = (p, (1 << 62) // p, 0)
    next_entry = l
    dbase = 0
    first_modup = None
    for dnum in dnums:
        # every digit count has a P of its own, so its HALF_P gets its own entries
        alpha = -(-l // dnum)
        pp = pool[:alpha]
        pe = list(range(next_entry, next_entry + alpha))
        next_entry += alpha
        assert next_entry <= TABLE_ENTRIES
        pbig = prod(pp)
        for e, p in zip(pe, pp):
            sc.table[e] = (p, (1 << 62) // p, (pbig // 2) % p)

        def cblock(ine, oute):
            inp = [sc.table[e][0] for e in ine]
            outp = [sc.table[e][0] for e in oute]
            consts = conv_block(inp, outp)
            return sc.add_block(block_words(ine, oute, *consts)), consts

        digits = digits_of(l, dnum)
        pconv = cblock(pe, qe)
        modup = [cblock([qe[i] for i in dg], qe + pe) for dg in digits]
        sc.add_dir(dbase, [0, 0, 0, pconv[0]] + [b[0] for b in modup])
        for d, (dg, mb) in enumerate(zip(digits, modup)):
            if first_modup is None:
                first_modup = len(sc.passes)
            modup_pass(sc, rng, qp, pp, dg, mb[1], d, dbase)
        pconv_pass(sc, rng, qp, pp, pconv[1], dbase)
        dbase += 16

    # The left-out kind must complete without traffic, so its pass gets empty
    # address windows and no output to compare.
    addr = sc.alloc(0)
    sc.passes.append((KIND_LIFT, 0, 0, LOGN, addr, addr, 0, 0, 0, 0))

    for cycles, mode in aborts:
        sc.repeat_pass(first_modup, abort=cycles, mode=mode)
        sc.repeat_pass(first_modup)
    return sc


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("outdir")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--large", action="store_true", help="also N = 2^14 at l = 8")
    args = ap.parse_args()
    rng = random.Random(args.seed)
    # the tail from the last tile read until the last group leaves the elements
    late = [(d, 3) for d in range(16)] + [(d, 4) for d in range(0, 16, 3)]
    build("l8", 8, 10, 3, rng, [(3000, 0), (2500, 1), (4000, 2)],
          extra_dnums=(1, 8), late=late).write(os.path.join(args.outdir, "l8"))
    build("l1", 1, 3, 1, rng, [(700, 0), (900, 1), (1200, 2)], late=late).write(
        os.path.join(args.outdir, "l1"))
    if args.large:
        build("l8n14", 8, 10, 2, rng, [], logn=14, short=True).write(
            os.path.join(args.outdir, "l8n14"))
        build_rotation("rot", 8, (1, 2, 3), rng, [(2000, 2)]).write(os.path.join(args.outdir, "rot"))
        build_rotation("rot_l2", 2, (1, 2), rng, [(800, 1)]).write(
            os.path.join(args.outdir, "rot_l2"))


if __name__ == "__main__":
    main()
