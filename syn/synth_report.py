#!/usr/bin/env python3
"""Prints cell count, area, flops per unit and worst slack per corner from a synthesis run."""

import glob
import os
import re
import sys


def fail(msg):
    print("synth report: " + msg)
    sys.exit(1)


work = sys.argv[1]
stat = glob.glob(os.path.join(work, "reports", "ihp-sg13g2", "nd_fabric_debug", "base", "synth_stat.txt"))
if not stat:
    fail("no synth_stat.txt")
text = open(stat[0]).read()

# per-module statistics come first, the design total last
modules = re.split(r"^=== (\S+) ===$", text, flags=re.M)
units = {}
for name, body in zip(modules[1::2], modules[2::2]):
    cells = re.search(r"^\s+(\d+)\s+[\d.E+-]*\s*cells$", body, re.M) or re.search(r"Number of cells:\s+(\d+)", body)
    flops = sum(int(n) for n in re.findall(r"^\s+(\d+)\s+[\d.E+-]*\s*sg13g2_(?:dfrbp|dfrbpq|sdfrbp|sdfbbp|dfrbpq)\S*", body, re.M))
    flops += sum(int(n) for n in re.findall(r"sg13g2_(?:dfrbp|dfrbpq|sdfbbp)\S*\s+(\d+)", body))
    if cells:
        units[name] = (int(cells.group(1)), flops)

area = re.findall(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", text)
print("%-40s %10s %10s" % ("module", "cells", "flops"))
for name, (cells, flops) in sorted(units.items()):
    print("%-40s %10d %10d" % (name, cells, flops))
if area:
    print("chip area (um^2): %s" % area[-1])
else:
    fail("no chip area line")

for corner in ("slow", "fast"):
    log = os.path.join(work, "sta_%s.log" % corner)
    if not os.path.exists(log):
        fail("no timing log for the %s corner" % corner)
    body = open(log).read()
    worst = re.findall(r"worst slack (?:max|min)?\s*(-?[\d.]+)", body)
    if len(worst) < 2:
        fail("timing log for the %s corner has no worst slack lines" % corner)
    paths = re.findall(r"^Startpoint: (\S+).*?^Endpoint: (\S+)", body, re.M | re.S)
    print("%s corner: worst setup slack %s ns, worst hold slack %s ns" % (corner, worst[0], worst[1]))
    if paths:
        print("  worst setup path: %s -> %s" % paths[0])
