#!/usr/bin/env python3
"""Builds every testbench named in dv/tests/cases/*.tests, runs each listed test and seed, and prints a summary."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
KNOWN = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "-O2", "--x-assign", "unique", "--x-initial", "unique"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
RUN_TIMEOUT = 900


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


def read_tests(units):
    tests = []
    for fname in sorted(os.listdir(CASES)):
        if not fname.endswith(".tests"):
            continue
        unit = fname[:-len(".tests")]
        if units and unit not in units:
            continue
        for line in open(os.path.join(CASES, fname)):
            fields = line.split("#", 1)[0].split()
            if fields:
                tests.append((unit, fields[0], fields[1] if len(fields) > 1 else "1", fields[2:]))
    return tests


def build(unit, build_dir, jobs, coverage=False):
    obj = os.path.join(build_dir, "obj_tb_" + unit)
    flist = os.path.join("dv", "tb", "tb_%s.f" % unit)
    flags = VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])
    cmd = ["verilator"] + flags + ["-j", str(jobs), "--top-module", "tb_" + unit,
                                              "-f", flist, "-Mdir", obj, "-o", "Vtb_" + unit]
    log = os.path.join(build_dir, "build_%s.log" % unit)
    with open(log, "w") as out:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    return rc == 0, os.path.join(obj, "Vtb_" + unit), log


def run_one(unit, name, seed, extra, binary, build_dir, coverage=False):
    run_dir = os.path.join(build_dir, "run", unit, "%s_%s" % (name, seed))
    os.makedirs(run_dir, exist_ok=True)
    cmd = [binary, "+test=" + name, "+seed=" + seed, "+logdir=" + run_dir]
    if coverage:
        # one data file per run, so parallel runs never share one, and no
        # result of an earlier run may be taken for this one
        for stale in ("coverage.dat", "sim.log", "model.log"):
            if os.path.exists(os.path.join(run_dir, stale)):
                os.remove(os.path.join(run_dir, stale))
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage and write coverage.dat per run")
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)
    known = read_known()
    tests = read_tests(args.units)
    units = sorted({t[0] for t in tests})

    binaries = {}
    passed = failed = expected_fail = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        jobs = {pool.submit(build, u, build_dir, args.jobs, args.coverage): u for u in units}
        for fut in concurrent.futures.as_completed(jobs):
            unit = jobs[fut]
            ok, binary, log = fut.result()
            binaries[unit] = binary if ok else None
            if not ok:
                print("BUILD FAIL %s (see %s)" % (unit, os.path.relpath(log, ROOT)), flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for unit, name, seed, extra in tests:
            if binaries.get(unit):
                futures[pool.submit(run_one, unit, name, seed, extra, binaries[unit], build_dir,
                                    args.coverage)] = (unit, name, seed)
            else:
                futures[pool.submit(lambda: (False, "testbench did not build", 0.0))] = (unit, name, seed)
        for fut in concurrent.futures.as_completed(futures):
            unit, name, seed = futures[fut]
            ok, detail, secs = fut.result()
            key = (unit, name, seed)
            if ok:
                passed += 1
                state = "PASS"
            elif key in known:
                expected_fail += 1
                state = "KNOWN"
                detail += " [known issue: %s]" % known[key]
            else:
                failed += 1
                state = "FAIL"
            print("%-5s %s/%s seed=%s %.1fs %s" % (state, unit, name, seed, secs, "" if ok else detail), flush=True)

    # reference model self-tests
    if not args.units or "model" in args.units:
        proc = subprocess.run([sys.executable, "-m", "unittest", "dv/model/test_nd_model.py"],
                              cwd=ROOT, capture_output=True, text=True)
        ran = re.search(r"^Ran (\d+) tests?", proc.stderr, re.M)
        ok = proc.returncode == 0 and ran is not None and int(ran.group(1)) > 0
        if ok:
            passed += 1
        else:
            failed += 1
        print("%-5s model/selftest %s" % ("PASS" if ok else "FAIL", ran.group(0) if ran else "no tests ran"))

    print("%d known failures (listed in dv/tests/known_failures.txt)" % expected_fail)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
