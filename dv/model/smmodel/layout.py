"""Register images, prime table, constant RAM, workspace, descriptors and records."""

from dataclasses import dataclass, field
from math import prod

from .arith import MASK32, barrett_mu, find_psi
from .galois import OP_CONJ, OP_GALOIS, OP_ROTATE
from .rns import alpha_of, conv_constants, digits, scale_constants

# register offsets
REG_CTRL = 0x0008
REG_IRQ_ENABLE = 0x0014
REG_CMD_BASE_LO = 0x0040
REG_CMD_BASE_HI = 0x0044
REG_CMD_LOG2SIZE = 0x0048
REG_CMD_TAIL = 0x004C
REG_CPL_BASE_LO = 0x0060
REG_CPL_BASE_HI = 0x0064
REG_CPL_LOG2SIZE = 0x0068
REG_CPL_TAIL = 0x0070
REG_WS_BASE_LO = 0x0080
REG_WS_BASE_HI = 0x0084
REG_SET = 0x0100
REG_PRIME = 0x0400
REG_CONST = 0x8000
SET_STRIDE = 32
PRIME_STRIDE = 32

ENTRIES = 32
PSETS = 8
CONST_WORDS = 8192
BLOCK_HEADER = 16
CONV_IN_MAX = 16
CONV_OUT_MAX = 17

OP_MUL = 1
OP_MUL_RELIN = 2
OPCODES = {"MUL": OP_MUL, "MUL_RELIN": OP_MUL_RELIN}
ROTATION_OPCODES = {"ROTATE": OP_ROTATE, "CONJ": OP_CONJ, "GALOIS": OP_GALOIS}

DESCRIPTOR_BYTES = 64
RECORD_BYTES = 32
PAGE = 4096

# directory words below 4, MODUP blocks follow at 4 + d
KIND_LIFT = 0
KIND_SCALE_A = 1
KIND_SCALE_B = 2
KIND_PCONV = 3
KIND_MODUP = 4
KINDS = {"LIFT": KIND_LIFT, "SCALE_A": KIND_SCALE_A, "SCALE_B": KIND_SCALE_B,
         "PCONV": KIND_PCONV, "MODUP": KIND_MODUP}


@dataclass
class ParamSet:
    """One parameter set: bases, prime-table entries and its constant directory."""

    logn: int
    l: int
    k: int
    dnum: int
    t: int
    q_primes: list
    b_primes: list
    p_primes: list
    q_entry: int = 0
    b_entry: int = 0
    p_entry: int = 0
    consts: int = 0
    psis: dict = field(default_factory=dict)

    @property
    def n(self):
        return 1 << self.logn

    @property
    def alpha(self):
        return alpha_of(self.l, self.dnum)

    @property
    def digits(self):
        return digits(self.l, self.dnum)

    @property
    def q(self):
        return prod(self.q_primes)

    @property
    def big_b(self):
        return prod(self.b_primes)

    @property
    def big_p(self):
        return prod(self.p_primes)

    def psi(self, p):
        if p not in self.psis:
            self.psis[p] = find_psi(p, self.logn)
        return self.psis[p]

    def psi_list(self, primes):
        return [self.psi(p) for p in primes]

    def digit_primes(self, d):
        first, count = self.digits[d]
        return self.q_primes[first:first + count]

    def digit_entries(self, d):
        first, count = self.digits[d]
        return list(range(self.q_entry + first, self.q_entry + first + count))

    @property
    def q_entries(self):
        return list(range(self.q_entry, self.q_entry + self.l))

    @property
    def b_entries(self):
        return list(range(self.b_entry, self.b_entry + self.k))

    @property
    def p_entries(self):
        return list(range(self.p_entry, self.p_entry + self.alpha))

    def check(self, rotation=False):
        """Raise if the set breaks a rule of the engine or of the host."""
        primes = self.q_primes + self.b_primes + self.p_primes
        assert len(set(primes)) == len(primes), "primes of a set must be distinct"
        assert 12 <= self.logn <= 14, "log2 N out of range"
        assert 1 <= self.l <= 8 and 1 <= self.dnum <= self.l
        if rotation:
            # no B base, and t only matters to the slots
            assert self.k == 0 and self.t % (2 * self.n) == 1, "t must be 1 mod 2N"
            for first, count in [(self.q_entry, self.l), (self.p_entry, self.alpha)]:
                assert first + count <= ENTRIES, "entry run passes entry 31"
            for p in primes:
                assert (1 << 30) < p < (1 << 31) and p % (2 * self.n) == 1
            return
        assert 1 <= self.k <= 10
        assert 2 <= self.t <= (1 << 17) + 1
        assert self.l + self.k + self.alpha <= ENTRIES
        assert self.big_b >= (1 << 8) * self.t * self.n * self.q, "B too small"
        runs = [(self.q_entry, self.l), (self.b_entry, self.k), (self.p_entry, self.alpha)]
        for first, count in runs:
            assert first + count <= ENTRIES, "entry run passes entry 31"
        for p in primes:
            assert (1 << 30) < p < (1 << 31) and p % (2 * self.n) == 1

    def cfg_word(self):
        return (self.logn | self.l << 8 | self.k << 12 | self.dnum << 16 | 1 << 31)

    def bases_word(self):
        return self.q_entry | self.b_entry << 8 | self.p_entry << 16


def choose_k(t, logn, q_primes, candidates):
    """Smallest k with B = prod(candidates[:k]) >= 2^8 t N q."""
    bound = (1 << 8) * t * (1 << logn) * prod(q_primes)
    product = 1
    for k, p in enumerate(candidates, start=1):
        product *= p
        if product >= bound:
            return k
    raise ValueError("not enough B candidates")


def prime_entry_words(p, logn, psi, big_p=None, role="q"):
    """The seven defined words of a prime-table entry (offsets 0x00 to 0x18)."""
    n = 1 << logn
    p_inv = pow(big_p, -1, p) if role == "q" else 0
    half = (big_p // 2) % p if role in ("q", "p") else 0
    return [p, barrett_mu(p), psi, pow(psi, -1, p), pow(n, -1, p), p_inv, half]


def conv_block(in_primes, out_primes, kind, in_entries, out_entries, t=None):
    """Constant-RAM words of one conversion block; kind is a KIND_ value or its name."""
    kind = KINDS.get(kind, kind)
    n = len(in_primes)
    n_out = len(out_primes)
    if not (1 <= n <= CONV_IN_MAX and 1 <= n_out <= CONV_OUT_MAX):
        raise ValueError("conversion block too large")
    words = [0] * (BLOCK_HEADER + 4 * n + n_out * (n + 1))
    words[0] = n | n_out << 8
    for j, entry in enumerate(in_entries):
        words[1 + j // 4] |= entry << (8 * (j % 4))
    for m, entry in enumerate(out_entries):
        words[5 + m // 4] |= entry << (8 * (m % 4))

    if kind == KIND_SCALE_A:
        fractions, matrix, wrap = scale_constants(in_primes, out_primes, t)
        pre = [0] * n
    else:
        pre, fractions, matrix, wrap = conv_constants(in_primes, out_primes)

    for j in range(n):
        base = BLOCK_HEADER + 4 * j
        words[base] = pre[j]
        words[base + 1] = fractions[j] & MASK32
        words[base + 2] = (fractions[j] >> 32) & MASK32
        words[base + 3] = fractions[j] >> 64
    for m in range(n_out):
        base = BLOCK_HEADER + 4 * n + m * (n + 1)
        words[base] = wrap[m]
        words[base + 1:base + 1 + n] = matrix[m]
    assert all(0 <= w <= MASK32 for w in words)
    return words


def parse_block(words):
    """Decode a conversion block into entries and constants."""
    n = words[0] & 0xFF
    n_out = (words[0] >> 8) & 0xFF
    in_entries = [(words[1 + j // 4] >> (8 * (j % 4))) & 0xFF for j in range(n)]
    out_entries = [(words[5 + m // 4] >> (8 * (m % 4))) & 0xFF for m in range(n_out)]
    pre = []
    fractions = []
    for j in range(n):
        base = BLOCK_HEADER + 4 * j
        pre.append(words[base])
        fractions.append(words[base + 1] | words[base + 2] << 32 | words[base + 3] << 64)
    wrap = []
    matrix = []
    for m in range(n_out):
        base = BLOCK_HEADER + 4 * n + m * (n + 1)
        wrap.append(words[base])
        matrix.append(list(words[base + 1:base + 1 + n]))
    return dict(n=n, n_out=n_out, in_entries=in_entries, out_entries=out_entries,
                pre=pre, fractions=fractions, wrap=wrap, matrix=matrix)


def set_blocks(ps):
    """Return the blocks of a set in directory order: LIFT, SCALE_A, SCALE_B, PCONV, MODUP d."""
    pq_primes = ps.q_primes + ps.p_primes
    pq_entries = ps.q_entries + ps.p_entries
    blocks = [
        conv_block(ps.q_primes, ps.b_primes, KIND_LIFT, ps.q_entries, ps.b_entries),
        conv_block(ps.q_primes, ps.b_primes, KIND_SCALE_A, ps.q_entries, ps.b_entries, ps.t),
        conv_block(ps.b_primes, ps.q_primes, KIND_SCALE_B, ps.b_entries, ps.q_entries),
        conv_block(ps.p_primes, ps.q_primes, KIND_PCONV, ps.p_entries, ps.q_entries),
    ]
    for d in range(ps.dnum):
        blocks.append(conv_block(ps.digit_primes(d), pq_primes, KIND_MODUP,
                                 ps.digit_entries(d), pq_entries))
    return blocks


def rotation_blocks(ps):
    """The blocks that the rotation engine reads, by directory word: PCONV, then MODUP d."""
    pq_primes = ps.q_primes + ps.p_primes
    pq_entries = ps.q_entries + ps.p_entries
    blocks = [None, None, None,
              conv_block(ps.p_primes, ps.q_primes, KIND_PCONV, ps.p_entries, ps.q_entries)]
    for d in range(ps.dnum):
        blocks.append(conv_block(ps.digit_primes(d), pq_primes, KIND_MODUP,
                                 ps.digit_entries(d), pq_entries))
    return blocks


class ConstRam:
    """Constant RAM image built set by set: directory, then the set's blocks."""

    def __init__(self):
        self.words = []

    def add_set(self, ps, rotation=False, unused_word=0):
        """A rotation set gets unused_word in the LIFT, SCALE_A and SCALE_B directory words."""
        blocks = rotation_blocks(ps) if rotation else set_blocks(ps)
        directory = len(self.words)
        self.words.extend([0] * (4 + ps.dnum))
        for index, block in enumerate(blocks):
            if block is None:
                self.words[directory + index] = unused_word
                continue
            self.words[directory + index] = len(self.words)
            self.words.extend(block)
        if len(self.words) > CONST_WORDS:
            raise ValueError("constant RAM overflow")
        ps.consts = directory
        return directory


def workspace_limbs(ps):
    """Workspace regions of a set as (name, first limb, limb count)."""
    l, k, alpha, dnum = ps.l, ps.k, ps.alpha, ps.dnum
    sizes = [("LIFT", 4 * k), ("TEN", 3 * (l + k)), ("Z", 3 * k), ("CP", 3 * l),
             ("EXT", dnum * (l + alpha)), ("ACCP", 2 * alpha), ("CONV", 2 * l)]
    regions = []
    first = 0
    for name, count in sizes:
        regions.append((name, first, count))
        first += count
    return regions


def workspace_bytes(ps):
    """Workspace size in bytes."""
    name, first, count = workspace_limbs(ps)[-1]
    return (first + count) * 4 * ps.n


def descriptor_words(opcode, pset, tag, addr_a, addr_b, addr_key, addr_out, galois=0,
                     reserved=None):
    """The sixteen words of a command descriptor; reserved fills words 11 to 15."""
    words = [opcode | pset << 8, tag]
    for address in (addr_a, addr_b, addr_key, addr_out):
        words += [address & MASK32, address >> 32]
    words += [galois & MASK32] + list(reserved or [0] * 5)
    return words


def record_check(tag, index, status=0):
    """Expected record words and masks, CYCLES not compared."""
    data = [tag, index | status << 16, 0, 0, 0, 0, 0, 0]
    masks = [MASK32, MASK32, 0, MASK32, MASK32, MASK32, MASK32, MASK32]
    return data, masks


def butterflies(ps, opcode):
    """Radix-2 butterflies of one command."""
    per_transform = (ps.n // 2) * ps.logn
    if opcode in ROTATION_OPCODES.values():
        return (3 * ps.dnum + 2) * (ps.l + ps.alpha) * per_transform
    transforms = 7 * (ps.l + ps.k)
    if opcode == OP_MUL_RELIN:
        transforms += (3 * ps.dnum + 2) * (ps.l + ps.alpha)
    return transforms * per_transform
