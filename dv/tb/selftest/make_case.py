#!/usr/bin/env python3
"""Writes the small case directory that the BFM self-test bench reads."""

import argparse
import pathlib
import random

MEM_WORDS_LOG2 = 16
# byte windows the self-test writes into, end exclusive
SCRATCH = (0x20000, 0x30000)
ERROR_WRITES = (0x30000, 0x31000)
SLOW_WRITES = (0x31000, 0x32000)
# image segments: word address and length
SEGMENTS = [(0x0000, 4096), (0x5000, 1024), ((1 << MEM_WORDS_LOG2) - 64, 64)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    image = {}
    with open(out / "mem.hex", "w") as mem:
        for base, length in SEGMENTS:
            mem.write(f"@{base:x}\n")
            for offset in range(length):
                word = rng.getrandbits(32)
                image[base + offset] = word
                mem.write(f"{word:08x}\n")

    # register script: the model slave answers SLVERR from 0xF000 up
    with open(out / "regs.hex", "w") as regs:
        for _ in range(48):
            addr = rng.randrange(0, 0x1000) & ~3
            regs.write(f"{addr:04x} {rng.getrandbits(32):08x}\n")
        for index in range(16):
            regs.write(f"{0x8000 + 4 * rng.randrange(0x1C00):04x} {rng.getrandbits(32):08x}\n")

    words = rng.sample(sorted(image), 256)
    with open(out / "check.hex", "w") as check:
        for word in words:
            mask = rng.choice([0xFFFFFFFF, 0xFFFFFFFF, 0x0000FFFF, 0xFF00FF00])
            # bits outside the mask are wrong on purpose
            data = (image[word] & mask) | (~image[word] & ~mask & 0xFFFFFFFF)
            check.write(f"{word:08x} {data:08x} {mask:08x}\n")
    with open(out / "check_bad.hex", "w") as check:
        word = words[7]
        check.write(f"{words[3]:08x} {image[words[3]]:08x} ffffffff\n")
        check.write(f"{word:08x} {image[word] ^ 0x00010000:08x} ffffffff\n")

    with open(out / "case.cfg", "w") as cfg:
        cfg.write("# self-test case for the memory and register BFMs\n")
        for key, value in (("logn", 12), ("l", 1), ("k", 3), ("dnum", 1), ("t", 65537),
                           ("timeout_cycles", 400000), ("mem_words_log2", MEM_WORDS_LOG2),
                           ("n_commands", 0), ("butterfly_bound", 1)):
            cfg.write(f"{key} {value}\n")
        cfg.write(f"err_wr_lo_hex {ERROR_WRITES[0]:x}\n")
        cfg.write(f"slow_wr_lo_hex {SLOW_WRITES[0]:x}\n")
        for lo, hi in (SCRATCH, ERROR_WRITES, SLOW_WRITES):
            cfg.write(f"wr_window_hex {lo:08x} {hi:08x}\n")

    with open(out / "ops.txt", "w") as ops:
        ops.write("check check.hex\n")
        ops.write("end\n")


if __name__ == "__main__":
    main()
