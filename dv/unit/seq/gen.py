#!/usr/bin/env python3
"""Write the sm_seq bench cases: command lists, table images, expected pass streams and tokens."""

import argparse
import os
import random

import seqref as r

LOGN_MAX = 14
L_MAX = 8
ROTATION = False


def fits(logn, l, dnum, k):
    """Whether a set is within the limits of the build under test."""
    return logn <= LOGN_MAX and l <= L_MAX and k <= L_MAX + 2
CFG_WORDS = 17
AXI_ADDR_W = 40


def table_image(seed):
    rng = random.Random(seed)
    return [[rng.getrandbits(32) for _ in range(7)] for _ in range(32)]


def pack(fields):
    """Fields as (value, width) from the most significant one down."""
    v = 0
    for value, width in fields:
        assert 0 <= value < (1 << width), (value, width)
        v = (v << width) | value
    return v


def hexline(value, width):
    return f"{value:0{(width + 3) // 4}x}"


class Case:
    def __init__(self, name, sets, seed=1):
        self.name = name
        self.sets = sets + [r.ParamSet(12, 1, 1, 1, valid=False)] * (8 - len(sets))
        self.table = table_image(seed)
        self.commands = []

    def add(self, cmd):
        self.commands.append(cmd)

    def write(self, root):
        path = os.path.join(root, self.name)
        os.makedirs(path, exist_ok=True)
        streams = {u: [] for u in ("ntt", "mac", "ld", "st", "col", "mem", "auto")}
        cfg = [len(self.commands)]
        for cmd in self.commands:
            ps = self.sets[cmd.set_index]
            status = r.validate(cmd.opcode, ps, cmd, LOGN_MAX, L_MAX, ROTATION)
            passes = []
            written = {}
            if status == r.ST_DONE:
                passes = r.expand(cmd.opcode, ps, cmd, self.table)
                r.check_program(passes)
                written = r.execute(passes, ps)
                if cmd.abort_after:
                    status = r.ST_AXI_ERROR
            counts = {u: 0 for u in streams}
            for p in passes:
                u = p["unit"]
                counts[u] += 1
                if u == "ntt":
                    v = pack([(p["slot"], 4), (p["inverse"], 1), (p["logn"], 5), (p["p"], 32),
                              (p["mu"], 32), (p["root"], 32), (p["n_inv"], 32)])
                    streams[u].append(hexline(v, 138))
                elif u == "mac":
                    slots = 0
                    for i, s in enumerate(p["slots"]):
                        slots |= s << (4 * i)
                    v = pack([(p["op"], 2), (slots, 32), (p["ndig"], 2), (p["acc_in"], 1),
                              (p["skip_c"], 1), (p["logn"], 5), (p["p"], 32), (p["mu"], 32),
                              (p["half_p"], 32), (p["p_inv"], 32)])
                    streams[u].append(hexline(v, 171))
                elif u == "auto":
                    v = pack([(p["src"], 4), (p["dst"], 4), (p["logn"], 5), (p["p"], 32),
                              (p["h"], 16)])
                    streams[u].append(hexline(v, 61))
                elif u in ("ld", "st"):
                    v = pack([(p["write"], 1), (p["addr"], 40), (p["words"], 16), (p["slot"], 4),
                              (p["word"], 16)])
                    streams[u].append(hexline(v, 77))
                else:
                    v = pack([(p["kind"], 3), (p["digit"], 3), (p["dir"], 13), (p["logn"], 5),
                              (p["in_base"], 40), (p["out_base"], 40)])
                    streams[u].append(hexline(v, 104))
            if not cmd.abort_after:
                for addr in sorted(written):
                    streams["mem"].append(hexline(pack([(addr, 40), (written[addr], 32)]), 72))
                    counts["mem"] += 1
            cfg += [cmd.opcode, cmd.set_index, cmd.addr_a, cmd.addr_b, cmd.addr_key, cmd.addr_out,
                    cmd.ws_base, status, cmd.abort_after, counts["ntt"], counts["mac"],
                    counts["ld"], counts["st"], counts["col"], counts["mem"], cmd.galois,
                    counts["auto"]]
        with open(os.path.join(path, "cfg.hex"), "w") as f:
            f.write("\n".join(f"{w:016x}" for w in cfg) + "\n")
        with open(os.path.join(path, "sets.hex"), "w") as f:
            f.write("\n".join(f"{w:08x}" for ps in self.sets for w in ps.words()) + "\n")
        with open(os.path.join(path, "tbl.hex"), "w") as f:
            f.write("\n".join(f"{w:08x}" for e in self.table for w in e) + "\n")
        for u, lines in streams.items():
            with open(os.path.join(path, f"{u}.hex"), "w") as f:
                f.write("\n".join(lines) + ("\n" if lines else ""))
        return len(self.commands)


MB = 1 << 20


def addresses(slot):
    """Disjoint 4 KiB aligned regions for command number slot of a case."""
    base = (slot + 1) * 64 * MB + (0x5 << 32)
    return dict(addr_a=base, addr_b=base + 8 * MB, addr_key=base + 16 * MB,
                addr_out=base + 32 * MB, ws_base=base + 40 * MB)


def command(op, set_index, slot, abort_after=0, galois=0, **override):
    a = addresses(slot)
    a.update(override)
    return r.Command(op, set_index, a["addr_a"], a["addr_b"], a["addr_key"], a["addr_out"],
                     a["ws_base"], abort_after, galois)


def packed(slot, ps, offset, order):
    """Operands of set ps one after another in the given order, from the first 4 KiB
    boundary at or after offset bytes past the workspace base."""
    lb = 4 << ps.logn
    sizes = dict(addr_a=2 * ps.l, addr_b=2 * ps.l, addr_key=2 * ps.dnum * (ps.l + ps.alpha),
                 addr_out=2 * ps.l)
    at = -(-(addresses(slot)["ws_base"] + offset) // r.PAGE) * r.PAGE
    out = {}
    for key in order:
        out[key] = at
        at = -(-(at + sizes[key] * lb) // r.PAGE) * r.PAGE
    return out


RELIN_SETS = [
    (12, 1, 1, 1), (12, 2, 1, 3), (13, 3, 2, 4), (12, 4, 3, 5), (14, 8, 2, 10), (12, 8, 5, 10),
    (12, 8, 8, 10), (13, 5, 4, 7), (12, 7, 3, 9), (14, 6, 6, 8), (12, 8, 1, 10), (12, 2, 2, 4),
    (13, 8, 7, 9), (12, 4, 4, 6),
]
MUL_SETS = [(12, 1, 1, 1), (14, 8, 2, 10), (13, 3, 2, 4), (12, 8, 8, 10)]


ROT_SETS = [(12, 1, 1), (13, 2, 1), (12, 3, 2), (12, 4, 4), (14, 8, 2), (12, 8, 5), (12, 8, 1),
            (12, 8, 8), (13, 5, 3), (12, 7, 6)]


def rotation_cases():
    out = []
    steps = [1, -1, 5, -700, 3, 1000, -2047, 2, 9, -3]
    for i, (logn, l, dnum) in enumerate(ROT_SETS):
        if not fits(logn, l, dnum, 0):
            continue
        # k and t are not used by the rotation build and may hold anything
        c = Case(f"rot_l{l}_d{dnum}", [r.ParamSet(logn, l, 0, dnum, t=0, q_first=i % 5,
                                                  consts=100 * i)], seed=80 + i)
        c.add(command(r.OP_ROTATE, 0, 0, galois=steps[i]))
        out.append(c)

    # CONJ, GALOIS and the output placed over the input (in place, one limb up, onto c1)
    lb = 4 << 12
    c = Case("rot_kinds", [r.ParamSet(12, 3, 4, 2), r.ParamSet(13, 2, 0, 2, q_first=20,
                                                               p_first=28, consts=3000)], seed=90)
    c.add(command(r.OP_CONJ, 0, 0, galois=0x1234))
    c.add(command(r.OP_GALOIS, 0, 1, galois=8191))
    c.add(command(r.OP_GALOIS, 1, 2, galois=3))
    c.add(command(r.OP_ROTATE, 1, 3, galois=-4095))
    a = addresses(4)["addr_a"]
    c.add(command(r.OP_ROTATE, 0, 4, galois=7, addr_out=a))
    a = addresses(5)["addr_a"]
    c.add(command(r.OP_GALOIS, 0, 5, galois=77, addr_out=a + lb))
    a = addresses(6)["addr_a"]
    c.add(command(r.OP_CONJ, 0, 6, addr_out=a + 2 * lb))
    a = addresses(7)["addr_a"]
    c.add(command(r.OP_ROTATE, 0, 7, galois=-1, addr_out=a + 3 * lb))
    a = addresses(8)["addr_a"]
    c.add(command(r.OP_ROTATE, 0, 8, galois=100, addr_out=a + 5 * lb))
    a = addresses(9)["addr_a"]
    c.add(command(r.OP_GALOIS, 0, 9, galois=4097, addr_out=a + 4 * lb))
    out.append(c)

    # rotation checks: opcodes, the step and g on the 32-bit word, the fields left unchecked
    good = r.ParamSet(12, 3, 4, 2)
    sets = [good,
            r.ParamSet(12, 3, 4, 2, valid=False),
            r.ParamSet(11, 3, 4, 2),
            r.ParamSet(12, 3, 0, 4),
            r.ParamSet(12, 3, 15, 2, t=1, b_first=31, p_first=10),
            r.ParamSet(12, 3, 4, 2, q_first=30, p_first=0),
            r.ParamSet(12, 3, 4, 2, q_first=0, p_first=31),
            r.ParamSet(12, 3, 4, 1, consts=8188)]
    c = Case("rot_check", sets, seed=91)
    for n, (op, s, g, over) in enumerate([
            (r.OP_MUL, 0, 0, {}), (r.OP_MUL_RELIN, 0, 0, {}), (6, 0, 0, {}), (0x83, 0, 0, {}),
            (r.OP_ROTATE, 0, 2048, {}), (r.OP_ROTATE, 0, -2048, {}), (r.OP_ROTATE, 0, 2047, {}),
            (r.OP_ROTATE, 0, -2047, {}), (r.OP_ROTATE, 0, 1 << 31, {}),
            (r.OP_ROTATE, 0, (1 << 31) + 1, {}), (r.OP_ROTATE, 0, 1 << 16, {}),
            (r.OP_GALOIS, 0, 0, {}), (r.OP_GALOIS, 0, 2, {}), (r.OP_GALOIS, 0, 8192, {}),
            (r.OP_GALOIS, 0, 8193, {}), (r.OP_GALOIS, 0, 0xFFFFFFFF, {}),
            (r.OP_GALOIS, 0, 1, {}), (r.OP_GALOIS, 0, 8191, {}),
            (r.OP_CONJ, 0, 2, {}), (r.OP_CONJ, 1, 0, {}), (r.OP_CONJ, 2, 0, {}),
            (r.OP_CONJ, 3, 0, {}), (r.OP_CONJ, 4, 0, {}), (r.OP_CONJ, 5, 0, {}),
            (r.OP_CONJ, 6, 0, {}), (r.OP_CONJ, 7, 0, {}),
            (r.OP_CONJ, 0, 0, {"addr_a": 0x800}), (r.OP_CONJ, 0, 0, {"addr_key": 0x40}),
            (r.OP_CONJ, 0, 0, {"addr_out": 4}), (r.OP_CONJ, 0, 0, {"addr_b": 0x10}),
            (r.OP_ROTATE, 0, 5, {})]):
        o = {key: addresses(n)[key] + v for key, v in over.items()}
        c.add(command(op, s, n, galois=g, **o))
    out.append(c)

    # input, output and key right after the workspace, first after the area a host reserves
    # for the largest set of the build, then after the command's own layout
    small = r.ParamSet(max(12, LOGN_MAX - 1), 1, 0, 1, t=0)
    split = r.ParamSet(12, 3, 0, 2, t=0, q_first=4, consts=500)
    largest = r.RotationLayout(r.ParamSet(LOGN_MAX, L_MAX, 0, 1)).end * (4 << LOGN_MAX)
    own = r.RotationLayout(split).end * (4 << split.logn)
    c = Case("rot_after_ws", [small, split], seed=93)
    c.add(command(r.OP_ROTATE, 0, 0, galois=0,
                  **packed(0, small, largest, ["addr_a", "addr_out", "addr_key"])))
    c.add(command(r.OP_ROTATE, 1, 1, galois=3,
                  **packed(1, split, own, ["addr_a", "addr_out", "addr_key"])))
    c.add(command(r.OP_GALOIS, 1, 2, galois=4093,
                  **packed(2, split, own, ["addr_out", "addr_a", "addr_key"])))
    c.add(command(r.OP_CONJ, 1, 3, **packed(3, split, own, ["addr_key", "addr_out", "addr_a"])))
    out.append(c)

    # DMA errors in the prologue and in key switching, each followed by a clean command
    c = Case("rot_abort", [r.ParamSet(12, 4, 0, 2), r.ParamSet(13, 3, 0, 3, q_first=12)],
             seed=92)
    c.add(command(r.OP_ROTATE, 0, 0, abort_after=20, galois=3))
    c.add(command(r.OP_ROTATE, 0, 1, galois=-3))
    c.add(command(r.OP_GALOIS, 1, 2, abort_after=90, galois=5))
    c.add(command(r.OP_CONJ, 1, 3))
    c.add(command(r.OP_ROTATE, 0, 4, abort_after=2, galois=1))
    c.add(command(r.OP_ROTATE, 1, 5, galois=11))
    out.append(c)
    return out


def cases():
    if ROTATION:
        return rotation_cases()
    out = []
    for i, (logn, l, dnum, k) in enumerate(RELIN_SETS):
        if not fits(logn, l, dnum, k):
            continue
        c = Case(f"relin_l{l}_d{dnum}_k{k}", [r.ParamSet(logn, l, k, dnum, q_first=i % 5,
                                                         consts=100 * i)], seed=10 + i)
        c.add(command(r.OP_MUL_RELIN, 0, 0))
        out.append(c)
    for i, (logn, l, dnum, k) in enumerate(MUL_SETS):
        if not fits(logn, l, dnum, k):
            continue
        c = Case(f"mul_l{l}_d{dnum}_k{k}", [r.ParamSet(logn, l, k, dnum, q_first=3)], seed=40 + i)
        c.add(command(r.OP_MUL, 0, 0))
        out.append(c)

    # back-to-back commands switching parameter sets, and the bases placed apart
    c = Case("chain", [r.ParamSet(12, 3, 4, 2), r.ParamSet(13, 5, 7, 3, q_first=10, b_first=0,
                                                           p_first=20, consts=4000),
                       r.ParamSet(12, 2, 3, 1, q_first=29, b_first=20, p_first=26)], seed=50)
    c.add(command(r.OP_MUL, 0, 0))
    c.add(command(r.OP_MUL_RELIN, 1, 1))
    c.add(command(r.OP_MUL_RELIN, 2, 2))
    c.add(command(r.OP_MUL, 1, 3))
    c.add(command(r.OP_MUL_RELIN, 0, 4))
    out.append(c)

    # parameter-set checks: each bad field alone, then the boundary values that pass
    good = r.ParamSet(12, 3, 4, 2)
    bad_sets = [
        r.ParamSet(12, 3, 4, 2, valid=False),
        r.ParamSet(11, 3, 4, 2),
        r.ParamSet(15, 3, 4, 2),
        r.ParamSet(12, 0, 4, 1),
        r.ParamSet(12, 9, 4, 2),
        r.ParamSet(12, 3, 4, 0),
        r.ParamSet(12, 3, 4, 4),
    ]
    c = Case("check_a", [good] + bad_sets, seed=60)
    c.add(command(0, 0, 0))
    c.add(command(3, 0, 1))
    c.add(command(0x82, 0, 2))
    for s in range(1, 8):
        c.add(command(r.OP_MUL_RELIN, s, s + 2))
    c.add(command(r.OP_MUL_RELIN, 0, 10))
    out.append(c)

    bad_sets = [
        r.ParamSet(12, 3, 0, 2),
        r.ParamSet(12, 3, 11, 2),
        r.ParamSet(12, 3, 4, 2, t=1),
        r.ParamSet(12, 3, 4, 2, t=(1 << 17) + 2),
        r.ParamSet(12, 3, 4, 2, q_first=30, b_first=0, p_first=10),
        r.ParamSet(12, 3, 8, 2, q_first=0, b_first=25, p_first=10),
        r.ParamSet(12, 3, 4, 2, q_first=0, b_first=3, p_first=31),
    ]
    c = Case("check_b", [good] + bad_sets, seed=61)
    for s in range(1, 8):
        c.add(command(r.OP_MUL, s, s))
    c.add(command(r.OP_MUL, 0, 9))
    out.append(c)

    edge_sets = [
        r.ParamSet(12, 3, 4, 2, t=0),
        r.ParamSet(12, 3, 4, 1, consts=8188),
        r.ParamSet(12, 3, 4, 1, consts=8187, t=2),
        r.ParamSet(14, 3, 4, 2, q_first=29, b_first=0, p_first=30, t=(1 << 17) + 1),
        r.ParamSet(12, 8, 10, 8, q_first=0, b_first=8, p_first=31),
        r.ParamSet(12, 8, 10, 8, q_first=0, b_first=22, p_first=18),
    ]
    c = Case("check_c", [good] + edge_sets, seed=62)
    c.add(command(r.OP_MUL, 1, 0))
    c.add(command(r.OP_MUL, 2, 1))
    c.add(command(r.OP_MUL, 3, 2))
    c.add(command(r.OP_MUL_RELIN, 4, 3))
    c.add(command(r.OP_MUL_RELIN, 5, 4))
    c.add(command(r.OP_MUL_RELIN, 6, 5))
    c.add(command(r.OP_MUL_RELIN, 0, 6, addr_a=addresses(6)["addr_a"] + 0x800))
    c.add(command(r.OP_MUL_RELIN, 0, 7, addr_b=addresses(7)["addr_b"] + 0x40))
    c.add(command(r.OP_MUL_RELIN, 0, 8, addr_out=addresses(8)["addr_out"] + 4))
    c.add(command(r.OP_MUL_RELIN, 0, 9, addr_key=addresses(9)["addr_key"] + 0x1000 - 4))
    c.add(command(r.OP_MUL, 0, 10, addr_key=addresses(10)["addr_key"] + 0x10))
    c.add(command(r.OP_MUL, 0, 11, addr_out=addresses(11)["addr_out"] + 0x100))
    out.append(c)

    # the limits of the build
    lim = [r.ParamSet(LOGN_MAX, L_MAX, L_MAX + 2, min(2, L_MAX)),
           r.ParamSet(LOGN_MAX + 1, L_MAX, L_MAX + 2, 1),
           r.ParamSet(LOGN_MAX, L_MAX + 1, 2, 1),
           r.ParamSet(LOGN_MAX, L_MAX, L_MAX + 3, 1),
           r.ParamSet(LOGN_MAX, L_MAX, 2, L_MAX)]
    c = Case("limits", lim, seed=65)
    for s in range(len(lim)):
        c.add(command(r.OP_MUL_RELIN, s, s))
    out.append(c)

    # operands right after the workspace, first after the area a host reserves for the
    # largest set of the build, then after the command's own layout
    small = r.ParamSet(LOGN_MAX, 1, 2, 1, t=2)
    split = r.ParamSet(12, 3, 4, 2, q_first=6, consts=600)
    largest = r.Layout(r.ParamSet(LOGN_MAX, L_MAX, L_MAX + 2, 1)).end * (4 << LOGN_MAX)
    own = r.Layout(split).end * (4 << split.logn)
    c = Case("after_ws", [small, split], seed=66)
    c.add(command(r.OP_MUL_RELIN, 0, 0,
                  **packed(0, small, largest, ["addr_a", "addr_b", "addr_key", "addr_out"])))
    c.add(command(r.OP_MUL_RELIN, 1, 1,
                  **packed(1, split, own, ["addr_a", "addr_b", "addr_key", "addr_out"])))
    c.add(command(r.OP_MUL_RELIN, 1, 2,
                  **packed(2, split, own, ["addr_out", "addr_key", "addr_b", "addr_a"])))
    c.add(command(r.OP_MUL, 1, 3, **packed(3, split, own, ["addr_b", "addr_out", "addr_a"])))
    out.append(c)

    # DMA error in the middle of a command, each time followed by a clean one
    c = Case("abort", [r.ParamSet(12, 4, 6, 2), r.ParamSet(13, 3, 4, 3, q_first=12)], seed=70)
    c.add(command(r.OP_MUL_RELIN, 0, 0, abort_after=150))
    c.add(command(r.OP_MUL_RELIN, 0, 1))
    c.add(command(r.OP_MUL_RELIN, 1, 2, abort_after=3))
    c.add(command(r.OP_MUL, 1, 3))
    c.add(command(r.OP_MUL, 0, 4, abort_after=40))
    c.add(command(r.OP_MUL_RELIN, 1, 5, abort_after=225))
    c.add(command(r.OP_MUL_RELIN, 1, 6))
    out.append(c)
    return out


def main():
    global LOGN_MAX, L_MAX, ROTATION
    ap = argparse.ArgumentParser()
    ap.add_argument("out")
    ap.add_argument("--logn-max", type=int, default=LOGN_MAX)
    ap.add_argument("--l-max", type=int, default=L_MAX)
    ap.add_argument("--rotation", action="store_true")
    args = ap.parse_args()
    LOGN_MAX = args.logn_max
    L_MAX = args.l_max
    ROTATION = args.rotation
    names = []
    for c in cases():
        c.write(args.out)
        names.append(c.name)
    with open(os.path.join(args.out, "cases.txt"), "w") as f:
        f.write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
