#!/usr/bin/env python3
"""Fails make elab when a unit input on the SDC's slice_flop_names list is not driven straight by a flop.

A listed unit outside the port slice is checked at the slice output of the same name, which the
top level wires to that unit's input.
"""

import json
import re
import sys
from pathlib import Path

FLOP_TYPES = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce",
              "$aldff", "$aldffe", "$dffsr", "$dffsre"}
SLICE = "nd_port_slice"
GROUP_START = re.compile(r"^\s*set\s+slice_flop_names\s+\[dict\s+create\b", re.M)


def fail(message):
    print("slice flop check: " + message)
    sys.exit(1)


def tcl_words(text):
    """Splits a Tcl command body into words, keeping braced groups whole."""
    words = []
    index = 0
    text = text.replace("\\\n", " ")
    while index < len(text):
        if text[index].isspace():
            index += 1
            continue
        if text[index] == "{":
            depth = 0
            for end in range(index, len(text)):
                if text[end] == "{":
                    depth += 1
                elif text[end] == "}":
                    depth -= 1
                    if depth == 0:
                        break
            else:
                fail("unbalanced braces in slice_flop_names")
            words.append(text[index + 1:end])
            index = end + 1
            continue
        end = index
        while end < len(text) and not text[end].isspace():
            if text[end] in "[]{}$\"":
                fail("cannot read word starting %r in slice_flop_names" % text[index:index + 20])
            end += 1
        words.append(text[index:end])
        index = end
    return words


def read_group(sdc_path):
    """Returns {unit module: [input port, ...]} from the dict in the SDC."""
    text = sdc_path.read_text()
    starts = list(GROUP_START.finditer(text))
    if len(starts) != 1:
        fail("expected one slice_flop_names dict in %s, found %d" % (sdc_path.name, len(starts)))

    # body up to the bracket that closes the dict create
    body_start = starts[0].end()
    depth = 1
    for index in range(body_start, len(text)):
        if text[index] == "[":
            depth += 1
        elif text[index] == "]":
            depth -= 1
            if depth == 0:
                break
    else:
        fail("slice_flop_names dict is not closed")
    words = tcl_words(text[body_start:index])

    if not words or len(words) % 2:
        fail("slice_flop_names holds %d words, not unit and port-list pairs" % len(words))
    group = {}
    for unit, ports in zip(words[0::2], words[1::2]):
        if unit in group:
            fail("unit %s listed twice in slice_flop_names" % unit)
        group[unit] = tcl_words(ports)
        if not group[unit]:
            fail("unit %s has an empty list in slice_flop_names" % unit)
    return group


def main():
    if len(sys.argv) != 4:
        fail("usage: slice_flop_check.py SDC HIERARCHY_JSON FLAT_JSON")
    paths = [Path(argument) for argument in sys.argv[1:]]
    for path in paths:
        if not path.is_file():
            fail("missing " + str(path))
    group = read_group(paths[0])
    hierarchy = json.loads(paths[1].read_text())["modules"]
    flat = json.loads(paths[2].read_text())["modules"]
    if SLICE not in hierarchy or SLICE not in flat:
        fail("no %s module in the Yosys output" % SLICE)

    # unit instances of the slice, by module name without the slang suffix
    instances = {}
    for name, cell in hierarchy[SLICE]["cells"].items():
        if cell["type"] in hierarchy:
            instances.setdefault(cell["type"].split("$")[0], []).append((name, cell["type"]))

    # driver of every bit of the flattened slice
    module = flat[SLICE]
    drivers = {}
    for name, cell in module["cells"].items():
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) == "output":
                for bit in bits:
                    drivers[bit] = (cell["type"], port, name)
    for name, port in module["ports"].items():
        if port["direction"] != "output":
            for bit in port["bits"]:
                drivers[bit] = ("slice input", name, name)

    checked = 0
    failures = []
    for unit, members in group.items():
        nets = []
        if unit not in instances:
            for member in members:
                label = "%s %s (%s output %s)" % (unit, member, SLICE, member)
                port = module["ports"].get(member)
                if port is None or port["direction"] != "output":
                    failures.append("%s not found, %s is not in %s and %s has no such output"
                                    % (label, unit, SLICE, SLICE))
                    continue
                nets.append((label, port["bits"]))
        for instance, module_name in instances.get(unit, []):
            ports = hierarchy[module_name]["ports"]
            for member in members:
                label = "%s %s (%s.%s)" % (unit, member, instance, member)
                if member not in ports:
                    failures.append("%s not found, %s has no such port" % (label, unit))
                    continue
                if ports[member]["direction"] != "input":
                    failures.append("%s is an %s, not an input" % (label, ports[member]["direction"]))
                    continue
                net = module["netnames"].get("%s.%s" % (instance, member))
                if net is None:
                    failures.append("%s not found in the flattened slice" % label)
                    continue
                if len(net["bits"]) != len(ports[member]["bits"]):
                    failures.append("%s is %d bits wide in the flattened slice, %d in %s"
                                    % (label, len(net["bits"]), len(ports[member]["bits"]), unit))
                    continue
                nets.append((label, net["bits"]))

        # every bit must come from a flop's Q, with nothing but wires between
        for label, bits in nets:
            wrong = {}
            for position, bit in enumerate(bits):
                if isinstance(bit, str):
                    driver = ("constant " + bit, "", "")
                else:
                    driver = drivers.get(bit, ("no driver", "", ""))
                if driver[0] in FLOP_TYPES and driver[1] == "Q":
                    continue
                wrong.setdefault(driver, []).append(position)
            checked += 1
            for (kind, port, cell), positions in wrong.items():
                where = "%s %s" % (kind, cell) if cell else kind
                failures.append("%s is not flop-driven, bit %s from %s"
                                % (label, ",".join(map(str, positions)), where))

    for failure in failures:
        print("slice flop check: " + failure)
    if failures:
        fail("%d problem%s in the slice's flop-driven input group"
             % (len(failures), "" if len(failures) == 1 else "s"))
    print("slice flop check: %d unit inputs of slice_flop_names are driven straight by flops" % checked)


if __name__ == "__main__":
    main()
