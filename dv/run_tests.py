#!/usr/bin/env python3
"""Builds every testbench named in dv/tests/cases/*.tests, runs each listed test and seed, and prints a summary."""

import argparse
import concurrent.futures
import glob
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
KNOWN = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
# Further seeds and long measurement runs end in this word. make test leaves them out and make
# regress runs them together with the rest.
REGRESS = "regress"
VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "-O2", "--x-assign", "unique", "--x-initial", "unique", "--output-groups", "0"]
# Without --output-groups 0 the system bench's C++ is concatenated into as many files as there
# are build jobs, and the few giant test functions then compile one after another.
# Counters stay out of the testbench code. Instrumenting it changed the order in which the
# bench's processes draw from $urandom, so the stimulus differed from a build without coverage.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", os.path.join("dv", "coverage.vlt")]
RUN_TIMEOUT = 900
# The system bench took over an hour at four cores on a loaded machine.
BUILD_TIMEOUT = 3 * 3600
# full-size benches, built first and with more cores because their runs finish last
BIG_BENCHES = ("top", "openocd")
# Top-level tests that ran longest (over 100 s on a loaded six-core machine), started ahead of the
# rest so that the last runs to finish are short ones
LONG_RUNS = ("sink_port_dbg_reset", "seq_counts", "fairness_equal", "fairness_weights", "passthrough",
             "fairness_mesh", "dbg_reset_open_stats", "sink_share_other", "fairness_stream", "fairness_mem",
             "fairness_mesh_stream")
# Verilator inlines every test task of a bench into one coroutine, which took gcc several minutes
# to compile for the system bench and for the sink bench. That code mostly waits on
# clock edges, so files that are almost all initial processes are moved to the slow list and
# compiled without optimization (OPT_SLOW). On two otherwise idle cores the sink bench then built in
# 54 s and the system bench in 335 s, and all 55 sink bench runs passed.
INITIAL_SHARE = 0.95
# Verilator's gate pass took 700 of the 780 s it spent on the system bench and inlined only a few
# thousand wires. Without it Verilator needs a tenth of the time, and the bench runs as fast.
NO_GATE_BENCHES = ("top",)
# Generated code is compiled at -O1 instead of Verilator's -Os. It builds about a third faster, and the
# system bench and the unit benches run as fast with the same coverage counts and logs.
OPT_FAST = "-O1"
FUNCTION_HEAD = re.compile(r"^[A-Za-z_][^\n(;]*?\b(\w+)\([^\n]*\)\s*\{\s*$", re.M)


def read_known():
    known = {}
    if os.path.exists(KNOWN):
        for line in open(KNOWN):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            unit, name, seed, reason = (line.split(None, 3) + [""])[:4]
            known[(unit, name, seed)] = reason
    return known


def read_tests(units, regress=False):
    """Test lines of the named units (all when none), with the lines ending in regress only when asked."""
    tests = []
    for fname in sorted(os.listdir(CASES)):
        if not fname.endswith(".tests"):
            continue
        unit = fname[:-len(".tests")]
        if units and unit not in units:
            continue
        for line in open(os.path.join(CASES, fname)):
            fields = line.split("#", 1)[0].split()
            if fields and fields[-1] == REGRESS:
                if not regress:
                    continue
                fields = fields[:-1]
            if fields:
                tests.append((unit, fields[0], fields[1] if len(fields) > 1 else "1", fields[2:]))
    return tests


def build_jobs(unit, jobs):
    """Compile jobs of one testbench build; the full-size benches get more because they gate the longest runs."""
    if unit in BIG_BENCHES:
        return max(1, min(jobs, max(2, jobs // 2)))
    # on two cores two unit benches build side by side, so neither core waits on the other's verilator
    return max(1, min(jobs // 2, 2))


def build_cost(unit, jobs):
    """Cores the scheduler holds for one testbench build."""
    # The system bench build spends most of its time on one core, first in verilator and then in gcc on
    # the one file of test code (near 70 MB), so it holds one core less than it has compile jobs and
    # unit benches build and run beside it.
    if unit in BIG_BENCHES:
        return max(1, build_jobs(unit, jobs) - 1)
    return build_jobs(unit, jobs)


def initial_only_classes(obj):
    """Generated files whose function text is almost all initial processes."""
    names = []
    for path in sorted(glob.glob(os.path.join(obj, "*.cpp"))):
        with open(path) as f:
            text = f.read()
        heads = [(match.start(), match.group(1)) for match in FUNCTION_HEAD.finditer(text)]
        if not heads:
            continue
        ends = [start for start, _ in heads[1:]] + [len(text)]
        initial = sum(end - start for (start, name), end in zip(heads, ends) if "___eval_initial__" in name)
        if initial >= INITIAL_SHARE * (len(text) - heads[0][0]):
            names.append(os.path.basename(path)[:-len(".cpp")])
    return names


def move_to_slow(obj, prefix, names):
    """Moves generated classes from Verilator's fast list to its slow list; returns those moved."""
    path = os.path.join(obj, prefix + "_classes.mk")
    with open(path) as f:
        text = f.read()
    slow_head = "VM_CLASSES_SLOW += \\\n"
    if slow_head not in text:
        return []
    moved = []
    for name in names:
        line = "  %s \\\n" % name
        if line in text:
            text = text.replace(line, "", 1)
            moved.append(name)
    text = text.replace(slow_head, slow_head + "".join("  %s \\\n" % name for name in moved), 1)
    with open(path, "w") as f:
        f.write(text)
    return moved


def build_step(cmd, out, deadline):
    """Runs one build command into the open log; returns its exit status, -1 on a time-out."""
    # own process group, so a time-out also stops the compilers that make started
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
    try:
        return proc.wait(timeout=max(1, deadline - time.time()))
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        out.write("build wall-clock time-out\n")
        return -1


def build(unit, build_dir, jobs, coverage=True):
    obj = os.path.join(build_dir, "obj_tb_" + unit)
    prefix = "Vtb_" + unit
    flist = os.path.join("dv", "tb", "tb_%s.f" % unit)

    # verilated and compiled in two steps, so the class lists can be changed in between
    flags = ["--cc", "--exe", "--main"] + [flag for flag in VERILATOR_FLAGS if flag != "--binary"]
    flags += COVERAGE_FLAGS if coverage else []
    flags += ["-fno-gate"] if unit in NO_GATE_BENCHES else []
    verilate = ["verilator"] + flags + ["-j", str(jobs), "--top-module", "tb_" + unit,
                                        "-f", flist, "-Mdir", obj, "-o", prefix]
    compile_cmd = ["make", "-C", obj, "-f", prefix + ".mk", "-j", str(jobs), "OPT_FAST=" + OPT_FAST]

    log = os.path.join(build_dir, "build_%s.log" % unit)
    start = time.time()
    with open(log, "w") as out:
        rc = build_step(verilate, out, start + BUILD_TIMEOUT)
        if rc == 0:
            moved = move_to_slow(obj, prefix, initial_only_classes(obj))
            out.write("compiled as slow code: %s\n" % (" ".join(moved) or "none"))
            out.flush()
        if rc == 0:
            rc = build_step(compile_cmd, out, start + BUILD_TIMEOUT)
    return rc == 0, os.path.join(obj, prefix), log, time.time() - start


def run_one(unit, name, seed, extra, binary, build_dir, coverage=True):
    run_dir = os.path.join(build_dir, "run", unit, "%s_%s" % (name, seed))
    os.makedirs(run_dir, exist_ok=True)

    # nothing of an earlier run may be read as this run's result
    for stale in ("coverage.dat", "sim.log", "model.log"):
        if os.path.exists(os.path.join(run_dir, stale)):
            os.remove(os.path.join(run_dir, stale))

    cmd = [binary, "+test=" + name, "+seed=" + seed, "+logdir=" + run_dir]
    if coverage:
        cmd.append("+verilator+coverage+file+" + os.path.join(run_dir, "coverage.dat"))
    start = time.time()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=RUN_TIMEOUT)
        out = proc.stdout + proc.stderr
        rc = proc.returncode
    except subprocess.TimeoutExpired:
        return False, "wall-clock time-out after %d s" % RUN_TIMEOUT, time.time() - start
    with open(os.path.join(run_dir, "sim.log"), "w") as f:
        f.write(out)
    results = re.findall(r"^RESULT (PASS|FAIL) .*$", out, re.M)
    lines = [l for l in out.splitlines() if l.startswith("RESULT ")]
    ok = rc == 0 and results == ["PASS"]
    detail = lines[-1] if lines else "no RESULT line (exit %d)" % rc
    if ok and "model" in extra:
        chk = subprocess.run([sys.executable, os.path.join("dv", "model", "nd_check.py"),
                              "--logdir", run_dir, "--test", name],
                             cwd=ROOT, capture_output=True, text=True)
        with open(os.path.join(run_dir, "model.log"), "w") as f:
            f.write(chk.stdout + chk.stderr)
        mlines = [l for l in chk.stdout.splitlines() if l.startswith("RESULT ")]
        ok = chk.returncode == 0 and bool(mlines) and mlines[-1].startswith("RESULT PASS")
        detail = "model: " + (mlines[-1] if mlines else "no RESULT line (exit %d)" % chk.returncode)
    return ok, detail, time.time() - start


def schedule(tests, units, build_dir, jobs, coverage, report):
    """Runs builds and tests on a budget of jobs cores, each test as soon as its bench is built."""
    order = sorted(units, key=lambda u: (u not in BIG_BENCHES, BIG_BENCHES.index(u) if u in BIG_BENCHES else 0,
                                         -sum(1 for t in tests if t[0] == u), u))
    pending_builds = list(order)
    waiting = {u: [t for t in tests if t[0] == u] for u in units}
    ready = []
    running = {}
    free = jobs
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=jobs + len(units))
    while pending_builds or ready or running:

        # builds first, then tests, while cores are free
        while True:
            if pending_builds and build_cost(pending_builds[0], jobs) <= free:
                unit = pending_builds.pop(0)
                cost = build_cost(unit, jobs)
                fut = pool.submit(build, unit, build_dir, build_jobs(unit, jobs), coverage)
                running[fut] = ("build", unit, cost)
                free -= cost
            elif ready and free >= 1:
                unit, name, seed, extra, binary = ready.pop(0)
                fut = pool.submit(run_one, unit, name, seed, extra, binary, build_dir, coverage)
                running[fut] = ("run", (unit, name, seed), 1)
                free -= 1
            else:
                break

        done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
        for fut in done:
            kind, what, cost = running.pop(fut)
            free += cost
            if kind == "build":
                ok, binary, log, secs = fut.result()
                report.built(what, ok, log, secs)
                for unit, name, seed, extra in waiting.pop(what):
                    if ok:
                        ready.append((unit, name, seed, extra, binary))
                    else:
                        report.ran((unit, name, seed), False, "testbench did not build", 0.0)
                # longest benches and tests first, so the last runs to finish are short ones
                ready.sort(key=lambda item: (item[0] not in BIG_BENCHES,
                                             LONG_RUNS.index(item[1]) if item[1] in LONG_RUNS else len(LONG_RUNS)))
            else:
                ok, detail, secs = fut.result()
                report.ran(what, ok, detail, secs)
    pool.shutdown()


class Report:
    def __init__(self, known):
        self.known = known
        self.passed = self.failed = self.expected_fail = 0

    def built(self, unit, ok, log, secs):
        if ok:
            print("BUILT %s %.0fs" % (unit, secs), flush=True)
        else:
            print("BUILD FAIL %s %.0fs (see %s)" % (unit, secs, os.path.relpath(log, ROOT)), flush=True)

    def ran(self, key, ok, detail, secs):
        unit, name, seed = key
        if ok:
            self.passed += 1
            state = "PASS"
        elif key in self.known:
            self.expected_fail += 1
            state = "KNOWN"
            detail += " [known issue: %s]" % self.known[key]
        else:
            self.failed += 1
            state = "FAIL"
        print("%-5s %s/%s seed=%s %.1fs %s" % (state, unit, name, seed, secs, "" if ok else detail), flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--jobs", type=int, default=2, help="cores to use for builds and runs together")
    parser.add_argument("--no-coverage", action="store_true",
                        help="build without coverage; make coverage cannot use such a run")
    parser.add_argument("--regress", action="store_true",
                        help="also run the lines that end in regress")
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)
    coverage = not args.no_coverage
    tests = read_tests(args.units, args.regress)
    units = sorted({t[0] for t in tests})
    report = Report(read_known())
    start = time.time()
    schedule(tests, units, build_dir, max(1, args.jobs), coverage, report)

    # reference model self-tests
    if not args.units or "model" in args.units:
        proc = subprocess.run([sys.executable, "-m", "unittest", "dv/model/test_nd_model.py"],
                              cwd=ROOT, capture_output=True, text=True)
        ran = re.search(r"^Ran (\d+) tests?", proc.stderr, re.M)
        ok = proc.returncode == 0 and ran is not None and int(ran.group(1)) > 0
        report.ran(("model", "selftest", "-"), ok, ran.group(0) if ran else "no tests ran", 0.0)

    print("wall time %.0fs on %d jobs" % (time.time() - start, args.jobs))
    print("%d known failures (listed in dv/tests/known_failures.txt)" % report.expected_fail)
    print("%d passed, %d failed" % (report.passed, report.failed))
    return 0 if report.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
