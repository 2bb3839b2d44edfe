#!/usr/bin/env python3
"""Parameters of a module at its instances in the reduced layout build."""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path


def children(node):
    for value in node.values():
        if isinstance(value, dict):
            yield value
        elif isinstance(value, list):
            yield from (item for item in value if isinstance(item, dict))


def instances(node, path, modules):
    """Instance path and module node of every cell below node."""
    for child in children(node):
        if child.get("type") == "CELL":
            module = modules[child["modName"]]
            inner = f"{path}.{child['name']}"
            yield inner, module
            yield from instances(module, inner, modules)
        elif child.get("type") in ("BEGIN", "GENBLOCK") and child.get("name"):
            yield from instances(child, f"{path}.{child['name']}", modules)
        else:
            yield from instances(child, path, modules)


def integer(text):
    match = re.fullmatch(r"(?:[0-9]+)?'(s?)([bodh])([0-9a-fA-F_]+)", text)
    if not match:
        return None
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(2)]
    return int(match.group(3).replace("_", ""), base)


def module_parameters(module):
    """Values of the module's own parameters, which must be integer constants."""
    values = {}
    stack = [module]
    while stack:
        node = stack.pop()
        if node.get("type") == "VAR" and node.get("varType") == "GPARAM":
            consts = node.get("valuep") or [{}]
            value = integer(consts[0].get("name", "")) if consts[0].get("type") == "CONST" else None
            if value is None:
                raise SystemExit(f"parameter {node['name']} of {module['origName']} is not an "
                                 "integer constant")
            values[node["name"]] = value
        elif node.get("type") != "CELL":
            stack.extend(children(node))
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("module")
    parser.add_argument("--top", default="sm_top")
    parser.add_argument("--list", default="rtl/sm_top.f")
    parser.add_argument("--instance", help="take only this instance path (sm_top.u_ntt...)")
    parser.add_argument("params", nargs="*", help="top parameters as NAME VALUE pairs")
    args = parser.parse_intermixed_args()
    if len(args.params) % 2:
        sys.exit("top parameters must come in NAME VALUE pairs")

    overrides = [f"-G{name}={value}" for name, value in zip(args.params[::2], args.params[1::2])]
    with tempfile.TemporaryDirectory() as scratch:
        command = ["verilator", "--json-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "-f", args.list, "--top-module", args.top,
                   "--Mdir", scratch, *overrides]
        run = subprocess.run(command, capture_output=True, text=True)
        tree_file = Path(scratch) / f"V{args.top}.tree.json"
        if run.returncode or not tree_file.is_file():
            sys.exit(f"elaboration of {args.top} failed\n{run.stderr}")
        tree = json.loads(tree_file.read_text())

    modules = {module["name"]: module for module in tree["modulesp"]}
    top = next(module for module in tree["modulesp"] if module["origName"] == args.top)
    found = [(path, module_parameters(module))
             for path, module in instances(top, args.top, modules)
             if module["origName"] == args.module]
    if not found:
        sys.exit(f"no instance of {args.module} below {args.top}")
    if args.instance:
        named = [(path, values) for path, values in found if path == args.instance]
        if not named:
            listing = "\n".join(f"  {path}" for path, _ in found)
            sys.exit(f"{args.instance} is not an instance of {args.module}; they are\n{listing}")
        found = named

    # One layout must serve every instance, so they must agree.
    first_path, first = found[0]
    for path, values in found[1:]:
        if values != first:
            sys.exit(f"{first_path} and {path} have different parameters")
    for path, _ in found:
        print(f"instance {path}", file=sys.stderr)
    print(" ".join(f"{name} {value}" for name, value in sorted(first.items())))


if __name__ == "__main__":
    main()
