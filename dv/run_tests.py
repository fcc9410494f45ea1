#!/usr/bin/env python3
"""Builds and runs the self-checking tests of dv/tests.txt in each simulator."""
import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PASS_LINE = "TEST PASSED"
FAILURE = re.compile(r"%Error|%Fatal|^ERROR|^FATAL|^FAIL |wall-clock limit")
# Memory held per compiler process of a build. The top-level files peak at 0.3 to 1.8 GB and
# the four eval groups of a unit at up to 0.7 GB, with coverage at four compiler jobs.
TOP_COMPILER_MEMORY = 3 << 29
UNIT_COMPILER_MEMORY = 3 << 28
# builds of the top-level testbench, each with a file list of its own in dv/tb
TOP_BUILDS = ("tb", "tb_macros", "tb_reduced")


def read_tests(path):
    tests = []
    for number, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 2:
            sys.exit(f"{path}:{number}: expected 'name build [plusargs]'")
        tests.append({"name": words[0], "build": words[1], "plusargs": words[2:]})
    return tests


def read_known(path):
    """Waivers by test and simulator, each with the text its failure must contain and the reason."""
    known = {}
    pattern = re.compile(r"^- test ``([^`]+)`` in (\w+), failing with ``(.+?)``: (.+)$")
    for number, line in enumerate(open(path), 1):
        if not line.startswith("- test"):
            continue
        match = pattern.match(line.strip())
        if not match:
            sys.exit(f"{path}:{number}: expected '- test ``name`` in SIM, failing with ``TEXT``: reason'")
        known[(match.group(1), match.group(2))] = (match.group(3), match.group(4))
    return known


def build_paths(build):
    if build in TOP_BUILDS:
        return f"dv/tb/{build}.f", "tb_top"
    kind, name = build.split("/", 1)
    if kind == "formal":
        # the checker of a proof runs in the testbench of the unit whose list sim.f includes
        filelist = f"formal/{name}/sim.f"
        for line in open(os.path.join(ROOT, filelist)):
            match = re.match(r"^-f\s+dv/unit/(\w+)/files\.f\s*$", line)
            # a list that leaves out the unit's bound checkers names the unit in a comment
            match = match or re.match(r"^//\s*unit\s+(\w+)\s*$", line)
            if match:
                return filelist, f"tb_{match.group(1)}"
        sys.exit(f"{filelist}: no unit file list to take the testbench from")
    return f"dv/unit/{name}/files.f", f"tb_{name}"


def verilator_hosts(builds):
    """Maps each build of the tests to the Verilator build that runs it, and gives the file
    list of every Verilator build. A proof checker whose list adds its files to a unit's list
    is compiled into that unit's testbench, so the unit tests and the checker share one build."""
    hosts = {}
    extra = {}
    for build in sorted(builds):
        hosts.setdefault(build, build)
        if not build.startswith("formal/"):
            continue
        filelist = f"formal/{build.split('/', 1)[1]}/sim.f"
        lines = [line.strip() for line in open(os.path.join(ROOT, filelist)) if line.strip()]
        match = re.match(r"^-f\s+dv/unit/(\w+)/files\.f$", lines[0])
        if not match:
            continue
        host = f"unit/{match.group(1)}"
        hosts[build] = host
        hosts.setdefault(host, host)
        extra.setdefault(host, []).extend(lines[1:])
    return hosts, extra


def run(cmd, log, timeout, append=False):
    """Runs one command. Returns its exit code, wall-clock and processor seconds, and the
    peak resident memory in megabytes of its largest process."""
    start = time.time()
    with open(log, "a" if append else "w") as out:
        out.write("$ " + cmd + "\n")
        out.flush()
        proc = subprocess.Popen(cmd, shell=True, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        # wait4 gives the processor time of this command's own process tree, which the
        # figures for a two-core machine are estimated from
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if time.time() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(proc.pid, 0)
                out.write(f"\nwall-clock limit of {timeout} s reached\n")
                code = -1
                break
            time.sleep(0.2)
    return code, time.time() - start, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 1024


def verilator_build(build, outdir, timeout, coverage=False, build_jobs=4, added=()):
    filelist, top = build_paths(build)
    mdir = os.path.join(outdir, "verilator-coverage" if coverage else "verilator", build.replace("/", "_"))
    os.makedirs(mdir, exist_ok=True)
    if added:
        filelist = os.path.relpath(os.path.join(mdir, "files.f"), ROOT)
        with open(os.path.join(ROOT, filelist), "w") as out:
            out.write("\n".join([f"-f {build_paths(build)[0]}"] + list(added)) + "\n")
    # the control file goes ahead of the sources, so its file rules reach every one of them
    extra = "--coverage-line --coverage-user dv/coverage.vlt " if coverage else ""
    # Instrumented builds compile their eval code at -O1, and at -O0 for the unit testbenches,
    # whose runs take seconds. At the default -Os the compiler's value numbering walks every
    # counter increment of a long eval function for every load, and one such file of the top
    # level takes 150 processor seconds instead of 26.
    opt_fast = ""
    if coverage:
        opt_fast = "-O1" if build in TOP_BUILDS else "-O0"
    # Verilator concatenates its generated files into as many groups as compiler jobs, and at
    # four the files of the testbench's initial processes share one compile of five minutes.
    # At 16 groups every large file of the top level compiles in a process of its own.
    if build in TOP_BUILDS:
        extra += "--output-groups 16 "
    # Verilation and the compile run as two commands, so the run-time library can be taken from
    # an earlier build in between.
    verilate = (f"verilator --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 {extra}"
                f"--x-assign unique --x-initial unique -j {build_jobs} "
                f"--top-module {top} -f {filelist} --Mdir {mdir} -o sim")
    log = os.path.join(mdir, "build.log")
    code, seconds, cpu, memory = run(verilate, log, timeout)
    if code == 0:
        prefix = f"V{top}"
        makeflags = f"OPT_FAST={opt_fast}" if opt_fast else ""
        make = f"make -C {mdir} -f {prefix}.mk -j {build_jobs} {makeflags}"
        shared = runtime_objects(mdir, prefix, makeflags, os.path.dirname(mdir))
        code, more_seconds, more_cpu, more_memory = run(make, log, timeout - seconds, append=True)
        seconds, cpu, memory = seconds + more_seconds, cpu + more_cpu, max(memory, more_memory)
        if code == 0:
            keep_runtime_objects(mdir, shared)
    return code, os.path.join(mdir, "sim"), seconds, cpu, memory


def runtime_objects(mdir, prefix, makeflags, outdir):
    """Copies the run-time library's objects into a build from the first build that compiled
    them with the same commands, because every build of a run compiles the same five library
    files, at about 20 processor seconds a build. Returns the folder of these commands and the
    object names, for keep_runtime_objects."""
    classes = open(os.path.join(mdir, f"{prefix}_classes.mk")).read()
    names = []
    for block in re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:  \S+ \\\n)*)", classes, re.M):
        names += [f"{name}.o" for name in block.split() if name != "\\"]
    if not names:
        return None
    plan = subprocess.run(f"make -n -f {prefix}.mk {makeflags} {' '.join(names)}", shell=True, cwd=mdir,
                          capture_output=True, text=True)
    if plan.returncode != 0:
        return None
    key = hashlib.sha256(plan.stdout.encode()).hexdigest()[:16]
    shared = os.path.join(outdir, "runtime", key)
    if all(os.path.exists(os.path.join(shared, name)) for name in names):
        # copied, not linked, so each object is newer than the build's makefile
        for name in names:
            shutil.copyfile(os.path.join(shared, name), os.path.join(mdir, name))
    return (shared, names)


def keep_runtime_objects(mdir, shared):
    if not shared:
        return
    folder, names = shared
    if all(os.path.exists(os.path.join(folder, name)) for name in names):
        return
    os.makedirs(folder, exist_ok=True)
    # a build beside this one may keep the same objects, so each is renamed into place whole
    for name in names:
        temporary = os.path.join(folder, f"{name}.{os.getpid()}.{threading.get_ident()}")
        shutil.copyfile(os.path.join(mdir, name), temporary)
        os.replace(temporary, os.path.join(folder, name))


def build_memory(build, build_jobs):
    """Memory a Verilator build may hold at once, from the peaks of its compiler processes."""
    return build_jobs * (TOP_COMPILER_MEMORY if build in TOP_BUILDS else UNIT_COMPILER_MEMORY)


def memory_budget():
    """Three quarters of the machine's memory go to the Verilator builds. The rest is left to
    the runs and to the formal jobs, which CI starts beside the tests."""
    return os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES") * 3 // 4


def untriggered(text):
    """Properties of a bound proof checker whose antecedent never held, or a note that none reported."""
    counts = re.findall(r"^PROPERTY (\S+) triggered (\d+) times", text, re.M)
    if not counts:
        return "no property of the proof checker reported"
    idle = [name.rsplit(".", 1)[-1] for name, count in counts if int(count) == 0]
    return f"never triggered: {', '.join(sorted(set(idle)))}" if idle else ""


def result_of(code, log, build=""):
    text = open(log, errors="replace").read()
    if code == 0 and PASS_LINE in text:
        idle = untriggered(text) if build.startswith("formal/") else ""
        if idle:
            return "fail", idle
        return "pass", ""
    # The first report names the cause, and the simulators' stop notices follow it.
    for line in text.splitlines():
        if FAILURE.search(line):
            return "fail", line.strip()[:200]
    return "fail", f"exit {code}, no '{PASS_LINE}'"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--sim", action="append", default=[],
                        help="NAME=TEMPLATE with {filelist} {top} {seed} {init} {plusargs} {cache}")
    parser.add_argument("--init", default="",
                        help="options of the second simulators for a random initial state, with {seed} {module}")
    parser.add_argument("--only", default="")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2)))
    parser.add_argument("--timeout", type=int, default=1500)
    parser.add_argument("--build-jobs", type=int, default=4,
                        help="compiler jobs of each Verilator build")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator builds with line, branch and cover point data, one file per test")
    parser.add_argument("--second", choices=("ci", "all"), default="all",
                        help="ci: the other simulators run the unit tests and the top-level tests marked @both")
    parser.add_argument("--no-verilator", action="store_true", help="only the other simulators")
    args = parser.parse_args()

    tests = read_tests(os.path.join(ROOT, args.tests))
    if args.only:
        tests = [t for t in tests if re.search(args.only, t["name"])]
    known = read_known(os.path.join(ROOT, args.known))
    outdir = os.path.join(ROOT, args.out)
    os.makedirs(outdir, exist_ok=True)
    if not tests:
        sys.exit("no test selected")

    # Data of an earlier run never stands in for a test of this one.
    coverage_dir = os.path.join(outdir, "coverage")
    for test in tests:
        stale = os.path.join(coverage_dir, test["name"] + ".dat")
        if os.path.exists(stale):
            os.remove(stale)
    if args.coverage:
        os.makedirs(coverage_dir, exist_ok=True)

    # RUNS OF EACH TEST
    init_template = args.init
    runs = []
    for test in tests:
        seed = "1"
        init_module = ""
        plain = []
        both = False
        for word in test["plusargs"]:
            if word.startswith("+SEED="):
                seed = word.split("=", 1)[1]
            if word.startswith("@init="):
                init_module = word.split("=", 1)[1]
            elif word == "@both":
                both = True
            else:
                plain.append(word)
        plusargs = " ".join(shlex.quote(p) for p in plain)
        random_init = "+verilator+rand+reset+2 " if init_module else ""
        if args.coverage:
            random_init += f"+verilator+coverage+file+{os.path.join(coverage_dir, test['name'] + '.dat')} "
        log = os.path.join(outdir, f"{test['name']}.verilator.log")
        if not args.no_verilator:
            runs.append((test, "verilator", f"+verilator+seed+{seed} {random_init}{plusargs}", log, None))
        top_level = test["build"] in TOP_BUILDS
        # a test waived in Verilator runs in the other simulators too
        if args.second == "ci" and top_level and not both and (test["name"], "verilator") not in known:
            continue
        for spec in args.sim:
            name, template = spec.split("=", 1)
            filelist, top = build_paths(test["build"])
            log = os.path.join(outdir, f"{test['name']}.{name}.log")
            init = ""
            if init_module:
                init = init_template.format(seed=seed, module=init_module)
            cmd = template.format(filelist=filelist, top=top, seed=seed, plusargs=plusargs, init=init,
                                  log=log, cache=os.path.join(outdir, name, test["build"].replace("/", "_")))
            runs.append((test, name, cmd, log, None))

    def execute(item):
        test, sim, cmd, log, binary = item
        if cmd is None:
            return item, "fail", f"build failed, see {os.path.dirname(binary)}/build.log", 0.0, 0.0, 0.0
        code, seconds, cpu, memory = run(cmd, log, args.timeout)
        verdict, why = result_of(code, log, test["build"])
        return item, verdict, why, seconds, cpu, memory

    # BUILD AND RUN
    # The other simulator's runs start at once, and the Verilator runs of a build
    # as soon as it is built, because a top-level build spends most of its time in
    # one or two compiler processes.
    hosts, extra = verilator_hosts({t["build"] for t in tests})
    # the top-level builds take longest, so they start first
    builds = sorted(set(hosts.values()), key=lambda b: (b not in TOP_BUILDS, b))
    builds = builds if not args.no_verilator else []
    build_times = []
    results = [None] * len(runs)
    # A build starts only while the builds running beside it leave room in the memory budget,
    # or when it would run alone.
    waiting = list(builds)
    running = {}
    budget = memory_budget()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = {}

        def start_builds():
            while waiting and len(running) < args.jobs:
                need = build_memory(waiting[0], args.build_jobs)
                if running and sum(running.values()) + need > budget:
                    break
                b = waiting.pop(0)
                running[b] = need
                pending[pool.submit(verilator_build, b, outdir, args.timeout, args.coverage, args.build_jobs,
                                    extra.get(b, ()))] = ("build", b)

        start_builds()
        for index, item in enumerate(runs):
            if item[1] != "verilator":
                pending[pool.submit(execute, item)] = ("run", index)
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                kind, key = pending.pop(job)
                if kind == "run":
                    results[key] = job.result()
                    continue
                code, binary, seconds, cpu, memory = job.result()
                build_times.append((key, seconds, cpu, memory))
                del running[key]
                start_builds()
                for index, item in enumerate(runs):
                    test, sim, plusargs, log, _ = item
                    if sim != "verilator" or hosts[test["build"]] != key:
                        continue
                    cmd = f"{binary} {plusargs}" if code == 0 else None
                    runs[index] = (test, sim, cmd, log, binary)
                    pending[pool.submit(execute, runs[index])] = ("run", index)

    print(f"Verilator builds held to {budget / (1 << 30):.1f} GB of compiler memory, "
          f"{args.build_jobs} compiler processes each")
    total_cpu = 0.0
    for build, seconds, cpu, memory in sorted(build_times):
        total_cpu += cpu
        print(f"BUILD {build:<32} verilator  {seconds:7.1f} s {cpu:8.1f} s cpu {memory:6.0f} MB")
    passed = failed = known_failed = 0
    for (test, sim, cmd, log, binary), verdict, why, seconds, cpu, memory in results:
        total_cpu += cpu
        # the known issues name the other simulator "simulator", whatever the tool
        text, reason = known.get((test["name"], sim if sim == "verilator" else "simulator"), (None, None))
        figures = ""
        if os.path.exists(log):
            figures = " ".join(l.strip() for l in open(log, errors="replace") if l.startswith("FIGURE"))
        if verdict == "pass":
            passed += 1
            note = "  (listed as a known issue, now passes)" if reason else ""
            print(f"PASS  {test['name']:<32} {sim:<10} {seconds:7.1f} s {cpu:8.1f} s cpu {memory:6.0f} MB "
                  f"{figures}{note}")
        elif reason and text in why:
            known_failed += 1
            print(f"KNOWN {test['name']:<32} {sim:<10} {why}  [{reason}]")
        else:
            failed += 1
            note = f"  (the known issue waives only '{text}')" if reason else ""
            print(f"FAIL  {test['name']:<32} {sim:<10} {why}  log {os.path.relpath(log, ROOT)}{note}")
    print(f"{total_cpu / 60:.1f} processor minutes in builds and runs")
    print(f"{known_failed} listed known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
