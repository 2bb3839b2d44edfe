#!/usr/bin/env python3
"""Runs every layout of syn/pnr/layouts.txt, blocks before the units that
place them, as many at a time as the memory budget allows, and fails unless
every one of them passes."""

import argparse
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def read_layouts(path, budget):
    """Name, peak memory, run_pnr.sh arguments and blocks of each layout."""
    layouts = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        where = f"{path.name}:{number}"
        try:
            words = shlex.split(line)
        except ValueError as error:
            sys.exit(f"{where}: {error}")
        try:
            name, memory, *args = words
            memory = float(memory)
        except ValueError:
            sys.exit(f"{where}: expected a name, a peak memory in GiB and run_pnr.sh options")
        if memory > budget:
            sys.exit(f"{where}: {name} needs {memory:g} GiB, more than the {budget:g} GiB "
                     "that the layouts may take together")
        options = dict(zip(args, args[1:]))
        blocks = options.get("-b", "").split()
        if name in layouts:
            sys.exit(f"{where}: {name} is listed twice")
        for block in blocks:
            if block not in layouts:
                sys.exit(f"{where}: block {block} must be listed before {name}")
        stem = options.get("-n", options.get("-t"))
        if stem is None:
            sys.exit(f"{where}: {name} gives neither -t nor -n, so its build folder is unknown")
        if stem != name:
            sys.exit(f"{where}: {name} would be built as {stem}")
        layouts[name] = {"args": args, "blocks": blocks, "memory": memory}
    return layouts


def available_memory():
    """GiB the kernel can still give, or None where /proc/meminfo is missing."""
    try:
        for line in Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 2**20
    except OSError:
        pass
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=4, help="layouts at once at most")
    parser.add_argument("-m", "--memory", type=float, default=20.0,
                        help="GiB that the layouts running at once may take together")
    parser.add_argument("--list", default=str(ROOT / "syn/pnr/layouts.txt"))
    parser.add_argument("names", nargs="*", help="only these layouts and their blocks")
    args = parser.parse_args()

    layouts = read_layouts(Path(args.list), args.memory)
    wanted = set()
    pending = list(args.names or layouts)
    while pending:
        name = pending.pop()
        if name not in layouts:
            sys.exit(f"no layout {name}")
        if name not in wanted:
            wanted.add(name)
            pending.extend(layouts[name]["blocks"])

    cores = max(1, (os.cpu_count() or 2) // args.jobs)
    logs = ROOT / "build/syn/pnr"
    logs.mkdir(parents=True, exist_ok=True)
    state = {name: "waiting" for name in layouts if name in wanted}
    running = {}
    while True:
        for name, process in list(running.items()):
            if process.poll() is not None:
                state[name] = "passed" if process.returncode == 0 else "failed"
                del running[name]
                print(f"{name}: {state[name]}", flush=True)
                tail = (logs / f"{name}.log").read_text().splitlines()[-14:]
                print("\n".join(f"  {line}" for line in tail), flush=True)
        busy = sum(layouts[name]["memory"] for name in running)
        for name in state:
            if state[name] != "waiting":
                continue
            blocks = [state[block] for block in layouts[name]["blocks"]]
            if any(block in ("failed", "blocked") for block in blocks):
                state[name] = "blocked"
                print(f"{name}: not run, a block of it did not pass", flush=True)
                continue
            if not all(block == "passed" for block in blocks) or len(running) >= args.jobs:
                continue
            # Another job of the machine may hold memory too, so a layout also
            # waits until the kernel has its peak to spare.
            need = layouts[name]["memory"]
            free = available_memory()
            if running and (busy + need > args.memory or (free is not None and free < need + 1)):
                continue
            busy += need
            state[name] = "running"
            command = [str(ROOT / "syn/run_pnr.sh"), *layouts[name]["args"]]
            print(f"{name}: {' '.join(shlex.quote(word) for word in command[1:])}", flush=True)
            with open(logs / f"{name}.log", "w") as log:
                running[name] = subprocess.Popen(
                    command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                    env={**os.environ, "NUM_CORES": str(cores)})
        if not running and all(value != "waiting" for value in state.values()):
            break
        time.sleep(10)

    print("\nlayout           result")
    for name, result in state.items():
        print(f"{name:16} {result}")
    return 0 if all(value == "passed" for value in state.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
