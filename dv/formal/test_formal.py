"""SymbiYosys proofs. Every task of every proof must end in PASS."""
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "formal"
JOBS = os.environ.get("JOBS", "4")


BATCH = 24


def run_sby(name, sby, tasks):
    """Run the tasks in batches, because sby opens every task of a call at once."""
    work = BUILD / name
    log = []
    done = []
    for start in range(0, len(tasks), BATCH):
        batch = tasks[start:start + BATCH]
        proc = subprocess.run(
            ["sby", "-f", "-j", JOBS, "--prefix", str(work / name), str(sby)] + batch,
            cwd=work, capture_output=True, text=True, timeout=3600,
        )
        out = proc.stdout + proc.stderr
        log.append(out)
        done += re.findall(r"\[(\S+)\] DONE \((\w+), rc=\d+\)", out)
        assert proc.returncode == 0, f"{name}: sby failed on {batch}\n{out[-2000:]}"
    (work / "sby.log").write_text("".join(log))
    assert len(done) == len(tasks), f"{name}: {len(done)} of {len(tasks)} tasks ended"
    failed = [t for t, status in done if status != "PASS"]
    assert not failed, f"{name}: not proven: {failed}"


def test_modred_range():
    """Barrett reducer output below p for every 12-bit prime and every input."""
    work = BUILD / "modred"
    work.mkdir(parents=True, exist_ok=True)
    sby = work / "modred.sby"
    gen = subprocess.run(
        [sys.executable, str(ROOT / "dv/formal/modred/gen_sby.py"), str(sby),
         str(ROOT / "rtl"), str(ROOT / "dv/formal/modred")],
        capture_output=True, text=True, check=True,
    )
    tasks = gen.stdout.split()
    assert len(tasks) > 200, "too few primes in the task list"
    run_sby("modred", sby, tasks)
