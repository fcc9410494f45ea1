#!/usr/bin/env python3
"""Summary of a synthesis run: gatesyn's cell report and log, and the OpenSTA timing report."""
import argparse
import json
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


WRAPPERS = ("jsl_ram_1r1w", "jsl_ram_1rw")
FLOP_MAX_BITS = 4096  # larger arrays are built from macros


def parse_tree(path):
    """Depth and width of every RAM wrapper instance, from Verilator's elaborated tree."""
    tree = json.load(open(path))
    modules = {module["addr"]: module for module in tree["modulesp"]}

    def value_of(module, name):
        for item in module["stmtsp"]:
            if item.get("type") == "VAR" and item.get("name") == name:
                match = re.fullmatch(r"\d+'s?([hdb])([0-9a-fA-F_]+)", item["valuep"][0]["name"])
                if match:
                    return int(match.group(2).replace("_", ""), {"h": 16, "d": 10, "b": 2}[match.group(1)])
        raise ReportError(f"{path}: no value of {name} in {module['name']}")

    def cells_in(node, prefix, found):
        if isinstance(node, list):
            for item in node:
                cells_in(item, prefix, found)
            return
        if not isinstance(node, dict):
            return
        if node.get("type") == "CELL":
            found.append((prefix + node["name"], node))
            return
        if node.get("type") in ("BEGIN", "GENBLOCK", "GENFOR", "GENIF") and node.get("name"):
            prefix = prefix + node["name"] + "."
        for item in node.values():
            if isinstance(item, (list, dict)):
                cells_in(item, prefix, found)

    arrays = {}

    def walk(module, path):
        found = []
        cells_in(module["stmtsp"], "", found)
        for name, cell in found:
            child = modules.get(cell.get("modp"))
            if child is None:
                continue
            if child.get("origName") in WRAPPERS:
                arrays[f"{path}{name}"] = {"kind": child["origName"], "depth": value_of(child, "DEPTH"),
                                           "width": value_of(child, "WIDTH")}
            else:
                walk(child, f"{path}{name}.")

    tops = [module for module in tree["modulesp"] if module.get("name") == "jsl_top"]
    if len(tops) != 1:
        raise ReportError(f"{path}: no jsl_top module")
    walk(tops[0], "")
    if not arrays:
        raise ReportError(f"{path}: no RAM wrapper instances")
    return arrays


MACRO_CELL = re.compile(r"\s*(fake\w+)\s+\\(\S+?)\.g_macro\.\S+\s+\(")


def parse_netlist(path, arrays):
    """Macros of each array, from the instance names of the netlist."""
    macros = {}
    for number, line in enumerate(open(path), 1):
        if not line.lstrip().startswith("fake"):
            continue
        match = MACRO_CELL.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed macro instance: {line.strip()}")
        shape, name = match.groups()
        if name not in arrays:
            raise ReportError(f"{path}:{number}: macro of an array that is not a RAM wrapper: {name}")
        entry = macros.setdefault(name, {"shape": shape, "macros": 0})
        if entry["shape"] != shape:
            raise ReportError(f"{path}:{number}: array {name} mixes {entry['shape']} and {shape}")
        entry["macros"] += 1
    if not macros:
        raise ReportError(f"{path}: no macro instances")
    for name, array in arrays.items():
        if array["depth"] * array["width"] > FLOP_MAX_BITS and name not in macros:
            raise ReportError(f"{path}: array {name} of {array['depth']} x {array['width']} has no macros")
    rows = {}
    for name, entry in macros.items():
        array = arrays[name]
        key = (re.sub(r"\[\d+\]", "[*]", name), array["depth"], array["width"], entry["shape"])
        row = rows.setdefault(key, {"arrays": 0, "macros": 0})
        row["arrays"] += 1
        row["macros"] += entry["macros"]
    return sorted(rows.items(), key=lambda item: (-item[1]["macros"], item[0][0]))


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
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--tree", required=True)
    args = parser.parse_args()
    try:
        (cell_count, area), cells = parse_stat(args.stat)
        summary, units, paths, groups = parse_timing(args.timing)
        estimate, reads_past_end = parse_log(args.log)
        array_rows = parse_netlist(args.netlist, parse_tree(args.tree))
    except (OSError, ValueError, KeyError, ReportError) as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 1

    by_shape = {}
    for (name, depth, width, shape), row in array_rows:
        by_shape[shape] = by_shape.get(shape, 0) + row["macros"]
    in_cells = {name: n for name, (n, a) in cells.items() if name.startswith("fake")}
    if by_shape != in_cells:
        print(f"synth_report: macros of the netlist's arrays {by_shape} and of the cell report {in_cells} "
              f"disagree", file=sys.stderr)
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
    print(f"{'array':<62} {'depth':>6} {'width':>6}  {'macro':<20} {'arrays':>6} {'macros':>7}")
    for (name, depth, width, shape), row in array_rows:
        print(f"{name:<62} {depth:>6} {width:>6}  {shape:<20} {row['arrays']:>6} {row['macros']:>7}")
    print(f"{'total':<62} {'':>6} {'':>6}  {'':<20} {sum(r['arrays'] for _, r in array_rows):>6} "
          f"{macros:>7}")
    print()
    print(f"{len(groups)} failing register groups; the worst ten:")
    for group in groups[:10]:
        print(f"{group['unit']:<10} {group['slack']:>9.1f} {group['failing']:>8}  {group['endpoint']}")
    # The clock is a requirement before placement too.
    if summary["worst_slack_ps"] < 0 or summary["failing_endpoints"] > 0:
        print(f"synth_report: setup missed before placement, {summary['worst_slack_ps']:.1f} ps on "
              f"{summary['failing_endpoints']:.0f} endpoints", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
