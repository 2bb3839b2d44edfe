"""SymbiYosys proofs. Every task of every proof must end in PASS."""
import json
import os
import re
import resource
import subprocess
import sys
import time
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "formal"
JOBS = os.environ.get("JOBS", "4")

sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from run import locate, read_table  # noqa: E402


BATCH = 24


@pytest.fixture(scope="session", autouse=True)
def fresh_cpu_record():
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / "cpu.jsonl").unlink(missing_ok=True)


def run_sby(name, sby, tasks, cwd=None):
    """Run the tasks in batches, because sby opens every task of a call at once."""
    work = BUILD / name
    log = []
    done = []
    for start in range(0, len(tasks), BATCH):
        batch = tasks[start:start + BATCH]
        before, wall = resource.getrusage(resource.RUSAGE_CHILDREN), time.monotonic()
        proc = subprocess.run(
            ["sby", "-f", "-j", JOBS, "--prefix", str(work / name), str(sby)] + batch,
            cwd=cwd or work, capture_output=True, text=True, timeout=3600,
        )
        after = resource.getrusage(resource.RUSAGE_CHILDREN)
        cpu = after.ru_utime + after.ru_stime - before.ru_utime - before.ru_stime
        with open(BUILD / "cpu.jsonl", "a") as handle:
            handle.write(json.dumps(dict(name=name, tasks=len(batch), cpu=round(cpu, 2),
                                         wall=round(time.monotonic() - wall, 2))) + "\n")
        out = proc.stdout + proc.stderr
        log.append(out)
        done += re.findall(r"\[(\S+)\] DONE \((\w+), rc=\d+\)", out)
        assert proc.returncode == 0, f"{name}: sby failed on {batch}\n{out[-2000:]}"
    (work / "sby.log").write_text("".join(log))
    assert len(done) == len(tasks), f"{name}: {len(done)} of {len(tasks)} tasks ended"
    failed = [t for t, status in done if status != "PASS"]
    assert not failed, f"{name}: not proven: {failed}"


def prime_tasks(proof):
    """Writes a per-prime proof's sby file with its generator, and returns it and its tasks."""
    work = BUILD / proof
    work.mkdir(parents=True, exist_ok=True)
    sby = work / f"{proof}.sby"
    gen = subprocess.run(
        [sys.executable, str(ROOT / f"dv/formal/{proof}/gen_sby.py"), str(sby),
         str(ROOT / "rtl"), str(ROOT / f"dv/formal/{proof}")],
        capture_output=True, text=True, check=True,
    )
    tasks = gen.stdout.split()
    assert len(tasks) > 200, "too few primes in the task list"
    return sby, tasks


def prime_sample(tasks):
    """Every eighth prime and the two ends of the range, or all of them with SM_FORMAL_ALL=1."""
    if os.environ.get("SM_FORMAL_ALL") == "1":
        return tasks
    return tasks[::8] + ([tasks[-1]] if (len(tasks) - 1) % 8 else [])


def test_modred_range():
    """Barrett reducer output below p for every input, at the sampled 12-bit primes."""
    sby, tasks = prime_tasks("modred")
    run_sby("modred", sby, prime_sample(tasks))


def test_modred_value():
    """Barrett reducer output equals x mod p, at the sampled 12-bit primes: quotient error at
    most two."""
    sby, tasks = prime_tasks("modred_value")
    run_sby("modred_value", sby, prime_sample(tasks))


def task_options(sby, task):
    """Mode and depth of one task from the [options] section of an sby file."""
    lines = sby.read_text().splitlines()
    names = {task}
    options = {}
    section = None
    for line in lines:
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        if section == "[tasks]" and line.split()[:1] == [task]:
            names.update(line.split()[1:])
        if section != "[options]" or not line:
            continue
        if ":" in line:
            prefix, line = line.split(":", 1)
            prefix = prefix.split()
            negated = all(n.startswith("~") for n in prefix)
            if bool(names & {n.lstrip("~") for n in prefix}) == negated:
                continue
        key, value = line.split(None, 1)
        options[key] = value.strip()
    return options.get("mode"), int(options.get("depth", "20"))


def reached_depth(task_dir):
    """Cycles a bounded task has checked, from the abc bmc3 or smtbmc log."""
    text = (task_dir / "logfile.txt").read_text()
    frames = [int(n) for n in re.findall(r"No output asserted in (\d+) frames", text)]
    steps = [int(n) + 1 for n in re.findall(r"Checking assertions in step (\d+)\.\.", text)]
    return max(frames + steps + [0])


def run_proof(name, tasks):
    """Run tasks of dv/formal/NAME/NAME.sby; a bounded task must reach its depth."""
    work = BUILD / name
    work.mkdir(parents=True, exist_ok=True)
    sby = ROOT / "dv/formal" / name / f"{name}.sby"
    # the sby file names its sources relative to its own directory
    run_sby(name, sby, tasks, cwd=sby.parent)
    for task in tasks:
        mode, depth = task_options(sby, task)
        if mode == "bmc":
            reached = reached_depth(work / f"{name}_{task}")
            assert reached >= depth, f"{name}_{task}: checked {reached} of {depth} cycles"


def test_ntt_banks():
    """NTT lane accesses fall in distinct banks, unbounded, with every transfer covered at N = 2^5."""
    run_proof("ntt_banks", ["b4_n5", "b4_n5_cover", "b4_n8", "b8_n7", "b16_n8"])


def test_seq_order():
    """No pass issued before the earlier passes it depends on have completed: the scoreboard
    and ready bits unbounded at a reduced size, the whole of sm_seq bounded. make formal-all
    adds the bounded tasks of the rotation build."""
    bounded = ["slot", "limb"]
    if os.environ.get("SM_FORMAL_ALL") == "1":
        bounded += ["rot_slot", "rot_limb"]
    # the long bounded tasks go first, so that none starts last
    run_proof("seq_order", bounded + ["sb", "sb_cover"])
    sby = ROOT / "dv/formal/seq_order/seq_order.sby"
    lines = ["seq_order_sb: unbounded, k-induction"]
    for task in bounded:
        reached = reached_depth(BUILD / "seq_order" / f"seq_order_{task}")
        lines.append(f"seq_order_{task}: bounded, {reached} of {task_options(sby, task)[1]} cycles")
    (BUILD / "seq_order" / "report.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


def test_auto_perm():
    """sm_auto's drain reads every source coefficient once and writes it where sigma_g puts it,
    with its sign, at N = 2^5 for every odd g, unbounded, with its cover; g and h of
    sm_auto_galois for every valid command at LOGN_MAX 5 and 8, unbounded."""
    run_proof("auto_perm", ["prove", "galois_n8", "cover", "galois"])


def test_cmd_ring():
    """Every ring entry fetched, handed over and recorded once, and recorded within a bound,
    unbounded, with its covers."""
    run_proof("cmd_ring", ["prove", "progress", "resume", "fatal", "wrap", "fetch_err"])


def write_mutant(mutant, module, path):
    """Writes the row's fault into a copy of its file, with the module renamed to MODULE_mutant.

    The line is found as the mutant runner finds it, so that both apply the
    same fault when the text stands on more than one line."""
    row = next(row for row in read_table() if row["id"] == mutant)
    lines = (ROOT / row["file"]).read_text().split("\n")
    where = locate(lines, row)
    assert where is not None, f"{mutant}: its old text is no longer in {row['file']}"
    first, count, _ = where
    lines[first:first + count] = [re.match(r"\s*", lines[first]).group() + row["new"].strip()]
    text, renamed = re.subn(rf"^module {module}\b", f"module {module}_mutant", "\n".join(lines),
                            count=1, flags=re.M)
    assert renamed == 1, f"{mutant}: no module {module} in {row['file']}"
    path.write_text(text)


def test_bconv_equiv():
    """Mutant m32 of sm_bconv_ctl has the outputs of the unit from every common power-up state,
    unbounded."""
    work = BUILD / "bconv_equiv"
    work.mkdir(parents=True, exist_ok=True)
    write_mutant("m32", "sm_bconv_ctl", work / "sm_bconv_ctl_mutant.v")
    # the sby file reads the copy from the work folder, and the sources by
    # paths that hold from there as well as from its own folder
    run_sby("bconv_equiv", ROOT / "dv/formal/bconv_equiv/bconv_equiv.sby", ["m32"], cwd=work)


def test_mac_fold():
    """No lazy sum that sm_mac closes reaches the fold arm of sm_mac_red, unbounded, with its covers,
    and sm_mac_core issues its beats in the schedule that proof assumes."""
    run_proof("mac_fold", ["prove", "cover", "sched"])
