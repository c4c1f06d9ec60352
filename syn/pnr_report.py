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

    unrouted = int(nets.group(2))
    print("unit %s" % unit)
    print("  standard cells %s, macros %s" % cells.groups())
    print("  signal nets %s, unrouted %d" % (nets.group(1), unrouted))
    print("  router DRC violations %d" % drc)
    for corner in CORNERS:
        print("  %s corner: worst setup slack %.3f ns, worst hold slack %.3f ns"
              % ((corner,) + slack[corner]))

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
    if problems:
        fail("FAIL: " + ", ".join(problems))
    print("  PASS")


main()
