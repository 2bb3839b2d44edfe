#!/usr/bin/env python3
"""Checks the reports of one ORFS layout run against the sign-off rules."""

import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
# counts of 6_signoff.rpt that must be zero
ZERO_COUNTS = ("unrouted_nets", "inputs_without_delay", "outputs_without_delay",
               "unclocked_registers", "unconstrained_endpoints", "combinational_loops")
COUNTS = ("instances", "cells", "area_um2", "data_inputs", "outputs") + ZERO_COUNTS
# STA gives an infinite slack to a corner without a timed path
NO_PATH_SLACK = 1e6
# 360 MHz, the 2,780 ps of syn/constraint.sdc
CLOCK_PERIOD_MAX = 2780.0


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def parse_corner(words, path, line):
    """Corner name and its setup and hold slack figures from one report line."""
    if len(words) != 10 or words[0] != "corner" or \
            words[2::2] != ["setup_ws", "setup_tns", "hold_ws", "hold_tns"]:
        raise ReportError(f"{path.name}: cannot parse '{line}'")
    try:
        slacks = [float(value) for value in words[3::2]]
    except ValueError:
        raise ReportError(f"{path.name}: cannot parse '{line}'") from None
    if any(math.isnan(value) for value in slacks):
        raise ReportError(f"{path.name}: cannot parse '{line}'")
    return words[1], slacks


def check_corners(corners, path):
    for corner in CORNERS:
        if corner not in corners:
            raise ReportError(f"{path.name}: no line for corner {corner}")
        if any(abs(value) >= NO_PATH_SLACK for value in corners[corner]):
            raise ReportError(f"{path.name}: no timed path at corner {corner}")


def parse_signoff(path):
    """Key and value lines, plus one line per corner with four slack figures."""
    figures = {}
    corners = {}
    for line in read(path).splitlines():
        if not line.strip():
            continue
        words = line.split()
        if words[0] == "corner":
            corner, slacks = parse_corner(words, path, line)
            corners[corner] = slacks
        elif len(words) == 2 and re.fullmatch(r"-?[0-9]+(\.[0-9]+)?", words[1]):
            figures[words[0]] = float(words[1])
        else:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
    for key in COUNTS:
        if key not in figures:
            raise ReportError(f"{path.name}: no {key} line")
    check_corners(corners, path)
    return figures, corners


def route_violations(log_path, drc_path):
    """Violations left by the last detailed-routing iteration."""
    counts = re.findall(r"Number of violations = ([0-9]+)", read(log_path))
    if not counts:
        raise ReportError(f"{log_path.name}: no violation count")
    count = int(counts[-1])
    listed = read(drc_path).count("violation type:")
    if listed != count:
        raise ReportError(f"{drc_path.name} lists {listed} violations, the log counts {count}")
    return count


def finish_worst_slack(path):
    """Worst setup and hold slack over all corners from the ORFS final report."""
    text = read(path)
    sections = {}
    for part in text.split("=" * 74):
        lines = part.strip().splitlines()
        if lines:
            sections[lines[0].strip()] = "\n".join(lines[1:])
    for name in ("finish report_tns", "finish report_wns", "finish report_worst_slack",
                 "finish report_checks -path_delay min", "finish report_checks -path_delay max"):
        if name not in sections:
            raise ReportError(f"{path.name}: no section '{name}'")
    worst = {}
    for min_max in ("max", "min"):
        slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)",
                          sections[f"finish report_checks -path_delay {min_max}"], re.MULTILINE)
        if not slack:
            raise ReportError(f"{path.name}: no slack in the -path_delay {min_max} path")
        worst[min_max] = float(slack.group(1))
    summary = re.fullmatch(r"worst slack max (-?[0-9.]+)",
                           sections["finish report_worst_slack"].split("-" * 74)[-1].strip())
    if not summary:
        raise ReportError(f"{path.name}: cannot parse the report_worst_slack section")
    if abs(float(summary.group(1)) - worst["max"]) > 0.01:
        raise ReportError(f"{path.name}: worst slack {summary.group(1)} differs from the worst "
                          f"path slack {worst['max']:.2f}")
    return worst


def clock_period(path, netlist_path):
    """Period of the one clock of the written SDC."""
    clocks = re.findall(r"^create(?:_generated)?_clock\b.*$", read(path), re.MULTILINE)
    if len(clocks) != 1:
        raise ReportError(f"{path.name}: {len(clocks)} clocks, one expected")
    period = re.fullmatch(r"create_clock -name clk -period ([0-9.]+)( \[get_ports \{clk\}\])?\s*",
                          clocks[0])
    if not period:
        raise ReportError(f"{path.name}: cannot parse '{clocks[0]}'")
    # A block without a clk port (sm_ntt_addr) is timed from and to a
    # virtual clk, but a block with one must have its clock on that port.
    has_clock_port = re.search(r"^\s*input\s+clk\s*;", read(netlist_path), re.MULTILINE)
    if has_clock_port and not period.group(2):
        raise ReportError(f"{path.name}: clk is not on the clk port")
    return float(period.group(1))


def port_delays(path):
    """Ports named by set_input_delay and set_output_delay, per command and min or max."""
    ports = {(command, bound): set() for command in ("set_input_delay", "set_output_delay")
             for bound in ("min", "max")}
    text = read(path).replace("\\\n", " ")
    for line in text.splitlines():
        words = line.split()
        if not words or words[0] not in ("set_input_delay", "set_output_delay"):
            continue
        lists = re.findall(r"\[get_ports \{([^}]*)\}\]|\[get_ports ([^\s\]{}]+)\]", line)
        if len(lists) != 1:
            raise ReportError(f"{path.name}: cannot parse '{line[:120]}'")
        names = " ".join(lists[0]).split()
        bounds = [bound for bound in ("min", "max") if f"-{bound}" in words] or ["min", "max"]
        for bound in bounds:
            ports[(words[0], bound)].update(names)
    return ports


def check_port_delays(ports, figures, sdc_name):
    """Every data input and every output has its own min and max delay."""
    failures = []
    for command, key in (("set_input_delay", "data_inputs"), ("set_output_delay", "outputs")):
        low = ports[(command, "min")]
        high = ports[(command, "max")]
        if low != high or len(high) != figures[key]:
            failures.append(f"{sdc_name}: {command} -min on {len(low)} and -max on "
                            f"{len(high)} ports, {figures[key]:.0f} {key.replace('_', ' ')}")
    return failures


def parse_context(path):
    """Slack per corner of the timing run with the blocks in place."""
    corners = {}
    for line in read(path).splitlines():
        corner, slacks = parse_corner(line.split(), path, line)
        corners[corner] = slacks
    check_corners(corners, path)
    return corners


def print_corners(corners):
    for corner in CORNERS:
        setup_ws, setup_tns, hold_ws, hold_tns = corners[corner]
        print(f"{corner:6} {setup_ws:9.1f} {setup_tns:11.1f} {hold_ws:9.1f} {hold_tns:11.1f}")


def slack_failures(corners, where=""):
    failures = []
    for corner in CORNERS:
        setup_ws, _, hold_ws, _ = corners[corner]
        # a slack above -0.05 ps is written as -0.0
        if math.copysign(1.0, setup_ws) < 0:
            failures.append(f"negative setup slack at {corner}{where}")
        if math.copysign(1.0, hold_ws) < 0:
            failures.append(f"negative hold slack at {corner}{where}")
    return failures


def main():
    args = sys.argv[1:]
    context_path = None
    if args[:1] == ["--context"] and len(args) > 1:
        context_path = Path(args[1])
        args = args[2:]
    if len(args) != 3:
        sys.exit("usage: check.py [--context REPORT] LOG_DIR REPORT_DIR RESULT_DIR")
    logs, reports, results = (Path(arg) for arg in args)
    try:
        worst = finish_worst_slack(reports / "6_finish.rpt")
        figures, corners = parse_signoff(reports / "6_signoff.rpt")
        violations = route_violations(logs / "5_2_route.log", reports / "5_route_drc.rpt")
        ports = port_delays(results / "6_final.sdc")
        period = clock_period(results / "6_final.sdc", results / "6_final.v")
        context = parse_context(context_path) if context_path else None
    except ReportError as error:
        print(f"FAIL {error}")
        return 1

    print(f"cells           {figures['cells']:.0f} ({figures['instances']:.0f} instances "
          "with fill and tap cells)")
    print(f"area            {figures['area_um2']:.1f} um2")
    print(f"clock           {period:.1f} ps")
    print(f"router DRC      {violations}")
    print(f"unrouted nets   {figures['unrouted_nets']:.0f}")
    print(f"ports           {figures['data_inputs']:.0f} data inputs, {figures['outputs']:.0f} "
          "outputs")
    print("corner  setup WS   setup TNS   hold WS    hold TNS  (ps)")
    print_corners(corners)
    if context:
        print("with the blocks' netlists and parasitics in place of their models")
        print_corners(context)

    failures = check_port_delays(ports, figures, "6_final.sdc")
    if period > CLOCK_PERIOD_MAX:
        failures.append(f"clock period {period:.1f} ps, at most {CLOCK_PERIOD_MAX:.0f} ps allowed")
    if violations:
        failures.append(f"{violations} router DRC violations")
    for key in ZERO_COUNTS:
        if figures[key]:
            failures.append(f"{figures[key]:.0f} {key.replace('_', ' ')}")
    failures += slack_failures(corners)
    if context:
        failures += slack_failures(context, " with the blocks in place")

    # The per-corner figures come from our own script, so they must agree with
    # the worst slack that ORFS reports over all corners.
    for min_max, index in (("max", 0), ("min", 2)):
        ours = min(corners[corner][index] for corner in CORNERS)
        if abs(ours - worst[min_max]) > 0.1:
            failures.append(f"worst {min_max} slack {ours:.1f} over the corners, "
                            f"6_finish.rpt gives {worst[min_max]:.2f}")

    for failure in failures:
        print(f"FAIL {failure}")
    if not failures:
        print("PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
