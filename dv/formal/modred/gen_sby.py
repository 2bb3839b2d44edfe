"""Write the reducer proof's sby file: one task for every prime in (2^11, 2^12).

Usage: gen_sby.py OUT.sby RTL_DIR PROP_DIR [--value]
"""
import sys


def primes(lo, hi):
    return [n for n in range(lo | 1, hi, 2) if all(n % d for d in range(3, int(n**0.5) + 1, 2))]


def main(out, rtl_dir, prop_dir, check_value):
    tasks = [f"p{p}" for p in primes(2**11 + 1, 2**12)]
    lines = ["[tasks]"] + tasks + ["", "[options]", "mode prove", "depth 5", "",
             "[engines]", "smtbmc bitwuzla", "", "[script]", "read_verilog sm_modred.v"]
    define = " -DCHECK_VALUE" if check_value else ""
    lines.append(f"read_verilog -formal{define} sm_modred_prop.sv")
    for t in tasks:
        lines.append(f"{t}: chparam -set PRIME {t[1:]} sm_modred_prop")
    lines += ["prep -top sm_modred_prop", "", "[files]",
              f"{rtl_dir}/common/sm_modred.v", f"{prop_dir}/sm_modred_prop.sv", ""]
    with open(out, "w") as f:
        f.write("\n".join(lines))
    print(" ".join(tasks))


if __name__ == "__main__":
    main(sys.argv[1], sys.argv[2], sys.argv[3], "--value" in sys.argv)
