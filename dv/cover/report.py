#!/usr/bin/env python3
"""Merges the coverage files of a test run and checks lines, branches and cover points."""

import argparse
import hashlib
import json
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "cover"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# line records whose kind is one arm of a decision
ARMS = {"if", "else", "elsif", "case", "case_default"}
RECORD = re.compile(r"^C '(.*)' (\d+)$")
SOURCE_TYPES = ("*.v", "*.sv", "*.vh", "*.svh", "*.f", "*.vlt", "*.py", "*.sh", "*.json")


def source_digest(flags):
    """Digest of every source that can change a coverage figure."""
    digest = hashlib.sha256(flags.encode())
    paths = []
    for folder in ("rtl", "dv"):
        for pattern in SOURCE_TYPES:
            paths += (ROOT / folder).rglob(pattern)
    # the coverage scripts and lists, formal and mutants change no simulation
    skip = ("dv/cover/", "dv/formal/", "dv/mutants/")
    paths = [p for p in set(paths) if not str(p.relative_to(ROOT)).startswith(skip)
             and "__pycache__" not in p.parts]
    for path in sorted(paths):
        digest.update(str(path.relative_to(ROOT)).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def relative(name):
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return str(path)
    return str(pathlib.PurePosixPath(name))


def statement_lines(text, default):
    """Expands Verilator's S field such as 4-5,9."""
    if not text:
        return {default}
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def parse(merged):
    records = []
    for number, text in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = RECORD.match(text)
        if not match:
            raise ValueError(f"{merged}:{number}: unparsed line: {text[:120]}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in fields:
                raise ValueError(f"{merged}:{number}: record without {key}")
        fields["count"] = int(match.group(2))
        records.append(fields)
    return records


def read_exclusions(path):
    """Returns {(file, line, kind): reason} from lines FILE:LINE[-LINE] [KIND] REASON.

    KIND names one kind of point on the line (case, cond_then, ...), otherwise
    every point on the line is excluded.
    """
    exclusions = {}
    errors = []
    kinds = ARMS | {"block", "cond_then", "cond_else"}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S+)\s*(.*)$", text)
        if not match:
            errors.append(f"{path.name}:{number}: needs FILE:LINE and a reason")
            continue
        kind, reason = match.group(4), match.group(5)
        if kind not in kinds:
            kind, reason = None, f"{match.group(4)} {reason}".strip()
        if not reason:
            errors.append(f"{path.name}:{number}: no reason given")
            continue
        low = int(match.group(2))
        high = int(match.group(3) or low)
        for line in range(low, high + 1):
            exclusions[(match.group(1), line, kind)] = reason
    return exclusions, errors


def read_points(path):
    """Returns the required cover points as a list of (checker, name)."""
    points = []
    for text in path.read_text().splitlines():
        text = text.strip()
        if text and not text.startswith("#"):
            checker, name = text.split()[:2]
            points.append((checker, name))
    return points


def merge(build):
    files = sorted(build.rglob("*.cov.dat"))
    if not files:
        raise RuntimeError(f"no coverage files under {build}")
    merged = build / "merged.dat"
    list_file = build / "merged.inputs"
    list_file.write_text("\n".join(str(f) for f in files) + "\n")
    # verilator_coverage takes every input on its command line, so merge in batches
    partial = []
    for start in range(0, len(files), 200):
        out = build / f"merged_part{start // 200}.dat"
        command = ["verilator_coverage", "--write", str(out)]
        command += [str(f) for f in files[start:start + 200]]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0 or not out.exists():
            raise RuntimeError(f"verilator_coverage failed:\n{result.stdout}{result.stderr}")
        partial.append(out)
    command = ["verilator_coverage", "--write", str(merged)] + [str(p) for p in partial]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        raise RuntimeError(f"verilator_coverage failed:\n{result.stdout}{result.stderr}")
    for part in partial:
        part.unlink()
    return merged, len(files)


def is_rtl(name):
    return name.startswith("rtl/") and not name.endswith("_chk.sv")


def measure(records, exclusions):
    """Per-file line and branch counts, the misses and the exclusions used."""
    line_hits = {}
    arm_hits = {}
    used = set()
    for record in records:
        name = relative(record["f"])
        kind = record["t"]
        if kind == "user" or not is_rtl(name):
            continue
        if kind not in ("line", "branch"):
            raise ValueError(f"unexpected coverage type {kind} in {name}")
        line = int(record["l"])
        hit = record["count"] > 0
        matched = [key for key in ((name, line, None), (name, line, record["o"]))
                   if key in exclusions]
        if matched:
            used.update(matched)
            used.update(key for key in ((name, number, None) for number in
                                        statement_lines(record.get("S", ""), line))
                        if key in exclusions)
            continue
        if kind == "branch" or record["o"] in ARMS:
            key = (name, line, record.get("n", ""), record["o"])
            arm_hits[key] = arm_hits.get(key, False) or hit
        if kind == "line":
            for number in statement_lines(record.get("S", ""), line):
                if (name, number, None) in exclusions:
                    used.add((name, number, None))
                    continue
                line_hits[(name, number)] = line_hits.get((name, number), False) or hit
    return line_hits, arm_hits, used


def cover_points(records):
    """Cover point counts summed over instances, keyed by (checker, name, file, line).

    A labelled cover point is matched by its label alone, so that data from
    checkers whose lines have moved still add up. The line tells unlabelled
    ones apart.
    """
    points = {}
    lines = {}
    for record in records:
        if record["t"] != "user":
            continue
        # parameterized copies of a checker carry a suffix such as __A80
        checker = record.get("page", "").rpartition("/")[2].partition("__")[0]
        name = record["o"]
        line = int(record["l"])
        if not name.startswith("cover"):
            line = lines.setdefault((checker, name), line)
        key = (checker, name, relative(record["f"]), line)
        points[key] = points.get(key, 0) + record["count"]
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args):
    build = pathlib.Path(args.build).resolve()
    failures = []
    stamp = build / "suite.stamp"
    if args.partial:
        failures.append("partial data: whatever coverage files exist, no recorded suite run")
    elif not stamp.exists():
        print(f"coverage: no suite run recorded in {stamp}")
        return 1
    else:
        state = json.loads(stamp.read_text())
        if state.get("digest") != source_digest(args.flags):
            print("coverage: the recorded suite run is older than the sources or used other flags")
            return 1
        if state.get("status") != 0:
            failures.append(f"the test run that wrote the data exited with status "
                            f"{state.get('status')}")

    merged, count = merge(build)
    records = parse(merged)
    exclusions, errors = read_exclusions(HERE / "exclusions")
    failures += errors
    line_hits, arm_hits, used = measure(records, exclusions)
    for key in sorted(set(exclusions) - used, key=str):
        failures.append(f"exclusion {key[0]}:{key[1]} {key[2] or ''} matches no coverage point")

    files = sorted({key[0] for key in line_hits} | {key[0] for key in arm_hits})
    rows = []
    for name in files:
        lines = [hit for key, hit in line_hits.items() if key[0] == name]
        arms = [hit for key, hit in arm_hits.items() if key[0] == name]
        rows.append((name, sum(lines), len(lines), sum(arms), len(arms)))
    total_lines = sum(row[2] for row in rows)
    total_arms = sum(row[4] for row in rows)
    hit_lines = sum(row[1] for row in rows)
    hit_arms = sum(row[3] for row in rows)

    out = [f"coverage of {len(files)} RTL files from {count} data files ({merged.name})", ""]
    out.append(f"{'file':40s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    for name, lh, lt, ah, at in rows:
        out.append(f"{name:40s} {lh:6d}/{lt:<6d} {percent(lh, lt):6.1f} "
                   f"{ah:6d}/{at:<6d} {percent(ah, at):6.1f}")
    line_pct = percent(hit_lines, total_lines)
    arm_pct = percent(hit_arms, total_arms)
    out.append(f"{'total':40s} {hit_lines:6d}/{total_lines:<6d} {line_pct:6.1f} "
               f"{hit_arms:6d}/{total_arms:<6d} {arm_pct:6.1f}")
    out.append(f"excluded: {len(used)} entries, see dv/cover/exclusions")
    if line_pct < LINE_TARGET:
        failures.append(f"line coverage {line_pct:.1f} % is below {LINE_TARGET:.0f} %")
    if arm_pct < BRANCH_TARGET:
        failures.append(f"branch coverage {arm_pct:.1f} % is below {BRANCH_TARGET:.0f} %")

    # cover points: every one present must be hit, every listed one must be present
    points = cover_points(records)
    out += ["", f"{'cover point':52s} {'hits':>10s}"]
    for (checker, name, path, line), hits in sorted(points.items()):
        label = f"{checker}.{name} ({pathlib.Path(path).name}:{line})"
        out.append(f"{label:52s} {hits:10d}")
        if hits == 0:
            failures.append(f"cover point {label} never hit")
    present = {(checker, name) for checker, name, _, _ in points}
    for checker, name in read_points(HERE / "points"):
        if (checker, name) not in present:
            failures.append(f"cover point {checker}.{name} is listed but not in the data")

    missed = [f"{name}:{line}" for (name, line), hit in sorted(line_hits.items()) if not hit]
    missed_arms = [f"{name}:{line} {kind}" for (name, line, _, kind), hit in sorted(arm_hits.items())
                   if not hit]
    (build / "coverage_missed.txt").write_text(
        "lines\n" + "\n".join(missed) + "\n\nbranches\n" + "\n".join(missed_arms) + "\n")
    out.append("")
    out.append(f"missed lines and branches: {build / 'coverage_missed.txt'}")
    text = "\n".join(out)
    (build / "coverage_report.txt").write_text(text + "\n")
    print(text)
    if failures:
        print("\ncoverage FAILED:")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("\ncoverage passed")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "cov"))
    parser.add_argument("--flags", default="", help="the Verilator coverage flags of the run")
    parser.add_argument("--check-fresh", action="store_true",
                        help="exit 0 only when a suite run of the current sources is recorded")
    parser.add_argument("--partial", action="store_true",
                        help="report the coverage files present without a recorded suite run")
    parser.add_argument("--stamp", type=int, metavar="STATUS",
                        help="record a suite run of the current sources with its exit status")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    if args.stamp is not None:
        build.mkdir(parents=True, exist_ok=True)
        state = {"digest": source_digest(args.flags), "status": args.stamp}
        (build / "suite.stamp").write_text(json.dumps(state) + "\n")
        return 0
    if args.check_fresh:
        stamp = build / "suite.stamp"
        if not stamp.exists():
            return 1
        return 0 if json.loads(stamp.read_text()).get("digest") == source_digest(args.flags) else 1
    try:
        return report(args)
    except (RuntimeError, ValueError, OSError) as error:
        print(f"coverage FAILED: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
