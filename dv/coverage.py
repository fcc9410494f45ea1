#!/usr/bin/env python3
"""Merges the Verilator coverage of every test and reports line, branch and cover points."""
import argparse
import collections
import os
import re
import subprocess
import sys

from run_tests import read_known, read_tests

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def fail(message):
    print(f"COVERAGE FAILED: {message}")
    sys.exit(1)


def read_exclusions(path):
    """Line and branch rules as (file, first, last, reason), and the cover points left out, as
    reasons by (file, label)."""
    rules = []
    covers = {}
    pattern = re.compile(r"^(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$")
    cover_pattern = re.compile(r"^(\S+?):([A-Za-z_]\w*)\s+(\S.*)$")
    for number, line in enumerate(open(path), 1):
        line = line.rstrip("\n")
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = cover_pattern.match(line.strip())
        if match:
            name, label, reason = match.groups()
            if not os.path.exists(os.path.join(ROOT, name)):
                fail(f"{path}:{number}: no file {name}")
            covers[(name, label)] = reason
            continue
        match = pattern.match(line.strip())
        if not match:
            fail(f"{path}:{number}: expected 'file[:first[-last]] reason' or 'file:label reason', got '{line}'")
        name, first, last, reason = match.groups()
        if not os.path.exists(os.path.join(ROOT, name)):
            fail(f"{path}:{number}: no file {name}")
        first = int(first) if first else None
        last = int(last) if last else first
        rules.append((name, first, last, reason))
    return rules, covers


def excluded(rules, name, line):
    for rule_name, first, last, _ in rules:
        if rule_name == name and (first is None or first <= line <= last):
            return True
    return False


def read_points(path):
    points = collections.defaultdict(int)
    for number, line in enumerate(open(path, encoding="latin-1"), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        for key in ("f", "l", "page"):
            if key not in fields:
                fail(f"{path}:{number}: no '{key}' field")
        kind = fields["page"].split("/", 1)[0]
        # instances of one module share a point
        name = (kind, fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        points[name] += int(match.group(2))
    return points


def planned_covers():
    """Cover statements of the bound RTL checkers, by (file, line) of their cover keyword, with
    their labels. A cover statement needs a label, because the label is what its report line
    names."""
    found = {}
    for folder, _, files in sorted(os.walk(os.path.join(ROOT, "rtl"))):
        for file in sorted(files):
            if not re.match(r"^jsl_\w+_chk\.sv$", file):
                continue
            path = os.path.join(folder, file)
            name = os.path.relpath(path, ROOT)
            code = ""
            for number, line in enumerate(open(path), 1):
                text = line.split("//", 1)[0]
                match = re.search(r"\bcover\s+property\b", text)
                if match:
                    label = re.search(r"(\w+)\s*:\s*$", code + " " + text[:match.start()])
                    if not label:
                        fail(f"{name}:{number}: cover statement without a label")
                    found[(name, number)] = label.group(1)
                if text.strip():
                    code = text.rstrip()
    return found


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder with one .dat file per test")
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--only", default="")
    parser.add_argument("--exclude", default="dv/coverage_exclude.txt")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    # MERGE
    names = [t["name"] for t in read_tests(os.path.join(ROOT, args.tests))
             if re.search(args.only, t["name"])]
    files = [os.path.join(args.data, f"{name}.dat") for name in names]
    # A test listed as failing in Verilator may stop before it writes its data. It is named and
    # left out, and any other test without data fails the target.
    known = read_known(os.path.join(ROOT, args.known))
    absent = []
    left_out = []
    for name, path in zip(names, files):
        if os.path.exists(path):
            continue
        if (name, "verilator") in known:
            left_out.append(name)
        else:
            absent.append(name)
    files = [f for f in files if os.path.exists(f)]
    if not files:
        fail("no coverage data")
    merged = os.path.join(args.data, "merged.dat")
    code = subprocess.run(["verilator_coverage", "--write", merged] + files).returncode
    if code != 0 or not os.path.exists(merged):
        fail("verilator_coverage could not merge the data")
    points = read_points(merged)
    rules, cover_rules = read_exclusions(os.path.join(ROOT, args.exclude))

    # LINES AND BRANCHES OF THE RTL
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])  # lines hit, lines, branches hit, branches
    missed = collections.defaultdict(list)
    for (kind, name, line, column, comment), count in sorted(points.items()):
        if not name.startswith("rtl/") or kind not in ("v_line", "v_branch"):
            continue
        if excluded(rules, name, line):
            continue
        slot = 0 if kind == "v_line" else 2
        for unit in (unit_of(name), "all"):
            totals[unit][slot + 1] += 1
            totals[unit][slot] += int(count > 0)
        if count == 0:
            missed[name].append(f"{line}{'' if kind == 'v_line' else ' ' + comment}")
    if not totals["all"][1] or not totals["all"][3]:
        fail("no line or branch point of rtl/ in the data")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':<12} {'lines':>16} {'branches':>16}")
    for unit in sorted(totals, key=lambda u: (u == "all", u)):
        hit_lines, lines, hit_branches, branches = totals[unit]
        flag = "" if min(percent(hit_lines, lines), percent(hit_branches, branches)) >= args.target else "  below"
        print(f"{unit:<12} {hit_lines:6}/{lines:<6} {percent(hit_lines, lines):5.1f}% "
              f"{hit_branches:6}/{branches:<6} {percent(hit_branches, branches):5.1f}%{flag}")
    with open(os.path.join(args.data, "missed.txt"), "w") as out:
        for name in sorted(missed):
            out.write(f"{name}: {', '.join(missed[name])}\n")

    # COVER POINTS
    # Every cover statement of the RTL checkers must appear in the data, so a checker left
    # unbound or built without user coverage shows up as a miss rather than a smaller total.
    # Points are matched by file and label, which the data carries as the comment.
    planned = planned_covers()
    places = {(name, label): line for (name, line), label in planned.items()}
    covers = {}
    for (kind, name, line, _, comment), count in points.items():
        if kind == "v_user" and name.startswith("rtl/"):
            before = covers.get((name, comment), (0, 0))[1]
            covers[(name, comment)] = (places.get((name, comment), line), before + count)
    if not covers and not planned:
        fail("no cover point of rtl/ in the source or the data")
    problems = []
    for (name, label), line in sorted(places.items()):
        if (name, label) not in covers:
            covers[(name, label)] = (line, None)
    # A point left out by a rule of the exclusion file needs its reason there, and a rule that
    # names no point or a point that is now hit fails, so the list stays true.
    for name, label in sorted(set(cover_rules) - set(places)):
        problems.append(f"the exclusion file names no cover point {label} in {name}")
    hit = 0
    left = 0
    lines = []
    for (name, label), (line, count) in sorted(covers.items(), key=lambda item: (item[0][0], item[1][0])):
        text = f"{name}:{line} {label}" + (" (not in the data)" if count is None else "")
        count = count or 0
        reason = cover_rules.get((name, label))
        if reason and count:
            problems.append(f"excluded cover point {text} is hit, so its exclusion goes")
        if reason and not count:
            left += 1
            lines.append(f"  excl {count:8} {text}: {reason}")
            continue
        hit += int(count > 0)
        lines.append(f"  {'hit ' if count else 'MISS'} {count:8} {text}")
    print(f"cover points: {hit} of {len(covers) - left} hit, {left} excluded")
    for text in lines:
        print(text)

    # TARGET
    line_pct = percent(totals["all"][0], totals["all"][1])
    branch_pct = percent(totals["all"][2], totals["all"][3])
    print(f"FIGURE coverage_line_pct {line_pct:.1f}")
    print(f"FIGURE coverage_branch_pct {branch_pct:.1f}")
    print(f"points never hit are listed in {os.path.relpath(os.path.join(args.data, 'missed.txt'), ROOT)}")
    print(f"tests with data: {len(files)} of {len(names)}")
    if left_out:
        print(f"left out, listed as known failures without data: {', '.join(left_out)}")
    if absent:
        problems.append(f"no coverage data of {', '.join(absent)}, so the figures above leave those tests out")
    if line_pct < args.target or branch_pct < args.target:
        problems.append(f"line {line_pct:.1f} % and branch {branch_pct:.1f} % against the {args.target:.0f} % target")
    if hit < len(covers) - left:
        problems.append(f"{len(covers) - left - hit} of {len(covers) - left} cover points missed")
    if problems:
        fail(", ".join(problems))
    print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
