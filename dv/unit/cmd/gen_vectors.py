#!/usr/bin/env python3
"""Stimulus and expected values for the sm_cmd unit testbench.

Every file is read with $readmemh. Fields are packed from bit 0 upwards in the
order given to pack(), and tb_cmd.sv unpacks them at the same positions.
"""

import argparse
import random
from pathlib import Path

MASK32 = (1 << 32) - 1

# register map: offset, reset, stored bits, kind
KIND_RO = 0
KIND_RW = 1
KIND_SPECIAL = 2

ST_DONE = 0
ST_AXI_ERROR = 1
ST_BAD_PARAM = 2

RESP_SLVERR = 2
RESP_DECERR = 3

PHASE_MAIN = 0
PHASE_VICTIM = 1
PHASE_AFTER_RESET = 2
PHASE_RESIZE = 3

FLAG_PROBE_LOCKED = 1
FLAG_DISABLE = 2
FLAG_STRAY_CTRL = 4
FLAG_SAME_CYCLE = 8

CMD_LOG2 = 3
CPL_LOG2 = 2
CONSTS = 200

# Resize case: both rings of eight entries, five commands, then both rings cut
# to four entries and grown back, which leaves every index at 5 mod 4 = 1, so
# one more command goes to entry 1 and record slot 1.
RESIZE_LOG2 = 3
RESIZE_SLOTS = [0, 1, 2, 3, 4, 1]

# forced situations of the first commands, as a roll below
FORCED_ROLLS = {3: 0.37, 4: 0.27, 5: 0.10, 6: 0.04, 7: 0.20, 8: 0.38, 9: 0.12, 10: 0.20}

# CTRL writes in the wrong state: a stray RESUME and FATAL_CLEAR while the
# command runs, or RESUME / FATAL_CLEAR in the cycle of the halt or fatal error
FORCED_CTRL = {4: FLAG_SAME_CYCLE, 5: FLAG_SAME_CYCLE, 7: FLAG_STRAY_CTRL}


def register_table(args):
    """Offset, reset value, bits kept on a write, and kind of every register."""
    hi_mask = (1 << (args.addr_w - 32)) - 1
    build = args.butterflies | args.logn_max << 8 | args.l_max << 12 | (args.data_w // 8) << 16
    return [
        (0x0000, args.id, 0, KIND_RO),
        (0x0004, build, 0, KIND_RO),
        (0x0008, 0, 0x1, KIND_SPECIAL),
        (0x000C, 0, 0, KIND_RO),
        (0x0010, 0, 0x7, KIND_SPECIAL),
        (0x0014, 0, 0x7, KIND_RW),
        (0x0018, 0, 0, KIND_RO),
        (0x0020, 0, 0, KIND_RO),
        (0x0024, 0, 0, KIND_RO),
        (0x0040, 0, MASK32, KIND_RW),
        (0x0044, 0, hi_mask, KIND_RW),
        (0x0048, 0, 0xF, KIND_SPECIAL),
        (0x004C, 0, 0xFFF, KIND_SPECIAL),
        (0x0050, 0, 0, KIND_RO),
        (0x0060, 0, MASK32, KIND_RW),
        (0x0064, 0, hi_mask, KIND_RW),
        (0x0068, 0, 0xF, KIND_SPECIAL),
        (0x006C, 0, 0xFFF, KIND_SPECIAL),
        (0x0070, 0, 0, KIND_RO),
        (0x0080, 0, MASK32, KIND_RW),
        (0x0084, 0, hi_mask, KIND_RW),
    ]


def unmapped_offsets(rng, args):
    """Offsets outside every register and table."""
    mapped = {offset for offset, _, _, _ in register_table(args)}
    picks = [0x001C, 0x0030, 0x0054, 0x0074, 0x0088, 0x00FC, 0x0200, 0x03FC, 0x0800, 0x4000, 0x7FFC]
    picks += [rng.randrange(0x0880, 0x7FFC, 4) for _ in range(5)]
    assert not mapped & set(picks)
    return picks


SET_MASKS = [0x800FFF1F, 0x0003FFFF, 0x001F1F1F, 0x00001FFF]


def set_image(rng):
    """Eight words per set: value written and value read back."""
    rows = []
    for _ in range(8):
        for word in range(8):
            value = rng.getrandbits(32)
            expect = value & SET_MASKS[word] if word < 4 else 0
            rows.append((value, expect))
    return rows


def prime_image(rng):
    """Eight words per entry, the last one reserved."""
    rows = []
    for _ in range(32):
        for word in range(8):
            value = rng.getrandbits(32)
            rows.append((value, value if word < 7 else 0))
    return rows


def const_image(rng, count):
    """Constant RAM words, both ends of the RAM included."""
    addrs = {0, 1, 8191, 8190, 4096}
    while len(addrs) < count:
        addrs.add(rng.randrange(8192))
    return [(a, rng.getrandbits(32)) for a in sorted(addrs)]


def pack(fields):
    """fields: list of (value, width) from bit 0 upwards."""
    word = 0
    shift = 0
    for value, width in fields:
        assert 0 <= value < 1 << width, (value, width)
        word |= value << shift
        shift += width
    assert shift <= 256
    return word


def galois_word(rng):
    """A GALOIS field: steps of both signs, their limits, and any 32-bit value."""
    roll = rng.random()
    if roll < 0.3:
        return rng.choice([0, 1, MASK32, 0x80000000, 0x7FFFFFFF, 2 * (1 << 14) - 1])
    if roll < 0.6:
        return rng.randrange(-(1 << 13), 1 << 13) & MASK32
    return rng.getrandbits(32)


def commands(rng, args, cfg):
    """Seven words per command: descriptor words 0 and 1, expected record with
    CYCLES zero, expected command addresses, control fields, the descriptor
    and record addresses, and the expected GALOIS word.

    The main run is followed by one command that a reset cuts short, two
    commands on the rings as they start over after that reset, and the
    commands of the resize case after a second reset.
    """
    cmd_size = 1 << CMD_LOG2
    cpl_size = 1 << CPL_LOG2
    addr_mask = (1 << args.addr_w) - 1
    plan = [PHASE_MAIN] * args.commands + [PHASE_VICTIM] + [PHASE_AFTER_RESET] * 2
    plan += [PHASE_RESIZE] * len(RESIZE_SLOTS)

    # a generator of its own, so the other fields stay as they were without it
    ctrl_rng = random.Random(args.seed * 1000003 + 17)
    galois_rng = random.Random(args.seed * 1000003 + 29)
    out = []
    after_reset = 0
    resized = 0
    for i, phase in enumerate(plan):
        if phase == PHASE_AFTER_RESET:
            position = after_reset
            after_reset += 1
        else:
            position = i
        slot = position % cmd_size
        cpl_slot = position % cpl_size
        cmd_base = cfg["cmd_base"]
        cpl_base = cfg["cpl_base"]
        if phase == PHASE_RESIZE:
            slot = cpl_slot = RESIZE_SLOTS[resized]
            resized += 1
            cmd_base -= cmd_base % (64 << RESIZE_LOG2)
            cpl_base -= cpl_base % (32 << RESIZE_LOG2)

        opcode = rng.choice([1, 2, 2, 2, rng.getrandbits(8)])
        pset = rng.getrandbits(3)
        op_word = opcode | pset << 8 | rng.getrandbits(21) << 11
        tag = rng.getrandbits(32)
        addrs = [rng.getrandbits(64) for _ in range(4)]
        word0 = pack([(op_word, 32), (tag, 32), (addrs[0], 64), (addrs[1], 64), (addrs[2], 64)])
        galois = galois_word(galois_rng)
        reserved = rng.getrandbits(192) >> 32
        word1 = pack([(addrs[3], 64), (galois, 32), (reserved, 160)])

        desc_err = 0
        rec_err = 0
        status = ST_DONE
        flags = 0
        delay = rng.randrange(0, 40)
        roll = rng.random()
        if phase == PHASE_MAIN and i in FORCED_ROLLS:
            roll = FORCED_ROLLS[i]
        if phase == PHASE_MAIN and i >= 2:
            if roll < 0.08:
                desc_err = 1
            elif roll < 0.16:
                status = ST_BAD_PARAM
            elif roll < 0.24:
                status = ST_AXI_ERROR
            elif roll < 0.30:
                rec_err = 1
            elif roll < 0.36:
                flags |= FLAG_PROBE_LOCKED
                delay = 400
            elif roll < 0.40:
                flags |= FLAG_DISABLE
                delay = 400
        if phase == PHASE_MAIN and i == 1:
            flags |= FLAG_PROBE_LOCKED
            delay = 400
        if phase == PHASE_VICTIM:
            delay = 2000
        if desc_err:
            status = ST_AXI_ERROR
        # a record write that fails after an AXI error of its command, whose
        # error stays the captured one
        late_rec_err = (phase == PHASE_MAIN and i >= 2 and i not in FORCED_CTRL
                        and status == ST_AXI_ERROR and (i == 10 or ctrl_rng.random() < 0.3))
        if late_rec_err:
            rec_err = 1
        ctrl_roll = ctrl_rng.random()
        if phase == PHASE_MAIN and i >= 2 and not desc_err and not flags:
            if i in FORCED_CTRL:
                flags |= FORCED_CTRL[i]
            elif not rec_err and ctrl_roll < 0.10:
                flags |= FLAG_STRAY_CTRL
            elif (rec_err or status != ST_DONE) and ctrl_roll < 0.25:
                flags |= FLAG_SAME_CYCLE
            if flags:
                delay = max(delay, 200)
        # some record writes fail again after the first FATAL_CLEAR
        if rec_err and (i == 4 or ctrl_rng.random() < 0.3):
            rec_err = 2

        err_addr = 0
        err_resp = 0
        err_write = 0
        desc_addr = cmd_base + 64 * slot
        if desc_err:
            err_addr = desc_addr + 32 * rng.getrandbits(1)
            err_resp = rng.choice([RESP_SLVERR, RESP_DECERR])
        elif status == ST_AXI_ERROR:
            err_addr = rng.getrandbits(args.addr_w)
            err_resp = rng.choice([RESP_SLVERR, RESP_DECERR])
            err_write = rng.getrandbits(1)

        rec_addr = cpl_base + 32 * cpl_slot
        if late_rec_err:
            rec_err_resp = ctrl_rng.choice([RESP_SLVERR, RESP_DECERR])
        else:
            rec_err_resp = rng.choice([RESP_SLVERR, RESP_DECERR]) if rec_err else 0
        fatal_info = (1 << 8 | 1 << 4 | rec_err_resp) if rec_err else 0

        if status == ST_AXI_ERROR:
            err_lo = err_addr & MASK32
            err_hi = err_addr >> 32
            err_info = 1 << 8 | err_write << 4 | err_resp
        else:
            err_lo = err_hi = err_info = 0
        record = pack([(0 if desc_err else tag, 32), (slot | status << 16, 32), (0, 32),
                       (err_lo, 32), (err_hi, 32), (err_info, 32), (0, 64)])
        expect_cmd = pack([(addrs[0] & addr_mask, 64), (addrs[1] & addr_mask, 64),
                           (addrs[2] & addr_mask, 64), (addrs[3] & addr_mask, 64)])
        misc = pack([(opcode, 8), (pset, 8), (status, 8), (err_resp, 8), (err_write, 8),
                     (desc_err, 8), (rec_err, 8), (phase, 8), (delay, 16), (flags, 16),
                     (err_addr, 64), (rec_err_resp, 32), (fatal_info, 32), (slot, 16),
                     (cpl_slot, 16)])
        addresses = pack([(desc_addr, 64), (rec_addr, 64)])
        out.append([word0, word1, record, expect_cmd, misc, addresses, galois])
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--commands", type=int, default=48)
    parser.add_argument("--butterflies", type=int, default=16)
    parser.add_argument("--logn-max", type=int, default=14)
    parser.add_argument("--l-max", type=int, default=8)
    parser.add_argument("--data-w", type=int, default=256)
    parser.add_argument("--addr-w", type=int, default=40)
    parser.add_argument("--id", type=lambda text: int(text, 0), default=0x534D0100)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # ring bases aligned to the ring sizes, not to a page
    addr_top = 1 << args.addr_w
    cfg = {
        "cmd_base": rng.randrange(0, addr_top, 64 << CMD_LOG2),
        "cpl_base": rng.randrange(0, addr_top, 32 << CPL_LOG2),
        "ws_base": rng.randrange(0, addr_top, 1 << 12),
    }

    with open(out / "regs.hex", "w") as f:
        for offset, reset, mask, kind in register_table(args):
            f.write(f"{pack([(kind, 8), (mask, 32), (reset, 32), (offset, 16)]):022x}\n")
    unmapped = unmapped_offsets(rng, args)
    with open(out / "unmapped.hex", "w") as f:
        for offset in unmapped:
            f.write(f"{offset:04x}\n")
    with open(out / "sets.hex", "w") as f:
        for value, expect in set_image(rng):
            f.write(f"{expect << 32 | value:016x}\n")
    with open(out / "primes.hex", "w") as f:
        for value, expect in prime_image(rng):
            f.write(f"{expect << 32 | value:016x}\n")
    consts = const_image(rng, CONSTS)
    with open(out / "consts.hex", "w") as f:
        for addr, value in consts:
            f.write(f"{addr << 32 | value:012x}\n")
    with open(out / "config.hex", "w") as f:
        config = pack([(cfg["cmd_base"], 64), (cfg["cpl_base"], 64), (cfg["ws_base"], 64),
                       (CMD_LOG2, 8), (CPL_LOG2, 8), (len(consts), 16), (RESIZE_LOG2, 8)])
        f.write(f"{config:064x}\n")
    cmds = commands(rng, args, cfg)
    with open(out / "commands.hex", "w") as f:
        for words in cmds:
            for word in words:
                f.write(f"{word:064x}\n")
    with open(out / "counts.hex", "w") as f:
        for count in (len(cmds), len(register_table(args)), len(unmapped)):
            f.write(f"{count:08x}\n")


if __name__ == "__main__":
    main()
