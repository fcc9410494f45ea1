#!/usr/bin/env python3
"""Summary of the layout runs of make pnr, one row per unit."""

import argparse
import pathlib
import re
import sys

FIGURES = {
    "cells": int,
    "macros": int,
    "area_um2": float,
    "setup_slack_ps_WC": float,
    "hold_slack_ps_WC": float,
    "setup_slack_ps_BC": float,
    "hold_slack_ps_BC": float,
    "signal_nets": int,
    "open_nets": int,
}
EQUIVALENCE = ("equivalent", "different", "undecided")


class ReportError(Exception):
    pass


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"(\w+) (-?[0-9.]+)", line.strip())
        if not match or match.group(1) not in FIGURES:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        figures[match.group(1)] = FIGURES[match.group(1)](match.group(2))
    missing = [key for key in FIGURES if key not in figures]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return figures


def read_drc(report, log):
    """Violations in the router's DRC report, checked against the count in its log."""
    if not report.is_file():
        raise ReportError(f"missing report {report}")
    if not log.is_file():
        raise ReportError(f"missing log {log}")
    listed = sum(1 for line in report.read_text().splitlines() if line.startswith("violation type:"))
    counts = re.findall(r"Number of violations = (\d+)", log.read_text())
    if not counts:
        raise ReportError(f"{log}: no violation count")
    if int(counts[-1]) != listed:
        raise ReportError(f"{report}: {listed} violations listed, {counts[-1]} in {log.name}")
    return listed


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"missing result {path}")
    result = path.read_text().strip()
    if result not in EQUIVALENCE:
        raise ReportError(f"{path}: unparsed result {result!r}")
    return result


def summarize(out, unit):
    unit_dir = out / unit
    flow = unit_dir / "flow"
    reports = flow / "reports" / "asap7" / unit / "base"
    logs = flow / "logs" / "asap7" / unit / "base"
    params = unit_dir / "params.txt"
    if not params.is_file():
        raise ReportError(f"missing {params}")
    row = {"unit": unit, "sizes": params.read_text().strip() or "full"}
    row["drc"] = read_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    row["equivalence"] = read_equivalence(unit_dir / "equivalence.txt")
    try:
        row.update(read_figures(reports / "unit_figures.txt"))
    except ReportError as error:
        raise ReportError(f"{error} (routed with {row['drc']} DRC violations, "
                          f"netlist {row['equivalence']})") from error
    misses = []
    for key in ("setup_slack_ps_WC", "hold_slack_ps_WC", "setup_slack_ps_BC", "hold_slack_ps_BC"):
        if row[key] < 0:
            misses.append(key.replace("_slack_ps_", " "))
    if row["drc"]:
        misses.append("DRC")
    if row["open_nets"]:
        misses.append("open nets")
    if row["equivalence"] != "equivalent":
        misses.append(row["equivalence"])
    row["verdict"] = "pass" if not misses else "miss: " + ", ".join(misses)
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "sizes", "cells", "macros", "area um2", "setup WC", "hold WC",
              "setup BC", "hold BC", "DRC", "open nets", "equivalence", "verdict")
    print(" | ".join(header))
    status = 0
    for unit in args.units:
        try:
            row = summarize(args.out, unit)
        except ReportError as error:
            print(f"{unit} | FAIL: {error}")
            status = 1
            continue
        print(" | ".join(str(value) for value in (
            row["unit"], row["sizes"], row["cells"], row["macros"], f"{row['area_um2']:.0f}",
            row["setup_slack_ps_WC"], row["hold_slack_ps_WC"], row["setup_slack_ps_BC"],
            row["hold_slack_ps_BC"], row["drc"], row["open_nets"], row["equivalence"],
            row["verdict"])))
        if row["verdict"] != "pass":
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
