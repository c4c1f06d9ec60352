#!/usr/bin/env python3
"""Draws RTL lines for mutation testing and picks one fault per line (dv/mutants/mutants.tsv)."""

import argparse
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
RTL = os.path.join(ROOT, "rtl")
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
DEFAULT_BUILD = os.path.join(ROOT, "build", "mutants")
PER_CLASS = 15

HEADER = ("# Deliberate test bugs for mutation testing. Each row is applied to a copy of rtl/ "
          "in the build folder by dv/mutants/run.py, never to the product RTL.")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status"]

# File to unit testbench. Files that only the top-level testbench contains map to top.
UNIT_OF = [
    (r"nd_shell\.v", "shell"),
    (r"nd_port_monitor.*\.v", "monitor"),
    (r"nd_event_unit.*\.v", "event_unit"),
    (r"nd_trace_encoder.*\.v", "encoder"),
    (r"nd_trace_funnel\.v", "funnel"),
    (r"nd_trace_sink.*\.v", "sink"),
    (r"nd_ram_sp\.v", "sink"),
    (r"nd_trace_port.*\.v", "sink"),
    (r"nd_async_fifo\.v", "sink"),
    (r"nd_clk_buf\.v", "sink"),
    (r"nd_config_regs\.v", "regs"),
    (r"nd_port_regs\.v", "regs"),
    (r"nd_sync\.v", "regs"),
    (r"nd_rst_sync\.v", "regs"),
    (r"nd_tap\.v", "tap"),
    (r"nd_stop_network\.v", "stop_network"),
    (r"nd_trigger_sequencer\.v", "stop_network"),
    (r"nd_timestamp\.v", "top"),
    (r"nd_port_slice\.v", "top"),
    (r"nd_fabric_debug\.v", "top"),
]

DECL_START = re.compile(r"^\s*(\(\*.*\*\)\s*)?(input|output|inout|reg|integer|genvar|localparam|parameter|"
                        r"real|time|event|function|task|endfunction|endtask)\b")
WIRE_DECL = re.compile(r"^\s*(\(\*.*\*\)\s*)?wire\b")
SKIP_LINE = re.compile(r"^\s*(end|begin|else|end\s+else|end\s+else\s+begin|else\s+begin|endcase|endgenerate|"
                       r"generate|endmodule|default\s*:|default\s*:\s*begin|always\s*@.*|always\s+@.*|"
                       r"initial\b.*|`.*)\s*(begin)?\s*(:\s*\w+)?\s*$")
KEYWORDS = {"assign", "if", "else", "case", "casez", "casex", "for", "always", "begin", "end", "wire",
            "reg", "module", "generate", "default", "initial", "function", "return", "while"}
INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\b\s*(#\s*\(|[A-Za-z_]\w*\s*\()")
NBA_LHS = re.compile(r"^\s*(?:[A-Za-z_]\w*\s*:\s*)?(?:[A-Za-z_]\w*(?:\s*\[[^\]]*\])*|\{[^}]*\})\s*<=")
LHS = re.compile(r"^\s*(?:assign\s+|wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?(?:[A-Za-z_]\w*\s*:\s*)?"
                 r"([A-Za-z_]\w*)(?:\s*\[[^\]]*\])*\s*(?:<=|=(?!=))")
CONTROL_NAME = re.compile(r"(valid|vld|ready|rdy|enable|state|stall|busy|full|empty|stop|halt|step|req|gnt|"
                          r"grant|ack|start|done|sel|fire|hit|trig|irq|clear|clr|push|pop|flush|lock|match|"
                          r"more|last|sop|eop|idle|pend|toggle|active|owner|wait|kill|armed|running|"
                          r"(^|_)(en|ena|st|wr|rd|we|re|go|ok|err|run|arm|open)(_|$))", re.I)
DATA_NAME = re.compile(r"(count|cnt|data|addr)", re.I)
CONTROL_SYNTAX = re.compile(r"\b(if|case[zx]?|for)\s*\(|==|!=|&&|\|\||>=|(?<![<>=!])[<>](?![<>=])")


def unit_of(fname):
    for pattern, unit in UNIT_OF:
        if re.fullmatch(pattern, fname):
            return unit
    return None


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def depth_map(code, open_ch, close_ch):
    depth, out = 0, []
    for ch in code:
        if ch == close_ch:
            depth -= 1
        out.append(depth)
        if ch == open_ch:
            depth += 1
    return out


def outside_brackets(code, pos):
    return depth_map(code, "[", "]")[pos] == 0


def nba_end(code):
    m = NBA_LHS.match(code)
    return m.end() if m else 0


# Fixed ordered operator list. Each entry gives a name and a function that returns (start, end, new)
# for the first place on the line where it applies, or None.
def regex_op(pattern, repl, guard=None):
    rx = re.compile(pattern)

    def find(code):
        for m in rx.finditer(code):
            if guard is None or guard(code, m):
                return m.start(), m.end(), repl(m) if callable(repl) else repl
        return None
    return find


def after_nba(code, m):
    return m.start() >= nba_end(code)


def cmp_le(code, m):
    return m.start() >= nba_end(code)


def not_in_index(code, m):
    """Keeps an operator out of bit selects and replication counts, where it only changes a width."""
    if not outside_brackets(code, m.start()):
        return False
    depth = 0
    for pos in range(m.start() - 1, -1, -1):
        if code[pos] == ")":
            depth += 1
        elif code[pos] == "(":
            if depth == 0:
                close, level = pos, 0
                for close in range(pos, len(code)):
                    level += {"(": 1, ")": -1}.get(code[close], 0)
                    if level == 0:
                        break
                return not code[close + 1:].lstrip().startswith("{")
            depth -= 1
    return True


def bit_index(m):
    n = int(m.group(2))
    return "%s[%d]" % (m.group(1), n - 1 if n > 0 else 1)


def part_select(m):
    hi, lo = int(m.group(2)), int(m.group(3))
    step = -1 if lo > 0 else 1
    return "%s[%d:%d]" % (m.group(1), hi + step, lo + step)


OPERATORS = [
    ("eq", regex_op(r"==", "!=")),
    ("ne", regex_op(r"!=", "==")),
    ("land", regex_op(r"&&", "||")),
    ("lor", regex_op(r"\|\|", "&&")),
    ("and", regex_op(r"(?<![&~])&(?![&])", "|", not_in_index)),
    ("or", regex_op(r"(?<![|~])\|(?![|])", "&", not_in_index)),
    ("lt", regex_op(r"(?<![<])<(?![<=])", "<=", after_nba)),
    ("le", regex_op(r"(?<![<>=!])<=", "<", cmp_le)),
    ("gt", regex_op(r"(?<![>\-=])>(?![>=])", ">=")),
    ("ge", regex_op(r"(?<![>])>=", ">")),
    ("inc", regex_op(r"\+\s*(?:1|\d*'[bdh]0*1)\b", lambda m: m.group(0).replace("+", "-", 1), not_in_index)),
    ("dec", regex_op(r"(?<![\-])-\s*(?:1|\d*'[bdh]0*1)\b", lambda m: m.group(0).replace("-", "+", 1),
                     not_in_index)),
    ("not", regex_op(r"~(?![&|^])\s*", "")),
    ("lnot", regex_op(r"!(?!=)\s*", "")),
    ("one", regex_op(r"1'b1", "1'b0")),
    ("zero", regex_op(r"1'b0", "1'b1")),
    ("xor", regex_op(r"(?<![~])\^(?![~])", "|", not_in_index)),
    ("bit", regex_op(r"([A-Za-z_]\w*)\[(\d+)\]", bit_index)),
    ("part", regex_op(r"([A-Za-z_]\w*)\[(\d+):(\d+)\]", part_select)),
    ("mux", regex_op(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*(?=;)", lambda m: "? %s : %s" % (m.group(2), m.group(1)))),
]


def mutate(line):
    """Returns (operator, new line) for the first operator that applies, or None."""
    code = strip_comment(line)
    if '"' in code:
        return None
    for name, find in OPERATORS:
        hit = find(code)
        if hit:
            start, end, new = hit
            return name, line[:start] + new + line[end:]
    return None


def candidates():
    """Yields (file, line number, text, class) for every statement line a fault can be placed on."""
    for fname in sorted(os.listdir(RTL)):
        if not fname.endswith(".v") or unit_of(fname) is None:
            continue
        in_block = in_header = in_decl = in_inst = in_func = False
        lhs = None
        for num, raw in enumerate(open(os.path.join(RTL, fname)), 1):
            text = raw.rstrip("\n")
            if in_block:
                if "*/" in text:
                    in_block = False
                continue
            stripped = text.strip()
            if stripped.startswith("/*"):
                in_block = "*/" not in stripped
                continue
            code = strip_comment(text).strip()
            if not code:
                continue
            if in_header:
                in_header = not code.endswith(");")
                continue
            if re.match(r"module\b", code):
                in_header = not code.endswith(");")
                continue
            if re.match(r"function\b", code):
                in_func = True
            if in_func:
                in_func = not re.match(r"endfunction\b", code)
                continue
            if in_decl:
                in_decl = not code.endswith(";")
                continue
            if in_inst:
                in_inst = not code.endswith(");")
                continue
            if DECL_START.match(code) or (WIRE_DECL.match(code) and "=" not in code):
                in_decl = not code.endswith(";")
                continue
            inst = INSTANCE.match(code)
            if inst and inst.group(1) not in KEYWORDS:
                in_inst = not code.endswith(");")
                continue
            if SKIP_LINE.match(code):
                continue

            # Loop headers only unroll, and a changed bound indexes outside the array
            if re.match(r"for\s*\(", code):
                continue
            m = LHS.match(code)
            if m:
                lhs = m.group(1)
            named = lhs and CONTROL_NAME.search(lhs) and not DATA_NAME.search(lhs)
            cls = "control" if (CONTROL_SYNTAX.search(code) or named) else "data"
            if code.endswith(";"):
                lhs = None
            if mutate(text):
                yield fname, num, text, cls


def changed_lines(rev):
    """Lines of rtl/ added or changed since a git revision, as a set of (file, line number)."""
    out = subprocess.run(["git", "diff", "-U0", rev, "--", "rtl"], cwd=ROOT, capture_output=True, text=True,
                         check=True).stdout
    lines, fname = set(), None
    for text in out.splitlines():
        if text.startswith("+++ "):
            fname = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and fname:
            m = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))?", text)
            start, count = int(m.group(1)), int(m.group(2) or 1)
            lines.update((fname[len("rtl/"):], n) for n in range(start, start + count))
    return lines


def seed_file(path, round_no):
    """Writes the shuf random source for a draw round, derived from a fixed string."""
    data = bytearray()
    block = ("nd_fabric_debug mutants round %d" % round_no).encode()
    counter = 0
    while len(data) < 1 << 16:
        data += hashlib.sha256(block + counter.to_bytes(4, "big")).digest()
        counter += 1
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as f:
        f.write(bytes(data))


def shuf(keys, count, source):
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                         input="".join(k + "\n" for k in keys), capture_output=True, text=True, check=True)
    return out.stdout.split()


def read_table(path):
    rows = []
    if os.path.exists(path):
        for line in open(path):
            line = line.rstrip("\n")
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(path, rows):
    with open(path, "w") as f:
        f.write(HEADER + "\n")
        f.write("# Status: killed, survived, equivalent, waived, build-error, line-gone, timeout or pending. "
                "Rows marked build-error or line-gone are out of the count and are kept only as a record.\n")
        f.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            f.write("\t".join(row[c] for c in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=DEFAULT_BUILD)
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--add", type=int, nargs=2, metavar=("CONTROL", "DATA"),
                        help="later draw: add this many control and data rows to the existing table")
    parser.add_argument("--round", type=int,
                        help="draw round of a later draw, by default one past the random sources in --build")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--since", metavar="REV",
                        help="later draw: only lines added or changed in rtl/ since this git revision")
    args = parser.parse_args()

    cands = list(candidates())
    if args.since:
        changed = changed_lines(args.since)
        cands = [c for c in cands if (c[0], c[1]) in changed]
    if args.list:
        for fname, num, text, cls in cands:
            print("%s:%d\t%s\t%s" % (fname, num, cls, text.strip()))
        print("%d control, %d data" % (sum(c[3] == "control" for c in cands),
                                       sum(c[3] == "data" for c in cands)), file=sys.stderr)
        return 0

    rows = read_table(args.table)
    if rows and not args.add:
        print("%s exists; a later draw only adds rows (--add)" % args.table, file=sys.stderr)
        return 1
    if args.add:
        want = {"control": args.add[0], "data": args.add[1]}
        round_no = 2
        while os.path.exists(os.path.join(args.build, "seed_round%d.bin" % round_no)):
            round_no += 1
        if args.round:
            round_no = args.round
    else:
        want = {"control": PER_CLASS, "data": PER_CLASS}
        round_no = 1

    source = os.path.join(args.build, "seed_round%d.bin" % round_no)
    seed_file(source, round_no)
    # A line-gone row no longer holds the line it names, and new text may have taken that place
    taken = {(r["file"], r["line"]) for r in rows if r["status"] != "line-gone"}
    by_key = {"%s:%d" % (f, n): (f, n, t, c) for f, n, t, c in cands}
    next_id = 1 + max([int(r["id"][1:]) for r in rows] + [0])
    for cls in ("control", "data"):
        keys = sorted((k for k, v in by_key.items() if v[3] == cls and ("rtl/" + v[0], str(v[1])) not in taken),
                      key=lambda k: (k.split(":")[0], int(k.split(":")[1])))
        for key in shuf(keys, want[cls], source):
            fname, num, text, _ = by_key[key]
            _, new = mutate(text)
            rows.append({"id": "M%02d" % next_id, "unit": unit_of(fname), "file": "rtl/" + fname,
                         "line": str(num), "class": cls, "old": text.strip(), "new": new.strip(),
                         "test": "?", "status": "pending"})
            next_id += 1
    write_table(args.table, rows)
    print("draw round %d: %d rows in %s" % (round_no, len(rows), os.path.relpath(args.table, ROOT)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
