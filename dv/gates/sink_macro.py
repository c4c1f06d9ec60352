#!/usr/bin/env python3
"""Runs the sink unit tests on the RTL with ND_SG13G2_MACRO and the SRAM model."""

import argparse
import concurrent.futures
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

MODEL = os.path.join("dv", "gates", "RM_IHPSG13_1P_2048x64_c2_bm_bist.v")
CLK_BUF_MODEL = os.path.join("dv", "gates", "sg13g2_buf_16.v")


def build(build_dir, jobs):
    obj = os.path.join(build_dir, "obj_tb_sink")
    cmd = (["verilator"] + run_tests.VERILATOR_FLAGS +
           ["-j", str(jobs), "-DND_SG13G2_MACRO", "--top-module", "tb_sink",
            "-f", os.path.join("dv", "tb", "tb_sink.f"), MODEL, CLK_BUF_MODEL,
            "-Mdir", obj, "-o", "Vtb_sink"])
    log = os.path.join(build_dir, "build_sink.log")
    with open(log, "w") as out:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    binary = os.path.join(obj, "Vtb_sink")
    if rc != 0:
        return None, log

    # the macro must really be in the build, not the behavioural branch
    with open(os.path.join(obj, "Vtb_sink__ver.d")) as deps:
        if os.path.basename(MODEL) not in deps.read():
            return None, log
    return binary, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "gates", "sink_macro"))
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)

    binary, log = build(build_dir, args.jobs)
    if binary is None:
        print("FAIL  sink_macro build (see %s)" % os.path.relpath(log, ROOT))
        return 1

    known = run_tests.read_known()
    tests = run_tests.read_tests(["sink"])
    passed = failed = expected_fail = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_tests.run_one, unit, name, seed, extra, binary, build_dir):
                   (unit, name, seed) for unit, name, seed, extra in tests}
        for fut in concurrent.futures.as_completed(futures):
            unit, name, seed = futures[fut]
            ok, detail, secs = fut.result()

            # a pin fault at the macro fails the run even if the test passed
            sim_log = os.path.join(build_dir, "run", unit, "%s_%s" % (name, seed), "sim.log")
            if os.path.exists(sim_log):
                faults = [l for l in open(sim_log) if l.startswith("SRAM ERROR")]
                if faults:
                    ok = False
                    detail = "%d SRAM pin faults, first: %s" % (len(faults), faults[0].strip())

            if ok:
                passed += 1
                state = "PASS"
            elif (unit, name, seed) in known:
                expected_fail += 1
                state = "KNOWN"
            else:
                failed += 1
                state = "FAIL"
            print("%-5s sink_macro/%s seed=%s %.1fs %s" % (state, name, seed, secs,
                                                           "" if ok else detail), flush=True)

    if not tests:
        print("FAIL  sink_macro no tests found")
        return 1
    print("sink_macro: %d passed, %d failed, %d known" % (passed, failed, expected_fail))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
