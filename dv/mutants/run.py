#!/usr/bin/env python3
"""Apply mutants of dv/mutants/mutants.tsv to copies of the tree and run their tests."""
import argparse
import csv
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
# Other work goes on in the tree during a run, so baselines and mutants are
# all copied from one snapshot taken at the start.
SNAPSHOT = BUILD / "tree"
COPIED = ["rtl", "dv"]
MAX_JOBS = 3

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$", re.M)
BUILD_FAILED = re.compile(r"\bbuild\b.*\bfailed\b")
REFERENCE = re.compile(r"see (\S+?)[),]?(?:\s|$)")
# what a bench prints when a check, an assertion or its cycle watchdog fires
VERDICT = re.compile(r"\bFAIL|\bERROR\b|Assertion failed|%Error|%Fatal|\b[1-9]\d* failed\b|^\d+ tb: ")
# lines the run scripts print around a run, which are no verdict of their own
WRAPPER = re.compile(r"\(see |, see |no result|run error|did not finish|ended with status")

KILLED = "killed"

# Survivors shown equivalent with eqy: the module compared, the files read in
# full and as black boxes, and the nets left unmatched so that the fault and
# everything it feeds stay inside one partition.
PROOFS = {
    "m28": {
        "top": "sm_seq_expand",
        "read": ["seq/sm_seq_rom.v", "seq/sm_seq_expand.v"],
        "boxes": ["common/sm_fifo.v", "seq/sm_seq_decode.v"],
        "nomatch": ["u_rom.*", "uop", "u_ctl", "u_cond", "u_tmpl", "u_arg", "u_var", "u_bnd",
                    "u_tgt", "loop_*", "is_pass", "is_end", "issue", "step", "cond_true"],
    },
}

table_lock = threading.Lock()


def read_table():
    with TABLE.open(newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    return rows


def write_table(rows):
    columns = list(rows[0].keys())
    text = "\t".join(columns) + "\n"
    for row in rows:
        text += "\t".join(row[c] or "" for c in columns) + "\n"
    TABLE.write_text(text)


def copy_tree(dest, source=None):
    source = source or SNAPSHOT
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(source / name, dest / name, ignore=shutil.ignore_patterns("__pycache__", "mutants"))


def descendants(pid):
    found = []
    stack = [pid]
    while stack:
        parent = stack.pop()
        for task in Path(f"/proc/{parent}/task").glob("*"):
            try:
                children = (task / "children").read_text().split()
            except OSError:
                continue
            for child in children:
                found.append(int(child))
                stack.append(int(child))
    return found


def run_test(workdir, test, limit, log):
    """Run a table test in workdir. Returns (exit status or None on time-out, output, seconds)."""
    words = shlex.split(test)
    env = {k: v for k, v in os.environ.items() if k not in ("BUILD", "RTL", "CONFIGS", "SEEDS",
                                                             "NTT_CONFIGS", "SPAD_CONFIGS")}
    while words and re.fullmatch(r"[A-Z_]+=.*", words[0]):
        key, _, value = words.pop(0).partition("=")
        env[key] = value
    script, args = words[0], words[1:]
    start = time.monotonic()
    with log.open("w") as out:
        # Line-buffered output keeps what a simulation printed before a
        # wall-clock stop, which would otherwise die in its stdio buffer.
        proc = subprocess.Popen(["stdbuf", "-oL", "bash", script, *args], cwd=workdir, env=env, stdout=out,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            # The timeout command of a run script moves its child into a group
            # of its own, so stop every descendant by id as well as the group.
            for pid in descendants(proc.pid):
                try:
                    os.kill(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            status = None
    return status, log.read_text(errors="replace"), time.monotonic() - start


def evidence(workdir, output):
    """The first verdict line of a simulation, from the bench output or a simulation log."""
    lines = output.splitlines()
    summaries = [k for k, line in enumerate(lines) if SUMMARY.fullmatch(line)]
    for k, line in enumerate(lines):
        if summaries and k == summaries[-1]:
            continue
        if not WRAPPER.search(line) and VERDICT.search(line):
            return line.strip()
    logs = []
    for match in REFERENCE.finditer(output):
        path = Path(match.group(1))
        logs.append(path if path.is_absolute() else workdir / path)
    # a simulation stopped at the wall-clock limit is never pointed at, so
    # every simulation log of the run is read as well
    logs += sorted(p for p in (workdir / "build").rglob("*.log") if "build" not in p.name)
    for path in logs:
        if path.is_file():
            for line in path.read_text(errors="replace").splitlines():
                if VERDICT.search(line):
                    return f"{path.name}: {line.strip()}"
    return ""


def classify(workdir, status, output):
    if status is None:
        # a check that failed before the limit still kills the mutant
        found = evidence(workdir, output)
        if found:
            return KILLED, f"{found} (later stopped at the wall-clock limit)"
        return "timeout", "wall-clock limit reached"
    failed_builds = [line for line in output.splitlines() if BUILD_FAILED.search(line)]
    if failed_builds:
        return "build error", failed_builds[0].strip()
    counts = SUMMARY.findall(output)
    if status == 0 and counts and int(counts[-1][1]) == 0 and int(counts[-1][0]) > 0:
        return "survived", f"{counts[-1][0]} passed"
    found = evidence(workdir, output)
    if status != 0 and found:
        return KILLED, found
    # a simulation stopped from outside (the timeout command of a run script)
    # leaves a failing total but no verdict in its log
    return "no verdict", f"exit status {status}, no failing check in the logs"


def fingerprint():
    digest = hashlib.sha256()
    for name in COPIED:
        for path in sorted((SNAPSHOT / name).rglob("*")):
            if path.is_file():
                digest.update(str(path.relative_to(SNAPSHOT)).encode())
                digest.update(path.read_bytes())
    return digest.hexdigest()


def baseline(test, limit, cache):
    """Run the unmutated copy once per test; mutants of a failing baseline are not classified.

    A passing baseline is kept with the fingerprint of the tree and reused
    while the tree is unchanged.
    """
    with cache["lock"]:
        owner = test not in cache
        if owner:
            cache[test] = threading.Event()
    if owner:
        workdir = BUILD / ("base_" + re.sub(r"\W+", "_", test).strip("_"))
        stamp = workdir / "passed"
        if stamp.exists() and stamp.read_text().split()[0] == cache["fingerprint"]:
            cache[test + " result"] = (True, float(stamp.read_text().split()[1]), "kept")
        else:
            copy_tree(workdir)
            status, output, seconds = run_test(workdir, test, limit, workdir / "test.log")
            result, detail = classify(workdir, status, output)
            if result == "survived":
                stamp.write_text(f"{cache['fingerprint']} {seconds:.0f}\n")
            cache[test + " result"] = (result == "survived", seconds, detail)
        cache[test].set()
    cache[test].wait()
    return cache[test + " result"]


def prove(row, workdir, limit):
    """Run the eqy proof of a survivor between the snapshot and its copy."""
    proof = PROOFS[row["id"]]
    folder = workdir / "eqy"
    folder.mkdir(exist_ok=True)
    sides = {"gold": SNAPSHOT / "rtl", "gate": workdir / "rtl"}
    text = ""
    for side, rtl in sides.items():
        boxes = " ".join(str(rtl / f) for f in proof["boxes"])
        files = " ".join(str(rtl / f) for f in proof["read"])
        text += f"[{side}]\n"
        text += f"read_verilog -I{rtl} -lib {boxes}\n"
        text += f"read_verilog -I{rtl} {files}\n"
        # the ROM case statements would otherwise become memories, which the
        # SAT strategy skips
        text += f"prep -flatten -top {proof['top']}\nmemory_map\nopt_clean\n\n"
    text += f"[match {proof['top']}]\n"
    text += "".join(f"gold-nomatch {net}\n" for net in proof["nomatch"])
    text += "\n[strategy sat]\nuse sat\ndepth 5\n"
    config = folder / f"{row['id']}.eqy"
    config.write_text(text)
    log = folder / "eqy.log"
    with log.open("w") as out:
        try:
            status = subprocess.run(["eqy", "-f", config.name], cwd=folder, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=limit).returncode
        except subprocess.TimeoutExpired:
            return False
    return status == 0 and "DONE (PASS" in log.read_text()


def apply(row, workdir):
    """Write the mutant into its copy; False when its old text is gone."""
    target = workdir / row["file"]
    if not target.exists():
        return False
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        return False
    lines[number - 1] = row["new"]
    target.write_text("\n".join(lines))
    return True


def run_row(row, limit, cache):
    test = row["test"]
    passed, _, detail = baseline(test, limit, cache)
    if not passed:
        return "baseline failed", f"unmutated bench: {detail}", 0.0
    workdir = BUILD / row["id"]
    copy_tree(workdir)
    if not apply(row, workdir):
        return "gone", "old text not on its line", 0.0
    status, output, seconds = run_test(workdir, test, limit, workdir / "test.log")
    result, detail = classify(workdir, status, output)
    if result == "survived" and row["id"] in PROOFS:
        if prove(row, workdir, limit):
            result, detail = "equivalent", f"eqy proves {PROOFS[row['id']]['top']} unchanged"
        else:
            detail += ", eqy proof did not pass"
    return result, detail, seconds


def record(row, result, rows):
    with table_lock:
        row["result"] = result
        write_table(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to run (default: all)")
    parser.add_argument("-j", "--jobs", type=int, default=2, help=f"mutants in parallel, at most {MAX_JOBS}")
    parser.add_argument("--limit", type=float, default=900, help="wall-clock limit of one test in seconds")
    parser.add_argument("--baseline", action="store_true", help="run only the unmutated benches")
    args = parser.parse_args()
    jobs = max(1, min(args.jobs, MAX_JOBS))

    rows = read_table()
    chosen = [r for r in rows if not args.ids or r["id"] in args.ids]
    unknown = set(args.ids) - {r["id"] for r in rows}
    if unknown:
        sys.exit(f"unknown rows: {' '.join(sorted(unknown))}")
    BUILD.mkdir(parents=True, exist_ok=True)
    copy_tree(SNAPSHOT, ROOT)

    cache = {"lock": threading.Lock(), "fingerprint": fingerprint()}
    if args.baseline:
        tests = sorted({row["test"] for row in chosen})
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            outcomes = list(pool.map(lambda t: baseline(t, args.limit, cache), tests))
        for test, (passed, seconds, detail) in zip(tests, outcomes):
            print(f"{'pass' if passed else 'FAIL'} {seconds:6.0f} s  {test}  {detail[:80]}")
        return 0 if all(o[0] for o in outcomes) else 1

    results = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [(row, pool.submit(run_row, row, args.limit, cache)) for row in chosen]
        for row, future in futures:
            result, detail, seconds = future.result()
            record(row, result, rows)
            results.append((row, result, detail, seconds))
            print(f"{row['id']} {row['unit']:6} {result:14} {seconds:6.0f} s  {detail[:90]}", flush=True)

    # summary
    print()
    print(f"{'id':4} {'unit':6} {'class':8} {'result':14} {'waived':6} line")
    for row, result, _, _ in results:
        waived = "yes" if row.get("waiver", "").strip() else ""
        print(f"{row['id']:4} {row['unit']:6} {row['class']:8} {result:14} {waived:6} {row['file']}:{row['line']}")
    killed = sum(result == KILLED for _, result, _, _ in results)
    apart = {name: sum(result == name for _, result, _, _ in results) for name in ("equivalent", "gone")}
    failed = len(results) - killed - sum(apart.values())
    blocking = [row["id"] for row, result, _, _ in results
                if result not in (KILLED, "equivalent", "gone") and not row.get("waiver", "").strip()]
    for name, count in apart.items():
        if count:
            print(f"{count} rows {name}")
    print(f"{killed} passed, {failed} failed")
    return 1 if blocking else 0


if __name__ == "__main__":
    sys.exit(main())
