#!/usr/bin/env python3
"""Prints the CPU time that a test, formal and mutants run recorded in the build folder."""
import argparse
import collections
import json
import pathlib

ROOT = pathlib.Path(__file__).resolve().parents[2]


def records(paths):
    for path in paths:
        for number, line in enumerate(path.read_text().splitlines(), 1):
            try:
                yield json.loads(line)
            except json.JSONDecodeError:
                raise SystemExit(f"{path}:{number}: unparsed line: {line[:80]}")


def minutes(seconds):
    return f"{seconds / 60:7.1f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build"), help="build folder (default: build)")
    parser.add_argument("--top", type=int, default=20, help="items listed (default: 20)")
    args = parser.parse_args()
    build = pathlib.Path(args.build)
    total = 0.0

    # pytest items, split into builds, simulations and scripts
    for folder in (build / "cov" / "cpu", build / "cpu"):
        files = sorted(folder.glob("*.jsonl"))
        if not files:
            continue
        rows = list(records(files))
        kinds = collections.Counter()
        for row in rows:
            if row["kind"] != "item":
                kinds[row["kind"]] += row["cpu"]
        items = sorted((r for r in rows if r["kind"] == "item"), key=lambda r: -r["cpu"])
        spent = sum(r["cpu"] for r in items)
        total += spent
        print(f"{folder.relative_to(build)}: {len(items)} items, {minutes(spent)} CPU min")
        for kind, seconds in sorted(kinds.items()):
            print(f"  {kind:8} {minutes(seconds)} CPU min")
        for row in items[:args.top]:
            print(f"  {row['cpu']:8.0f} s  {row['wall']:8.0f} s wall  {row['name']}")

    for name in ("formal", "mutants"):
        path = build / name / "cpu.jsonl"
        if not path.is_file():
            continue
        rows = list(records([path]))
        spent = sum(r["cpu"] for r in rows)
        total += spent
        print(f"{name}: {len(rows)} runs, {minutes(spent)} CPU min")
        for row in sorted(rows, key=lambda r: -r["cpu"])[:args.top]:
            print(f"  {row['cpu']:8.0f} s  {row['wall']:8.0f} s wall  {row['name']}")
    print(f"total {minutes(total)} CPU min")


if __name__ == "__main__":
    main()
