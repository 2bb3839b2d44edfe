#!/usr/bin/env python3
"""Apply mutants of dv/mutants/mutants.tsv to copies of the tree and run their tests."""
import argparse
import csv
import hashlib
import json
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
COLUMNS = ["id", "file", "line", "unit", "class", "old", "new", "test", "result", "waiver"]
MAX_WAIVERS = 2
LIVE_ROWS = 30
# a statement that Verible wrapped is matched over up to this many lines
MAX_SPAN = 8

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$", re.M)
BUILD_FAILED = re.compile(r"\bbuild\b.*\bfailed\b")
REFERENCE = re.compile(r"see (\S+?)[),]?(?:\s|$)")
# what a bench prints when a check, an assertion or its cycle watchdog fires
VERDICT = re.compile(r"\bFAIL|\bERROR\b|Assertion failed|%Error|%Fatal|\b[1-9]\d* failed\b|^\d+ tb: ")
# lines the run scripts print around a run, which are no verdict of their own
WRAPPER = re.compile(r"\(see |, see |no result|run error|did not finish|ended with status")

KILLED = "killed"
# results that take a row out of the count without a verdict on the bench
APART = ("gone", "build error")

# Survivors shown equivalent with eqy: the module compared, the files read,
# the submodules kept as black boxes, the nets left unmatched so that the
# fault and everything it feeds stay inside one partition, partitions merged
# so that a register that masks the fault is not cut away from it, and
# whether both designs start from their reset state.
PROOFS = {
    "m15": {
        "top": "sm_ntt",
        "read": ["ntt/sm_ntt.v"],
        "boxes": ["ntt/sm_ntt_geom.v", "ntt/sm_ntt_addr.v", "ntt/sm_ntt_twiddle.v", "ntt/sm_ntt_datapath.v",
                  "ntt/sm_ntt_seed.v"],
        "nomatch": ["wr_last_reg"],
        "merge": [("open_sub", "wr_en_reg"), ("open_sub", "wr_fire"), ("open_sub", "spad_wr_en")],
        "reset": True,
    },
    "m28": {
        "top": "sm_seq_expand",
        "read": ["seq/sm_seq_rom.v", "seq/sm_seq_expand.v"],
        "boxes": ["common/sm_fifo.v", "seq/sm_seq_decode.v"],
        "nomatch": ["u_rom.*", "uop", "u_ctl", "u_cond", "u_tmpl", "u_arg", "u_var", "u_bnd",
                    "u_tgt", "loop_*", "is_pass", "is_end", "issue", "step", "cond_true"],
        "merge": [],
        "reset": False,
    },
}

# Survivors shown equivalent by a SymbiYosys proof of make formal. The runner
# runs the proof itself on the copy it mutated, so the proof sees exactly the
# row's fault: the sby file and task, and the module the fault is in, which the
# proof reads again under the name <module>_mutant.
FORMAL_PROOFS = {
    "m32": {"sby": "dv/formal/bconv_equiv/bconv_equiv.sby", "task": "m32", "module": "sm_bconv_ctl"},
}

table_lock = threading.Lock()


def parse_table(text, name):
    """Rows of a table text; any line that does not parse stops the run."""
    lines = text.split("\n")
    if lines and lines[-1] == "":
        lines.pop()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"{name}: the header is not {' '.join(COLUMNS)}")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{name}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
        row = dict(zip(COLUMNS, fields))
        if not re.fullmatch(r"m\d+", row["id"]) or not row["line"].isdigit():
            sys.exit(f"{name}:{number}: bad id or line number")
        if squeeze(row["old"]) == squeeze(row["new"]):
            sys.exit(f"{name}:{number}: {row['id']} has no fault")
        rows.append(row)
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        sys.exit(f"{name}: repeated row ids")
    return rows


def read_table():
    return parse_table(TABLE.read_text(), TABLE.relative_to(ROOT))


def write_table(rows):
    text = "\t".join(COLUMNS) + "\n"
    for row in rows:
        text += "\t".join(row[c] or "" for c in COLUMNS) + "\n"
    TABLE.write_text(text)


def uncommitted(rows):
    """Rows whose drawn fields differ from the committed table, or None without git."""
    try:
        text = subprocess.run(["git", "show", "HEAD:dv/mutants/mutants.tsv"], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return None
    fields = ("file", "line", "old", "new", "test", "waiver")
    committed = {row["id"]: row for row in parse_table(text, "HEAD:dv/mutants/mutants.tsv")}
    return [row["id"] for row in rows
            if row["id"] not in committed or any(row[f] != committed[row["id"]][f] for f in fields)]


# ---------------------------------------------------------------------------
# locating a row's line


def squeeze(text):
    """The text with every run of whitespace reduced to a token boundary."""
    return " ".join(re.findall(r"[\w$`']+|\S", text))


def locate(lines, row):
    """Where the row's old text stands now, as (first index, line count, occurrences).

    The text is compared without whitespace differences, also over a few
    lines in case the formatter wrapped it, and the occurrence nearest the
    recorded line is taken (the earlier one on a tie). None when it is gone.
    """
    target = squeeze(row["old"])
    found = []
    for first, line in enumerate(lines):
        text = squeeze(line)
        if not text or not target.startswith(text):
            continue
        last = first
        while text != target and last + 1 < min(len(lines), first + MAX_SPAN):
            last += 1
            more = squeeze(lines[last])
            text = f"{text} {more}" if more else text
            if not target.startswith(text):
                break
        if text == target:
            found.append((first, last - first + 1))
    if not found:
        return None
    recorded = int(row["line"]) - 1
    first, count = min(found, key=lambda span: (abs(span[0] - recorded), span[0]))
    return first, count, len(found)


def locate_in(tree, row):
    path = tree / row["file"]
    if not path.is_file():
        return None
    return locate(path.read_text().split("\n"), row)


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
            status, usage = wait_with_usage(proc, limit)
        except subprocess.TimeoutExpired:
            # The timeout command of a run script moves its child into a group
            # of its own, so stop every descendant by id as well as the group.
            for pid in descendants(proc.pid):
                try:
                    os.kill(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            os.killpg(proc.pid, signal.SIGKILL)
            _, usage = wait_with_usage(proc, None)
            status = None
    seconds = time.monotonic() - start
    note_cpu(log, usage.ru_utime + usage.ru_stime, seconds)
    return status, log.read_text(errors="replace"), seconds


def wait_with_usage(proc, limit):
    """Waits for proc like Popen.wait and also returns its rusage, children included.

    The CPU time of a row is taken from its own process tree, because rows
    run in threads of this one process.
    """
    deadline = None if limit is None else time.monotonic() + limit
    delay = 0.01
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG if deadline else 0)
        if pid:
            proc.returncode = os.waitstatus_to_exitcode(status)
            return proc.returncode, usage
        if time.monotonic() > deadline:
            raise subprocess.TimeoutExpired(proc.args, limit)
        time.sleep(delay)
        delay = min(0.5, delay * 2)


def note_cpu(log, cpu, wall):
    line = json.dumps(dict(name=str(log.parent.relative_to(BUILD)), cpu=round(cpu, 2), wall=round(wall, 2),
                           end=round(time.time(), 1)))
    with table_lock:
        with (BUILD / "cpu.jsonl").open("a") as handle:
            handle.write(line + "\n")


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


def compiler_blames(workdir, output, source):
    """The first compiler message of the run that names the mutated file."""
    message = re.compile(r"%(Error|Warning)\S*: \S*" + re.escape(source) + r":\d+")
    texts = [output]
    texts += [path.read_text(errors="replace") for path in sorted((workdir / "build").rglob("*.log"))]
    for text in texts:
        for line in text.splitlines():
            if message.search(line):
                return line.strip()
    return ""


def classify(workdir, status, output, source=None):
    if status is None:
        # a check that failed before the limit still kills the mutant
        found = evidence(workdir, output)
        if found:
            return KILLED, f"{found} (later stopped at the wall-clock limit)"
        return "timeout", "wall-clock limit reached"
    failed_builds = [line for line in output.splitlines() if BUILD_FAILED.search(line)]
    if failed_builds:
        # Only a compiler message on the mutated file says that the mutant
        # does not build; any other build failure leaves the row undecided.
        blame = compiler_blames(workdir, output, source) if source else ""
        if blame:
            return "build error", blame
        return "no verdict", f"{failed_builds[0].strip()}, with no compiler message on the mutated file"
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


def eqy_config(proof, gold, gate):
    text = ""
    modules = " ".join("=" + Path(f).stem for f in proof["boxes"])
    for side, rtl in (("gold", gold), ("gate", gate)):
        boxes = " ".join(str(rtl / f) for f in proof["boxes"])
        files = " ".join(str(rtl / f) for f in proof["read"])
        text += f"[{side}]\n"
        text += f"read_verilog -I{rtl} -lib {boxes}\n"
        text += f"read_verilog -I{rtl} {files}\n"
        text += f"hierarchy -top {proof['top']}\nproc\nflatten\n"
        if proof["reset"]:
            # One reset cycle, written back as the initial state. The boxes
            # are emptied for it, because sim refuses black boxes.
            text += f"setattr -mod -unset blackbox {modules}\n"
            text += f"sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w {proof['top']}\n"
            text += f"setattr -mod -set blackbox 1 {modules}\n"
        # the ROM case statements would otherwise become memories
        text += f"prep -top {proof['top']}\nmemory_map\nopt_clean\n\n"
    text += f"[match {proof['top']}]\n"
    text += "".join(f"gold-nomatch {net}\n" for net in proof["nomatch"])
    text += f"\n[partition {proof['top']}]\n"
    text += "".join(f"merge {first} {second}\n" for first, second in proof["merge"])
    # The sat strategy leaves the gold registers undefined, which passes any
    # registered difference, so the proof runs k-induction under sby.
    text += "\n[strategy sby]\nuse sby\ndepth 5\nengine smtbmc yices\n"
    return text


def run_proof(command, folder, log, limit):
    """Run a proof tool in folder with its output in log and its CPU time recorded.

    Returns the exit status, or None when the wall-clock limit stopped it.
    """
    start = time.monotonic()
    with log.open("w") as out:
        proc = subprocess.Popen(command, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            status, usage = wait_with_usage(proc, limit)
        except subprocess.TimeoutExpired:
            for pid in descendants(proc.pid):
                try:
                    os.kill(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            os.killpg(proc.pid, signal.SIGKILL)
            _, usage = wait_with_usage(proc, None)
            status = None
    note_cpu(log, usage.ru_utime + usage.ru_stime, time.monotonic() - start)
    return status


def prove(row, workdir, limit):
    """Run the eqy proof of a survivor between the snapshot and its copy."""
    proof = PROOFS[row["id"]]
    folder = workdir / "eqy"
    folder.mkdir(exist_ok=True)
    config = folder / f"{row['id']}.eqy"
    config.write_text(eqy_config(proof, SNAPSHOT / "rtl", workdir / "rtl"))
    log = folder / "eqy.log"
    status = run_proof(["eqy", "-f", "-j", "2", config.name], folder, log, limit)
    return status == 0 and "DONE (PASS" in log.read_text(), "eqy"


def prove_formal(row, workdir, where, limit):
    """Run the row's sby proof with the snapshot as gold and the row's mutated file as gate.

    The mutated file must differ from the snapshot only in the located lines,
    which hold the row's new text, so that no other fault is proved in its place.
    """
    proof = FORMAL_PROOFS[row["id"]]
    gold = (SNAPSHOT / row["file"]).read_text().split("\n")
    gate = (workdir / row["file"]).read_text().split("\n")
    first, count, _ = where
    if gate[:first] + gate[first + 1:] != gold[:first] + gold[first + count:] \
            or squeeze(gate[first]) != squeeze(row["new"]):
        return False, "the mutated copy is not the row's fault alone"

    # The sby file names the sources three folders up, from its own folder and
    # from the work folder, so the work folder sits three levels below the
    # snapshot, and both resolve to the unmutated tree.
    folder = SNAPSHOT / "build" / row["id"] / "formal"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    module = proof["module"]
    text, renamed = re.subn(rf"^module {module}\b", f"module {module}_mutant", "\n".join(gate),
                            count=1, flags=re.M)
    if renamed != 1:
        return False, f"no module {module} in {row['file']}"
    mutant = folder / f"{module}_mutant.v"
    mutant.write_text(text)
    sby = SNAPSHOT / proof["sby"]
    name = sby.stem
    log = workdir / "formal" / "sby.log"
    log.parent.mkdir(exist_ok=True)
    status = run_proof(["sby", "-f", "-j", "1", "--prefix", str(folder / name), str(sby), proof["task"]],
                       folder, log, limit)

    # the copies that sby read must be the unmutated module and this mutant
    sources = folder / f"{name}_{proof['task']}" / "src"
    read_gold = sources / Path(row["file"]).name
    read_gate = sources / mutant.name
    if not (read_gold.is_file() and read_gold.read_text() == "\n".join(gold)
            and read_gate.is_file() and read_gate.read_text() == text):
        return False, f"{name} did not read the unmutated module and this mutant, see {log}"
    passed = status == 0 and "DONE (PASS" in log.read_text()
    return passed, f"{name} task {proof['task']}"


def apply(row, workdir):
    """Write the mutant into its copy, in place of the located line at its indentation."""
    target = workdir / row["file"]
    lines = target.read_text().split("\n")
    where = locate(lines, row)
    if where is None:
        return None
    first, count, _ = where
    indent = re.match(r"\s*", lines[first]).group()
    lines[first:first + count] = [indent + row["new"].strip()]
    target.write_text("\n".join(lines))
    return where


def run_row(row, limit, cache):
    """Run one row; returns (result, where, detail, seconds)."""
    where = locate_in(SNAPSHOT, row)
    if where is None:
        return "gone", None, "old text no longer in the file", 0.0
    test = row["test"]
    passed, _, detail = baseline(test, limit, cache)
    if not passed:
        return "baseline failed", where, f"unmutated bench: {detail}", 0.0
    workdir = BUILD / row["id"]
    copy_tree(workdir)
    apply(row, workdir)
    status, output, seconds = run_test(workdir, test, limit, workdir / "test.log")
    result, detail = classify(workdir, status, output, row["file"])
    if result == "survived" and (row["id"] in PROOFS or row["id"] in FORMAL_PROOFS):
        start = time.monotonic()
        if row["id"] in PROOFS:
            proved, tool = prove(row, workdir, limit)
            claim = f"eqy proves {PROOFS[row['id']]['top']} unchanged"
        else:
            proved, tool = prove_formal(row, workdir, where, limit)
            claim = f"{tool} proves {FORMAL_PROOFS[row['id']]['module']} unchanged"
        seconds += time.monotonic() - start
        if proved:
            result, detail = "equivalent", claim
        else:
            detail += f", proof did not pass ({tool})"
    return result, where, detail, seconds


def record(row, result, rows):
    with table_lock:
        row["result"] = result
        write_table(rows)


def place(row, where):
    if where is None:
        return f"{row['file']}:{row['line']}"
    first, count, found = where
    text = f"{row['file']}:{first + 1}"
    if count > 1:
        text += f"+{count - 1}"
    if first + 1 != int(row["line"]):
        text += f" (drawn at {row['line']})"
    if found > 1:
        text += f" ({found} matches)"
    return text


def verdict(outcomes):
    """Counts, the rows that block and the closing line of a run."""
    counts = {}
    blocking = []
    for row, result, _, _, _ in outcomes:
        waived = bool(row["waiver"].strip())
        key = "waived" if result == "survived" and waived else result
        counts[key] = counts.get(key, 0) + 1
        if key not in (KILLED, "equivalent", "waived") + APART:
            blocking.append(row["id"])
    live = len(outcomes) - sum(counts.get(name, 0) for name in APART)
    order = [KILLED, "equivalent", "waived", "survived", "timeout", "no verdict", "baseline failed"] + list(APART)
    parts = [f"{counts[name]} {name}" for name in order if counts.get(name)]
    line = f"mutants: {len(outcomes)} rows, {live} live: " + ", ".join(parts)
    return blocking, line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to run (default: all)")
    parser.add_argument("-j", "--jobs", type=int, default=int(os.environ.get("JOBS", "2")),
                        help="rows run in parallel (default: JOBS, else 2)")
    parser.add_argument("--limit", type=float, default=900, help="wall-clock limit of one test in seconds")
    parser.add_argument("--baseline", action="store_true", help="run only the unmutated benches")
    parser.add_argument("--locate", action="store_true", help="only print where each row's line stands now")
    args = parser.parse_args()
    jobs = max(1, args.jobs)

    rows = read_table()
    chosen = [r for r in rows if not args.ids or r["id"] in args.ids]
    unknown = set(args.ids) - {r["id"] for r in rows}
    if unknown:
        sys.exit(f"unknown rows: {' '.join(sorted(unknown))}")
    if args.locate:
        for row in chosen:
            where = locate_in(ROOT, row)
            print(f"{row['id']} {row['unit']:6} {'live' if where else 'gone':5} {place(row, where)}")
        return 0

    waivers = [row["id"] for row in rows if row["waiver"].strip()]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{len(waivers)} waived rows ({' '.join(waivers)}), at most {MAX_WAIVERS} are allowed")
    # The table is committed before any run, so a row that is not is refused.
    fresh = uncommitted(chosen)
    if fresh is None:
        sys.exit("the committed table cannot be read with git, so no row is run")
    if fresh:
        sys.exit(f"rows not committed as they stand: {' '.join(fresh)}")

    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / "cpu.jsonl").unlink(missing_ok=True)
    copy_tree(SNAPSHOT, ROOT)
    cache = {"lock": threading.Lock(), "fingerprint": fingerprint()}
    if args.baseline:
        tests = sorted({row["test"] for row in chosen})
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            outcomes = list(pool.map(lambda t: baseline(t, args.limit, cache), tests))
        for test, (passed, seconds, detail) in zip(tests, outcomes):
            print(f"{'pass' if passed else 'FAIL'} {seconds:6.0f} s  {test}  {detail[:80]}")
        return 0 if all(o[0] for o in outcomes) else 1

    # Baselines go in first, so that no worker waits on one that has not started.
    start = time.monotonic()
    live_tests = []
    for row in chosen:
        if row["test"] not in live_tests and locate_in(SNAPSHOT, row) is not None:
            live_tests.append(row["test"])
    outcomes = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for test in live_tests:
            pool.submit(baseline, test, args.limit, cache)
        futures = [(row, pool.submit(run_row, row, args.limit, cache)) for row in chosen]
        for row, future in futures:
            result, where, detail, seconds = future.result()
            record(row, result, rows)
            outcomes.append((row, result, where, detail, seconds))
            waived = " waived" if result == "survived" and row["waiver"].strip() else ""
            print(f"{row['id']} {row['unit']:6} {row['class']:8} {result + waived:15} {seconds:5.0f} s  "
                  f"{place(row, where)}  {detail[:100]}", flush=True)

    blocking, line = verdict(outcomes)
    minutes = (time.monotonic() - start) / 60
    if len(chosen) == len(rows) and len(outcomes) - sum(r in APART for _, r, _, _, _ in outcomes) < LIVE_ROWS:
        line += f", fewer than {LIVE_ROWS} live rows"
    if blocking:
        print(f"{line}; FAIL ({' '.join(blocking)}) in {minutes:.1f} min")
        return 1
    print(f"{line}; pass in {minutes:.1f} min")
    return 0


if __name__ == "__main__":
    sys.exit(main())
