#!/usr/bin/env python3
"""Merges the coverage data of the last make test run and checks it against the goals."""

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402  same test list parsing as the runner

ROOT = run_tests.ROOT
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
CHECKERS = os.path.join(ROOT, "dv", "checkers")
GOAL = 90.0
GAPS_PER_FILE = 10


class InputError(Exception):
    pass


# coverage data file

def parse_dat(path):
    """Returns {key: count} with key (file, line, column, kind, comment, hierarchy, lines)."""
    points = {}
    try:
        with open(path, "rb") as f:
            text = f.read().decode("latin-1")
    except OSError as err:
        raise InputError("cannot read %s: %s" % (path, err))
    lines = text.splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-3"):
        raise InputError("%s has no coverage data header" % path)
    for number, line in enumerate(lines[1:], 2):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise InputError("%s:%d cannot be parsed" % (path, number))
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            name, sep, value = item.partition("\x02")
            if not sep:
                raise InputError("%s:%d has a field without a value" % (path, number))
            fields[name] = value
        page = fields.get("page", "")
        kind = fields.get("t") or page.split("/", 1)[0].replace("v_", "")
        if "f" not in fields or "l" not in fields or not kind:
            raise InputError("%s:%d lacks file, line or type" % (path, number))
        key = (fields["f"], int(fields["l"]), int(fields.get("n", "0")), kind,
               fields.get("o", ""), fields.get("h", ""), fields.get("S", ""))
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def span_lines(spec, line):
    """Expands Verilator's statement line list ("12,14-16") into a set."""
    if not spec:
        return {line}
    result = set()
    for part in spec.split(","):
        first, _, last = part.partition("-")
        result.update(range(int(first), int(last or first) + 1))
    return result


def fold(points):
    """Sums the instances of each source point."""
    code = {}
    for (fname, line, column, kind, comment, _hier, spec), count in points.items():
        key = (fname, line, column, kind, comment, spec)
        code[key] = code.get(key, 0) + count
    return code


# exclusions

def read_exclusions(rtl_files):
    rules = []
    if not os.path.exists(EXCLUSIONS):
        raise InputError("%s is missing" % os.path.relpath(EXCLUSIONS, ROOT))
    for number, raw in enumerate(open(EXCLUSIONS), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        where = "%s:%d" % (os.path.relpath(EXCLUSIONS, ROOT), number)
        if len(fields) < 3 or not fields[2].strip():
            raise InputError("%s needs file, line or range, and a reason" % where)
        fname, span, reason = fields
        if fname not in rtl_files:
            raise InputError("%s names %s, which is not an RTL file" % (where, fname))
        match = re.match(r"^(\d+)(?:-(\d+))?$", span)
        if not match:
            raise InputError("%s has a bad line range %s" % (where, span))
        first, last = int(match.group(1)), int(match.group(2) or match.group(1))
        if last < first:
            raise InputError("%s has a reversed range %s" % (where, span))
        rules.append((fname, first, last, reason.strip(), where))
    return rules


def excluded(rules, fname, line):
    return any(f == fname and first <= line <= last for f, first, last, _r, _w in rules)


# figures

def measure(code, rules, rtl_files):
    """Returns per-file line and branch tallies and the missed points."""
    stats = {}
    for fname in rtl_files:
        stats[fname] = {"lines": {}, "branch": [0, 0], "missed": [], "excluded": 0}
    for (fname, line, column, kind, comment, spec), count in code.items():
        if fname not in stats or kind not in ("line", "branch"):
            continue
        entry = stats[fname]
        if excluded(rules, fname, line):
            entry["excluded"] += 1
            continue
        # A line is covered when any block or arm on it ran, as in the annotated sources. The
        # annotation puts a point on its own line as well as on its statement lines, so the else
        # arm of an "end else if" counts on the line of that condition.
        for number in span_lines(spec, line) | {line}:
            if not excluded(rules, fname, number):
                entry["lines"][number] = entry["lines"].get(number, False) or count > 0
        # every point but a block entry is one arm of a decision (if, else if chains, ?:, case)
        if comment != "block":
            entry["branch"][1] += 1
            if count > 0:
                entry["branch"][0] += 1
        if count == 0:
            entry["missed"].append((line, kind, comment, span_lines(spec, line)))
    return stats


def check_annotation(stats, annotate):
    """Compares the per-line verdicts with verilator_coverage's annotated sources."""
    problems = []
    for fname, entry in stats.items():
        if not entry["lines"]:
            continue
        path = os.path.join(annotate, os.path.basename(fname))
        if not os.path.exists(path):
            problems.append("%s has points but no annotated source" % fname)
            continue
        marks = {}
        # the annotated copy carries one title line ahead of the source
        for number, text in enumerate(open(path, errors="replace").read().splitlines()[1:], 1):
            head = text[:7]
            if head.startswith("%"):
                marks[number] = False
            elif re.match(r"^[ ~]\d{6}$", head):
                marks[number] = True
        if marks != entry["lines"]:
            differ = sorted(n for n in set(marks) | set(entry["lines"])
                            if marks.get(n) != entry["lines"].get(n))
            problems.append("%s disagrees with its annotated source at lines %s"
                            % (fname, ",".join(str(n) for n in differ[:8])))
    return problems


def check_sources(build_dir, units):
    """Fails when a project source changed after the testbench that used it was built."""
    problems = []
    for unit in units:
        listing = glob.glob(os.path.join(build_dir, "obj_tb_" + unit, "*__verFiles.dat"))
        if not listing:
            problems.append("testbench %s has no Verilator file list in its build folder" % unit)
            continue
        for line in open(listing[0]):
            # size, inode, change time, modification time, hash, path
            match = re.match(r'^S\s+(\d+)\s+\d+\s+\d+\s+\d+\s+(\d+)\s+(\d+)\s+"[^"]*"\s+"([^"]+)"', line)
            if not match or os.path.isabs(match.group(4)):
                continue
            path = os.path.join(ROOT, match.group(4))
            try:
                info = os.stat(path)
            except OSError:
                problems.append("%s, used by testbench %s, is gone" % (match.group(4), unit))
                continue
            built = (int(match.group(1)), int(match.group(2)), int(match.group(3)))
            now = (info.st_size, int(info.st_mtime_ns // 10**9), int(info.st_mtime_ns % 10**9))
            if built != now:
                problems.append("%s changed after testbench %s was built (run make test again)"
                                % (match.group(4), unit))
    return problems


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def line_tally(entry):
    covered = sum(1 for value in entry["lines"].values() if value)
    return covered, len(entry["lines"])


def gaps(entry, source):
    """Groups missed points into blocks of adjacent source lines, most missed points first."""
    spans = sorted((min({line} | lines), max({line} | lines), "%s@%d" % (comment or kind, line))
                   for line, kind, comment, lines in entry["missed"])
    blocks = []
    for first, last, arm in spans:
        if blocks and first <= blocks[-1][1] + 1:
            blocks[-1][1] = max(blocks[-1][1], last)
            blocks[-1][2].append(arm)
        else:
            blocks.append([first, last, [arm]])
    result = []
    for first, last, arms in blocks:
        text = source[first - 1].strip() if first - 1 < len(source) else ""
        result.append((len(arms), first, last, arms, text))
    result.sort(key=lambda item: (-item[0], -(item[2] - item[1]), item[1]))
    return result


# cover properties

def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda m: re.sub(r"[^\n]", " ", m.group(0)), text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def read_cover_points():
    points = []
    files = sorted(glob.glob(os.path.join(CHECKERS, "*.sv")))
    if not files:
        raise InputError("no checker files in dv/checkers")
    for path in files:
        text = strip_comments(open(path).read())
        if not re.search(r"^\s*bind\s+\w+", text, re.M):
            continue
        for match in re.finditer(r"(?:\b(\w+)\s*:\s*)?\b(cover)\s+property\b", text):
            line = text.count("\n", 0, match.start(2)) + 1
            points.append((os.path.relpath(path, ROOT), line, match.group(1) or ""))
    return points


# runs

def collect_runs(run_root):
    known = run_tests.read_known()
    passed, failed = [], []
    for unit, name, seed, extra in run_tests.read_tests([]):
        run_dir = os.path.join(run_root, "run", unit, "%s_%s" % (name, seed))
        tag = "%s/%s seed=%s" % (unit, name, seed)
        log = os.path.join(run_dir, "sim.log")
        if not os.path.exists(log):
            failed.append((tag, "no simulation log (testbench did not build or run was cut off)",
                           (unit, name, seed) in known))
            continue
        text = open(log, errors="replace").read()
        closing = [l for l in text.splitlines() if l.startswith("RESULT ")]
        ok = re.findall(r"^RESULT (PASS|FAIL) .*$", text, re.M) == ["PASS"]
        if ok and "model" in extra:
            model = os.path.join(run_dir, "model.log")
            mlines = [l for l in open(model, errors="replace").read().splitlines()
                      if l.startswith("RESULT ")] if os.path.exists(model) else []
            ok = bool(mlines) and mlines[-1].startswith("RESULT PASS")
            if not ok:
                closing = ["model: " + (mlines[-1] if mlines else "no RESULT line")]
        if not ok:
            failed.append((tag, closing[-1] if closing else "no RESULT line", (unit, name, seed) in known))
            continue
        dat = os.path.join(run_dir, "coverage.dat")
        if not os.path.exists(dat):
            raise InputError("%s passed but wrote no coverage.dat" % tag)
        passed.append((unit, tag, dat))
    return passed, failed


def merge_with_verilator(out_dir, dats):
    merged = os.path.join(out_dir, "merged.dat")
    cmd = ["verilator_coverage", "--write", merged] + dats
    proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if proc.returncode != 0 or not os.path.exists(merged):
        raise InputError("verilator_coverage --write failed: %s" % (proc.stdout + proc.stderr).strip())
    annotate = os.path.join(out_dir, "annotate")
    shutil.rmtree(annotate, ignore_errors=True)
    proc = subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-all",
                           "--annotate-min", "1", merged],
                          cwd=ROOT, capture_output=True, text=True)
    if proc.returncode != 0:
        raise InputError("verilator_coverage --annotate failed: %s" % (proc.stdout + proc.stderr).strip())
    return merged, annotate


# report

def report(run_root, out_dir, out):
    rtl_files = sorted(os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, "rtl", "*.v")))
    if not rtl_files:
        raise InputError("no RTL files under rtl/")
    rules = read_exclusions(rtl_files)
    cover_points = read_cover_points()
    passed, failed = collect_runs(run_root)
    if not passed:
        raise InputError("no passing run with coverage data under %s (run make test first)"
                         % os.path.relpath(run_root, ROOT))

    merged, annotate = merge_with_verilator(out_dir, [d for _u, _t, d in passed])
    code = fold(parse_dat(merged))

    # the same merge done here must agree with the tool's
    per_unit = {}
    summed = {}
    for unit, _tag, dat in passed:
        folded = fold(parse_dat(dat))
        bucket = per_unit.setdefault(unit, {})
        for key, count in folded.items():
            bucket[key] = bucket.get(key, 0) + count
            summed[key] = summed.get(key, 0) + count
    if summed != code:
        raise InputError("merged.dat disagrees with the sum of the run data files")

    failures = check_sources(run_root, sorted(per_unit))
    failures += check_annotation(measure(code, [], rtl_files), annotate)
    stats = measure(code, rules, rtl_files)

    # exclusions must name points that exist and never ran
    for fname, first, last, reason, where in rules:
        hits = [(k, c) for k, c in code.items() if k[0] == fname and first <= k[1] <= last
                and k[3] in ("line", "branch")]
        if not hits:
            failures.append("%s excludes %s:%d-%d, where no coverage point lies" % (where, fname, first, last))
        elif any(c > 0 for _k, c in hits):
            failures.append("%s excludes %s:%d-%d, which was reached" % (where, fname, first, last))

    out("Coverage of rtl/*.v from %d passing runs (merged data: %s, annotated sources: %s)"
        % (len(passed), os.path.relpath(merged, ROOT), os.path.relpath(annotate, ROOT)))
    out("")
    header = "%-36s %15s %8s %15s %8s %5s" % ("file", "lines", "%", "branches", "%", "excl")
    out(header)
    out("-" * len(header))
    line_hit = line_all = branch_hit = branch_all = 0
    for fname in rtl_files:
        entry = stats[fname]
        lh, la = line_tally(entry)
        bh, ba = entry["branch"]
        line_hit += lh
        line_all += la
        branch_hit += bh
        branch_all += ba
        if la == 0 and ba == 0:
            out("%-36s %15s %8s %15s %8s %5d  no procedural code" % (fname, "-", "-", "-", "-", entry["excluded"]))
            continue
        flag = ""
        if percent(lh, la) < GOAL or percent(bh, ba) < GOAL:
            flag = "  below %.0f%%" % GOAL
        out("%-36s %7d / %5d %7.1f%% %7d / %5d %7.1f%% %5d%s"
            % (fname, lh, la, percent(lh, la), bh, ba, percent(bh, ba), entry["excluded"], flag))
    out("-" * len(header))
    total_line = percent(line_hit, line_all)
    total_branch = percent(branch_hit, branch_all)
    out("%-36s %7d / %5d %7.1f%% %7d / %5d %7.1f%%"
        % ("total", line_hit, line_all, total_line, branch_hit, branch_all, total_branch))
    out("")

    # each unit's own testbench on the files it compiles
    out("By testbench (its own runs, RTL files it compiles)")
    out("%-14s %5s %15s %8s %15s %8s" % ("testbench", "runs", "lines", "%", "branches", "%"))
    for unit in sorted(per_unit):
        unit_stats = measure(per_unit[unit], rules, rtl_files)
        lh = la = bh = ba = 0
        for entry in unit_stats.values():
            h, a = line_tally(entry)
            lh, la = lh + h, la + a
            bh, ba = bh + entry["branch"][0], ba + entry["branch"][1]
        runs = sum(1 for u, _t, _d in passed if u == unit)
        out("%-14s %5d %7d / %5d %7.1f%% %7d / %5d %7.1f%%"
            % (unit, runs, lh, la, percent(lh, la), bh, ba, percent(bh, ba)))
    out("")

    if rules:
        out("Exclusions")
        for fname, first, last, reason, _where in rules:
            out("  %s:%s  %s" % (fname, first if first == last else "%d-%d" % (first, last), reason))
        out("")

    out("Cover properties in bound checkers")
    covers_hit = 0
    if not cover_points:
        out("  none found")
        failures.append("the bound checkers hold no cover property, so no cover point can be shown hit")
    for fname, line, label in cover_points:
        instances = [(k, c) for k, c in code.items() if k[0] == fname and k[1] == line and k[3] == "user"]
        count = sum(c for _k, c in instances)
        name = label or "(unnamed)"
        if not instances:
            state = "NOT BUILT"
            failures.append("cover point %s:%d %s is in no testbench build" % (fname, line, name))
        elif count == 0:
            state = "MISSED"
            failures.append("cover point %s:%d %s was never hit" % (fname, line, name))
        else:
            state = "hit"
            covers_hit += 1
        out("  %-9s %10d  %s:%d %s" % (state, count, fname, line, name))
    out("")

    if failed:
        out("Runs that did not pass (their coverage is not counted)")
        for tag, detail, is_known in sorted(failed):
            out("  %s%s  %s" % (tag, " [known]" if is_known else "", detail))
            if not is_known:
                failures.append("run %s did not pass, so its coverage is missing" % tag)
        out("")

    out("Uncovered blocks (largest %d per file)" % GAPS_PER_FILE)
    for fname in rtl_files:
        entry = stats[fname]
        source = open(os.path.join(ROOT, fname), errors="replace").read().splitlines()
        blocks = gaps(entry, source)
        if not blocks:
            continue
        out("  %s (%d blocks)" % (fname, len(blocks)))
        for size, first, last, arms, text in blocks[:GAPS_PER_FILE]:
            span = "%d" % first if first == last else "%d-%d" % (first, last)
            out("    %-9s %-60s %s" % (span, text[:60], ",".join(arms)))
    out("")

    # checks: the two figures and every cover point; anything else listed is one failure each
    checks_passed = covers_hit + (total_line >= GOAL) + (total_branch >= GOAL)
    if total_line < GOAL:
        failures.append("line coverage %.1f%% is below %.0f%%" % (total_line, GOAL))
    if total_branch < GOAL:
        failures.append("branch coverage %.1f%% is below %.0f%%" % (total_branch, GOAL))
    for message in failures:
        out("FAIL " + message)
    out("COVERAGE %s lines %.1f%% branches %.1f%%"
        % ("PASS" if not failures else "FAIL", total_line, total_branch))
    return checks_passed, len(failures)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", help="build folder of the make test run to read")
    parser.add_argument("--out", required=True, help="folder for the merged data, annotated sources and report")
    args = parser.parse_args()
    run_root = os.path.abspath(args.runs)
    out_dir = os.path.abspath(args.out)
    os.makedirs(out_dir, exist_ok=True)
    lines = []

    def out(text):
        lines.append(text)
        print(text, flush=True)

    if not os.path.isdir(os.path.join(run_root, "run")):
        out("FAIL no test runs under %s (run make test first)" % args.runs)
        passed, failed = 0, 1
    else:
        try:
            passed, failed = report(run_root, out_dir, out)
        except (InputError, ValueError) as err:
            out("FAIL %s" % err)
            passed, failed = 0, 1
    out("%d passed, %d failed" % (passed, failed))
    with open(os.path.join(out_dir, "coverage_report.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
