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


def timeline(files):
    """Wall-clock view of one pytest run: when each worker went idle, and the items that ended last.

    Items of one worker run one after the other, so a record without an end
    time is placed after the previous item of its worker.
    """
    spans = []
    for path in files:
        clock = None
        for row in records([path]):
            if row["kind"] != "item":
                continue
            end = row.get("end")
            if end is None:
                end = (clock or 0.0) + row["wall"]
            spans.append((end - row["wall"], end, row["name"], path.stem))
            clock = end
    if not spans:
        return
    first = min(span[0] for span in spans)
    last = max(span[1] for span in spans)
    workers = {}
    for start, end, _, worker in spans:
        workers[worker] = max(workers.get(worker, first), end)
    busy = sum(end - start for start, end, _, _ in spans)
    idle_tail = sum(last - end for end in workers.values())
    print(f"  span {minutes(last - first)} min on {len(workers)} workers, busy {busy / (last - first) / len(workers) * 100:.0f} %"
          f", {minutes(idle_tail)} worker min idle after each worker's last item")
    for start, end, name, _ in sorted(spans, key=lambda span: -span[1])[:5]:
        print(f"  {(start - first) / 60:6.1f} to {(end - first) / 60:6.1f} min  {name}")


def chains(rows):
    """The longest chain of each model: its build and then its longest simulation."""
    builds = {}
    runs = {}
    for row in rows:
        folder = row["name"].split("/")[0]
        if row["kind"] == "build":
            builds[folder] = max(builds.get(folder, 0.0), row["wall"])
        elif row["kind"] == "sim":
            if row["wall"] > runs.get(folder, (0.0, ""))[0]:
                runs[folder] = (row["wall"], row["name"])
    found = [(builds[f] + runs[f][0], builds[f], runs[f]) for f in builds if f in runs]
    for total, build, (wall, name) in sorted(found, reverse=True)[:5]:
        print(f"  {total / 60:6.1f} min  build {build / 60:5.1f} min, then {name} {wall / 60:5.1f} min")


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
        print(f"{folder.relative_to(build)}: the items that ended last")
        timeline(files)
        print(f"{folder.relative_to(build)}: longest chains, wall clock")
        chains(rows)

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
