#!/usr/bin/env python3
"""Applies each mutant of dv/mutants/mutants.tsv to a copy of rtl/, builds its unit testbench and runs its test."""

import argparse
import concurrent.futures
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
import run_tests  # noqa: E402
import draw  # noqa: E402

TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
CI_UNITS = os.path.join(ROOT, "dv", "mutants", "ci_units.txt")
NEAR = 40
OUT_OF_TABLE = ("build-error", "line-gone")
EXCUSED = ("equivalent", "waived")


def read_units(items):
    units = set()
    for item in items:
        if os.path.isfile(item):
            for line in open(item):
                fields = line.split("#", 1)[0].split()
                if fields:
                    units.add(fields[0])
        else:
            units.update(item.replace(",", " ").split())
    return units


def read_estimates(path):
    """Seconds to build and run one mutant of each unit, from the second column of ci_units.txt."""
    estimates = {}
    for line in open(path):
        fields = line.split("#", 1)[0].split()
        if len(fields) >= 2:
            estimates[fields[0]] = float(fields[1])
    return estimates


def find_line(lines, number, old):
    """Returns the index of the line holding old, the drawn line itself or the closest one within NEAR lines."""
    # spacing is not compared, so that a line realigned by hand or by a formatter is still found
    words = old.split()
    best = None
    for index in range(max(0, number - 1 - NEAR), min(len(lines), number + NEAR)):
        if lines[index].split() == words:
            if best is None or abs(index - (number - 1)) < abs(best - (number - 1)):
                best = index
    return best


def rewrite_flist(src, dst, copy_root):
    """Writes a file list that takes rtl/ from the copy and everything else from the repository."""
    out = []
    for line in open(os.path.join(ROOT, src)):
        text = line.strip()
        if not text or text.startswith("//") or text.startswith("#"):
            out.append(text)
            continue
        if text.startswith("+incdir+"):
            path = text[len("+incdir+"):]
            base = copy_root if path.startswith("rtl") else ROOT
            out.append("+incdir+" + os.path.join(base, path))
        elif text.startswith("-f "):
            nested = text[3:].strip()
            nested_dst = os.path.join(os.path.dirname(dst), "nested_" + os.path.basename(nested))
            rewrite_flist(nested, nested_dst, copy_root)
            out.append("-f " + nested_dst)
        elif text.startswith("-") or text.startswith("+"):
            out.append(text)
        else:
            base = copy_root if text.startswith("rtl/") else ROOT
            out.append(os.path.join(base, text))
    with open(dst, "w") as f:
        f.write("\n".join(out) + "\n")


def test_extras(unit, name, seed):
    path = os.path.join(run_tests.CASES, unit + ".tests")
    for line in open(path):
        fields = line.split("#", 1)[0].split()
        if fields[:2] == [name, seed] or (fields[:1] == [name] and len(fields) == 1 and seed == "1"):
            return fields[2:]
    return None


def run_row(row, build_root, build_timeout, run_timeout, keep, build_jobs, sweep=False, prove=False,
            built=lambda unit: None):
    start = time.time()
    work = os.path.join(build_root, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    log = open(os.path.join(work, "mutant.log"), "w")

    # Locate the drawn line in the current RTL
    lines = open(os.path.join(ROOT, row["file"])).read().split("\n")
    index = find_line(lines, int(row["line"]), row["old"])
    if index is None:
        return "line-gone", "old text not found within %d lines of %s:%s" % (NEAR, row["file"], row["line"]), 0.0

    # Mutated copy of rtl/
    copy_root = os.path.join(work, "src")
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy_root, "rtl"))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(os.path.join(copy_root, row["file"]), "w") as f:
        f.write("\n".join(lines))
    log.write("%s line %d: %s -> %s\n" % (row["file"], index + 1, row["old"], row["new"]))
    log.flush()
    if prove:
        return prove_row(row, work, copy_root, log, build_timeout, build_jobs) + (time.time() - start,)

    # Build the unit testbench against the copy
    unit, name, seed = row["test"].split()
    flist = os.path.join(work, "tb_%s.f" % unit)
    rewrite_flist(os.path.join("dv", "tb", "tb_%s.f" % unit), flist, copy_root)
    obj = os.path.join(work, "obj")
    # Built as in make test, but without coverage counters, which no verdict reads, and with the C++
    # at -O0, because a unit test runs for seconds while -Os doubled the compile time. Note that the
    # sink bench draws other stimulus without the counters, so a sink run here is not a replay of
    # its make test run.
    cmd = (["verilator"] + run_tests.VERILATOR_FLAGS +
           ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_GLOBAL=-O0",
            "-j", str(build_jobs), "--top-module", "tb_" + unit, "-f", flist, "-Mdir", obj, "-o", "Vtb_" + unit])
    log.write(" ".join(cmd) + "\n")
    log.flush()
    # own process group, so a time-out also stops the compilers that make started
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
    try:
        rc = proc.wait(timeout=build_timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        built(unit)
        return "timeout", "build wall-clock time-out after %d s" % build_timeout, time.time() - start
    built(unit)
    if rc != 0:
        return "build-error", "verilator exit %d, see %s" % (rc, os.path.relpath(log.name, ROOT)), time.time() - start

    # Run the named test, or with sweep every test of the unit
    binary = os.path.join(obj, "Vtb_" + unit)
    if sweep:
        lines = []
        for test_unit, test_name, test_seed, _ in run_tests.read_tests([unit]):
            state, detail = run_test(binary, unit, test_name, test_seed, work, run_timeout)
            lines.append("  %-9s %s %s %s" % (state, test_name, test_seed, detail))
        if not keep:
            shutil.rmtree(obj, ignore_errors=True)
        return "sweep", "\n" + "\n".join(lines), time.time() - start
    state, detail = run_test(binary, unit, name, seed, work, run_timeout)
    if not keep:
        shutil.rmtree(obj, ignore_errors=True)
    return state, detail, time.time() - start


def prove_row(row, work, copy_root, log, timeout, jobs):
    """Runs the row's eqy or sby file with gold/ as the repository and gate/ as the mutated copy."""
    config = os.path.join(HERE, row["id"] + ".eqy")
    tool = "eqy"
    if not os.path.isfile(config):
        config = os.path.join(HERE, row["id"] + ".sby")
        tool = "sby"
    if not os.path.isfile(config):
        return "not-proven", "no %s.eqy or %s.sby in %s" % (row["id"], row["id"], os.path.relpath(HERE, ROOT))
    os.symlink(ROOT, os.path.join(work, "gold"))
    os.symlink(copy_root, os.path.join(work, "gate"))
    # sby reads its [files] relative to the folder it runs in, and that is the row's folder
    if tool == "eqy":
        cmd = ["eqy", "-f", "-j", str(jobs), "-d", "proof", config]
    else:
        cmd = ["sby", "-f", "-d", "proof", config]
    log.write(" ".join(cmd) + "\n")
    log.flush()
    proc = subprocess.Popen(cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
    try:
        rc = proc.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
        return "not-proven", "%s wall-clock time-out after %d s" % (tool, timeout)
    # eqy and sby leave a file named after their verdict in their folder
    verdict = [v for v in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR")
               if os.path.isfile(os.path.join(work, "proof", v))]
    if rc == 0 and verdict == ["PASS"]:
        return "equivalent", "%s PASS" % tool
    return "not-proven", "%s exit %d, verdict %s, see %s" % (tool, rc, " ".join(verdict) or "missing",
                                                           os.path.relpath(log.name, ROOT))


def run_test(binary, unit, name, seed, work, run_timeout):
    """Runs one test on a mutant build and returns killed, survived or timeout with the closing line."""
    extras = test_extras(unit, name, seed)
    if extras is None:
        return "build-error", "test %s %s is not in %s.tests" % (name, seed, unit)
    run_dir = os.path.join(work, "run", "%s_%s" % (name, seed))
    os.makedirs(run_dir, exist_ok=True)
    cmd = [binary, "+test=" + name, "+seed=" + seed, "+logdir=" + run_dir]
    try:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=run_timeout)
    except subprocess.TimeoutExpired:
        return "timeout", "run wall-clock time-out after %d s" % run_timeout
    out = proc.stdout + proc.stderr
    with open(os.path.join(run_dir, "sim.log"), "w") as f:
        f.write(out)
    results = [l for l in out.splitlines() if l.startswith("RESULT ")]
    passed = proc.returncode == 0 and len(results) == 1 and results[0].startswith("RESULT PASS")
    detail = results[-1] if results else "no RESULT line (exit %d)" % proc.returncode
    if passed and "model" in extras:
        chk = subprocess.run([sys.executable, os.path.join("dv", "model", "nd_check.py"),
                              "--logdir", run_dir, "--test", name], cwd=ROOT, capture_output=True, text=True)
        mlines = [l for l in chk.stdout.splitlines() if l.startswith("RESULT ")]
        passed = chk.returncode == 0 and bool(mlines) and mlines[-1].startswith("RESULT PASS")
        detail = "model: " + (mlines[-1] if mlines else "no RESULT line (exit %d)" % chk.returncode)
    if passed:
        return "survived", detail
    if proc.returncode == 0 and not results:
        detail = "exit 0 without a RESULT line"
    return "killed", detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--units", nargs="+", default=[],
                        help="unit names, or a file naming them such as dv/mutants/ci_units.txt")
    parser.add_argument("--ids", nargs="+", default=[])
    parser.add_argument("--jobs", type=int, default=4, help="mutants built and run at a time")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs of one mutant build")
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--run-timeout", type=int, default=600)
    parser.add_argument("--record", action="store_true", help="write each result into the status column")
    parser.add_argument("--keep", action="store_true", help="keep the mutant build folders")
    parser.add_argument("--sweep", action="store_true",
                        help="run every test of the unit on each selected mutant and only print the results")
    parser.add_argument("--prove", action="store_true",
                        help="prove each selected equivalent row with dv/mutants/<id>.eqy or <id>.sby")
    args = parser.parse_args()

    rows = draw.read_table(args.table)
    units = read_units(args.units)
    ids = {i for item in args.ids for i in item.replace(",", " ").split()}
    todo = [r for r in rows
            if r["status"] not in OUT_OF_TABLE
            and (not units or r["unit"] in units)
            and (not ids or r["id"] in ids)]
    if args.prove:
        todo = [r for r in todo if r["status"] == "equivalent"]
    if not todo:
        print("no mutants selected")
        return 1
    unknown = ids - {r["id"] for r in rows}
    if unknown:
        print("not in the table: %s" % " ".join(sorted(unknown)))
        return 1
    for row in todo:
        if len(row["test"].split()) != 3:
            print("%s has no test named in the table" % row["id"])
            return 1

    # Longest first, so that the last mutants to finish are short ones. A unit without an
    # estimate goes to the front.
    estimates = read_estimates(CI_UNITS)
    todo.sort(key=lambda r: (-estimates.get(r["unit"], float("inf")), r["id"]))

    start = time.time()
    build_root = os.path.abspath(args.build)
    os.makedirs(build_root, exist_ok=True)
    results = {}

    # The first build of a unit fills the compiler cache, and the unit's other mutants then compile
    # little more than the file with the changed line. While that build runs, the other workers take
    # mutants of other units where there are any, so no two of them compile the same unit cold.
    pending = list(todo)
    warming = set()
    warm = set()
    lock = threading.Lock()

    def unit_built(unit):
        with lock:
            warming.discard(unit)
            warm.add(unit)

    def next_row():
        with lock:
            if not pending:
                return None
            row = next((r for r in pending if r["unit"] not in warming), pending[0])
            pending.remove(row)
            if row["unit"] not in warm:
                warming.add(row["unit"])
            return row

    # an exception goes to the main thread, which would otherwise wait for the row forever
    def worker():
        while True:
            row = next_row()
            if row is None:
                return
            try:
                outcome = run_row(row, build_root, args.build_timeout, args.run_timeout, args.keep,
                                  args.build_jobs, args.sweep, args.prove, unit_built)
            except BaseException as error:
                outcome = error
            unit_built(row["unit"])
            finished.put((row, outcome))

    finished = queue.Queue()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for _ in range(args.jobs):
            pool.submit(worker)
        for _ in todo:
            row, outcome = finished.get()
            if isinstance(outcome, BaseException):
                raise outcome
            state, detail, secs = outcome
            results[row["id"]] = state
            print("%-11s %s %-12s %-32s %6.1fs %s" % (state.upper(), row["id"], row["unit"], row["test"], secs,
                                                   detail), flush=True)

    if args.sweep:
        return 0

    if args.prove:
        proven = sum(1 for v in results.values() if v == "equivalent")
        print("wall time %.0fs, %d at a time" % (time.time() - start, args.jobs))
        print("%d passed, %d failed" % (proven, len(results) - proven))
        return 0 if proven == len(results) else 1

    if args.record:
        # read the table again so that a run on other units in the meantime is kept
        rows = draw.read_table(args.table)
        for row in rows:
            state = results.get(row["id"])
            if state is None:
                continue
            # an equivalence proof or a waiver stands while the mutant keeps surviving
            if state == "survived" and row["status"] in EXCUSED:
                continue
            row["status"] = state
        draw.write_table(args.table, rows)

    passed = failed = excused = 0
    for row in todo:
        state = results[row["id"]]
        if state == "killed":
            passed += 1
        elif state == "survived" and row["status"] in EXCUSED:
            excused += 1
        elif state == "line-gone" and row["status"] == "line-gone":
            # the table already records that a review fix removed the line
            excused += 1
        else:
            # survived, timed out, did not build or lost its line since the table was written
            failed += 1
    counts = {s: sum(1 for v in results.values() if v == s)
              for s in ("killed", "survived", "timeout", "build-error", "line-gone")}
    print(" ".join("%s=%d" % kv for kv in counts.items()) + " excused=%d" % excused)
    print("wall time %.0fs, %d at a time" % (time.time() - start, args.jobs))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
