"""Write the reducer value proof's sby file: one task for every prime in (2^11, 2^12).

Usage: gen_sby.py OUT.sby RTL_DIR PROP_DIR
"""
import sys


def primes(lo, hi):
    return [n for n in range(lo | 1, hi, 2) if all(n % d for d in range(3, int(n**0.5) + 1, 2))]


def main(out, rtl_dir, prop_dir):
    tasks = [f"p{p}" for p in primes(2**11 + 1, 2**12)]
    lines = ["[tasks]"] + tasks + ["", "[options]", "mode prove", "depth 5", "",
             "[engines]", "smtbmc bitwuzla", "", "[script]"]
    for t in tasks:
        lines.append(f"{t}: read_slang --top sm_modred_value_prop -G PRIME={t[1:]} "
                     "sm_modred.v sm_modred_value_prop.sv")
    lines += ["prep -top sm_modred_value_prop", "", "[files]",
              f"{rtl_dir}/common/sm_modred.v", f"{prop_dir}/sm_modred_value_prop.sv", ""]
    with open(out, "w") as f:
        f.write("\n".join(lines))
    print(" ".join(tasks))


if __name__ == "__main__":
    main(sys.argv[1], sys.argv[2], sys.argv[3])
