#!/usr/bin/env python3
"""Cells, flops, area and pre-placement slack of synthesis runs.

synth_report.py WORK UNIT   one run in detail (modules, clocks, ten worst paths)
synth_report.py --table DIR one row per unit run found in DIR
"""

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
UNITS = ("port_slice", "funnel", "sink", "regs", "stop", "top")
FLOP = re.compile(r"^sg13g2_s?df")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError("missing " + str(path))
    return path.read_text(errors="replace")


def count(text):
    """Yosys prints large counts and areas as 1.08E+06."""
    return float(text)


def cell_lines(body, where):
    cells = {}
    for line in body.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2].startswith(("sg13g2_", "RM_IHPSG13_")):
            try:
                cells[fields[2]] = int(fields[0])
            except ValueError:
                raise ReportError("unparsed cell line in %s: %s" % (where, line.strip()))
    return cells


def parse_stat(work, unit):
    text = read(work / "reports" / "ihp-sg13g2" / unit / "base" / "synth_stat.txt")
    if re.search(r"^\s+\d+\s+\S+\s+\$", text, re.M):
        raise ReportError("unmapped internal cells in synth_stat.txt")
    sections = re.split(r"^=== (.+) ===$", text, flags=re.M)
    modules = {}
    hierarchy = None
    for name, body in zip(sections[1::2], sections[2::2]):
        if name == "design hierarchy":
            hierarchy = body
            continue
        cells = cell_lines(body, name)
        area = re.search(r"Chip area for (?:top )?module .*: ([\d.]+)", body)
        if not area:
            raise ReportError("no area line for module " + name)
        modules[name] = (cells, float(area.group(1)))
    if not modules:
        raise ReportError("no module sections in synth_stat.txt")
    if hierarchy is None:
        # a design without submodules has no hierarchy section
        if len(modules) != 1:
            raise ReportError("no design hierarchy section in synth_stat.txt")
        cells, area = next(iter(modules.values()))
        total = re.search(r"^\s+(\d+)\s+\S+\s+cells$", text, re.M)
        if not total or int(total.group(1)) != sum(cells.values()):
            raise ReportError("cell lines do not add up to the cell count")
        return modules, cells, area

    # the totals follow the second count header of the hierarchy section
    parts = hierarchy.split("Count including submodules.")
    if len(parts) < 3:
        raise ReportError("no design totals in synth_stat.txt")
    totals = cell_lines(parts[-1], "design totals")
    total = re.search(r"^\s+(\d+)\s+(\S+)\s+cells$", parts[-1], re.M)
    top_area = re.search(r"Chip area for top module .*: ([\d.]+)", text)
    if not total or not top_area:
        raise ReportError("no design cell count or top area in synth_stat.txt")
    if sum(totals.values()) != int(total.group(1)):
        raise ReportError("design cell lines do not add up to the cell count")
    return modules, totals, float(top_area.group(1))


def parse_time(work, name="time.txt"):
    text = read(work / name)
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    status = re.search(r"Exit status: (\d+)", text)
    if not wall or not memory:
        raise ReportError("no wall time or peak memory in " + name)
    if status and status.group(1) != "0":
        raise ReportError("%s: exit status %s" % (name, status.group(1)))
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(memory.group(1)) / 1024.0 / 1024.0


def parse_repair(work):
    """Buffers and resized cells from the fan-out repair before timing."""
    text = read(work / "sta_repair.log")
    if re.search(r"^\[ERROR|^Error", text, re.M):
        raise ReportError("error in sta_repair.log")
    final = re.search(r"^\s+final \|\s+\S+ \|\s+(\d+) \|\s+(\d+) \|\s+(\d+) \|\s+(\d+)$", text, re.M)
    if not final:
        raise ReportError("no repair_design summary in sta_repair.log")
    if final.group(4) != "0":
        raise ReportError("repair_design left %s nets unrepaired" % final.group(4))
    return int(final.group(2))


def named_line(line, corner, named, where):
    """nd_named CORNER NAME CHECK SLACK, where none means that nothing was timed."""
    fields = line.split()
    if len(fields) != 5 or fields[1] != corner:
        raise ReportError("unparsed line in %s: %s" % (where, line))
    if fields[4] == "none":
        raise ReportError("no timed %s path in %s" % (fields[2], where))
    named[(corner, fields[2], fields[3])] = float(fields[4])


def check_named(named, corner, where):
    for check in ("setup", "hold"):
        if (corner, "reset_release", check) not in named:
            raise ReportError("no reset_release %s line in %s" % (check, where))


def parse_timing(work):
    worst = {}
    paths = {}
    named = {}
    for corner in CORNERS:
        text = read(work / ("sta_%s.log" % corner))
        if re.search(r"^Error", text, re.M):
            raise ReportError("STA error in sta_%s.log" % corner)
        for line in text.splitlines():
            if line.startswith("nd_worst "):
                fields = line.split()
                if len(fields) != 5 or fields[1] != corner:
                    raise ReportError("unparsed line in sta_%s.log: %s" % (corner, line))
                slack = None if fields[4] == "none" else float(fields[4])
                worst[(corner, fields[2], fields[3])] = slack
            elif line.startswith("nd_path "):
                fields = line.split()
                if len(fields) != 6 or fields[1] != corner:
                    raise ReportError("unparsed line in sta_%s.log: %s" % (corner, line))
                paths.setdefault((corner, fields[2]), []).append(
                    (float(fields[3]), fields[4], fields[5]))
            elif line.startswith("nd_named "):
                named_line(line, corner, named, "sta_%s.log" % corner)
        check_named(named, corner, "sta_%s.log" % corner)
        for check in ("setup", "hold"):
            if not any(key[0] == corner and key[2] == check for key in worst):
                raise ReportError("no %s slack in sta_%s.log" % (check, corner))
        if (corner, "max") not in paths or (corner, "min") not in paths:
            raise ReportError("no path list in sta_%s.log" % corner)
    return worst, paths, named


def worst_of(worst, corner, check):
    values = [v for (c, _, k), v in worst.items() if c == corner and k == check and v is not None]
    return min(values) if values else None


def summary(work, unit):
    modules, totals, area = parse_stat(work, unit)
    seconds, memory = parse_time(work)
    sta_seconds, sta_memory = parse_time(work, "time_sta.txt")
    buffers = parse_repair(work)
    worst, paths, named = parse_timing(work)
    macros = sum(n for name, n in totals.items() if name.startswith("RM_IHPSG13_"))
    flops = sum(n for name, n in totals.items() if FLOP.match(name))
    return {
        "modules": modules,
        "cells": sum(totals.values()),
        "macros": macros,
        "flops": flops,
        "area": area,
        "seconds": seconds,
        "memory": memory,
        "sta_seconds": sta_seconds,
        "sta_memory": sta_memory,
        "buffers": buffers,
        "worst": worst,
        "paths": paths,
        "named": named,
    }


def fmt(slack):
    return "-" if slack is None else "%.3f" % slack


def detail(work, unit):
    run = summary(work, unit)
    print("unit %s: %d cells (%d macros), %d flops, %.0f um^2, synthesis %.0f s and %.2f GB peak"
          % (unit, run["cells"], run["macros"], run["flops"], run["area"],
             run["seconds"], run["memory"]))
    print("timing step: %d buffers from the fan-out repair, %.0f s and %.2f GB peak"
          % (run["buffers"], run["sta_seconds"], run["sta_memory"]))
    print()
    print("%-72s %8s %7s %12s" % ("module (local, without submodules)", "cells", "flops", "area um^2"))
    for name, (cells, mod_area) in sorted(run["modules"].items()):
        flops = sum(n for cell, n in cells.items() if FLOP.match(cell))
        print("%-72s %8d %7d %12.0f" % (name[:72], sum(cells.values()), flops, mod_area))
    print()
    print("%-6s %-6s %8s %8s" % ("corner", "clock", "setup", "hold"))
    clocks = sorted({key[1] for key in run["worst"]})
    for corner in CORNERS:
        for clock in clocks:
            print("%-6s %-6s %8s %8s" % (corner, clock,
                                         fmt(run["worst"].get((corner, clock, "setup"))),
                                         fmt(run["worst"].get((corner, clock, "hold")))))
    print()
    print("%-6s %-14s %-6s %8s" % ("corner", "paths", "check", "slack"))
    for (corner, name, check), slack in sorted(run["named"].items()):
        print("%-6s %-14s %-6s %8.3f" % (corner, name, check, slack))
    for corner in CORNERS:
        for check, label in (("max", "setup"), ("min", "hold")):
            print()
            print("ten worst %s paths, %s corner" % (label, corner))
            for slack, start, end in run["paths"][(corner, check)]:
                print("  %8.3f  %s -> %s" % (slack, start, end))


def table(build):
    rows = []
    for unit in UNITS:
        work = build / unit
        if not work.is_dir():
            continue
        run = summary(work, unit)
        rows.append((unit, run))
    if not rows:
        raise ReportError("no synthesis runs in " + str(build))
    print("| Unit | Cells | Flops | Area (um^2) | Buffers | Slow setup | Slow hold | Fast setup | Fast hold "
          "| Synthesis | Peak memory | Timing step | Peak memory |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|---|")
    for unit, run in rows:
        print("| %s | %d | %d | %.0f | %d | %s | %s | %s | %s | %.0f s | %.2f GB | %.0f s | %.2f GB |" % (
            unit, run["cells"], run["flops"], run["area"], run["buffers"],
            fmt(worst_of(run["worst"], "slow", "setup")), fmt(worst_of(run["worst"], "slow", "hold")),
            fmt(worst_of(run["worst"], "fast", "setup")), fmt(worst_of(run["worst"], "fast", "hold")),
            run["seconds"], run["memory"], run["sta_seconds"], run["sta_memory"]))


def main():
    try:
        if len(sys.argv) == 3 and sys.argv[1] == "--table":
            table(Path(sys.argv[2]))
        elif len(sys.argv) == 3:
            detail(Path(sys.argv[1]), sys.argv[2])
        else:
            raise ReportError("usage: synth_report.py WORK UNIT | --table DIR")
    except ReportError as error:
        print("synth report: " + str(error))
        sys.exit(1)


main()
