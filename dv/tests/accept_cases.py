"""Random acceptance cases on fixed seeds, with every expected word from the model."""

import json
import pathlib
import random
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from smmodel.arith import find_primes  # noqa: E402
from smmodel.bfv import encrypt, relin_key, ternary  # noqa: E402
from smmodel.case import scale_edge_inputs  # noqa: E402
from smmodel.engine import Machine  # noqa: E402
from smmodel.layout import (CONST_WORDS, DESCRIPTOR_BYTES, ENTRIES, OP_MUL, OP_MUL_RELIN,  # noqa: E402
                            PAGE, PRIME_STRIDE, RECORD_BYTES, REG_CMD_BASE_HI,
                            REG_CMD_BASE_LO, REG_CMD_LOG2SIZE, REG_CMD_TAIL, REG_CONST,
                            REG_CPL_BASE_HI, REG_CPL_BASE_LO, REG_CPL_LOG2SIZE, REG_CTRL,
                            REG_IRQ_ENABLE, REG_PRIME, REG_SET, REG_WS_BASE_HI, REG_WS_BASE_LO,
                            SET_STRIDE, ParamSet, choose_k, descriptor_words,
                            prime_entry_words, record_check, set_blocks, workspace_bytes)

DATA_BASE = 0x10000
AXI_ADDR_W = 40
# words from address 0 that the bench may read without a write first
CASE_WORDS_LOG2 = 16
MIB = 1 << 20
GIB = 1 << 30
T_MAX = (1 << 17) + 1

# defined bits of the parameter-set words (CFG, T, BASES, CONSTS)
SET_FIELDS = (0x800F_FF1F, 0x0003_FFFF, 0x001F_1F1F, 0x0000_1FFF)


def pick_t(rng):
    """A plaintext modulus from 2 to 2^17 + 1, corners included."""
    corner = [2, 3, 4, 6, 255, 256, 1024, 4096, 65536, 65537, 1 << 17, T_MAX - 2, T_MAX]
    if rng.random() < 0.5:
        return rng.choice(corner)
    return int(round(2 ** rng.uniform(1, 17))) | rng.choice([0, 1])


def pick_primes(rng, logn, count, used):
    """Distinct unused primes for log2 N from the top, the bottom or the middle of the range."""
    side = rng.choice(["high", "low", "middle"])
    skip = rng.randrange(40, 400) if side == "middle" else 0
    pool = find_primes(logn, count + len(used) + 8, "high" if side == "middle" else side, skip)
    pool = [p for p in pool if p not in used]
    rng.shuffle(pool)
    return pool[:count], side


def compose(rng, total, parts):
    """Random non-negative split of total into parts."""
    cuts = sorted(rng.randint(0, total) for _ in range(parts - 1))
    return [b - a for a, b in zip([0] + cuts, cuts + [total])]


class Case:
    """One random case: sets, table, constant RAM, commands and rings."""

    def __init__(self, seed, limits, shape):
        self.seed = seed
        self.rng = random.Random(seed)
        self.nprng = np.random.default_rng(seed)
        self.limits = limits
        self.shape = shape
        # placement has its own generator, so the sets and data do not depend on it
        self.place_rng = random.Random(seed * 7 + 3)
        self.used = []
        self.regions = []
        self.notes = []
        self.make_sets()
        self.place_entries()
        self.place_constants()
        self.make_commands()
        self.make_rings()

    # parameter sets

    def make_sets(self):
        rng = self.rng
        shape = self.shape
        k_max = self.limits["L_MAX"] + 2
        self.specs = []
        used = set()
        entries = 0
        for index in range(shape.get("sets", 1)):
            for _ in range(50):
                logn = rng.choice(shape["logn"])
                l_max = min(self.limits["L_MAX"], shape.get("l_max", 8))
                l = rng.choice(shape["l"]) if "l" in shape else rng.randint(1, l_max)
                dnum = rng.randint(1, l)
                alpha = -(-l // dnum)
                t = pick_t(rng)
                primes, side = pick_primes(rng, logn, l + k_max + 2 + alpha, used)
                q = primes[:l]
                try:
                    k = choose_k(t, logn, q, primes[l:l + k_max])
                except ValueError:
                    continue
                k = min(k + rng.choice([0, 0, 1, 2]), k_max)
                if entries + l + k + alpha <= ENTRIES:
                    break
            else:
                break
            b = primes[l:l + k]
            p = primes[l + k:l + k + alpha]
            used.update(q + b + p)
            entries += l + k + alpha
            self.specs.append(dict(logn=logn, l=l, k=k, dnum=dnum, t=t, q=q, b=b, p=p, side=side))
        if not self.specs:
            raise ValueError("no parameter set fits")

    def place_entries(self):
        """Runs of q, B and P entries in random order with random gaps, sometimes up to entry 31."""
        rng = self.rng
        runs = []
        for index, spec in enumerate(self.specs):
            alpha = -(-spec["l"] // spec["dnum"])
            runs += [(index, "q", spec["l"]), (index, "b", spec["k"]), (index, "p", alpha)]
        rng.shuffle(runs)
        free = ENTRIES - sum(count for _, _, count in runs)
        gaps = compose(rng, free, len(runs) + 1)
        if rng.random() < 0.5:
            gaps[-2] += gaps[-1]
            gaps[-1] = 0
        first = {}
        entry = 0
        for (index, role, count), gap in zip(runs, gaps):
            entry += gap
            first[(index, role)] = entry
            entry += count
        self.sets = []
        for index, spec in enumerate(self.specs):
            ps = ParamSet(spec["logn"], spec["l"], spec["k"], spec["dnum"], spec["t"], spec["q"],
                          spec["b"], spec["p"], first[(index, "q")], first[(index, "b")],
                          first[(index, "p")])
            ps.check()
            self.sets.append(ps)
        self.table = {}
        for ps in self.sets:
            for entries, primes, role in ((ps.q_entries, ps.q_primes, "q"),
                                          (ps.b_entries, ps.b_primes, "b"),
                                          (ps.p_entries, ps.p_primes, "p")):
                for entry, p in zip(entries, primes):
                    self.table[entry] = prime_entry_words(p, ps.logn, ps.psi(p), ps.big_p, role)
        self.slots = rng.sample(range(8), len(self.sets))

    def place_constants(self):
        """Directories and blocks in random order and places; one directory may end at word 8191."""
        rng = self.rng
        items = []
        self.blocks = []
        for index, ps in enumerate(self.sets):
            blocks = set_blocks(ps)
            self.blocks.append(blocks)
            items.append(("dir", index, 4 + ps.dnum))
            items += [("block", (index, b), len(words)) for b, words in enumerate(blocks)]
        rng.shuffle(items)
        top = rng.random() < 0.5
        if top:
            last = next(i for i, item in enumerate(items) if item[0] == "dir")
            items.append(items.pop(last))
        free = CONST_WORDS - sum(size for _, _, size in items)
        gaps = compose(rng, free, len(items) + 1)
        if top:
            gaps[-2] += gaps[-1]
            gaps[-1] = 0
        where = {}
        word = 0
        for (kind, key, size), gap in zip(items, gaps):
            word += gap
            where[(kind, key)] = word
            word += size
        self.consts = {}
        for index, ps in enumerate(self.sets):
            ps.consts = where[("dir", index)]
            for b, words in enumerate(self.blocks[index]):
                start = where[("block", (index, b))]
                self.consts[ps.consts + b] = start
                for offset, value in enumerate(words):
                    self.consts[start + offset] = value
        self.const_top = top

    # memory

    def pick_address(self, size, align):
        """An aligned address below 64 MiB, below 4 GiB, above it, or across a 4 GiB line."""
        rng = self.place_rng
        top = 1 << AXI_ADDR_W
        kind = rng.choice(["low", "mid", "mid", "high", "high", "cross"])
        if kind == "cross" and align == PAGE and size > PAGE:
            line = rng.randrange(1, top >> 32) << 32
            return line - PAGE * rng.randrange(1, size // PAGE)
        ranges = {"low": (DATA_BASE, 64 * MIB), "mid": (64 * MIB, 4 * GIB)}
        lo, hi = ranges.get(kind, (4 * GIB, top))
        return rng.randrange(-(-lo // align), (hi - size) // align) * align

    def alloc(self, size, align=PAGE):
        size = -(-size // PAGE) * PAGE
        for _ in range(1000):
            address = self.pick_address(size, align)
            if all(address + size <= lo or hi <= address for lo, hi in self.used):
                break
        else:
            raise ValueError("no free place for a region")
        self.used.append((address, address + size))
        return address

    def place(self, values, room=0):
        """Places values with room free bytes on both sides, for an output that overlaps them."""
        values = np.asarray(values, dtype=np.uint64).ravel()
        room = -(-room // PAGE) * PAGE
        address = self.alloc(4 * values.size + 2 * room) + room
        self.regions.append((address, values))
        return address

    def make_commands(self):
        rng = self.rng
        self.secrets = [ternary(self.nprng, ps.n) for ps in self.sets]
        keys = {}
        self.commands = []
        for index in range(self.shape.get("commands", 2)):
            s = rng.randrange(len(self.sets))
            ps = self.sets[s]
            opcode = rng.choice([OP_MUL, OP_MUL_RELIN])
            if index == 0 and "first_op" in self.shape:
                opcode = self.shape["first_op"]

            # the output may overlap a or b in any way, in place included
            polys = 3 if opcode == OP_MUL else 2
            out_bytes = 4 * polys * ps.l * ps.n
            overlap = self.place_rng.random() < self.shape.get("overlap", 0.4)
            target = self.place_rng.choice("ab") if overlap else None
            room_a = out_bytes if overlap else 0
            room_b = out_bytes if target == "b" else 0

            def fresh(room):
                plain = self.nprng.integers(0, ps.t, size=ps.n, dtype=np.int64)
                return self.place(encrypt(ps, self.secrets[s], plain, self.nprng), room)

            edge = rng.random() < self.shape.get("edge", 0.25)
            if edge:
                # a crafted near the LIFT and SCALE_A decisions at one half, b = (1, 0)
                crafted, unit = scale_edge_inputs(ps, self.nprng)
                a = self.place(crafted, room_a)
                b = self.place(unit, room_b)
            else:
                a = fresh(room_a)
                # squaring reads one ciphertext through both operand addresses
                b = a if rng.random() < 0.25 else fresh(room_b)
            key = 0
            if opcode == OP_MUL_RELIN:
                if s not in keys:
                    keys[s] = self.place(relin_key(ps, self.secrets[s], self.nprng))
                key = keys[s]
            shift = None
            if overlap:
                # at least one page in common, and inside the room left around the input
                base = b if target == "b" else a
                pages_in = -(-4 * 2 * ps.l * ps.n // PAGE)
                pages_out = -(-out_bytes // PAGE)
                shift = 0
                if self.place_rng.random() < 0.8:
                    shift = self.place_rng.randrange(1 - pages_out, pages_in) * PAGE
                out = base + shift
            else:
                out = self.alloc(out_bytes)
            tag = rng.getrandbits(32)
            self.commands.append(dict(index=index, set=s, opcode=opcode, polys=polys, a=a, b=b,
                                      key=key, out=out, tag=tag, edge=edge, target=target,
                                      shift=shift))
        self.ws_base = self.alloc(max(workspace_bytes(ps) for ps in self.sets))

    def make_rings(self):
        rng = self.rng
        count = len(self.commands)
        least = count.bit_length()
        self.cmd_log2 = rng.randint(least, self.shape.get("ring_log2_max", 12))
        self.cpl_log2 = rng.randint(max(1, least), self.shape.get("ring_log2_max", 12))
        # a size field above 12 acts as 12
        self.cmd_size_field = self.cmd_log2
        self.cpl_size_field = self.cpl_log2
        if self.cmd_log2 == 12 and rng.random() < 0.5:
            self.cmd_size_field = rng.randint(13, 15)
        if self.cpl_log2 == 12 and rng.random() < 0.5:
            self.cpl_size_field = rng.randint(13, 15)
        self.cmd_base = self.alloc(DESCRIPTOR_BYTES << self.cmd_log2,
                                   max(PAGE, DESCRIPTOR_BYTES << self.cmd_log2))
        self.cpl_base = self.alloc(RECORD_BYTES << self.cpl_log2,
                                   max(PAGE, RECORD_BYTES << self.cpl_log2))
        # sub-page rings sit at a random aligned offset inside their page
        for name, unit, log2 in (("cmd_base", DESCRIPTOR_BYTES, self.cmd_log2),
                                 ("cpl_base", RECORD_BYTES, self.cpl_log2)):
            size = unit << log2
            if size < PAGE:
                setattr(self, name, getattr(self, name) + size * rng.randrange(PAGE // size))
        self.irq_enable = rng.randrange(8)
        batches = 1 if count == 1 or rng.random() < 0.4 else 2
        split = rng.randint(1, count - 1) if batches == 2 else count
        self.tails = [split, count] if batches == 2 else [count]

        # between two batches the host may move both rings and the workspace while idle
        self.move = None
        if batches == 2 and rng.random() < self.shape.get("move", 0.5):
            self.move = dict(
                cmd_base=self.alloc(DESCRIPTOR_BYTES << self.cmd_log2,
                                    max(PAGE, DESCRIPTOR_BYTES << self.cmd_log2)),
                cpl_base=self.alloc(RECORD_BYTES << self.cpl_log2,
                                    max(PAGE, RECORD_BYTES << self.cpl_log2)),
                ws_base=self.alloc(max(workspace_bytes(ps) for ps in self.sets)),
                irq_enable=rng.randrange(8))
        self.words_log2 = CASE_WORDS_LOG2

    def ring_bases(self, index):
        """Command and completion ring bases that command index sees."""
        if self.move is not None and index >= self.tails[0]:
            return self.move["cmd_base"], self.move["cpl_base"]
        return self.cmd_base, self.cpl_base

    def move_writes(self):
        move = self.move
        writes = self.base_writes(REG_CMD_BASE_LO, REG_CMD_BASE_HI, move["cmd_base"], True)
        writes += self.base_writes(REG_CPL_BASE_LO, REG_CPL_BASE_HI, move["cpl_base"], True)
        writes += self.base_writes(REG_WS_BASE_LO, REG_WS_BASE_HI, move["ws_base"], True)
        return writes + [(REG_IRQ_ENABLE, move["irq_enable"])]

    # registers

    def register_writes(self, garbage):
        """Host writes in order; garbage fills reserved bits and words as the host might."""
        rng = self.rng
        writes = []
        for entry in sorted(self.table):
            base = REG_PRIME + PRIME_STRIDE * entry
            writes += [(base + 4 * w, value) for w, value in enumerate(self.table[entry])]
            if garbage:
                writes.append((base + 0x1C, rng.getrandbits(32)))
        for word in sorted(self.consts):
            writes.append((REG_CONST + 4 * word, self.consts[word]))
        for ps, slot in zip(self.sets, self.slots):
            base = REG_SET + SET_STRIDE * slot
            values = (ps.cfg_word(), ps.t, ps.bases_word(), ps.consts)
            for w, (value, defined) in enumerate(zip(values, SET_FIELDS)):
                if garbage:
                    value |= rng.getrandbits(32) & ~defined & 0xFFFF_FFFF
                writes.append((base + 4 * w, value))
            if garbage:
                writes += [(base + 4 * w, rng.getrandbits(32)) for w in range(4, 8)]
        writes += self.base_writes(REG_WS_BASE_LO, REG_WS_BASE_HI, self.ws_base, garbage)
        writes += self.base_writes(REG_CMD_BASE_LO, REG_CMD_BASE_HI, self.cmd_base, garbage)
        writes.append((REG_CMD_LOG2SIZE, self.cmd_size_field if garbage else self.cmd_log2))
        writes += self.base_writes(REG_CPL_BASE_LO, REG_CPL_BASE_HI, self.cpl_base, garbage)
        writes.append((REG_CPL_LOG2SIZE, self.cpl_size_field if garbage else self.cpl_log2))
        writes += [(REG_IRQ_ENABLE, self.irq_enable), (REG_CTRL, 1)]
        if garbage:
            # the slave ignores offset bits 1:0
            writes = [(offset | (self.place_rng.randrange(1, 4) if self.place_rng.random() < 0.3
                                 else 0), value) for offset, value in writes]
        return writes

    def base_writes(self, low, high, address, garbage):
        """A *_BASE_HI register keeps bits AXI_ADDR_W-1:32, so the host may write more."""
        upper = address >> 32
        if garbage:
            upper |= self.rng.getrandbits(32) << (AXI_ADDR_W - 32) & 0xFFFF_FFFF
        return [(low, address & 0xFFFF_FFFF), (high, upper)]

    def descriptor(self, command, garbage):
        words = descriptor_words(command["opcode"], self.slots[command["set"]], command["tag"],
                                 command["a"], command["b"], command["key"], command["out"])
        if garbage:
            rng = self.rng
            # address bits above AXI_ADDR_W and the reserved bytes are ignored
            for field in range(4):
                words[3 + 2 * field] |= rng.getrandbits(32) << (AXI_ADDR_W - 32) & 0xFFFF_FFFF
            for w in range(10, 16):
                words[w] = rng.getrandbits(32)
            # a MUL does not use its key address, which need not be aligned
            if command["opcode"] == OP_MUL:
                words[6] = rng.getrandbits(32)
        return words

    # model run and files

    def run(self, out_dir):
        out = pathlib.Path(out_dir)
        out.mkdir(parents=True, exist_ok=True)
        # the model gets exactly what the bench gets, reserved bits and all
        descriptors = {c["index"]: self.descriptor(c, garbage=True) for c in self.commands}
        registers = self.register_writes(garbage=True)
        machine = Machine(1 << self.words_log2, logn_max=self.limits["LOGN_MAX"],
                          l_max=self.limits["L_MAX"])
        for address, values in self.regions:
            machine.write_words(address, values)
        for command in self.commands:
            machine.write_words(self.ring_bases(command["index"])[0]
                                + DESCRIPTOR_BYTES * command["index"],
                                descriptors[command["index"]])
        for offset, value in registers:
            machine.write_reg(offset, value)

        ops = []
        checks = {}
        done = 0
        for number, tail in enumerate(self.tails):
            if number == 1 and self.move is not None:
                for offset, value in self.move_writes():
                    machine.write_reg(offset, value)
                    ops.append(f"reg {offset:x} {value:x}")
            # upper bits of a written index are ignored
            doorbell = tail | self.rng.getrandbits(32 - self.cmd_log2) << self.cmd_log2
            machine.write_reg(REG_CMD_TAIL, doorbell & 0xFFFF_FFFF)
            if machine.records != tail:
                raise ValueError("the model did not complete every command")
            lines = []
            for command in self.commands[done:tail]:
                ps = self.sets[command["set"]]
                record = self.ring_bases(command["index"])[1] + RECORD_BYTES * command["index"]
                status = (int(machine.read_words(record + 4, 1)[0]) >> 16) & 0xFF
                if status != 0:
                    raise ValueError(f"the model refused command {command['index']}")
                words = machine.read_words(command["out"], command["polys"] * ps.l * ps.n)
                lines += [(command["out"] // 4 + i, int(w), 0xFFFF_FFFF)
                          for i, w in enumerate(words)]
                data, masks = record_check(command["tag"], command["index"], status)
                lines += [(record // 4 + i, d, m) for i, (d, m) in enumerate(zip(data, masks))]
            ops += [f"submit {doorbell & 0xFFFF_FFFF:x}", f"wait {tail}",
                    f"check check{number}.hex"]
            checks[f"check{number}.hex"] = lines
            done = tail
        ops.append("end")

        image = list(self.regions)
        for command in self.commands:
            base = self.ring_bases(command["index"])[0]
            image.append((base + DESCRIPTOR_BYTES * command["index"],
                          np.array(descriptors[command["index"]], dtype=np.uint64)))
        image.sort(key=lambda region: region[0])
        with open(out / "mem.hex", "w") as handle:
            for address, values in image:
                handle.write(f"@{address // 4:x}\n")
                handle.write("".join(f"{int(v):08x}\n" for v in values))
        with open(out / "regs.hex", "w") as handle:
            for offset, value in registers:
                handle.write(f"{offset:04x} {value & 0xFFFF_FFFF:08x}\n")
        (out / "ops.txt").write_text("\n".join(ops) + "\n")
        for name, lines in checks.items():
            with open(out / name, "w") as handle:
                handle.write("".join(f"{a:08x} {d:08x} {m:08x}\n" for a, d, m in lines))

        windows = [(self.cpl_base, self.cpl_base + (RECORD_BYTES << self.cpl_log2)),
                   (self.ws_base, self.ws_base + max(workspace_bytes(ps) for ps in self.sets))]
        if self.move is not None:
            windows += [(self.move["cpl_base"],
                         self.move["cpl_base"] + (RECORD_BYTES << self.cpl_log2)),
                        (self.move["ws_base"],
                         self.move["ws_base"] + max(workspace_bytes(ps) for ps in self.sets))]
        for command in self.commands:
            ps = self.sets[command["set"]]
            windows.append((command["out"], command["out"] + 4 * command["polys"] * ps.l * ps.n))
        config = [("timeout_cycles", self.timeout_cycles()), ("mem_words_log2", self.words_log2),
                  ("n_commands", len(self.commands)), ("seed", self.seed)]
        with open(out / "case.cfg", "w") as handle:
            handle.write("".join(f"{key} {value}\n" for key, value in config))
            handle.write("".join(f"wr_window_hex {lo:x} {hi:x}\n" for lo, hi in windows))
        (out / "summary.json").write_text(json.dumps(self.summary(), indent=1) + "\n")
        return out

    def timeout_cycles(self):
        """Watchdog: a serial estimate at four butterflies and 128-bit beats, times four."""
        total = 0
        for command in self.commands:
            ps = self.sets[command["set"]]
            transforms = 7 * (ps.l + ps.k) + (3 * ps.dnum + 2) * (ps.l + ps.alpha)
            limbs = 40 * (ps.l + ps.k) + 4 * ps.dnum * (ps.l + ps.alpha)
            total += transforms * ps.n * ps.logn // 8 + limbs * ps.n // 4
        return 4 * total + 200000

    def summary(self):
        return dict(
            seed=self.seed,
            sets=[dict(slot=slot, logn=ps.logn, l=ps.l, k=ps.k, dnum=ps.dnum, t=ps.t,
                       side=spec["side"], q_entry=ps.q_entry, b_entry=ps.b_entry,
                       p_entry=ps.p_entry, consts=ps.consts)
                  for ps, spec, slot in zip(self.sets, self.specs, self.slots)],
            commands=[dict(index=c["index"], op="MUL" if c["opcode"] == OP_MUL else "MUL_RELIN",
                           set=c["set"], square=c["a"] == c["b"], edge=c["edge"],
                           overlap=c["target"], shift=c["shift"])
                      for c in self.commands],
            cmd_log2=self.cmd_log2, cpl_log2=self.cpl_log2, cmd_field=self.cmd_size_field,
            cpl_field=self.cpl_size_field, cmd_base=hex(self.cmd_base), ws_base=hex(self.ws_base),
            cpl_base=hex(self.cpl_base), irq_enable=self.irq_enable, tails=self.tails,
            move={k: hex(v) for k, v in self.move.items()} if self.move else None,
            const_top=self.const_top)


def generate(seed, limits, shape, out_dir):
    """Builds the case of one seed into out_dir and returns its summary."""
    case = Case(seed, limits, shape)
    case.run(out_dir)
    return case.summary()


if __name__ == "__main__":
    import argparse
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--logn-max", type=int, default=14)
    parser.add_argument("--l-max", type=int, default=8)
    parser.add_argument("--shape", default="{}", help="JSON: logn, l, l_max, sets, commands")
    args = parser.parse_args()
    shape = dict(logn=[12], commands=2)
    shape.update(json.loads(args.shape))
    print(json.dumps(generate(args.seed, dict(LOGN_MAX=args.logn_max, L_MAX=args.l_max),
                              shape, args.out), indent=1))
