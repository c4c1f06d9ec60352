#!/usr/bin/env python3
"""Runs top-level tests of tb_top at the laid-out size, on the RTL or on a netlist, checked by the reference model."""

import argparse
import concurrent.futures
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

MODEL = os.path.join("dv", "gates", "RM_IHPSG13_1P_2048x64_c2_bm_bist.v")
TESTS = [("stop_latency", "1"), ("stop_latency", "2"), ("e2e_trace", "1"), ("e2e_trace", "2")]
# tb_top parameter of each top-level parameter
BENCH_PARAMS = {"NUM_PORTS": "P", "NUM_OUTSTANDING": "OUTSTANDING", "WAHEAD_BEATS": "WAHEAD"}


def laid_out_size():
    """The top level's reduced size from syn/units.sh, as a dict of parameter values."""
    script = 'source syn/units.sh && nd_unit_setup top reduced && echo "$ND_PARAMS"'
    words = subprocess.check_output(["bash", "-c", script], cwd=ROOT, text=True).split()
    size = dict(zip(words[0::2], words[1::2]))
    if len(words) % 2 or set(size) != set(BENCH_PARAMS):
        raise SystemExit("FAIL  top size %r from syn/units.sh not understood" % " ".join(words))
    return size


def netlist_ports(netlist):
    """Width of s_awvalid in the netlist, which is its port count."""
    with open(netlist) as text:
        for line in text:
            words = line.replace(";", " ").split()
            if words[:1] == ["input"] and words[-1:] == ["s_awvalid"]:
                if len(words) == 2:
                    return 1
                high, low = words[1].strip("[]").split(":")
                return int(high) - int(low) + 1
    return None


def bench_files():
    """tb_top.f without the RTL file list."""
    files = []
    for line in open(os.path.join(ROOT, "dv", "tb", "tb_top.f")):
        line = line.strip()
        if line and not line.startswith("-f "):
            files.append(line)
    return files


def build(build_dir, jobs, netlist, size):
    obj = os.path.join(build_dir, "obj_tb_top")
    if netlist:
        # The netlist's C++ is compiled without optimization. It builds several
        # times faster than at -Os, and the four tests still run in minutes.
        design = ["-DND_GATES", "+incdir+rtl/include", netlist,
                  "-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0",
                  "-MAKEFLAGS", "OPT_GLOBAL=-O0"]
    else:
        design = ["-f", os.path.join("rtl", "nd_fabric_debug.f")]

    # The model goes last, because its timescale would otherwise apply to the
    # bench files that have none and slow TCK down a thousandfold.
    bench_size = ["-G%s=%s" % (BENCH_PARAMS[name], value) for name, value in sorted(size.items())]
    cmd = (["verilator"] + run_tests.VERILATOR_FLAGS + bench_size +
           ["-j", str(jobs), "-DND_SG13G2_MACRO", "-Wno-WIDTH", "-Wno-UNOPTFLAT",
            "--top-module", "tb_top"] + design + bench_files() + [MODEL] +
           ["-Mdir", obj, "-o", "Vtb_top"])
    log = os.path.join(build_dir, "build_top.log")
    with open(log, "w") as out:
        out.write(" ".join(cmd) + "\n")
        out.flush()
        rc = subprocess.call(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    return (os.path.join(obj, "Vtb_top") if rc == 0 else None), log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "gates", "top"))
    parser.add_argument("--netlist", help="flat netlist from flatten.tcl, the RTL when left out")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--reuse", action="store_true", help="run an existing build again")
    parser.add_argument("tests", nargs="*", help="name:seed, default all four")
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)
    netlist = os.path.abspath(args.netlist) if args.netlist else None
    if netlist and not os.path.exists(netlist):
        print("FAIL  top netlist %s missing" % netlist)
        return 1
    tests = [tuple(t.split(":")) for t in args.tests] or TESTS
    size = laid_out_size()
    label = "gates" if netlist else "rtl"
    print("%s: %s" % (label, ", ".join("%s=%s" % item for item in sorted(size.items()))), flush=True)

    # Verilator runs with -Wno-WIDTH, so a netlist of another size would not stop the build.
    if netlist:
        ports = netlist_ports(netlist)
        if ports != int(size["NUM_PORTS"]):
            print("FAIL  %s netlist has %s ports, not NUM_PORTS=%s" % (label, ports, size["NUM_PORTS"]))
            return 1

    if args.reuse and os.path.exists(os.path.join(build_dir, "obj_tb_top", "Vtb_top")):
        binary, log = os.path.join(build_dir, "obj_tb_top", "Vtb_top"), None
    else:
        binary, log = build(build_dir, args.jobs, netlist, size)
    if binary is None:
        print("FAIL  %s build (see %s)" % (label, log))
        return 1

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_tests.run_one, "top", name, seed, ["model"], binary, build_dir):
                   (name, seed) for name, seed in tests}
        for fut in concurrent.futures.as_completed(futures):
            name, seed = futures[fut]
            ok, detail, secs = fut.result()

            # the model check alone would not see a pin fault at a macro
            sim_log = os.path.join(build_dir, "run", "top", "%s_%s" % (name, seed), "sim.log")
            if os.path.exists(sim_log):
                faults = [l for l in open(sim_log) if l.startswith("SRAM ERROR")]
                if faults:
                    ok = False
                    detail = "%d SRAM pin faults, first: %s" % (len(faults), faults[0].strip())
            if ok:
                passed += 1
            else:
                failed += 1
            print("%-5s %s/%s seed=%s %.1fs %s" % ("PASS" if ok else "FAIL", label, name, seed, secs,
                                                   "" if ok else detail), flush=True)

    print("%s: %d passed, %d failed" % (label, passed, failed))
    return 0 if failed == 0 and passed == len(tests) else 1


if __name__ == "__main__":
    sys.exit(main())
