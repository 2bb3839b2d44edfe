"""The layout driver syn/pnr/run_all.py and the checker syn/pnr/check.py, on fake runs."""

import contextlib
import importlib.util
import io
import json
import os
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path
from types import SimpleNamespace

import pytest

ROOT = Path(__file__).resolve().parents[2]
RUN_ALL = ROOT / "syn" / "pnr" / "run_all.py"
CHECK = ROOT / "syn" / "pnr" / "check.py"
LAYOUTS = ROOT / "syn" / "pnr" / "layouts.txt"

# The driver is copied into a scratch tree next to this stand-in for
# syn/run_pnr.sh, because it finds run_pnr.sh from its own location. The
# stand-in logs each call and exits 1 for the layouts named in fake.json.
FAKE_RUN_PNR = r'''#!/usr/bin/env python3
import json, os, sys, time
from pathlib import Path

root = Path(__file__).resolve().parents[1]
settings = json.loads((root / "fake.json").read_text())
args = sys.argv[1:]
name = "sm_top"
for option in ("-t", "-n"):
    if option in args:
        name = args[args.index(option) + 1]

start = time.time()
time.sleep(settings["seconds"])
record = dict(name=name, args=args, cwd=os.getcwd(), cores=os.environ.get("NUM_CORES"),
              start=start, end=time.time())
with open(root / "runs.jsonl", "a") as handle:
    handle.write(json.dumps(record) + "\n")
print(f"fake layout of {name}")
sys.exit(1 if name in settings["failing"] else 0)
'''

RESULTS = ("passed", "failed", "blocked")


class Tree:
    """A scratch repository with the driver, a layout list and the stand-in."""

    def __init__(self, root):
        self.root = root
        self.script = root / "syn" / "pnr" / "run_all.py"
        self.list = root / "syn" / "pnr" / "layouts.txt"
        self.script.parent.mkdir(parents=True)
        shutil.copy(RUN_ALL, self.script)
        fake = root / "syn" / "run_pnr.sh"
        fake.write_text(FAKE_RUN_PNR)
        fake.chmod(0o755)
        self.configure()

    def configure(self, failing=(), seconds=0.05):
        settings = dict(failing=sorted(failing), seconds=seconds)
        (self.root / "fake.json").write_text(json.dumps(settings))

    def write_list(self, text):
        self.list.write_text(text)

    def runs(self):
        path = self.root / "runs.jsonl"
        if not path.exists():
            return []
        records = [json.loads(line) for line in path.read_text().splitlines()]
        return sorted(records, key=lambda record: record["start"])


class FastClock:
    """Stands in for the driver's time module, polling every 10 ms instead of 10 s."""

    def __init__(self, limit=2000):
        self.polls = 0
        self.limit = limit

    def sleep(self, seconds):
        self.polls += 1
        if self.polls > self.limit:
            raise RuntimeError(f"run_all.py still waiting after {self.limit} polls")
        time.sleep(0.01)


@pytest.fixture
def tree(tmp_path):
    return Tree(tmp_path)


def watched_popen(tree):
    """Popen that keeps in tree.most_running the most layouts the driver had running.

    A layout counts from its start until the driver's poll sees it end, so
    the figure is the driver's own view and does not depend on how fast the
    stand-ins start on a loaded machine.
    """
    live = set()

    class Watched(subprocess.Popen):
        def __init__(self, *args, **options):
            super().__init__(*args, **options)
            live.add(self)
            tree.most_running = max(tree.most_running, len(live))

        def poll(self):
            status = super().poll()
            if status is not None:
                live.discard(self)
            return status

    return Watched


@pytest.fixture
def drive(tree, monkeypatch, capsys):
    """Runs main() of the copied driver in this process and returns (status, stdout).

    The machine is shared, so the free memory the driver sees is set by the
    test (None, as where /proc/meminfo is missing, unless given).
    """

    def run(*options, free=None):
        spec = importlib.util.spec_from_file_location("run_all_copy", tree.script)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        tree.most_running = 0
        monkeypatch.setattr(module, "time", FastClock())
        monkeypatch.setattr(module, "available_memory", lambda: free)
        monkeypatch.setattr(module, "subprocess", SimpleNamespace(
            Popen=watched_popen(tree), STDOUT=subprocess.STDOUT))
        monkeypatch.setattr(sys, "argv", [str(tree.script), *options])
        capsys.readouterr()
        status = module.main()
        return status, capsys.readouterr().out

    return run


def run_script(tree, *options, timeout=60):
    return subprocess.run([sys.executable, str(tree.script), *options], cwd=tree.root,
                          capture_output=True, text=True, timeout=timeout)


def summary(output):
    """Layout name to result, from the table the driver prints at its end."""
    lines = output.splitlines()
    headers = [index for index, line in enumerate(lines) if line.split() == ["layout", "result"]]
    assert len(headers) == 1, f"no result table in:\n{output}"
    table = {}
    for line in lines[headers[0] + 1:]:
        words = line.split()
        if len(words) == 2 and words[1] in RESULTS:
            table[words[0]] = words[1]
    return table


def list_lines(text):
    """Name and run_pnr.sh arguments of each line of a layout list."""
    layouts = {}
    for line in text.splitlines():
        words = shlex.split(line.split("#", 1)[0])
        if words:
            layouts[words[0]] = words[2:]
    return layouts


def blocks_of(args):
    return args[args.index("-b") + 1].split() if "-b" in args else []


CHAIN = """\
# two blocks, their unit, a top level on the unit, and one on its own
block_a    1  -m -t block_a
block_b    1  -m -t block_b
unit       1  -t unit -b "block_a block_b"
top        1  -t top -b unit
loose      1  -t loose
"""


# driver order and results

def test_blocks_run_before_their_units(tree, drive):
    tree.write_list(CHAIN)
    status, output = drive("-j", "4", "-m", "100")

    assert status == 0
    assert summary(output) == dict.fromkeys(["block_a", "block_b", "unit", "top", "loose"],
                                            "passed")
    runs = {run["name"]: run for run in tree.runs()}
    assert sorted(runs) == ["block_a", "block_b", "loose", "top", "unit"]
    assert runs["unit"]["start"] >= max(runs["block_a"]["end"], runs["block_b"]["end"])
    assert runs["top"]["start"] >= runs["unit"]["end"]
    # a layout without blocks does not wait for the chain
    assert runs["loose"]["start"] < runs["unit"]["start"]


@pytest.mark.parametrize("failing, blocked", [
    ({"block_a"}, {"unit", "top"}),
    ({"unit"}, {"top"}),
    ({"block_a", "loose"}, {"unit", "top"}),
])
def test_failed_block_blocks_its_units(tree, drive, failing, blocked):
    tree.write_list(CHAIN)
    tree.configure(failing=failing)
    status, output = drive("-j", "4", "-m", "100")

    assert status != 0
    expected = dict.fromkeys(["block_a", "block_b", "unit", "top", "loose"], "passed")
    expected.update(dict.fromkeys(failing, "failed"))
    expected.update(dict.fromkeys(blocked, "blocked"))
    assert summary(output) == expected
    ran = {run["name"] for run in tree.runs()}
    assert ran == set(expected) - blocked


def test_named_layout_runs_with_its_blocks_only(tree, drive):
    tree.write_list(CHAIN)
    status, output = drive("-j", "2", "unit")

    assert status == 0
    assert summary(output) == dict.fromkeys(["block_a", "block_b", "unit"], "passed")
    assert sorted(run["name"] for run in tree.runs()) == ["block_a", "block_b", "unit"]


def test_arguments_reach_run_pnr_unchanged(tree, drive):
    tree.write_list("""\
sm_red_t7  1  -m -n sm_red_t7 -t sm_red -i "sm_top.u_x.g_red[0].u_red"
sm_ring    1  -m -t sm_ring -s 'MACRO_PLACE_HALO=4 4'
sm_cmd     1  -t sm_cmd -b "sm_red_t7 sm_ring"   # a unit
""")
    status, _ = drive("-j", "1")

    assert status == 0
    runs = {run["name"]: run for run in tree.runs()}
    assert runs["sm_red_t7"]["args"] == ["-m", "-n", "sm_red_t7", "-t", "sm_red", "-i",
                                         "sm_top.u_x.g_red[0].u_red"]
    assert runs["sm_ring"]["args"] == ["-m", "-t", "sm_ring", "-s", "MACRO_PLACE_HALO=4 4"]
    assert runs["sm_cmd"]["args"] == ["-t", "sm_cmd", "-b", "sm_red_t7 sm_ring"]
    for run in runs.values():
        assert Path(run["cwd"]).resolve() == tree.root.resolve()


# driver memory budget and job limit

FOUR_EQUAL = "".join(f"layout_{index}  3  -m -t layout_{index}\n" for index in range(4))


@pytest.mark.parametrize("jobs, budget, allowed", [
    (4, 7, 2),     # budget for two of 3 GiB
    (2, 100, 2),   # job limit
    (4, 100, 4),
])
def test_budget_and_job_limit(tree, drive, jobs, budget, allowed):
    tree.write_list(FOUR_EQUAL)
    status, output = drive("-j", str(jobs), "-m", str(budget))

    assert status == 0
    assert set(summary(output).values()) == {"passed"}
    runs = tree.runs()
    assert len(runs) == 4
    assert tree.most_running == allowed


@pytest.mark.parametrize("free, allowed", [(3.5, 1), (100.0, 4)])
def test_waits_for_free_memory(tree, drive, free, allowed):
    tree.write_list(FOUR_EQUAL)
    status, _ = drive("-j", "4", "-m", "100", free=free)

    assert status == 0
    runs = tree.runs()
    assert len(runs) == 4
    assert tree.most_running == allowed


# list errors stop the driver before any layout runs

@pytest.mark.parametrize("text", [
    "a  1  -m -t a\na  1  -m -t a\n",
    "u  1  -t u -b a\na  1  -m -t a\n",
    "u  1  -t u -b \"a ghost\"\na  1  -m -t a\n",
    "a  1  -m -n b -t a\n",
    "a  1  -m -t b\n",
    "a  many  -m -t a\n",
], ids=["listed twice", "block after unit", "block not listed", "stem not name",
        "top not name", "memory not a number"])
def test_list_error_stops_the_run(tree, text):
    tree.write_list("ok  1  -m -t ok\n" + text)
    result = run_script(tree, "--list", str(tree.list))

    assert result.returncode != 0
    assert result.stderr.strip()
    assert tree.runs() == []


def test_unknown_name_stops_the_run(tree):
    tree.write_list(CHAIN)
    result = run_script(tree, "unit", "no_such_layout")

    assert result.returncode != 0
    assert "no_such_layout" in result.stderr
    assert tree.runs() == []


def test_layout_above_budget_stops_the_run(tree):
    tree.write_list(FOUR_EQUAL)
    result = run_script(tree, "-j", "3", "-m", "2")

    assert result.returncode != 0
    assert "layout_0" in result.stderr
    assert tree.runs() == []


def test_line_without_t_or_n_stops_the_run(tree):
    tree.write_list("block  1  -m -t block\nsm_top  1  -b block\n")
    result = run_script(tree, "-j", "2")

    assert result.returncode != 0
    assert "sm_top" in result.stderr and "Traceback" not in result.stderr
    assert tree.runs() == []


# whole driver script with its own 10 s poll

def test_script_fails_when_one_layout_fails(tree):
    tree.write_list("good  1  -m -t good\nbad  1  -m -t bad\n")
    tree.configure(failing={"bad"})
    result = run_script(tree, "-j", "2", "-m", "10")

    assert result.returncode == 1, result.stdout + result.stderr
    assert summary(result.stdout) == {"good": "passed", "bad": "failed"}
    runs = tree.runs()
    assert sorted(run["name"] for run in runs) == ["bad", "good"]
    for run in runs:
        cores = int(run["cores"])
        assert 1 <= cores and cores * 2 <= max(2, os.cpu_count() or 2)
        log = tree.root / "build" / "syn" / "pnr" / f"{run['name']}.log"
        assert f"fake layout of {run['name']}" in log.read_text()


# driver on the project's own list

def test_project_list_is_consistent():
    """Blocks of sm_top are units, blocks of a unit are macro layouts (run_pnr.sh)."""
    layouts = list_lines(LAYOUTS.read_text())
    assert "sm_top" in layouts
    for args in layouts.values():
        top = args[args.index("-t") + 1]
        for block in blocks_of(args):
            assert block in layouts
            assert ("-m" in layouts[block]) == (top != "sm_top"), block


def test_project_list_one_job_runs_in_list_order(tree, drive):
    shutil.copy(LAYOUTS, tree.list)
    tree.configure(seconds=0.0)
    status, output = drive("-j", "1")

    assert status == 0
    names = list(list_lines(LAYOUTS.read_text()))
    assert [run["name"] for run in tree.runs()] == names
    assert summary(output) == dict.fromkeys(names, "passed")


def test_project_list_failed_block(tree, drive):
    shutil.copy(LAYOUTS, tree.list)
    layouts = list_lines(LAYOUTS.read_text())
    failing = next(name for name, args in layouts.items() if "-m" in args)

    # every layout that places the failed one, directly or not
    blocked = set()
    grown = True
    while grown:
        grown = False
        for name, args in layouts.items():
            if name not in blocked and set(blocks_of(args)) & (blocked | {failing}):
                blocked.add(name)
                grown = True
    assert "sm_top" in blocked

    tree.configure(failing={failing}, seconds=0.0)
    status, output = drive("-j", "4", "-m", "20")

    assert status != 0
    results = summary(output)
    assert results[failing] == "failed"
    assert {name for name, result in results.items() if result == "blocked"} == blocked
    ran = [run["name"] for run in tree.runs()]
    assert sorted(ran) == sorted(set(layouts) - blocked)
    finished = {}
    for run in tree.runs():
        for block in blocks_of(layouts[run["name"]]):
            assert finished[block] <= run["start"], (block, run["name"])
        finished[run["name"]] = run["end"]


# fake ORFS folders for check.py

RULE = "=" * 74
DASHES = "-" * 74
PATH_RULE = "-" * 77
COUNT_NAMES = ("instances", "cells", "area_um2", "unrouted_nets", "data_inputs", "outputs",
               "inputs_without_delay", "outputs_without_delay", "unclocked_registers",
               "unconstrained_endpoints", "combinational_loops")
ZERO_NAMES = COUNT_NAMES[6:] + ("unrouted_nets",)
CLEAN_CORNERS = {"WC": (120.5, 0.0, 9.6, 0.0), "BC": (640.2, 0.0, 8.4, 0.0)}
CLEAN_COUNTS = dict(instances=1520, cells=1204, area_um2=310.4, unrouted_nets=0,
                    data_inputs=3, outputs=2, inputs_without_delay=0, outputs_without_delay=0,
                    unclocked_registers=0, unconstrained_endpoints=0, combinational_loops=0)
FINISH_SECTIONS = ("report_tns", "report_wns", "report_worst_slack", "report_clock_min_period",
                   "report_checks -path_delay min", "report_checks -path_delay max",
                   "report_checks -unconstrained")


def path_report(kind, slack):
    verdict = "MET" if slack >= 0 else "VIOLATED"
    return f"""\
Startpoint: u_ctl/state_reg[0] (rising edge-triggered flip-flop clocked by clk)
Endpoint: u_ctl/count_reg[3] (rising edge-triggered flip-flop clocked by clk)
Path Group: clk
Path Type: {kind}

Fanout     Cap    Slew   Delay    Time   Description
{PATH_RULE}
                  0.00    0.00    0.00   clock clk (rise edge)
                 28.73   65.49   65.49 v u_ctl/state_reg[0]/QN (DFFHQNx1_ASAP7_75t_R)
                                 81.34   data arrival time
{PATH_RULE}
                                 {slack:.2f}   slack ({verdict})

"""


def finish_report(setup, hold, summary_setup=None, drop=()):
    """6_finish.rpt as ORFS report_metrics writes it, worst paths at the given slack."""
    if summary_setup is None:
        summary_setup = setup
    bodies = {
        "report_tns": f"tns max {min(setup, 0):.2f}\n",
        "report_wns": f"wns max {min(setup, 0):.2f}\n",
        "report_worst_slack": f"worst slack max {summary_setup:.2f}\n",
        "report_clock_min_period": "clk period_min = 2659.50 fmax = 376.01\n",
        "report_checks -path_delay min": path_report("min", hold),
        "report_checks -path_delay max": path_report("max", setup),
        "report_checks -unconstrained": path_report("max", setup),
    }
    text = ""
    for section in FINISH_SECTIONS:
        if section not in drop:
            text += f"\n{RULE}\nfinish {section}\n{DASHES}\n{bodies[section]}"
    return text


def corner_lines(corners):
    text = ""
    for corner, (setup_ws, setup_tns, hold_ws, hold_tns) in corners.items():
        text += (f"corner {corner} setup_ws {setup_ws:.1f} setup_tns {setup_tns:.1f} "
                 f"hold_ws {hold_ws:.1f} hold_tns {hold_tns:.1f}\n")
    return text


def signoff_report(counts, corners):
    text = ""
    for name, value in counts.items():
        text += f"{name} {value:.1f}\n" if name == "area_um2" else f"{name} {value}\n"
    return text + corner_lines(corners)


INPUTS = ("d[0]", "d[1]", "en")
OUTPUTS = ("q", "ready")


def final_sdc(clock="create_clock -name clk -period 2780.0000 [get_ports {clk}]",
              inputs=INPUTS, outputs=OUTPUTS):
    lines = ["#" * 79, "# Created by write_sdc", "#" * 79, "current_design sm_blk", clock,
             "set_propagated_clock [get_clocks {clk}]"]
    for port in inputs:
        lines.append(f"set_input_delay 0.0000 -clock [get_clocks {{clk}}] -min -add_delay "
                     f"[get_ports {{{port}}}]")
        lines.append(f"set_input_delay 834.0000 -clock [get_clocks {{clk}}] -max -add_delay "
                     f"[get_ports {{{port}}}]")
    for port in outputs:
        lines.append(f"set_output_delay 834.0000 -clock [get_clocks {{clk}}] -add_delay "
                     f"[get_ports {{{port}}}]")
    return "\n".join(lines) + "\n"


NETLIST = """\
module sm_blk (clk, d, en, q, ready);
 input clk;
 input [1:0] d;
 input en;
 output q;
 output ready;

endmodule
"""


def route_log(violations):
    return f"""\
[INFO DRT-0195] Start 0th optimization iteration.
    Completing 100% with 41 violations.
[INFO DRT-0199]   Number of violations = 41.
[INFO DRT-0195] Start 1st optimization iteration.
    Completing 100% with {violations} violations.
[INFO DRT-0199]   Number of violations = {violations}.
[INFO DRT-0198] Complete detail routing.
"""


def drc_report(count):
    marker = ("violation type: Short\n\tsrcs: net:u_ctl/n12 net:u_ctl/n40 \n"
              "\tbbox = ( 10.1, 20.2 ) - ( 10.3, 20.4 ) on Layer M2\n")
    return marker * count


def report_set(corners=CLEAN_CORNERS, counts=CLEAN_COUNTS, violations=0, listed=None,
               worst=None, summary_setup=None, context=None):
    """Relative path to text of one layout's folders, clean unless told otherwise."""
    if worst is None:
        worst = (min(values[0] for values in corners.values()),
                 min(values[2] for values in corners.values()))
    files = {
        "logs/5_2_route.log": route_log(violations),
        "reports/5_route_drc.rpt": drc_report(violations if listed is None else listed),
        "reports/6_finish.rpt": finish_report(*worst, summary_setup=summary_setup),
        "reports/6_signoff.rpt": signoff_report(counts, corners),
        "results/6_final.sdc": final_sdc(),
        "results/6_final.v": NETLIST,
    }
    if context is not None:
        files["reports/6_context.rpt"] = corner_lines(context)
    return files


def run_check(folder, files, context=False, process=False):
    """Writes the folders, runs check.py and returns (status, output lines).

    Most tests call its main() in this process, because a Python start per
    case costs seconds in all on a loaded machine. The clean set and one
    failure also run it as run_pnr.sh does.
    """
    for name, text in files.items():
        path = folder / name
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(text)
    for name in ("logs", "reports", "results"):
        (folder / name).mkdir(exist_ok=True)
    arguments = ["--context", str(folder / "reports/6_context.rpt")] if context else []
    arguments += [str(folder / name) for name in ("logs", "reports", "results")]

    if process:
        result = subprocess.run([sys.executable, str(CHECK), *arguments], capture_output=True,
                                text=True, timeout=30)
        assert not result.stderr, result.stderr
        return result.returncode, result.stdout.splitlines()

    spec = importlib.util.spec_from_file_location("check_copy", CHECK)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    saved = sys.argv
    sys.argv = [str(CHECK), *arguments]
    try:
        with contextlib.redirect_stdout(io.StringIO()) as output:
            status = module.main()
    finally:
        sys.argv = saved
    return status, output.getvalue().splitlines()


def assert_fails(status, lines, *words):
    """Nonzero exit, no PASS as the last line, and a FAIL line naming every word."""
    output = "\n".join(lines)
    assert status == 1, output
    assert lines and lines[-1] != "PASS", output
    failures = [line for line in lines if line.startswith("FAIL")]
    assert failures, output
    assert any(all(word in line for word in words) for line in failures), output


# clean sets

def test_check_clean_set_passes(tmp_path):
    status, lines = run_check(tmp_path, report_set(), process=True)

    assert status == 0, "\n".join(lines)
    assert lines[-1] == "PASS"
    assert not [line for line in lines if "FAIL" in line]
    rows = {line.split()[0]: [float(word) for word in line.split()[1:]]
            for line in lines if line.split()[:1] in (["WC"], ["BC"])}
    assert rows == {corner: list(values) for corner, values in CLEAN_CORNERS.items()}
    assert "router DRC      0" in lines


def test_check_clean_set_with_context_passes(tmp_path):
    context = {"WC": (98.0, 0.0, 3.1, 0.0), "BC": (600.0, 0.0, 2.2, 0.0)}
    status, lines = run_check(tmp_path, report_set(context=context), context=True,
                              process=True)

    assert status == 0, "\n".join(lines)
    assert lines[-1] == "PASS"
    rows = [line.split() for line in lines if line.split()[:1] in (["WC"], ["BC"])]
    assert [float(word) for word in rows[2][1:]] == list(context["WC"])
    assert [float(word) for word in rows[3][1:]] == list(context["BC"])


def test_check_virtual_clock_without_clk_port_passes(tmp_path):
    files = report_set()
    files["results/6_final.sdc"] = final_sdc(clock="create_clock -name clk -period 2780.0000")
    files["results/6_final.v"] = NETLIST.replace(" input clk;\n", "").replace("(clk, ", "(")
    status, lines = run_check(tmp_path, files)

    assert status == 0, "\n".join(lines)
    assert lines[-1] == "PASS"


# missing files and sections

@pytest.mark.parametrize("missing", ["logs/5_2_route.log", "reports/5_route_drc.rpt",
                                     "reports/6_finish.rpt", "reports/6_signoff.rpt",
                                     "results/6_final.sdc", "results/6_final.v",
                                     "reports/6_context.rpt"])
def test_check_missing_file_fails(tmp_path, missing):
    files = report_set(context=CLEAN_CORNERS)
    del files[missing]
    assert_fails(*run_check(tmp_path, files, context=True), Path(missing).name)


@pytest.mark.parametrize("section", FINISH_SECTIONS[:3] + FINISH_SECTIONS[4:6])
def test_check_missing_finish_section_fails(tmp_path, section):
    files = report_set()
    files["reports/6_finish.rpt"] = finish_report(120.5, 8.4, drop=(section,))
    assert_fails(*run_check(tmp_path, files), "6_finish.rpt")


@pytest.mark.parametrize("name", COUNT_NAMES)
def test_check_missing_count_fails(tmp_path, name):
    counts = {key: value for key, value in CLEAN_COUNTS.items() if key != name}
    assert_fails(*run_check(tmp_path, report_set(counts=counts)), "6_signoff.rpt", name)


@pytest.mark.parametrize("corner", ["WC", "BC"])
def test_check_missing_corner_fails(tmp_path, corner):
    corners = {key: value for key, value in CLEAN_CORNERS.items() if key != corner}
    assert_fails(*run_check(tmp_path, report_set(corners=corners)), corner)


@pytest.mark.parametrize("corner", ["WC", "BC"])
def test_check_missing_context_corner_fails(tmp_path, corner):
    context = {key: value for key, value in CLEAN_CORNERS.items() if key != corner}
    assert_fails(*run_check(tmp_path, report_set(context=context), context=True),
                 "6_context.rpt", corner)


# lines check.py cannot read

def replace_once(text, old, new):
    assert text.count(old) == 1, old
    return text.replace(old, new)


SIGNOFF_EDITS = {
    "stray line": ("cells 1204\n", "cells 1204\nhold repair done\n"),
    "count not a number": ("cells 1204\n", "cells many\n"),
    "count with unit": ("cells 1204\n", "cells 1204 cells\n"),
    "corner short": ("hold_tns 0.0\ncorner BC", "\ncorner BC"),
    "corner misnamed field": ("corner WC setup_ws", "corner WC setup_wns"),
    "corner value not a number": ("corner WC setup_ws 120.5", "corner WC setup_ws n/a"),
}


@pytest.mark.parametrize("edit", SIGNOFF_EDITS.values(), ids=SIGNOFF_EDITS.keys())
def test_check_unreadable_signoff_line_fails(tmp_path, edit):
    files = report_set()
    files["reports/6_signoff.rpt"] = replace_once(files["reports/6_signoff.rpt"], *edit)
    assert_fails(*run_check(tmp_path, files), "6_signoff.rpt")


@pytest.mark.parametrize("edit", [("0.0 hold_ws 9.6", "0.0 hold_wns 9.6"),
                                  ("WC setup_ws 120.5", "WC setup_ws n/a"),
                                  ("corner WC", "WC corner")],
                         ids=["misnamed field", "value not a number", "no corner word"])
def test_check_unreadable_context_line_fails(tmp_path, edit):
    files = report_set(context={"WC": (120.5, 0.0, 9.6, 0.0), "BC": (640.2, 0.0, 8.4, 0.0)})
    files["reports/6_context.rpt"] = replace_once(files["reports/6_context.rpt"], *edit)
    assert_fails(*run_check(tmp_path, files, context=True), "6_context.rpt")


FINISH_EDITS = {
    "no max path slack": ("120.50   slack (MET)", "120.50   slack"),
    "no min path slack": ("8.40   slack (MET)", "no paths found"),
    "worst slack unreadable": ("worst slack max 120.50", "worst slack 120.50 ps"),
}


@pytest.mark.parametrize("edit", FINISH_EDITS.values(), ids=FINISH_EDITS.keys())
def test_check_unreadable_finish_report_fails(tmp_path, edit):
    files = report_set()
    text = files["reports/6_finish.rpt"]
    old, new = edit
    assert old in text, old
    files["reports/6_finish.rpt"] = text.replace(old, new)
    assert_fails(*run_check(tmp_path, files), "6_finish.rpt")


SDC_EDITS = {
    "two clocks": ("set_propagated_clock", "create_clock -name clk2 -period 1000.0000 "
                   "[get_ports {clk2}]\nset_propagated_clock"),
    "no clock": ("create_clock -name clk -period 2780.0000 [get_ports {clk}]\n", ""),
    "clock with waveform": ("-period 2780.0000 [get", "-period 2780.0000 -waveform {0 1} [get"),
    "delay on all inputs": ("[get_ports {en}]", "[all_inputs]"),
    "clk on the virtual clock": ("-period 2780.0000 [get_ports {clk}]", "-period 2780.0000"),
}


@pytest.mark.parametrize("edit", SDC_EDITS.values(), ids=SDC_EDITS.keys())
def test_check_unreadable_sdc_fails(tmp_path, edit):
    files = report_set()
    text = files["results/6_final.sdc"]
    old, new = edit
    assert old in text, old
    files["results/6_final.sdc"] = text.replace(old, new, 1)
    assert_fails(*run_check(tmp_path, files), "6_final.sdc")


# figures that break the rules

@pytest.mark.parametrize("corner", ["WC", "BC"])
@pytest.mark.parametrize("check", ["setup", "hold"])
def test_check_negative_slack_fails(tmp_path, corner, check):
    corners = dict(CLEAN_CORNERS)
    setup_ws, _, hold_ws, _ = corners[corner]
    if check == "setup":
        corners[corner] = (-12.5, -40.0, hold_ws, 0.0)
    else:
        corners[corner] = (setup_ws, 0.0, -3.2, -6.1)
    assert_fails(*run_check(tmp_path, report_set(corners=corners)), check, corner)


@pytest.mark.parametrize("corner", ["WC", "BC"])
@pytest.mark.parametrize("check", ["setup", "hold"])
def test_check_negative_context_slack_fails(tmp_path, corner, check):
    context = dict(CLEAN_CORNERS)
    setup_ws, _, hold_ws, _ = context[corner]
    if check == "setup":
        context[corner] = (-12.5, -40.0, hold_ws, 0.0)
    else:
        context[corner] = (setup_ws, 0.0, -3.2, -6.1)
    process = (check, corner) == ("hold", "BC")
    assert_fails(*run_check(tmp_path, report_set(context=context), context=True,
                            process=process), check, corner)


def test_check_no_timed_path_fails(tmp_path):
    corners = dict(CLEAN_CORNERS)
    corners["BC"] = (1e30, 0.0, 8.4, 0.0)
    assert_fails(*run_check(tmp_path, report_set(corners=corners)), "BC")


@pytest.mark.parametrize("violations, listed", [(3, 3), (0, 2), (2, 0)],
                         ids=["counted and listed", "listed only", "counted only"])
def test_check_router_drc_fails(tmp_path, violations, listed):
    assert_fails(*run_check(tmp_path, report_set(violations=violations, listed=listed)))


def test_check_no_router_count_fails(tmp_path):
    files = report_set()
    files["logs/5_2_route.log"] = "[INFO DRT-0198] Complete detail routing.\n"
    assert_fails(*run_check(tmp_path, files), "5_2_route.log")


@pytest.mark.parametrize("name", ZERO_NAMES)
def test_check_nonzero_count_fails(tmp_path, name):
    counts = dict(CLEAN_COUNTS)
    counts[name] = 2
    assert_fails(*run_check(tmp_path, report_set(counts=counts)), name.replace("_", " "))


def test_check_slow_clock_fails(tmp_path):
    files = report_set()
    files["results/6_final.sdc"] = final_sdc(
        clock="create_clock -name clk -period 2790.0000 [get_ports {clk}]")
    assert_fails(*run_check(tmp_path, files), "clock period")


@pytest.mark.parametrize("inputs, outputs, counts", [
    (INPUTS[:2], OUTPUTS, {}),
    (INPUTS, OUTPUTS[:1], {}),
    (INPUTS, OUTPUTS, {"data_inputs": 4}),
    (INPUTS, OUTPUTS, {"outputs": 3}),
], ids=["input without delay", "output without delay", "more inputs", "more outputs"])
def test_check_port_delay_count_fails(tmp_path, inputs, outputs, counts):
    files = report_set(counts={**CLEAN_COUNTS, **counts})
    files["results/6_final.sdc"] = final_sdc(inputs=inputs, outputs=outputs)
    assert_fails(*run_check(tmp_path, files), "6_final.sdc")


def test_check_input_with_max_delay_only_fails(tmp_path):
    files = report_set()
    min_line = ("set_input_delay 0.0000 -clock [get_clocks {clk}] -min -add_delay "
                "[get_ports {en}]\n")
    files["results/6_final.sdc"] = replace_once(files["results/6_final.sdc"], min_line, "")
    assert_fails(*run_check(tmp_path, files), "set_input_delay")


@pytest.mark.parametrize("worst, summary_setup", [
    ((100.0, 8.4), None),
    ((120.5, 2.0), None),
    ((120.5, 8.4), 119.0),
], ids=["setup paths", "hold paths", "worst slack line"])
def test_check_disagreeing_finish_report_fails(tmp_path, worst, summary_setup):
    files = report_set(worst=worst, summary_setup=summary_setup)
    assert_fails(*run_check(tmp_path, files))


@pytest.mark.parametrize("check", ["setup", "hold"])
def test_check_slack_below_zero_by_rounding_fails(tmp_path, check):
    corners = dict(CLEAN_CORNERS)
    if check == "setup":
        corners["WC"] = (-0.04, -0.04, 9.6, 0.0)
        worst = (-0.04, 8.4)
    else:
        corners["BC"] = (640.2, 0.0, -0.04, -0.04)
        worst = (120.5, -0.04)
    files = report_set(corners=corners, worst=worst)
    assert "VIOLATED" in files["reports/6_finish.rpt"]
    assert_fails(*run_check(tmp_path, files))


def test_check_nan_slack_fails(tmp_path):
    files = report_set()
    files["reports/6_signoff.rpt"] = replace_once(files["reports/6_signoff.rpt"],
                                                  "corner WC setup_ws 120.5",
                                                  "corner WC setup_ws nan")
    assert_fails(*run_check(tmp_path, files))


def test_check_usage_error(tmp_path):
    result = subprocess.run([sys.executable, str(CHECK), str(tmp_path)], capture_output=True,
                            text=True, timeout=30)
    assert result.returncode != 0
    assert "usage" in result.stderr
