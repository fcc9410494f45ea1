#!/usr/bin/env python3
"""Summary of a synthesis run: gatesyn's cell report and log, and the OpenSTA timing report."""
import argparse
import re
import sys

NUMBER = r"-?\d+(?:\.\d+)?(?:e[-+]?\d+)?"
SUMMARY_KEYS = ["worst_slack_ps", "tns_ps", "endpoints", "failing_endpoints", "cells", "macros", "flops"]


class ReportError(Exception):
    pass


def parse_stat(path):
    cells = {}
    total = None
    for number, line in enumerate(open(path), 1):
        text = line.strip()
        if not text or text.startswith("generated-by:") or re.fullmatch(r"=== \S+ ===", text):
            continue
        if re.fullmatch(rf"\d+\s+- port(?: bit)?s", text):
            continue
        match = re.fullmatch(rf"(\d+)\s+({NUMBER})\s+cells", text)
        if match:
            total = (int(match.group(1)), float(match.group(2)))
            continue
        match = re.fullmatch(rf"(\d+)\s+({NUMBER})\s+(\S+)", text)
        if match:
            cells[match.group(3)] = (int(match.group(1)), float(match.group(2)))
            continue
        if re.fullmatch(rf"Chip area for module '\S+': {NUMBER}", text):
            continue
        if re.fullmatch(rf"of which used for sequential elements: {NUMBER} \({NUMBER}%\)", text):
            continue
        raise ReportError(f"{path}:{number}: unparsed line: {text}")
    if total is None or not cells:
        raise ReportError(f"{path}: no cell section")
    return total, cells


PATH_LINES = [
    r"Startpoint: .+",
    r"Endpoint: .+",
    r"\(.+\)",
    r"Path Group: \S+",
    r"Path Type: max",
    r"Fanout\s+Cap\s+Slew\s+Delay\s+Time\s+Description",
    r"-+",
    rf"(?:{NUMBER}\s+)*{NUMBER}\s+[\^v]?\s*.+",
    rf"{NUMBER}\s+data (?:arrival|required) time",
    rf"{NUMBER}\s+slack \((?:MET|VIOLATED)\)",
]


def parse_timing(path):
    summary = {}
    units = {}
    groups = []
    paths = {}
    group_paths = []
    current = None
    for number, line in enumerate(open(path), 1):
        text = line.strip()
        match = re.fullmatch(rf"timing: (\w+) ({NUMBER})", text)
        if match and current is None:
            summary[match.group(1)] = float(match.group(2))
            continue
        match = re.fullmatch(rf"unit: (\w+) worst_slack_ps ({NUMBER}) failing (\d+) endpoint (\S+)", text)
        if match and current is None:
            units[match.group(1)] = {"slack": float(match.group(2)), "failing": int(match.group(3)),
                                     "endpoint": match.group(4)}
            continue
        match = re.fullmatch(rf"group: (\w+) worst_slack_ps ({NUMBER}) failing (\d+) endpoint (\S+)", text)
        if match and current is None:
            groups.append({"unit": match.group(1), "slack": float(match.group(2)),
                           "failing": int(match.group(3)), "endpoint": match.group(4)})
            continue
        match = re.fullmatch(r"path_of_(unit|group): (\w+)", text)
        if match:
            current = {"unit": match.group(2), "cells": [], "arrival": None, "slack": None, "start": None,
                       "end": None}
            if match.group(1) == "unit":
                paths[match.group(2)] = current
            else:
                group_paths.append(current)
            continue
        if current is None:
            raise ReportError(f"{path}:{number}: unparsed line: {text}")
        if not text:
            continue
        if not any(re.fullmatch(pattern, text) for pattern in PATH_LINES):
            raise ReportError(f"{path}:{number}: unparsed line: {text}")
        record = current
        match = re.fullmatch(r"Startpoint: (\S+).*", text)
        if match:
            record["start"] = match.group(1)
        match = re.fullmatch(r"Endpoint: (\S+).*", text)
        if match:
            record["end"] = match.group(1)
        match = re.fullmatch(rf"({NUMBER})\s+data arrival time", text)
        if match and record["arrival"] is None:
            record["arrival"] = float(match.group(1))
        match = re.fullmatch(rf"({NUMBER})\s+slack \((?:MET|VIOLATED)\)", text)
        if match:
            record["slack"] = float(match.group(1))
        match = re.fullmatch(rf"(?:{NUMBER}\s+){{4}}{NUMBER}\s+[\^v]\s+\S+/\S+ \((\S+)\)", text)
        if match and record["arrival"] is None:
            record["cells"].append(match.group(1))
    missing = [key for key in SUMMARY_KEYS if key not in summary]
    if missing:
        raise ReportError(f"{path}: missing summary lines: {', '.join(missing)}")
    if not units:
        raise ReportError(f"{path}: no unit section")
    for unit in units:
        if unit not in paths:
            raise ReportError(f"{path}: no worst path of unit {unit}")
    for record in list(paths.values()) + group_paths:
        if None in (record["start"], record["end"], record["arrival"], record["slack"]):
            raise ReportError(f"{path}: incomplete path report in unit {record['unit']}")
    if sum(group["failing"] for group in groups) != summary["failing_endpoints"]:
        raise ReportError(f"{path}: failing groups do not add up to the failing endpoints")
    return summary, units, paths, groups


def parse_log(path):
    estimate = None
    reads_past_end = []
    for line in open(path, errors="replace"):
        if "[FLOW-040]" in line:
            estimate = line.split("]", 1)[1].strip()
        if "[SV-276]" in line:
            reads_past_end.append(line.split("]", 1)[1].strip())
        if line.startswith("ERROR:"):
            raise ReportError(f"{path}: {line.strip()}")
    if estimate is None:
        raise ReportError(f"{path}: no FLOW-040 estimate, the run did not finish")
    return estimate, reads_past_end


def logic_of(cells):
    kinds = {}
    for cell in cells:
        kind = re.sub(r"x\w*_ASAP7_75t_\w$", "", cell)
        kinds[kind] = kinds.get(kind, 0) + 1
    return ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items(), key=lambda i: -i[1]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True)
    parser.add_argument("--timing", required=True)
    parser.add_argument("--log", required=True)
    args = parser.parse_args()
    try:
        (cell_count, area), cells = parse_stat(args.stat)
        summary, units, paths, groups = parse_timing(args.timing)
        estimate, reads_past_end = parse_log(args.log)
    except (OSError, ReportError) as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 1

    macro_area = sum(a for name, (n, a) in cells.items() if name.startswith("fake"))
    macros = sum(n for name, (n, a) in cells.items() if name.startswith("fake"))
    flops = sum(n for name, (n, a) in cells.items() if name.startswith("DFF"))
    if macros != summary["macros"] or flops != summary["flops"]:
        print(f"synth_report: cell report ({macros} macros, {flops} flops) and netlist timing "
              f"({summary['macros']:.0f}, {summary['flops']:.0f}) disagree", file=sys.stderr)
        return 1

    print(f"worst slack        {summary['worst_slack_ps']:.1f} ps at 2604 ps")
    print(f"total neg. slack   {summary['tns_ps']:.1f} ps")
    print(f"failing endpoints  {summary['failing_endpoints']:.0f} of {summary['endpoints']:.0f}")
    print(f"cell area          {area:.1f} um2 ({macro_area:.1f} in macros)")
    print(f"cells              {cell_count}")
    print(f"macros             {macros}")
    print(f"flops              {flops}")
    print(f"synthesis estimate {estimate}")
    for warning in reads_past_end:
        print(f"read past end      {warning}")
    print()
    print(f"{'unit':<10} {'slack ps':>9} {'failing':>8} {'arrival':>8}  path")
    for unit, record in units.items():
        path = paths[unit]
        print(f"{unit:<10} {record['slack']:>9.1f} {record['failing']:>8} {path['arrival']:>8.1f}  "
              f"{path['start']} -> {path['end']}")
        print(f"{'':<39}{len(path['cells'])} cells: {logic_of(path['cells'])}")
    print()
    print(f"{len(groups)} failing register groups; the worst ten:")
    for group in groups[:10]:
        print(f"{group['unit']:<10} {group['slack']:>9.1f} {group['failing']:>8}  {group['endpoint']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
