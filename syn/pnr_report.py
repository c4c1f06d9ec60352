#!/usr/bin/env python3
"""Checks a finished layout: routed nets, router DRC and slack per corner."""

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")


def fail(message):
    print("pnr report: " + message)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail("missing " + str(path))
    return path.read_text(errors="replace")


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py WORK_DIR UNIT")
    work = Path(sys.argv[1])
    unit = sys.argv[2]
    logs = work / "logs" / "ihp-sg13g2" / unit / "base"

    # router violations after the last detailed route iteration
    route = read(logs / "5_2_route.log")
    violations = re.findall(r"Number of violations = (\d+)", route)
    if not violations:
        fail("no violation count in 5_2_route.log")
    drc = int(violations[-1])

    corners_log = read(logs / "7_corners.log")
    cells = re.search(r"^nd_cells standard (\d+) macros (\d+)$", corners_log, re.M)
    nets = re.search(r"^nd_nets signal (\d+) unrouted (\d+)$", corners_log, re.M)
    if not cells:
        fail("no cell count in 7_corners.log")
    if not nets:
        fail("no net count in 7_corners.log")
    slack = {}
    for corner, setup, hold in re.findall(
        r"^nd_slack (\S+) setup (\S+) hold (\S+)$", corners_log, re.M
    ):
        try:
            slack[corner] = (float(setup), float(hold))
        except ValueError:
            fail("unparsed slack line for the %s corner" % corner)
    for corner in CORNERS:
        if corner not in slack:
            fail("no slack line for the %s corner" % corner)

    # reset release and TAP crossings, nd_named CORNER NAME CHECK SLACK
    named = {}
    for line in re.findall(r"^nd_named .*$", corners_log, re.M):
        fields = line.split()
        if len(fields) != 5:
            fail("unparsed line in 7_corners.log: " + line)
        if fields[4] == "none":
            fail("no timed %s path at the %s corner" % (fields[2], fields[1]))
        named[(fields[1], fields[2], fields[3])] = float(fields[4])
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, "reset_release", check) not in named:
                fail("no reset_release %s line for the %s corner" % (check, corner))

    unrouted = int(nets.group(2))
    print("unit %s" % unit)
    print("  standard cells %s, macros %s" % cells.groups())
    print("  signal nets %s, unrouted %d" % (nets.group(1), unrouted))
    print("  router DRC violations %d" % drc)
    for corner in CORNERS:
        print("  %s corner: worst setup slack %.3f ns, worst hold slack %.3f ns"
              % ((corner,) + slack[corner]))

    for (corner, name, check), value in sorted(named.items()):
        print("  %s corner: %s %s slack %.3f ns" % (corner, name, check, value))

    problems = []
    if unrouted:
        problems.append("%d unrouted nets" % unrouted)
    if drc:
        problems.append("%d router DRC violations" % drc)
    for corner in CORNERS:
        setup, hold = slack[corner]
        if setup < 0:
            problems.append("negative setup slack at the %s corner" % corner)
        if hold < 0:
            problems.append("negative hold slack at the %s corner" % corner)
    for (corner, name, check), value in sorted(named.items()):
        if value < 0:
            problems.append("negative %s %s slack at the %s corner" % (name, check, corner))
    if problems:
        fail("FAIL: " + ", ".join(problems))
    print("  PASS")


main()
