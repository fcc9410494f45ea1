#!/usr/bin/env python3
import argparse
import glob
import math
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "ci", "result", "note"]
BANNER = ("# Every row is a deliberate test bug. run.py applies it to a copy of the RTL, "
          "never to the product.")
SKIP_UNITS = {"common", "top"}

# OPERATORS IN ORDER
OPERATORS = [
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"!=(?!=)", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<!<)<=", "<"),
    (r"(?<!>)>=", ">"),
    (r"(?<!<)<(?![<=])", "<="),
    (r"(?<![>=-])>(?![>=])", ">="),
    (r"\+ 1\b(?!')", "+ 2"),
    (r"- 1\b(?!')", "+ 1"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r"\b1'b1\b", "1'b0"),
    (r"\b1'b0\b", "1'b1"),
    (r"\[0\]", "[1]"),
    (r"(?<= )\+(?= )", "-"),
    (r"(?<= )-(?= )", "+"),
    (r"(?<![&])&(?![&=])", "|"),
    (r"(?<![|])\|(?![|=])", "&"),
    (r"\^", "|"),
    (r"<<", ">>"),
    (r">>", "<<"),
    (r"(?<![\w'])'0\b", "'1"),
    (r"(?<![\w'])'1\b", "'0"),
]

CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "en", "enable", "state", "cnt", "count", "ptr", "head", "tail",
    "busy", "full", "empty", "done", "req", "grant", "gnt", "hold", "stall", "fire", "go", "start",
    "pend", "pending", "active", "clear", "clr", "init", "sweep", "sel", "push", "pop", "load",
    "timer", "tick", "credit", "level", "free", "alloc", "wr", "rd", "idx", "index", "addr",
    "hit", "match", "drop", "accept", "retire", "timeout", "last", "first", "open", "room", "err",
    "we", "re", "write", "read", "ack", "nack", "mask", "flush", "stop", "run", "turn", "ok", "legal",
}
LITERAL = r"\d*'[sS]?[bdho]?[0-9a-fA-F_xz]+"
CONSTANT = re.compile(r"(\w+:\s*)?(" + LITERAL + r"|'\{.*\}|\d+)\s*[;,]?$")
CONDITION = re.compile(r"[=!]=|&&|\|\||(?<![<>])[<>]=?(?![<>])|!")
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|input|output|inout|"
    r"import|export|module|endmodule|function|endfunction|task|endtask|package|endpackage|"
    r"interface|endinterface|modport|struct|enum|union|automatic|const|for|foreach|while|always|"
    r"always_ff|always_comb|always_latch|initial|generate|endgenerate|begin|end|endcase|assert|"
    r"assume|cover|property|sequence|default\s+disable)\b|^[\w:]+\s*(#|\s[A-Za-z_])")


def strip_comments(text, in_block):
    out = ""
    while text:
        if in_block:
            end = text.find("*/")
            if end < 0:
                return out, True
            text, in_block = text[end + 2:], False
        else:
            start = text.find("/*")
            line_end = text.find("//")
            if line_end >= 0 and (start < 0 or line_end < start):
                return out + text[:line_end], False
            if start < 0:
                return out + text, False
            out, text, in_block = out + text[:start], text[start + 2:], True
    return out, in_block


def assignment_end(code):
    """Index just past the assignment operator at bracket depth 0, or -1."""
    depth = 0
    for i, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", i):
            return i + 2
        elif depth == 0 and char == "=" and code[i + 1:i + 2] != "=" and code[i - 1:i] not in "=!<>":
            return i + 1
    return -1


def condition_span(code, start):
    """Span of the parenthesised condition opening at or after start."""
    open_at = code.find("(", start)
    depth = 0
    for i in range(open_at, len(code)):
        depth += {"(": 1, ")": -1}.get(code[i], 0)
        if depth == 0:
            return open_at, i + 1
    return open_at, len(code)


def statement(code, offset):
    """Kind and mutable span of a statement starting at offset."""
    body = code[offset:]
    if re.match(r"return\b", body):
        return "return", (offset + 6, len(code))
    body_offset = offset + (6 if re.match(r"assign\b", body) else 0)
    if DECLARATION.match(code[body_offset:].strip()):
        return None, None
    end = assignment_end(code[body_offset:])
    if end < 0 or not re.match(r"[\w{]", code[body_offset:].lstrip()):
        return None, None
    return code[body_offset:body_offset + end], (body_offset + end, len(code))


def classify(target, text):
    if target in ("if", "case", "label"):
        return "control"
    words = set()
    if target not in (None, "return"):
        words = set(re.findall(r"[a-z]+", target.split("[")[0].lower()))
    return "control" if words & CONTROL_WORDS or CONDITION.search(text) else "data"


def mutate(code, spans):
    # Cast widths such as (W + 1)'(x) are skipped, since widening a cast rarely changes a value.
    casts = [m.span() for m in re.finditer(r"\([^()]*\)'", code)]
    for pattern, replacement in OPERATORS:
        for start, end in spans:
            for match in re.compile(pattern).finditer(code, start, end):
                if not any(a <= match.start() < b for a, b in casts):
                    return code[:match.start()] + replacement + code[match.end():]
    return None


def candidates(path):
    """(line number, class, old, new) for every mutable logic line of one file."""
    found = []
    in_block = in_typedef = False
    case_depth = 0
    pending = None
    for number, raw in enumerate(open(path), 1):
        code, in_block = strip_comments(raw.rstrip("\n"), in_block)
        indent = len(code) - len(code.lstrip())
        text = code.strip()
        raw = raw.rstrip("\n")
        if not text:
            continue

        # TYPEDEF BODIES
        if in_typedef:
            in_typedef = not re.match(r"}\s*\w+\s*;", text)
            continue
        if text.startswith("typedef") and not text.endswith(";"):
            in_typedef = True
            continue

        # CONTINUATION LINES
        if pending:
            kind, depth = pending
            depth += text.count("(") - text.count(")")
            finished = text.endswith(";") if kind != "if" else depth <= 0
            pending = None if finished else (kind, depth)
            spans = [(indent, len(code))]
            cls = "control" if kind in ("if", "case") else classify(kind, code)
        else:
            lead = re.match(r"((end|else|begin|unique0?|priority)\s+)*", text).end() + indent
            body = code[lead:]
            spans, kind = [], None
            if re.match(r"(if|case[zx]?)\s*\(", body):
                kind = "case" if body.startswith("case") else "if"
                if kind == "case":
                    case_depth += 1
                start, end = condition_span(code, lead)
                spans.append((start, end))
                rest = code[end:].strip()
                if rest and not rest.startswith("begin"):
                    _, span = statement(code, end + len(code[end:]) - len(code[end:].lstrip()))
                    spans += [span] if span else []
                depth = code.count("(") - code.count(")")
                if depth > 0:
                    pending = (kind, depth)
            elif re.match(r"endcase\b", body):
                case_depth -= 1
                continue
            else:
                label = re.match(r"([^:?=<>;()]|::|\([^)]*\))+?:(?!:)\s*", body) if case_depth else None
                if label and "[" not in label.group(0):
                    kind = "label"
                    lead += label.end()
                target, span = statement(code, lead) if code[lead:].strip() else (None, None)
                if span:
                    kind = target
                    spans.append(span)
                    if not code.rstrip().endswith(";"):
                        pending = (target, 0)
            if not spans:
                continue
            cls = classify(kind, code[spans[0][0]:])
        # Reset tests and constant loads of data registers are left out, because the first is
        # killed by every test and the second is rarely observable. Lint sinks and parameter
        # conditions are not logic.
        first = code[spans[0][0]:spans[0][1]]
        if first.strip() == "(!rst_n)" or "unused" in str(kind):
            continue
        if kind in ("if", "case") and not re.search(r"[a-z]", re.sub(LITERAL, "", first)):
            continue
        if cls == "data" and CONSTANT.match(code[spans[0][0]:].strip()):
            continue
        new = mutate(code, spans)
        if new is not None and raw.startswith(code) and "\t" not in raw:
            found.append((number, cls, raw.strip(), (new + raw[len(code):]).strip()))
    return found


def read_table(path):
    if not os.path.exists(path):
        return []
    lines = [l.rstrip("\n") for l in open(path) if l.strip() and not l.startswith("#")]
    return [dict(zip(COLUMNS, l.split("\t"))) for l in lines[1:]]


def write_table(path, rows):
    with open(path, "w") as out:
        out.write(BANNER + "\n" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(str(row.get(c, "")) for c in COLUMNS) + "\n")


def unit_test(unit):
    tests = os.path.join(ROOT, "dv/tests.txt")
    if os.path.exists(tests):
        for line in open(tests):
            words = line.split("#", 1)[0].split()
            if len(words) >= 2 and words[1] == f"unit/{unit}":
                return words[0]
    return unit


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("count", type=int)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.tsv"))
    parser.add_argument("--units", default="", help="comma-separated units to draw from")
    parser.add_argument("--pass", dest="passing", default="",
                        help="comma-separated units whose own tests pass in this landing")
    args = parser.parse_args()

    rows = read_table(args.table)
    taken = {(r["file"], r["line"]) for r in rows} | {(r["file"], r["old"]) for r in rows}
    passing = set(filter(None, args.passing.split(",")))
    passing |= {r["file"].split("/")[1] for r in rows if r["ci"] == "yes"}
    units = sorted(u for u in os.listdir(os.path.join(ROOT, "rtl"))
                   if os.path.isdir(os.path.join(ROOT, "rtl", u)) and u not in SKIP_UNITS)
    if args.units:
        units = [u for u in units if u in args.units.split(",")]

    # CANDIDATE LINES
    pool = []
    for unit in units:
        for path in sorted(glob.glob(os.path.join(ROOT, "rtl", unit, "*.sv"))):
            if path.endswith("_chk.sv"):
                continue
            name = os.path.relpath(path, ROOT)
            for number, cls, old, new in candidates(path):
                if (name, str(number)) not in taken and (name, old) not in taken:
                    pool.append(f"{unit}\t{name}\t{number}\t{cls}\t{old}\t{new}")
    units = sorted({line.split("\t")[0] for line in pool})
    if not units:
        sys.exit("no candidate lines")

    # DRAW
    shuffled = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {args.seed})"],
                              input="\n".join(pool) + "\n", capture_output=True, text=True,
                              check=True).stdout.splitlines()
    # the whole table stays half control and half data, rows already in it included
    total = len(rows) + args.count
    held = {cls: sum(1 for r in rows if r["class"] == cls) for cls in ("control", "data")}
    quota = {"control": max(0, (total + 1) // 2 - held["control"]), "data": max(0, total // 2 - held["data"])}
    while sum(quota.values()) > args.count:
        quota[max(quota, key=quota.get)] -= 1
    per_unit = math.ceil(args.count / len(units))
    drawn = {u: 0 for u in units}
    next_id = max((int(r["id"]) for r in rows), default=0) + 1
    for line in shuffled:
        unit, name, number, cls, old, new = line.split("\t")
        if quota[cls] == 0 or drawn[unit] == per_unit:
            continue
        quota[cls] -= 1
        drawn[unit] += 1
        rows.append({"id": next_id, "file": name, "line": number, "class": cls, "old": old, "new": new,
                     "test": unit_test(unit), "ci": "no"})
        print(f"{next_id:3} {cls:<7} {name}:{number}  {new}")
        next_id += 1
    if any(quota.values()):
        print(f"short of candidates: {quota}", file=sys.stderr)

    # CI MEMBERSHIP
    for row in rows:
        if row["file"].split("/")[1] in passing:
            row["ci"] = "yes"
    write_table(args.table, rows)


if __name__ == "__main__":
    main()
