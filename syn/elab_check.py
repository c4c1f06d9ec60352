#!/usr/bin/env python3
"""Fails make elab on a multiply driven net in the flattened design."""

import re
import sys
from collections import OrderedDict
from pathlib import Path

FLATTEN = re.compile(r"^\d+\. Executing FLATTEN pass")
CHECK = re.compile(r"^\d+\. Executing CHECK pass")
NEXT_PASS = re.compile(r"^\d+\. Executing ")
PROBLEMS = re.compile(r"^Found and reported (\d+) problems\.$")
YOSYS_WARNING = re.compile(r"^Warning: (.*)$")
SLANG_WARNING = re.compile(r"^(\S+):(\d+):(\d+): warning: (.*)$")
CONFLICT = re.compile(r"^multiple conflicting drivers for ([^.\s]+)\.(\S+?)(?: \[(\d+)\])?:$")
CONSTANT = re.compile(r"^Drivers conflicting with a constant (\S+?)(?: \[(\d+)\])? driver:$")
DRIVER_CELL = re.compile(r"^ +port \S+ of cell \S+ \((\$\w+)\)$")
DRIVER_WORDS = re.compile(r"driver|driven", re.I)


def fail(message):
    print("elab check: " + message)
    sys.exit(1)


def check_section(lines):
    """Returns the lines of the first check pass after the flatten pass."""
    start = None
    flattened = False
    for index, line in enumerate(lines):
        if FLATTEN.match(line):
            flattened = True
        elif flattened and CHECK.match(line):
            start = index
            break
    if start is None:
        fail("no check pass after a flatten pass in the log")
    end = len(lines)
    for index in range(start + 1, len(lines)):
        if NEXT_PASS.match(lines[index]):
            end = index
            break
    return start, end


def main():
    if len(sys.argv) != 2:
        fail("usage: elab_check.py YOSYS_LOG")
    path = Path(sys.argv[1])
    if not path.is_file():
        fail("missing " + str(path))
    lines = path.read_text(errors="replace").split("\n")
    start, end = check_section(lines)

    # warnings of the flattened check
    nets = OrderedDict()
    unparsed = []
    reported = None
    current = None
    for line in lines[start:end]:
        problems = PROBLEMS.match(line)
        if problems:
            reported = int(problems.group(1))
            continue
        warning = YOSYS_WARNING.match(line)
        if warning:
            text = warning.group(1)
            conflict = CONFLICT.match(text)
            constant = CONSTANT.match(text)
            if conflict:
                current = nets.setdefault(conflict.group(2), {"bits": 0, "cells": set()})
            elif constant:
                current = nets.setdefault(constant.group(1), {"bits": 0, "cells": set()})
                current["cells"].add("constant")
            else:
                unparsed.append(text)
                current = None
                continue
            current["bits"] += 1
            continue
        cell = DRIVER_CELL.match(line)
        if cell and current is not None:
            current["cells"].add(cell.group(1))
    if reported is None:
        fail("the flattened check printed no problem count")
    parsed = sum(net["bits"] for net in nets.values())
    if parsed + len(unparsed) != reported:
        fail("the flattened check reported %d problems but %d warnings were found"
             % (reported, parsed + len(unparsed)))

    # driver warnings anywhere else, from the frontend or a later pass
    elsewhere = []
    for index, line in enumerate(lines):
        if start <= index < end:
            continue
        warning = YOSYS_WARNING.match(line) or SLANG_WARNING.match(line)
        if warning and DRIVER_WORDS.search(line):
            elsewhere.append(line.strip())

    for name, net in nets.items():
        print("conflicting drivers: %s (%d bits, %s)"
              % (name, net["bits"], " ".join(sorted(net["cells"]))))
    for text in unparsed:
        print("unparsed check warning: " + text)
    for text in elsewhere:
        print("driver warning: " + text)
    if nets or unparsed or elsewhere:
        fail("%d nets with conflicting drivers, %d unparsed check warnings, %d other driver warnings"
             % (len(nets), len(unparsed), len(elsewhere)))
    print("elab check: no conflicting drivers in the flattened design")


if __name__ == "__main__":
    main()
