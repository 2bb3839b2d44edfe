"""Transaction-level model of the block: registers, command ring, memory and records."""

import numpy as np

from .bfv import SetView, execute
from .galois import OP_CONJ, OP_GALOIS, OP_ROTATE, galois_element, galois_valid
from . import rotation as rot
from .layout import (BLOCK_HEADER, CONST_WORDS, DESCRIPTOR_BYTES, ENTRIES, OP_MUL,
                     OP_MUL_RELIN, PAGE, PRIME_STRIDE, RECORD_BYTES, REG_CMD_BASE_HI,
                     REG_CMD_BASE_LO, REG_CMD_LOG2SIZE, REG_CMD_TAIL, REG_CONST,
                     REG_CPL_BASE_HI, REG_CPL_BASE_LO, REG_CPL_LOG2SIZE, REG_PRIME, REG_SET,
                     REG_WS_BASE_HI, REG_WS_BASE_LO, SET_STRIDE, workspace_limbs)

STATUS_DONE = 0
STATUS_BAD_PARAM = 2
LOGN_MIN = 12
AXI_ADDR_W = 40
RING_LOG2_MAX = 12
PAGE_WORDS = PAGE // 4


class Machine:
    """Registers and a word memory; commands run when the tail is written.

    The first mem_words words are one array, and 4 KiB pages above them are
    made on first write, so any AXI_ADDR_W-bit address can be used. With
    rotation set it is the rotation engine, sm_rot_top.
    """

    def __init__(self, mem_words, logn_max=14, l_max=8, trace_workspace=False,
                 addr_w=AXI_ADDR_W, rotation=False):
        self.mem = np.zeros(mem_words, dtype=np.uint32)
        self.pages = {}
        self.addr_mask = (1 << addr_w) - 1
        self.regs = {}
        self.logn_max = logn_max
        self.l_max = l_max
        self.trace_workspace = trace_workspace
        self.head = 0
        self.cpl_tail = 0
        self.records = 0
        self.traces = []
        self.halted = False
        self.check_scale = True
        self.rotation = rotation

    # registers

    def write_reg(self, offset, data):
        # the slave ignores offset bits 1:0
        offset &= 0xFFFC
        self.regs[offset] = data & 0xFFFFFFFF
        if offset == REG_CMD_TAIL:
            self.run()

    def reg(self, offset):
        return self.regs.get(offset, 0)

    def address(self, low, high):
        return (self.reg(low) | self.reg(high) << 32) & self.addr_mask

    def ring_size(self, offset):
        """A size field above 12 acts as 12."""
        return 1 << min(self.reg(offset) & 0xF, RING_LOG2_MAX)

    def const_word(self, index):
        return self.reg(REG_CONST + 4 * index)

    def entry_words(self, entry):
        base = REG_PRIME + PRIME_STRIDE * entry
        return [self.reg(base + 4 * word) for word in range(7)]

    # memory

    def spans(self, start, count):
        """(array, first index, offset into the request, length, page) pieces of a word range."""
        low = len(self.mem)
        done = 0
        while done < count:
            word = start + done
            if word < low:
                length = min(count - done, low - word)
                yield self.mem, word, done, length, None
            else:
                page, offset = divmod(word, PAGE_WORDS)
                length = min(count - done, PAGE_WORDS - offset)
                yield self.pages.get(page), offset, done, length, page
            done += length

    def read_words(self, byte_address, count):
        result = np.zeros(count, dtype=np.uint64)
        for array, first, done, length, _ in self.spans(byte_address // 4, count):
            if array is not None:
                result[done:done + length] = array[first:first + length]
        return result

    def write_words(self, byte_address, values):
        values = np.asarray(values, dtype=np.uint64).ravel().astype(np.uint32)
        for array, first, done, length, page in self.spans(byte_address // 4, len(values)):
            if array is None:
                array = self.pages[page] = np.zeros(PAGE_WORDS, dtype=np.uint32)
            array[first:first + length] = values[done:done + length]

    def read_limbs(self, byte_address, count, n):
        return self.read_words(byte_address, count * n).reshape(count, n)

    # command ring

    def run(self):
        size = self.ring_size(REG_CMD_LOG2SIZE)
        tail = self.reg(REG_CMD_TAIL) % size
        while self.head != tail and not self.halted:
            self.step(self.head)
            self.head = (self.head + 1) % size

    def resume(self):
        self.halted = False
        self.run()

    def step(self, index):
        base = self.address(REG_CMD_BASE_LO, REG_CMD_BASE_HI) + DESCRIPTOR_BYTES * index
        words = [int(w) for w in self.read_words(base, 16)]
        opcode = words[0] & 0xFF
        pset = (words[0] >> 8) & 0x7
        tag = words[1]
        # address bits above AXI_ADDR_W are ignored
        addrs = [(words[2 + 2 * i] | words[3 + 2 * i] << 32) & self.addr_mask for i in range(4)]
        if self.rotation:
            self.step_rotation(index, opcode, pset, tag, addrs, words[10])
            return
        view = self.validate(opcode, pset, addrs)
        if view is None:
            self.record(tag, index, STATUS_BAD_PARAM)
            return

        lb = 4 * view.n
        l = view.l
        a = self.read_limbs(addrs[0], 2 * l, view.n).reshape(2, l, view.n)
        b = self.read_limbs(addrs[1], 2 * l, view.n).reshape(2, l, view.n)
        key = None
        if opcode == OP_MUL_RELIN:
            width = l + view.alpha
            key = self.read_limbs(addrs[2], 2 * view.dnum * width, view.n)
            key = key.reshape(view.dnum, 2, width, view.n)
        result, trace = execute(view, opcode, a, b, key, check=self.check_scale)
        self.write_words(addrs[3], result)

        # the workspace content is undefined, so it is kept aside for debugging only
        if self.trace_workspace:
            workspace = self.address(REG_WS_BASE_LO, REG_WS_BASE_HI)
            placed = {}
            for name, first, count in workspace_limbs(view):
                if name in trace:
                    placed[name] = (workspace + first * lb, trace[name].ravel())
            self.traces.append(placed)
        self.record(tag, index, STATUS_DONE)

    def step_rotation(self, index, opcode, pset, tag, addrs, word):
        view = self.validate_rotation(opcode, pset, addrs, word)
        if view is None:
            self.record(tag, index, STATUS_BAD_PARAM)
            return
        l, n = view.l, view.n
        g = galois_element(opcode, word, n)
        ct = self.read_limbs(addrs[0], 2 * l, n).reshape(2, l, n)
        width = l + view.alpha
        key = self.read_limbs(addrs[2], 2 * view.dnum * width, n).reshape(view.dnum, 2, width, n)
        result, trace = rot.rotate(view, g, ct, key, check=self.check_scale)
        self.write_words(addrs[3], result)
        if self.trace_workspace:
            workspace = self.address(REG_WS_BASE_LO, REG_WS_BASE_HI)
            self.traces.append({name: (workspace + first * 4 * n, trace[name].ravel())
                                for name, first, count in rot.workspace_limbs(view)
                                if name in trace})
        self.record(tag, index, STATUS_DONE)

    def record(self, tag, index, status):
        size = self.ring_size(REG_CPL_LOG2SIZE)
        base = self.address(REG_CPL_BASE_LO, REG_CPL_BASE_HI) + RECORD_BYTES * self.cpl_tail
        self.write_words(base, [tag, index | status << 16, 0, 0, 0, 0, 0, 0])
        self.cpl_tail = (self.cpl_tail + 1) % size
        self.records += 1
        if status != STATUS_DONE:
            self.halted = True

    # parameter-set validation

    def validate(self, opcode, pset, addrs):
        base = REG_SET + SET_STRIDE * pset
        cfg = self.reg(base)
        t = self.reg(base + 4) & 0x3FFFF
        bases = self.reg(base + 8)
        consts = self.reg(base + 12) & 0x1FFF
        logn = cfg & 0x1F
        l = (cfg >> 8) & 0xF
        k = (cfg >> 12) & 0xF
        dnum = (cfg >> 16) & 0xF
        q_entry = bases & 0x1F
        b_entry = (bases >> 8) & 0x1F
        p_entry = (bases >> 16) & 0x1F
        if opcode not in (OP_MUL, OP_MUL_RELIN) or not cfg >> 31:
            return None
        if not LOGN_MIN <= logn <= self.logn_max:
            return None
        if not 1 <= l <= self.l_max or not 1 <= dnum <= l:
            return None
        if not 1 <= k <= self.l_max + 2 or not 2 <= t <= (1 << 17) + 1:
            return None
        alpha = -(-l // dnum)
        if q_entry + l > ENTRIES or b_entry + k > ENTRIES or p_entry + alpha > ENTRIES:
            return None
        if consts + 4 + dnum > CONST_WORDS:
            return None
        used = [addrs[0], addrs[1], addrs[3]] + ([addrs[2]] if opcode == OP_MUL_RELIN else [])
        if any(address % PAGE for address in used):
            return None

        entries = set(range(q_entry, q_entry + l)) | set(range(b_entry, b_entry + k))
        entries |= set(range(p_entry, p_entry + alpha))
        entry_words = {e: self.entry_words(e) for e in entries}
        blocks = []
        for index in range(4 + dnum):
            start = self.const_word(consts + index)
            header = self.const_word(start)
            n, n_out = header & 0xFF, (header >> 8) & 0xFF
            length = BLOCK_HEADER + 4 * n + n_out * (n + 1)
            blocks.append([self.const_word(start + i) for i in range(length)])
        return SetView(logn, l, k, dnum, t, q_entry, b_entry, p_entry, entry_words, blocks)

    def validate_rotation(self, opcode, pset, addrs, word):
        """The rotation engine's checks: no t, k or B run, ADDR_B unused, g or step in range."""
        base = REG_SET + SET_STRIDE * pset
        cfg = self.reg(base)
        bases = self.reg(base + 8)
        consts = self.reg(base + 12) & 0x1FFF
        logn = cfg & 0x1F
        l = (cfg >> 8) & 0xF
        dnum = (cfg >> 16) & 0xF
        q_entry = bases & 0x1F
        p_entry = (bases >> 16) & 0x1F
        if opcode not in (OP_ROTATE, OP_CONJ, OP_GALOIS) or not cfg >> 31:
            return None
        if not LOGN_MIN <= logn <= self.logn_max:
            return None
        if not 1 <= l <= self.l_max or not 1 <= dnum <= l:
            return None
        alpha = -(-l // dnum)
        if q_entry + l > ENTRIES or p_entry + alpha > ENTRIES:
            return None
        if consts + 4 + dnum > CONST_WORDS:
            return None
        if any(address % PAGE for address in (addrs[0], addrs[2], addrs[3])):
            return None
        if not galois_valid(opcode, word, 1 << logn):
            return None

        # only the PCONV and MODUP directory words are read
        entries = set(range(q_entry, q_entry + l)) | set(range(p_entry, p_entry + alpha))
        entry_words = {e: self.entry_words(e) for e in entries}
        blocks = [None, None, None]
        for index in range(3, 4 + dnum):
            start = self.const_word(consts + index)
            header = self.const_word(start)
            n, n_out = header & 0xFF, (header >> 8) & 0xFF
            length = BLOCK_HEADER + 4 * n + n_out * (n + 1)
            blocks.append([self.const_word(start + i) for i in range(length)])
        return SetView(logn, l, 0, dnum, 0, q_entry, 0, p_entry, entry_words, blocks)
