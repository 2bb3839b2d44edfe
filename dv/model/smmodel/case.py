"""Build a test case from its JSON spec and write the case directory."""

import json
import os

import numpy as np

from . import rotation as rot
from .arith import find_primes
from .batch import PLAIN_T, decode, encode, rotate_slots
from .bfv import (add_ciphertexts, decrypt, encrypt, plain_add, plain_mul, relin_key, ternary)
from .engine import Machine
from .galois import (OP_CONJ, OP_GALOIS, OP_ROTATE, automorphism, galois_element, galois_valid,
                     step_word)
from .layout import (DESCRIPTOR_BYTES, OPCODES, OP_MUL_RELIN, PAGE, PRIME_STRIDE,
                     RECORD_BYTES, REG_CMD_BASE_HI, REG_CMD_BASE_LO, REG_CMD_LOG2SIZE,
                     REG_CMD_TAIL, REG_CONST, REG_CPL_BASE_HI, REG_CPL_BASE_LO,
                     REG_CPL_LOG2SIZE, REG_CTRL, REG_IRQ_ENABLE, REG_PRIME, REG_SET,
                     REG_WS_BASE_HI, REG_WS_BASE_LO, ROTATION_OPCODES, SET_STRIDE, ConstRam,
                     ParamSet, butterflies, choose_k, descriptor_words, prime_entry_words,
                     record_check, workspace_bytes, workspace_limbs)

CMD_BASE = 0x1000
CPL_BASE = 0x2000
DATA_BASE = 0x10000
TAG_BASE = 0x5A000000
CIRCUIT_DEPTH = 5


class PrimePool:
    """Hands out distinct primes per (log2 N, side) in search order."""

    def __init__(self):
        self.used = {}

    def peek(self, logn, side, count):
        start = self.used.get((logn, side), 0)
        return find_primes(logn, count, side, skip=start)

    def take(self, logn, side, count):
        primes = self.peek(logn, side, count)
        self.used[(logn, side)] = self.used.get((logn, side), 0) + count
        return primes


def build_sets(specs, rotation=False):
    """Allocate primes and prime-table entries for every set of the case."""
    pool = PrimePool()
    sets = []
    next_entry = 0
    for spec in specs:
        if rotation:
            ps, next_entry = rotation_set(spec, pool, next_entry)
            sets.append(ps)
            continue
        logn, l, dnum, t = spec["logn"], spec["l"], spec["dnum"], spec["t"]
        side = spec.get("primes", "high")
        alpha = -(-l // dnum)
        q_primes = pool.take(logn, side, l)
        q_entry = next_entry
        next_entry += l
        if "share_b" in spec:
            owner = sets[spec["share_b"]]
            assert owner.logn == logn, "B entries are shared only at the same N"
            k = choose_k(t, logn, q_primes, owner.b_primes)
            b_primes = owner.b_primes[:k]
            b_entry = owner.b_entry
        else:
            k = choose_k(t, logn, q_primes, pool.peek(logn, side, 12))
            b_primes = pool.take(logn, side, k)
            b_entry = next_entry
            next_entry += k
        p_primes = pool.take(logn, side, alpha)
        p_entry = next_entry
        next_entry += alpha
        ps = ParamSet(logn, l, k, dnum, t, q_primes, b_primes, p_primes, q_entry, b_entry, p_entry)
        ps.check()
        sets.append(ps)
    if next_entry > 32:
        raise ValueError(f"case needs {next_entry} prime-table entries")
    return sets


def rotation_set(spec, pool, next_entry):
    """A rotation set: q then P entries, no B base, t = 65537 unless given."""
    logn, l, dnum = spec["logn"], spec["l"], spec["dnum"]
    side = spec.get("primes", "high")
    alpha = -(-l // dnum)
    q_primes = pool.take(logn, side, l)
    p_primes = pool.take(logn, side, alpha)
    ps = ParamSet(logn, l, 0, dnum, spec.get("t", PLAIN_T), q_primes, [], p_primes,
                  next_entry, 0, next_entry + l)
    ps.check(rotation=True)
    return ps, next_entry + l + alpha


def table_image(sets):
    """Prime-table words per entry; an entry shared between sets must agree."""
    table = {}
    for ps in sets:
        roles = [(ps.q_entries, ps.q_primes, "q"), (ps.b_entries, ps.b_primes, "b"),
                 (ps.p_entries, ps.p_primes, "p")]
        for entries, primes, role in roles:
            for entry, p in zip(entries, primes):
                words = prime_entry_words(p, ps.logn, ps.psi(p), ps.big_p, role)
                if entry in table and table[entry] != words:
                    raise ValueError(f"prime-table entry {entry} differs between sets")
                table[entry] = words
    return table


def message(rng, kind, t, n):
    """Random plaintext of the given kind."""
    if kind == "uniform":
        return rng.integers(0, t, size=n, dtype=np.int64)
    if kind == "binary":
        return rng.integers(0, 2, size=n, dtype=np.int64)
    if kind == "bit":
        out = np.zeros(n, dtype=np.int64)
        out[0] = rng.integers(0, 2)
        return out
    if kind == "sparse":
        out = np.zeros(n, dtype=np.int64)
        places = rng.choice(n, size=8, replace=False)
        out[places] = rng.integers(0, t, size=8)
        return out
    raise ValueError(f"unknown plaintext kind {kind!r}")


def scale_edge_inputs(ps, rng):
    """Crafted ciphertext a and the unit ciphertext b = (1, 0) for the rounding corners."""
    q = ps.q
    t = ps.t
    inverse = pow(t, -1, q)
    half = q // 2
    corners = [0, 1, q - 1, half, half + 1, half - 1, half + 2]
    # fractions of t c / q at one half plus or minus j / (2q)
    for j in (1, 3, 5):
        for target in ((q - j) // 2, (q + j) // 2):
            corners.append(target * inverse % q)
            corners.append((q - target * inverse % q) % q)
    for j in range(1, 5):
        corners.append(j * inverse % q)
    values = [int(v) for v in rng.integers(0, 1 << 62, size=2 * ps.n)]
    values = [v * (q >> 62) % q for v in values]
    values[:len(corners)] = corners
    values[ps.n:ps.n + len(corners)] = corners[::-1]
    a = np.zeros((2, ps.l, ps.n), dtype=np.uint64)
    for index, p in enumerate(ps.q_primes):
        column = np.array([v % p for v in values], dtype=np.uint64).reshape(2, ps.n)
        a[:, index] = column
    b = np.zeros_like(a)
    b[0, :, 0] = 1
    return a, b


class CaseBuilder:
    """Collects registers, memory, ops and expectations while the machine runs them."""

    def __init__(self, spec, seed, trace_workspace=False):
        self.spec = spec
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.rotation = spec.get("engine") == "rotation"
        self.sets = build_sets(spec["sets"], self.rotation)
        self.table = table_image(self.sets)
        self.ram = ConstRam()
        for ps in self.sets:
            # the rotation engine reads no LIFT, SCALE_A or SCALE_B block
            unused = int(self.rng.integers(0, 1 << 32)) if self.rotation else 0
            self.ram.add_set(ps, self.rotation, unused)
        self.cursor = DATA_BASE
        self.ws_base = None
        if "workspace_reserve" in spec:
            self.ws_base = self.alloc(reserved_workspace(self))
        self.regions = []
        self.commands = []
        self.ops = []
        self.outputs = []
        self.adds = []
        self.pending_checks = []
        self.check_count = 0
        self.trace_workspace = trace_workspace
        self.secrets = [ternary(self.rng, ps.n) for ps in self.sets]
        self.keys = [None] * len(self.sets)
        self.galois_keys = {}

    # memory allocation

    def alloc(self, size):
        address = self.cursor
        self.cursor += -(-size // PAGE) * PAGE
        return address

    def place(self, values, initial=True):
        values = np.asarray(values, dtype=np.uint64)
        address = self.alloc(4 * values.size)
        if initial:
            self.regions.append((address, values.ravel()))
        return address

    def key_address(self, s):
        if self.keys[s] is None:
            ps = self.sets[s]
            key = relin_key(ps, self.secrets[s], self.rng)
            self.keys[s] = self.place(key)
        return self.keys[s]

    def fresh(self, s, kind):
        ps = self.sets[s]
        plain = message(self.rng, kind, ps.t, ps.n)
        ct = encrypt(ps, self.secrets[s], plain, self.rng)
        return dict(address=self.place(ct), ct=ct, plain=plain, set=s)

    # commands

    def out_bytes(self, opcode, s):
        ps = self.sets[s]
        return 4 * (2 if opcode == OP_MUL_RELIN else 3) * ps.l * ps.n

    def add_command(self, opcode, s, a, b, out_address=None):
        ps = self.sets[s]
        polys = 2 if opcode == OP_MUL_RELIN else 3
        if out_address is None:
            out_address = self.alloc(self.out_bytes(opcode, s))
        key_address = self.key_address(s) if opcode == OP_MUL_RELIN else 0
        index = len(self.commands)
        tag = TAG_BASE + (self.seed & 0xFF) * 256 + index
        command = dict(index=index, opcode=opcode, set=s, tag=tag, a=a, b=b, key=key_address,
                       out=out_address, polys=polys)
        if a.get("plain") is not None and b.get("plain") is not None:
            command["plain"] = plain_mul(a["plain"], b["plain"], ps.t)
        else:
            command["plain"] = None
        self.commands.append(command)
        return command

    def result(self, command):
        return dict(address=command["out"], plain=command["plain"], set=command["set"],
                    ct=None, command=command["index"])

    def xor(self, x, y):
        """Testbench addition of two ciphertexts into a new buffer."""
        ps = self.sets[x["set"]]
        lb = 4 * ps.n
        target = self.alloc(2 * ps.l * lb)
        for poly in range(2):
            offset = poly * ps.l * lb
            self.ops.append(f"add {target + offset:x} {x['address'] + offset:x} "
                            f"{y['address'] + offset:x} {ps.l} {ps.logn} {ps.q_entry}")
        plain = plain_add(x["plain"], y["plain"], ps.t)
        self.adds.append(dict(target=target, x=x["address"], y=y["address"], set=x["set"]))
        self.pending_checks.append((target, 2 * ps.l * ps.n))
        return dict(address=target, plain=plain, set=x["set"], ct=None)

    # images

    def set_words(self, s):
        """CFG, T and BASES of a set. A rotation set carries the k, t and B entry of its spec,
        which the rotation engine must ignore."""
        ps = self.sets[s]
        if not self.rotation:
            return ps.cfg_word(), ps.t, ps.bases_word()
        spec = self.spec["sets"][s]
        cfg = ps.cfg_word() | (spec.get("k_reg", 0) & 0xF) << 12
        bases = ps.bases_word() | (spec.get("b_entry_reg", 0) & 0x1F) << 8
        return cfg, spec.get("t_reg", ps.t) & 0x3FFFF, bases

    def register_writes(self, n_commands):
        writes = []
        for entry in sorted(self.table):
            for word, value in enumerate(self.table[entry]):
                writes.append((REG_PRIME + PRIME_STRIDE * entry + 4 * word, value))
        for index, value in enumerate(self.ram.words):
            writes.append((REG_CONST + 4 * index, value))
        for s, ps in enumerate(self.sets):
            base = REG_SET + SET_STRIDE * s
            cfg, t, bases = self.set_words(s)
            writes += [(base, cfg), (base + 4, t), (base + 8, bases), (base + 12, ps.consts)]
        writes += [(REG_WS_BASE_LO, self.ws_base & 0xFFFFFFFF),
                   (REG_WS_BASE_HI, self.ws_base >> 32)]
        writes += [(REG_CMD_BASE_LO, CMD_BASE), (REG_CMD_BASE_HI, 0),
                   (REG_CMD_LOG2SIZE, self.ring_log2),
                   (REG_CPL_BASE_LO, CPL_BASE), (REG_CPL_BASE_HI, 0),
                   (REG_CPL_LOG2SIZE, self.ring_log2)]
        writes += [(REG_IRQ_ENABLE, 7), (REG_CTRL, 1)]
        return writes

    def finish_layout(self):
        n_commands = len(self.commands)
        self.ring_log2 = max(1, n_commands.bit_length())
        assert n_commands < 1 << self.ring_log2
        assert (1 << self.ring_log2) * DESCRIPTOR_BYTES <= CPL_BASE - CMD_BASE
        assert (1 << self.ring_log2) * RECORD_BYTES <= DATA_BASE - CPL_BASE
        if self.ws_base is None:
            self.ws_base = self.alloc(max_workspace(self))
        self.mem_end = self.cursor
        self.mem_words_log2 = max(16, (self.mem_end // 4 - 1).bit_length())
        for command in self.commands:
            words = descriptor_words(command["opcode"], command["set"], command["tag"],
                                     command["a"]["address"], command["b"]["address"],
                                     command["key"], command["out"], command.get("word", 0),
                                     command.get("reserved"))
            self.regions.append((CMD_BASE + DESCRIPTOR_BYTES * command["index"],
                                 np.array(words, dtype=np.uint64)))
        self.regions.sort(key=lambda region: region[0])

    # running

    def start_machine(self):
        machine = Machine(1 << self.mem_words_log2, trace_workspace=self.trace_workspace,
                          rotation=self.rotation)
        for address, values in self.regions:
            machine.write_words(address, values)
        self.initial_mem = machine.mem.copy()
        for offset, value in self.register_writes(len(self.commands)):
            machine.write_reg(offset, value)
        self.machine = machine
        self.submitted = 0

    def submit(self, tail, count=False):
        if count:
            self.ops.append("count")
        self.ops.append(f"submit {tail:x}")
        self.ops.append(f"wait {tail}")
        self.machine.write_reg(REG_CMD_TAIL, tail)
        if self.machine.records != tail:
            raise ValueError("the ring halted on a failed command before the last one")
        lines = []
        for command in self.commands[self.submitted:tail]:
            ps = self.sets[command["set"]]
            record = CPL_BASE + RECORD_BYTES * command["index"]
            status = (int(self.machine.read_words(record + 4, 1)[0]) >> 16) & 0xFF
            command["status"] = status
            if status == 0:
                words = self.machine.read_words(command["out"], command["polys"] * ps.l * ps.n)
                lines += _check_lines(command["out"], words)
            data, masks = record_check(command["tag"], command["index"], status)
            lines += [(record // 4 + i, d, m) for i, (d, m) in enumerate(zip(data, masks))]
        for address, count in self.pending_checks:
            lines += _check_lines(address, self.machine.read_words(address, count))
        self.pending_checks = []
        self.submitted = tail
        name = f"check{self.check_count}.hex"
        self.check_count += 1
        self.check_files[name] = lines
        self.ops.append(f"check {name}")

    def apply_adds(self):
        for add in self.adds:
            ps = self.sets[add["set"]]
            count = 2 * ps.l * ps.n
            x = self.machine.read_words(add["x"], count).reshape(2, ps.l, ps.n)
            y = self.machine.read_words(add["y"], count).reshape(2, ps.l, ps.n)
            self.machine.write_words(add["target"], add_ciphertexts(x, y, ps.q_primes))
        self.adds = []

    def dump(self, item, polys, name):
        ps = self.sets[item["set"]]
        count = polys * ps.l * ps.n
        self.ops.append(f"dump {item['address']:x} {count} {name}")
        self.outputs.append(dict(file=name, address_hex=f"{item['address']:x}", polys=polys,
                                 set=item["set"], command=item.get("command"),
                                 plaintext=None if item["plain"] is None
                                 else [int(v) for v in item["plain"]]))
        self.dumps[name] = self.machine.read_words(item["address"], count)


def _check_lines(address, words):
    base = address // 4
    return [(base + i, int(w), 0xFFFFFFFF) for i, w in enumerate(words)]


def build(spec, seed=None, trace_workspace=False):
    """Run a case spec through the model; return the builder with every file's content."""
    seed = spec.get("seed", 1) if seed is None else seed
    builder = CaseBuilder(spec, seed, trace_workspace)
    builder.check_files = {}
    builder.dumps = {}
    kind = spec.get("plaintext", "uniform")

    if builder.rotation and "circuit" in spec:
        build_rotate_sum(builder, spec["circuit"])
        return builder

    if "circuit" in spec:
        build_circuit(builder, spec["circuit"])
        return builder

    if builder.rotation:
        build_rotation(builder)
        return builder

    for entry in spec["commands"]:
        opcode = OPCODES[entry["op"]]
        s = entry.get("set", 0)
        out_address = None
        if entry.get("out_first"):
            out_address = builder.alloc(builder.out_bytes(opcode, s))
        if entry.get("inputs") == "scale_edge":
            ct_a, ct_b = scale_edge_inputs(builder.sets[s], builder.rng)
            a = dict(address=builder.place(ct_a), plain=None, set=s)
            b = dict(address=builder.place(ct_b), plain=None, set=s)
        else:
            a = builder.fresh(s, entry.get("plaintext", kind))
            b = builder.fresh(s, entry.get("plaintext", kind))
        builder.add_command(opcode, s, a, b, out_address)

    builder.finish_layout()
    builder.start_machine()
    builder.submit(len(builder.commands))
    for command in builder.commands:
        builder.dump(builder.result(command), command["polys"], f"out{command['index']}.hex")
    builder.ops.append("end")
    return builder


def rotation_message(rng, kind, ps):
    """A plaintext polynomial for the rotation engine.

    "slots" draws uniform slot values. "small" draws coefficients from -8 to 8,
    which l = 1 needs because q is then below t^2 and a full-range plaintext
    would not decrypt.
    """
    if kind == "slots":
        return encode(rng.integers(0, ps.t, size=ps.n, dtype=np.int64), ps.t)
    if kind == "small":
        return rng.integers(-8, 9, size=ps.n, dtype=np.int64)
    raise ValueError(f"unknown rotation plaintext kind {kind!r}")


def rotation_key_address(builder, s, g):
    if (s, g) not in builder.galois_keys:
        ps = builder.sets[s]
        key = rot.galois_key(ps, builder.secrets[s], g, builder.rng)
        builder.galois_keys[(s, g)] = builder.place(key)
    return builder.galois_keys[(s, g)]


def add_rotation_command(builder, entry):
    """ROTATE (step), CONJ (word, ignored) or GALOIS (g), or any raw opcode with a word."""
    s = entry.get("set", 0)
    ps = builder.sets[s]
    name = entry.get("op")
    opcode = entry["opcode"] if "opcode" in entry else {**OPCODES, **ROTATION_OPCODES}[name]
    if opcode == OP_ROTATE and "step" in entry:
        word = step_word(entry["step"])
    elif opcode == OP_GALOIS and "g" in entry:
        word = entry["g"] & 0xFFFFFFFF
    else:
        word = entry.get("word", 0) & 0xFFFFFFFF
    bad = opcode not in ROTATION_OPCODES.values() or not galois_valid(opcode, word, ps.n)
    g = None if bad else galois_element(opcode, word, ps.n)

    kind = entry.get("plaintext", "small" if ps.l == 1 else "slots")
    message = rotation_message(builder.rng, kind, ps)
    ct = encrypt(ps, builder.secrets[s], message, builder.rng)
    plain = message % ps.t

    # out_offset places ADDR_OUT that many limbs from ADDR_A (0 is in place)
    lb = 4 * ps.n
    offset = entry.get("out_offset")
    if offset is None and entry.get("out_first"):
        out_address = builder.alloc(2 * ps.l * lb)
        a_address = builder.place(ct)
    elif offset is None:
        a_address = builder.place(ct)
        out_address = builder.alloc(2 * ps.l * lb)
    else:
        base = builder.alloc((2 * ps.l + abs(offset)) * lb)
        a_address = base + max(-offset, 0) * lb
        builder.regions.append((a_address, ct.ravel().astype(np.uint64)))
        out_address = a_address + offset * lb
    key_address = 0 if bad else rotation_key_address(builder, s, g)

    # ADDR_B and bytes 44 to 63 are ignored, so they carry garbage
    addr_b = int(builder.rng.integers(0, 1 << 62))
    reserved = [int(v) for v in builder.rng.integers(0, 1 << 32, size=5)]
    index = len(builder.commands)
    tag = TAG_BASE + (builder.seed & 0xFF) * 256 + index
    command = dict(index=index, opcode=opcode, set=s, tag=tag, a=dict(address=a_address),
                   b=dict(address=addr_b), key=key_address, out=out_address, polys=2,
                   word=word, reserved=reserved, bad=bad, g=g, slots_in=decode(plain, ps.t),
                   plain=None if bad else automorphism(plain, g, ps.t))
    builder.commands.append(command)
    return command


def build_rotation(builder):
    """Rotation commands, one doorbell per run of valid commands and one per failing command."""
    for entry in builder.spec["commands"]:
        add_rotation_command(builder, entry)
    builder.finish_layout()
    builder.start_machine()

    commands = builder.commands
    tail = 0
    while tail < len(commands):
        if commands[tail]["bad"]:
            builder.submit(tail + 1, count=True)
            builder.ops.append("ring_traffic 1 1")
            builder.ops.append("resume")
            builder.machine.resume()
            tail += 1
            continue
        end = tail
        while end < len(commands) and not commands[end]["bad"]:
            end += 1
        builder.submit(end)
        tail = end

    for command in commands:
        if command["bad"]:
            continue
        builder.dump(builder.result(command), 2, f"out{command['index']}.hex")
        builder.outputs[-1]["rotation"] = dict(
            op=command["opcode"], word=command["word"], g=command["g"],
            slots_in=[int(v) for v in command["slots_in"]])
    builder.ops.append("end")


def chained_rotation(builder, opcode, word, source):
    """A ROTATE or CONJ command that reads a ciphertext already placed in memory."""
    s = source["set"]
    ps = builder.sets[s]
    g = galois_element(opcode, word, ps.n)
    out_address = builder.alloc(2 * ps.l * 4 * ps.n)
    addr_b = int(builder.rng.integers(0, 1 << 62))
    reserved = [int(v) for v in builder.rng.integers(0, 1 << 32, size=5)]
    index = len(builder.commands)
    tag = TAG_BASE + (builder.seed & 0xFF) * 256 + index
    command = dict(index=index, opcode=opcode, set=s, tag=tag,
                   a=dict(address=source["address"]), b=dict(address=addr_b),
                   key=rotation_key_address(builder, s, g), out=out_address, polys=2,
                   word=word, reserved=reserved, bad=False, g=g,
                   slots_in=decode(source["plain"], ps.t),
                   plain=automorphism(source["plain"], g, ps.t))
    builder.commands.append(command)
    return command


def rotate_sum_evaluation(slots, t):
    """Plaintext evaluation of the rotate-and-sum circuit: every slot holds the sum of all."""
    return np.full(len(slots), int(np.sum(np.asarray(slots, dtype=np.int64) % t)) % t,
                   dtype=np.int64)


def build_rotate_sum(builder, circuit):
    """Rotate-and-sum on one encrypted batched vector, chained through memory.

    The input x0 encrypts N uniform slot values v. For k = 0 to log2 N - 2 the
    engine computes y_k = ROTATE(x_k, 2^k) and the testbench adds
    x_(k+1) = x_k + y_k, so after step k slot i of a row holds the sum of the
    2^(k+1) slots i, i + 1, ... of that row (indices mod N/2). After the last
    step (k = log2 N - 2, a step of N/4) every slot of row r holds the sum of
    row r. The engine then computes z = CONJ(x_(log2 N - 1)), which swaps the
    rows, and the testbench adds the final ciphertext x_(log2 N - 1) + z, whose
    every slot holds the sum of all N slots mod t. At N = 2^12 that is eleven
    ROTATE commands, one CONJ and twelve additions.

    Each command reads the sum that the addition before it wrote, so it is
    submitted only after that addition. Every command output and every sum is
    checked word by word, and each command output and the final ciphertext are
    dumped for decryption.
    """
    if circuit.get("kind") != "rotate_sum":
        raise ValueError(f"unknown rotation circuit {circuit.get('kind')!r}")
    s = 0
    ps = builder.sets[s]
    n, t = ps.n, ps.t
    slots = builder.rng.integers(0, t, size=n, dtype=np.int64)
    plain = encode(slots, t)
    ct = encrypt(ps, builder.secrets[s], plain, builder.rng)
    source = dict(address=builder.place(ct), plain=plain % t, set=s, ct=None)

    # plan the chain; each stage is the additions before a command, then the command
    stages = []
    additions = ([], [], [])
    for k in range(ps.logn - 1):
        command = chained_rotation(builder, OP_ROTATE, step_word(1 << k), source)
        stages.append(additions + (command,))
        source = builder.xor(source, builder.result(command))
        additions = _take_additions(builder)
    row_sums = [int(row.sum()) % t for row in slots.reshape(2, n // 2)]
    assert np.array_equal(decode(source["plain"], t), np.repeat(row_sums, n // 2)), \
        "the rotations do not leave the row sums in every slot"
    command = chained_rotation(builder, OP_CONJ, 0, source)
    stages.append(additions + (command,))
    final = builder.xor(source, builder.result(command))
    final_ops, final_adds, final_checks = _take_additions(builder)
    evaluation = rotate_sum_evaluation(slots, t)
    assert np.array_equal(decode(final["plain"], t), evaluation), \
        "the chained plaintext differs from the plaintext evaluation"

    # run the stages on the model, one doorbell each
    builder.finish_layout()
    builder.start_machine()
    for entry, p in zip(ps.q_entries, ps.q_primes):
        builder.ops.append(f"prime {entry} {p:x}")
    for ops, adds, checks, command in stages:
        builder.ops += ops
        builder.adds = adds
        builder.apply_adds()
        builder.pending_checks = checks
        builder.submit(command["index"] + 1)
    builder.ops += final_ops
    builder.adds = final_adds
    builder.apply_adds()
    lines = []
    for address, size in final_checks:
        lines += _check_lines(address, builder.machine.read_words(address, size))
    name = f"check{builder.check_count}.hex"
    builder.check_files[name] = lines
    builder.ops.append(f"check {name}")

    # dumps: every command output, then the final sum
    for command in builder.commands:
        builder.dump(builder.result(command), 2, f"out{command['index']}.hex")
        builder.outputs[-1]["rotation"] = dict(
            op=command["opcode"], word=command["word"], g=command["g"],
            slots_in=[int(v) for v in command["slots_in"]])
    builder.dump(final, 2, "final.hex")
    builder.outputs[-1]["slots"] = [int(v) for v in evaluation]
    builder.ops.append("end")


def _take_additions(builder):
    """The add ops, additions and checks collected since the last call, and clear them."""
    taken = (builder.ops[:], builder.adds[:], builder.pending_checks[:])
    builder.ops = []
    builder.adds = []
    builder.pending_checks = []
    return taken


def max_workspace(builder):
    size = rot.workspace_bytes if builder.rotation else workspace_bytes
    return max(size(ps) for ps in builder.sets)


def reserved_workspace(builder):
    """Bytes of a workspace sized for the spec's workspace_reserve shape, which must hold
    the workspace of every set of the case."""
    shape = builder.spec["workspace_reserve"]
    ps = ParamSet(shape["logn"], shape["l"], shape.get("k", 0), shape["dnum"], 0, [], [], [])
    size = rot.workspace_bytes(ps) if builder.rotation else workspace_bytes(ps)
    if size < max_workspace(builder):
        raise ValueError(f"a reserved workspace of {size:#x} bytes is smaller than the "
                         f"workspace of a set, {max_workspace(builder):#x} bytes")
    return size


def build_circuit(builder, circuit):
    """Depth-5 AND/XOR circuit: ANDs on the engine, XORs as testbench additions."""
    rng = np.random.default_rng(builder.seed + 1000)
    kind = circuit.get("encoding", "bit")
    width = circuit.get("ands_per_level", 2)
    depth = circuit.get("depth", CIRCUIT_DEPTH)
    wires = [dict(builder.fresh(0, kind), depth=0) for _ in range(circuit.get("inputs", 8))]

    # plan the gates first, memory for XOR buffers is allocated as they appear
    levels = []
    for level in range(1, depth + 1):
        gates = []
        for _ in range(width):
            previous = [w for w in wires if w["depth"] == level - 1]
            older = [w for w in wires if w["depth"] < level]
            left = previous[rng.integers(len(previous))]
            partners = [w for w in older if w is not left]
            right = partners[rng.integers(len(partners))]
            operands = []
            for operand in (left, right):
                if rng.integers(2):
                    other = older[rng.integers(len(older))]
                    if other is not operand:
                        operand = dict(builder.xor(operand, other), depth=operand["depth"])
                operands.append(operand)
            command = builder.add_command(OP_MUL_RELIN, 0, operands[0], operands[1])
            gates.append(command)
        levels.append((builder.ops[:], gates))
        builder.ops = []
        for command in gates:
            wires.append(dict(builder.result(command), depth=level))
        levels[-1] = levels[-1] + (builder.adds[:], builder.pending_checks[:])
        builder.adds = []
        builder.pending_checks = []

    last = [w for w in wires if w["depth"] == depth]
    final = last[0]
    for other in last[1:]:
        final = dict(builder.xor(final, other), depth=depth)
    final_ops = builder.ops[:]
    final_adds = builder.adds[:]
    final_checks = builder.pending_checks[:]
    builder.ops = []
    builder.adds = []
    builder.pending_checks = []

    builder.finish_layout()
    builder.start_machine()
    ps = builder.sets[0]
    for entry, p in zip(ps.q_entries, ps.q_primes):
        builder.ops.append(f"prime {entry} {p:x}")
    count = 0
    for add_ops, gates, adds, checks in levels:
        builder.ops += add_ops
        builder.adds = adds
        builder.apply_adds()
        builder.pending_checks = checks
        count += len(gates)
        builder.submit(count)
    builder.ops += final_ops
    builder.adds = final_adds
    builder.apply_adds()
    lines = []
    for address, size in final_checks:
        lines += _check_lines(address, builder.machine.read_words(address, size))
    name = f"check{builder.check_count}.hex"
    builder.check_files[name] = lines
    builder.ops.append(f"check {name}")

    for command in builder.commands:
        builder.dump(builder.result(command), 2, f"out{command['index']}.hex")
    builder.dump(final, 2, "final.hex")
    builder.ops.append("end")
    builder.circuit_levels = [[c["index"] for c in gates] for _, gates, _, _ in levels]


def decrypt_outputs(builder):
    """Decrypt every dump with the model and return (name, ok, budget) rows."""
    rows = []
    for output in builder.outputs:
        if output["plaintext"] is None:
            continue
        ps = builder.sets[output["set"]]
        words = builder.dumps[output["file"]].reshape(output["polys"], ps.l, ps.n)
        plain, budget = decrypt(ps, builder.secrets[output["set"]], words)
        ok = bool(np.array_equal(plain, output["plaintext"]))
        if "rotation" in output:
            expected = rotate_slots(output["rotation"]["slots_in"], output["rotation"]["g"])
            ok &= bool(np.array_equal(decode(plain, ps.t), expected))
        if "slots" in output:
            ok &= bool(np.array_equal(decode(plain, ps.t), output["slots"]))
        rows.append((output["file"], ok, budget))
    return rows


def timeout_cycles(builder):
    """A generous watchdog: four times a serial estimate at four butterflies and 128-bit beats."""
    total = 0
    for command in builder.commands:
        if command.get("bad"):
            continue
        ps = builder.sets[command["set"]]
        limbs = 8 * ps.l + 2 * ps.dnum * (ps.l + ps.alpha) + command["polys"] * ps.l
        regions = rot.workspace_limbs(ps) if builder.rotation else workspace_limbs(ps)
        limbs += 2 * sum(count for _, _, count in regions)
        total += butterflies(ps, command["opcode"]) // 4 + limbs * ps.n // 4
    return 4 * total + 200000


def write(builder, out_dir, name, model_dumps=False):
    """Write the case directory, with the model's dump files if model_dumps."""
    os.makedirs(out_dir, exist_ok=True)
    path = lambda file: os.path.join(out_dir, file)

    with open(path("regs.hex"), "w") as handle:
        for offset, value in builder.register_writes(len(builder.commands)):
            handle.write(f"{offset:04x} {value:08x}\n")

    with open(path("mem.hex"), "w") as handle:
        for address, values in builder.regions:
            handle.write(f"@{address // 4:x}\n")
            handle.write("".join(f"{int(v):08x}\n" for v in values))

    with open(path("ops.txt"), "w") as handle:
        handle.write("\n".join(builder.ops) + "\n")

    for file, lines in builder.check_files.items():
        with open(path(file), "w") as handle:
            handle.write("".join(f"{a:08x} {d:08x} {m:08x}\n" for a, d, m in lines))

    ps = builder.sets[builder.commands[0]["set"]]
    total_butterflies = sum(butterflies(builder.sets[c["set"]], c["opcode"])
                            for c in builder.commands if not c.get("bad"))
    config = [
        ("logn", ps.logn), ("l", ps.l), ("k", ps.k), ("dnum", ps.dnum), ("t", ps.t),
        ("timeout_cycles", timeout_cycles(builder)),
        ("mem_words_log2", builder.mem_words_log2),
        ("n_commands", len(builder.commands)),
        ("butterfly_bound", -(-total_butterflies // 16)),
        ("butterflies", total_butterflies),
        ("n_sets", len(builder.sets)),
        ("seed", builder.seed),
        ("cmd_base_hex", f"{CMD_BASE:x}"), ("cpl_base_hex", f"{CPL_BASE:x}"),
        ("ring_log2size", builder.ring_log2),
        ("ws_base_hex", f"{builder.ws_base:x}"),
        ("ws_bytes_hex", f"{max_workspace(builder):x}"),
        ("const_words", len(builder.ram.words)),
    ]
    # every byte range the engine may write: records, outputs, workspace
    windows = [(CPL_BASE, CPL_BASE + (RECORD_BYTES << builder.ring_log2))]
    for command in builder.commands:
        # a failing command may write nothing but its record
        if command.get("bad"):
            continue
        ps = builder.sets[command["set"]]
        size = 4 * command["polys"] * ps.l * ps.n
        windows.append((command["out"], command["out"] + size))
    workspace = max_workspace(builder)
    windows.append((builder.ws_base, builder.ws_base + workspace))
    with open(path("case.cfg"), "w") as handle:
        handle.write("".join(f"{key} {value}\n" for key, value in config))
        handle.write("".join(f"wr_window_hex {low:x} {high:x}\n" for low, high in windows))

    expect = dict(
        case=name, seed=builder.seed,
        sets=[dict(logn=p.logn, l=p.l, k=p.k, dnum=p.dnum, t=p.t, q_primes=p.q_primes,
                   b_primes=p.b_primes, p_primes=p.p_primes,
                   secret=[int(v) for v in builder.secrets[index]])
              for index, p in enumerate(builder.sets)],
        commands=[dict(index=c["index"], op=c["opcode"], set=c["set"], tag=c["tag"],
                       a_hex=f"{c['a']['address']:x}", b_hex=f"{c['b']['address']:x}",
                       key_hex=f"{c['key']:x}", out_hex=f"{c['out']:x}",
                       **(dict(galois_hex=f"{c['word']:x}", bad_param=c["bad"])
                          if builder.rotation else {}))
                  for c in builder.commands],
        outputs=builder.outputs,
    )
    if builder.rotation:
        expect["engine"] = "rotation"
    if hasattr(builder, "circuit_levels"):
        expect["circuit_levels"] = builder.circuit_levels
    with open(path("expect.json"), "w") as handle:
        json.dump(expect, handle)

    if model_dumps:
        for file, words in builder.dumps.items():
            with open(path(file), "w") as handle:
                handle.write("".join(f"{int(w):08x}\n" for w in words))

    if builder.trace_workspace:
        for index, placed in enumerate(builder.machine.traces):
            with open(path(f"workspace{index}.hex"), "w") as handle:
                for region, (address, words) in placed.items():
                    handle.write("".join(f"{a:08x} {d:08x} {m:08x}\n"
                                         for a, d, m in _check_lines(address, words)))
