"""Unit benches: each dv/unit/<unit>/run.sh builds its bench and runs it."""
import os
import re
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
BENCHES = sorted(p.parent.name for p in (ROOT / "dv" / "unit").glob("*/run.sh"))
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed", re.M)


@pytest.mark.parametrize("unit", BENCHES)
def test_unit(unit):
    run = ROOT / "dv" / "unit" / unit / "run.sh"
    proc = subprocess.run(
        ["bash", str(run)],
        cwd=ROOT,
        capture_output=True,
        text=True,
        timeout=4 * 3600,
        env=dict(os.environ, BUILD=str(ROOT / "build")),
    )
    out = proc.stdout + proc.stderr
    log = ROOT / "build" / f"unit_{unit}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(out)
    counts = SUMMARY.findall(out)
    assert proc.returncode == 0, f"{unit} bench failed, see {log}\n{out[-3000:]}"
    assert counts, f"{unit} bench printed no summary line"
    passed, failed = (int(x) for x in counts[-1])
    assert failed == 0 and passed > 0, f"{unit}: {passed} passed, {failed} failed"
