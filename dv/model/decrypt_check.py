#!/usr/bin/env python3
"""Decrypt the dumped outputs of a case directory and compare with the plaintexts."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from smmodel.batch import decode, rotate_slots  # noqa: E402
from smmodel.bfv import decrypt  # noqa: E402
from smmodel.galois import slot_rotation  # noqa: E402
from smmodel.layout import ParamSet  # noqa: E402


def read_dump(path, count):
    with open(path) as handle:
        words = [int(line, 16) for line in handle if line.strip()]
    if len(words) != count:
        raise ValueError(f"{path}: {len(words)} words, expected {count}")
    return np.array(words, dtype=np.uint64)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case-dir", required=True)
    args = parser.parse_args()
    with open(os.path.join(args.case_dir, "expect.json")) as handle:
        expect = json.load(handle)

    sets = []
    for entry in expect["sets"]:
        ps = ParamSet(entry["logn"], entry["l"], entry["k"], entry["dnum"], entry["t"],
                      entry["q_primes"], entry["b_primes"], entry["p_primes"])
        sets.append((ps, np.array(entry["secret"], dtype=np.int64)))

    passed = failed = 0
    for output in expect["outputs"]:
        if output["plaintext"] is None:
            continue
        ps, secret = sets[output["set"]]
        path = os.path.join(args.case_dir, output["file"])
        try:
            words = read_dump(path, output["polys"] * ps.l * ps.n)
        except (OSError, ValueError) as error:
            print(f"FAIL {output['file']}: {error}")
            failed += 1
            continue
        plain, budget = decrypt(ps, secret, words.reshape(output["polys"], ps.l, ps.n))
        wrong = int(np.count_nonzero(plain != np.array(output["plaintext"])))
        if wrong:
            print(f"FAIL {output['file']}: {wrong} of {ps.n} coefficients wrong")
            failed += 1
            continue

        # a rotation result decodes to the input slots moved as g says
        note = ""
        if "rotation" in output:
            g = output["rotation"]["g"]
            expected = rotate_slots(output["rotation"]["slots_in"], g)
            wrong = int(np.count_nonzero(decode(plain, ps.t) != expected))
            step, swap = slot_rotation(g, ps.n)
            note = f", g {g}: slots rotated left by {step}{' and rows swapped' if swap else ''}"
            if wrong:
                print(f"FAIL {output['file']}: {wrong} of {ps.n} slots wrong{note}")
                failed += 1
                continue
        # the final sum of a circuit decodes to its plaintext evaluation
        if "slots" in output:
            wrong = int(np.count_nonzero(decode(plain, ps.t) != np.array(output["slots"])))
            note = ", slots equal the plaintext evaluation"
            if wrong:
                print(f"FAIL {output['file']}: {wrong} of {ps.n} slots differ from the "
                      f"plaintext evaluation")
                failed += 1
                continue
        print(f"PASS {output['file']}: noise budget {budget} bits{note}")
        passed += 1

    print(f"{passed} passed, {failed} failed")
    if passed + failed == 0:
        # crafted-input cases carry no plaintext and are judged by their check files alone
        print("SKIP: no output of this case carries a plaintext")
        return 0
    print("PASS" if failed == 0 else "FAIL")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
