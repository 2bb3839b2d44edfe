#!/usr/bin/env python3
"""Checks the reports of one ORFS layout run against the sign-off rules."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def parse_signoff(path):
    """Key and value lines, plus one line per corner with four slack figures."""
    figures = {}
    corners = {}
    for line in read(path).splitlines():
        if not line.strip():
            continue
        words = line.split()
        if words[0] == "corner":
            if len(words) != 10 or words[2::2] != ["setup_ws", "setup_tns", "hold_ws", "hold_tns"]:
                raise ReportError(f"{path.name}: cannot parse '{line}'")
            try:
                corners[words[1]] = [float(value) for value in words[3::2]]
            except ValueError:
                raise ReportError(f"{path.name}: cannot parse '{line}'") from None
        elif len(words) == 2 and re.fullmatch(r"-?[0-9.]+", words[1]):
            figures[words[0]] = float(words[1])
        else:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
    for key in ("instances", "cells", "area_um2", "unrouted_nets"):
        if key not in figures:
            raise ReportError(f"{path.name}: no {key} line")
    for corner in CORNERS:
        if corner not in corners:
            raise ReportError(f"{path.name}: no line for corner {corner}")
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


def finish_sections(path):
    """The ORFS final report must hold its slack sections."""
    text = read(path)
    for section in ("finish report_tns", "finish report_wns", "finish report_worst_slack",
                    "finish report_checks -path_delay min", "finish report_checks -path_delay max"):
        if section not in text:
            raise ReportError(f"{path.name}: no section '{section}'")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check.py LOG_DIR REPORT_DIR")
    logs = Path(sys.argv[1])
    reports = Path(sys.argv[2])
    try:
        finish_sections(reports / "6_finish.rpt")
        figures, corners = parse_signoff(reports / "6_signoff.rpt")
        violations = route_violations(logs / "5_2_route.log", reports / "5_route_drc.rpt")
    except ReportError as error:
        print(f"FAIL {error}")
        return 1

    print(f"cells           {figures['cells']:.0f} ({figures['instances']:.0f} instances "
          "with fill and tap cells)")
    print(f"area            {figures['area_um2']:.1f} um2")
    print(f"router DRC      {violations}")
    print(f"unrouted nets   {figures['unrouted_nets']:.0f}")
    print("corner  setup WS   setup TNS   hold WS    hold TNS  (ps)")
    for corner in CORNERS:
        setup_ws, setup_tns, hold_ws, hold_tns = corners[corner]
        print(f"{corner:6} {setup_ws:9.1f} {setup_tns:11.1f} {hold_ws:9.1f} {hold_tns:11.1f}")

    failures = []
    if violations:
        failures.append(f"{violations} router DRC violations")
    if figures["unrouted_nets"]:
        failures.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    for corner in CORNERS:
        setup_ws, _, hold_ws, _ = corners[corner]
        if setup_ws < 0:
            failures.append(f"negative setup slack at {corner}")
        if hold_ws < 0:
            failures.append(f"negative hold slack at {corner}")
    for failure in failures:
        print(f"FAIL {failure}")
    if not failures:
        print("PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
