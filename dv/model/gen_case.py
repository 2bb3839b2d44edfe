#!/usr/bin/env python3
"""Generate one test case directory from dv/tests/cases/NAME.json."""

import argparse
import json
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from smmodel import case  # noqa: E402
from smmodel.layout import butterflies  # noqa: E402

EPILOG = """\
A spec holds "seed", "sets" (each with logn, l, dnum, t, primes "high" or "low", and
optionally share_b naming an earlier set whose B entries it reuses), and either
"commands" (op MUL or MUL_RELIN, set, optional inputs "scale_edge", optional
plaintext "uniform", "binary", "bit" or "sparse") or "circuit" (depth, ands_per_level,
inputs, encoding "bit" or "binary").

A rotation spec (rot_*.json) has "engine": "rotation". Its sets take logn, l, dnum,
primes and optionally t (65537), and the k_reg, t_reg and b_entry_reg values written
to the set registers, which the rotation engine ignores. A command is ROTATE with
"step", CONJ with an optional "word", GALOIS with "g", or any "opcode" with a "word".
It may give a plaintext ("slots", or "small" coefficients, the default at l = 1) and
"out_offset", the output's place in limbs from ADDR_A (0 is in place). A command that
the engine must reject gets a doorbell of its own between "count" and "ring_traffic 1
1", which checks that only its descriptor fetch and its record went to memory, and a
"resume". A rotation spec with "circuit": {"kind": "rotate_sum"} builds the
rotate-and-sum circuit of case.build_rotate_sum on its first set instead of
"commands".

Either kind of spec may give "workspace_reserve" (logn, l, dnum and, for the
multiply engine, k). The workspace then comes first, sized by the formula for that
shape, and every other buffer follows it. A command with "out_first" has its output
placed ahead of its inputs, so with a reserved workspace the output comes right
after it.

In ops.txt, addresses and the submit tail are hex and every count is decimal. A
"prime I P" line gives prime-table entry I (decimal) and its prime P (hex). An
"add DST SRC1 SRC2 NLIMBS LOGN ENTRY0" line adds one polynomial: limb i (0 to
NLIMBS-1, N = 2^LOGN words each) is summed mod the prime of entry ENTRY0 + i, so a
ciphertext takes two lines.
"""

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


def main():
    parser = argparse.ArgumentParser(description=__doc__, epilog=EPILOG,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--case", required=True, help="case name or path to a JSON spec")
    parser.add_argument("--out", required=True, help="case directory to write")
    parser.add_argument("--seed", type=int, help="override the seed of the spec")
    parser.add_argument("--workspace", action="store_true",
                        help="also write the model's workspace regions (debug only)")
    parser.add_argument("--no-decrypt", action="store_true", help="skip the decryption self-check")
    parser.add_argument("--model-dumps", action="store_true",
                        help="write the model's own dump files, as the testbench would")
    args = parser.parse_args()

    spec_path = args.case
    if not spec_path.endswith(".json"):
        spec_path = os.path.join(CASES, spec_path + ".json")
    with open(spec_path) as handle:
        spec = json.load(handle)
    name = os.path.splitext(os.path.basename(spec_path))[0]

    start = time.time()
    builder = case.build(spec, args.seed, args.workspace)
    case.write(builder, args.out, name, args.model_dumps)

    failed = False
    if not args.no_decrypt:
        for file, ok, budget in case.decrypt_outputs(builder):
            print(f"{file}: {'decrypts' if ok else 'DOES NOT DECRYPT'}, noise budget {budget} bits")
            failed |= not ok
    for command in builder.commands:
        ps = builder.sets[command["set"]]
        if command.get("bad"):
            print(f"command {command['index']}: opcode {command['opcode']} GALOIS word "
                  f"{command['word']:#x}, BAD_PARAM")
            continue
        count = butterflies(ps, command["opcode"])
        print(f"command {command['index']}: set {command['set']} N=2^{ps.logn} l={ps.l} "
              f"k={ps.k} dnum={ps.dnum} alpha={ps.alpha} butterflies {count} "
              f"bound {-(-count // 16)} cycles at 16")
    print(f"{name}: {len(builder.commands)} commands written to {args.out} "
          f"in {time.time() - start:.1f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
