#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import os
import shutil
import subprocess
import sys
import time

# Importing the draw script must not leave bytecode in the source tree.
sys.dont_write_bytecode = True
from draw import ROOT, read_table, write_table
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import build_paths

MAX_WAIVED = 2


def test_spec(test):
    for line in open(os.path.join(ROOT, "dv/tests.txt")):
        words = line.split("#", 1)[0].split()
        if words and words[0] == test:
            return " ".join(words)
    if os.path.exists(os.path.join(ROOT, "dv/unit", test, "files.f")):
        return f"{test} unit/{test}"
    return None


def copy_tree(folder):
    shutil.rmtree(folder, ignore_errors=True)
    for sub in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, sub), os.path.join(folder, sub),
                        ignore=shutil.ignore_patterns("model", "__pycache__"))


def apply(folder, row):
    """Writes the new text over the old line. Returns its line number, or None if gone."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return None
    lines = open(path).read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # A line moved by an unrelated edit is followed when its text is unique in the file.
        found = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(found) != 1:
            return None
        number = found[0]
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
    open(path, "w").write("\n".join(lines))
    return number


def simulate(folder, spec, timeout, sim):
    """Builds and runs one test through the copied runner: pass, fail, no-build or timeout."""
    open(os.path.join(folder, "tests.txt"), "w").write(spec + "\n")
    cmd = [sys.executable, os.path.join(folder, "dv/run_tests.py"), "--tests", "tests.txt",
           "--known", os.devnull, "--out", "out", "--jobs", "1", "--build-jobs", "2", "--timeout", str(timeout)]
    if sim:
        # The simulator compiles and runs in one call, so a compile error is
        # told apart from a failing test by an elaboration of its own first.
        filelist, top = build_paths(spec.split()[1])
        check = subprocess.run(sim["elab"].format(filelist=filelist, top=top), shell=True, cwd=folder,
                               capture_output=True, text=True)
        if check.returncode != 0:
            open(os.path.join(folder, "run.log"), "w").write(check.stdout + check.stderr)
            return "no-build"
        cmd += ["--no-verilator", "--sim", sim["run"]]
    proc = subprocess.run(cmd, cwd=folder, capture_output=True, text=True)
    open(os.path.join(folder, "run.log"), "w").write(proc.stdout + proc.stderr)
    logs = glob.glob(os.path.join(folder, "out/**/*.log"), recursive=True)

    # Only the logs are kept, because every model takes about 150 MB.
    for build in glob.glob(os.path.join(folder, "out/*/*")):
        if not os.path.isdir(build):
            continue
        for name in os.listdir(build):
            path = os.path.join(build, name)
            if os.path.isdir(path):
                shutil.rmtree(path)
            elif not name.endswith(".log"):
                os.remove(path)

    if any("wall-clock limit" in open(log, errors="replace").read() for log in logs):
        return "timeout"
    if proc.returncode == 0:
        return "pass"
    return "no-build" if "build failed" in proc.stdout else "fail"


def run_row(row, out, timeout, sim):
    start = time.time()
    folder = os.path.join(out, row["id"])
    copy_tree(folder)
    spec = test_spec(row["test"])
    number = apply(folder, row)
    if spec is None:
        return row, "no test", None, 0.0
    if number is None:
        return row, "line gone", None, 0.0
    verdict = simulate(folder, spec, timeout, sim)
    verdict = {"pass": "survived", "fail": "killed"}.get(verdict, verdict)
    return row, verdict, number, time.time() - start


def run_base(test, out, timeout, sim):
    folder = os.path.join(out, "base-" + test)
    copy_tree(folder)
    spec = test_spec(test)
    return test, simulate(folder, spec, timeout, sim) if spec else "no test"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="row ids, all rows when none is given")
    parser.add_argument("--ci", action="store_true", help="only the rows with ci=yes")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.tsv"))
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    # Eight unit builds side by side take far longer than one alone, so the
    # limit is set well above a single build's time.
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--record", action="store_true", help="write results into the table")
    parser.add_argument("--sim", default="", help="NAME=TEMPLATE of another simulator, run instead of Verilator")
    parser.add_argument("--elab", default="", help="its elaboration check, with {filelist} {top}")
    args = parser.parse_args()

    table = read_table(args.table)
    rows = [r for r in table if (not args.ids or r["id"] in args.ids) and (not args.ci or r["ci"] == "yes")]
    out = os.path.join(ROOT, args.out)
    if not table:
        sys.exit(f"no rows in {args.table}")
    if not rows and not args.ci:
        sys.exit("no row selected")

    sim = None
    if args.sim:
        if not args.elab:
            sys.exit("--sim needs --elab")
        sim = {"run": args.sim, "elab": args.elab}

    # MUTANTS AND UNMUTATED BASELINES
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        bases = [pool.submit(run_base, t, out, args.timeout, sim) for t in sorted({r["test"] for r in rows})]
        mutants = [pool.submit(run_row, r, out, args.timeout, sim) for r in rows]
        base = dict(job.result() for job in bases)
        results = [job.result() for job in mutants]

    # VERDICTS
    passed = failed = 0
    waived = [r["id"] for r in table if r.get("note", "").startswith("waived:")]
    # a survivor proved equivalent names its proof and does not count as waived
    equivalent = [r["id"] for r in table if r.get("note", "").startswith("equivalent:")]
    for row, verdict, number, seconds in results:
        if verdict == "killed" and base[row["test"]] != "pass":
            verdict = "base " + base[row["test"]]
        good = verdict == "killed" or (verdict == "survived" and row["id"] in waived + equivalent)
        passed += good
        failed += not good
        moved = f" (now line {number})" if number and str(number) != row["line"] else ""
        print(f"{'PASS' if good else 'FAIL'}  {row['id']:>3}  {verdict:<9} {row['file']}:{row['line']}{moved}"
              f"  {row['test']}  {seconds:.0f} s")
        row["result"] = verdict
        row["line"] = str(number or row["line"])
    if len(waived) > MAX_WAIVED:
        print(f"FAIL  rows {', '.join(waived)} are waived, at most {MAX_WAIVED} may be")
        failed += 1
    if args.record:
        write_table(args.table, table)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
