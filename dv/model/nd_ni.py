"""Network interface read-out: every capture predicted from the port logs, every logged access checked."""

import bisect
import os
import re

import nd_model as m

LOG_NAME = "ni.log"
DEFS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "include", "nd_defs.vh")

NUM_PORTS = 16
NUM_ENTRIES = m.NUM_OUTSTANDING + m.TABLE_SPARE
NUM_IDS = 64
REG_PORT = 0x1000
PORT_STRIDE = 0x200

# Cycles of the read-out, for an APB transfer whose PREADY cycle is k: the request is on the
# register bus in r = k - 3, the capture is taken in C = r + 1 and shows the handshakes up to C - 2.
REQUEST_DELAY = -3
CAPTURE_DELAY = 1
TABLE_LAG = 2
# NI_CHANGE advances in the second cycle after a handshake, and once per functional reset at
# edge 2 (log fall + 3) or, for a late clocked net, edge 3.
CHANGE_LAG = 2
FN_CHANGE_AT = (3, 4)
# Slack around a debug reset release for the first handshake that the cleared count sees again.
CHANGE_RESTART = (0, 1, 2)
# A cycle this close to a stop, continue or enable change may fall either way.
EDGE_SLACK = 1
# A capture through the TAP window is exact only while the port holds one state in its window.
TAP_WINDOW_STATES = 1

FULL = m.MASK32
NAMES = ("INDEX", "CHANGE", "CAP_CHANGE", "ENT_CTRL", "ENT_ADDR", "ENT_ISSUE_LO", "ENT_ISSUE_HI", "ENT_LINKS",
         "SUM_OPEN", "SUM_UNTR", "SUM_HEADS", "AW_CTRL", "AW_ADDR", "AR_CTRL", "AR_ADDR", "W_CTRL", "W_DATA_LO",
         "W_DATA_HI")
ENTRY_NAMES = ("ENT_CTRL", "ENT_ADDR", "ENT_ISSUE_LO", "ENT_ISSUE_HI", "ENT_LINKS")


def read_offsets(path=DEFS):
    """Offsets of the NI_* registers, as the shared definitions give them."""
    with open(path) as handle:
        text = handle.read()
    found = {name: int(value, 16) for name, value in
             re.findall(r"localparam\s+\[15:0\]\s+ND_REG_NI_(\w+)\s*=\s*16'h([0-9A-Fa-f]+)\s*;", text)}
    missing = [name for name in NAMES if name not in found]
    if missing:
        raise ValueError("%s gives no offset for NI_%s" % (path, ", NI_".join(missing)))
    return {name: found[name] for name in NAMES}


OFFSET = read_offsets()
NAME_OF = {offset: name for name, offset in OFFSET.items()}


def is_readout(offset):
    return offset in NAME_OF


def decode(addr):
    """(port, register name) of a read-out address, or None."""
    if not REG_PORT <= addr < REG_PORT + NUM_PORTS * PORT_STRIDE:
        return None
    name = NAME_OF.get((addr - REG_PORT) % PORT_STRIDE)
    return None if name is None else ((addr - REG_PORT) // PORT_STRIDE, name)


class Unparsable(Exception):
    pass


# field layouts

def ctrl_word(view):
    return (1 | int(view.write) << 1 | int(view.old) << 2 | int(view.data_done) << 3 | (view.prot & 7) << 4
            | (view.burst & 3) << 8 | (view.size & 7) << 12 | (view.ident & 0x3F) << 16 | (view.length & 0xFF) << 24)


def command_word(valid, wait, cmd):
    word = int(valid) | int(wait) << 1
    if valid:
        word |= (cmd["prot"] & 7) << 4 | (cmd["burst"] & 3) << 8 | (cmd["size"] & 7) << 12
        word |= (cmd["id"] & 0x3F) << 16 | (cmd["len"] & 0xFF) << 24
    return word


def secure(prot):
    return not (prot >> 1) & 1


# port state at one capture

class View:
    """A tracked transaction as the table holds it."""

    def __init__(self, txn, time_of):
        self.seq = txn.seq
        self.write = txn.write
        self.ident = txn.ident
        self.addr = txn.addr
        self.length = txn.length
        self.size = txn.size
        self.burst = txn.burst
        self.prot = txn.prot
        self.issue = time_of(txn.issue) & m.TIME_MASK
        self.old = bool(txn.stale)
        self.beats = len(txn.beats) & 0xFF
        self.data_done = bool(txn.write and txn.w_done)
        self.cycle = txn.issue

    def describe(self):
        return "%s id=%x addr=%08x len=%d issue=%d beats=%d%s%s (command in cycle %d)" % (
            "W" if self.write else "R", self.ident, self.addr, self.length, self.issue, self.beats,
            " done" if self.data_done else "", " old" if self.old else "", self.cycle)


class Snap:
    """Table, lists and counts of one port after the handshakes up to some cycle."""

    def __init__(self, version, model, time_of):
        self.version = version
        self.tracked = {}
        self.next_id = {}
        self.next_w = {}
        self.rd_head = {}
        self.wr_head = {}
        last = {}
        for txn in model.writes + model.reads:
            if txn.tracked is not True:
                continue
            view = View(txn, time_of)
            self.tracked[view.seq] = view
            key = (view.write, view.ident)
            if key in last:
                self.next_id[last[key]] = view.seq
            else:
                (self.wr_head if view.write else self.rd_head)[view.ident] = view.seq
            last[key] = view.seq
        owing = [t for t in model.writes if not t.w_done]
        order = [t.seq for t in owing if t.tracked is True]
        for older, younger in zip(order, order[1:]):
            self.next_w[older] = younger
        self.w_order = set(order)
        self.w_head = order[0] if order else None
        # the owner of the next W beat is known to be non-secure
        self.owner_nonsecure = bool(owing) and owing[0].tracked is True and not secure(owing[0].prot)
        self.reads = sum(1 for v in self.tracked.values() if not v.write)
        self.writes = sum(1 for v in self.tracked.values() if v.write)
        self.untracked = sum(1 for t in model.writes + model.reads if t.tracked is False)
        self.early_beats = sum(burst["held"] for burst in model.early)

    def open_word(self):
        return (self.reads & 0x3F) | (self.writes & 0x3F) << 8 | (self.early_beats & 0x1FF) << 16

    def untracked_word(self):
        return min(self.untracked, 0xFFF)


class QuietEnv:
    """No filter and debug off: the port models only track."""

    def filters(self, port, cycle=None):
        return [m.FilterConfig() for _ in range(m.NUM_FILTERS)]

    def dbg_en(self, cycle=None):
        return False

    def sec_en(self, cycle=None):
        return False

    def stats(self, port, cycle=None):
        return False, 0, 0, 0


class Replay:
    """Tracking of every port replayed from ports.log, with snapshots after requested cycles."""

    PORT_ORDER = {"AW": 0, "AR": 1, "W": 2, "B": 3, "R": 4}

    def __init__(self, chk):
        self.chk = chk
        self.models = [m.PortModel(p, QuietEnv()) for p in range(NUM_PORTS)]
        self.version = [0] * NUM_PORTS
        self.handshakes = [[] for _ in range(NUM_PORTS)]
        self.handshake_set = [set() for _ in range(NUM_PORTS)]
        self.w_cycles = [set() for _ in range(NUM_PORTS)]
        self.snaps = [{} for _ in range(NUM_PORTS)]
        self.version_at = [{} for _ in range(NUM_PORTS)]

    def run(self, requests):
        """requests: (cycle, port) pairs, each a snapshot after every handshake up to that cycle."""
        chk = self.chk
        actions = []
        for order, fields in enumerate(chk.cmd_lines):
            if len(fields) >= 4 and fields[1] == "RST" and fields[2] in ("FN", "DBG"):
                actions.append((int(fields[0]), 0, 0, order, fields))
        for order, fields in enumerate(chk.port_lines):
            if fields[1] in ("snk", "top") or fields[2] not in self.PORT_ORDER:
                continue
            actions.append((int(fields[0]), 1, self.PORT_ORDER[fields[2]], order, fields))
        actions.sort(key=lambda a: a[:4])
        pending = sorted(set(requests))
        index = 0
        for cycle, kind, _, _, fields in actions:
            while index < len(pending) and pending[index][0] < cycle:
                self._snapshot(*pending[index])
                index += 1
            if kind == 0:
                self._reset(cycle, fields)
            else:
                self._event(cycle, fields)
        for item in pending[index:]:
            self._snapshot(*item)

    def _reset(self, cycle, fields):
        level = int(fields[3])
        if fields[2] == "FN" and level == 0:
            for model in self.models:
                model.on_fn_reset(cycle)
        elif fields[2] == "DBG":
            for model in self.models:
                if level == 0:
                    model.age_entries()
                else:
                    model.new_session(cycle)
        self.version = [v + 1 for v in self.version]

    def _event(self, cycle, fields):
        port = int(fields[1], 16)
        op = fields[2]
        values = [int(x, 16) for x in fields[3:]]
        model = self.models[port]
        if op == "AW":
            model.on_aw(cycle, *values[:6])
        elif op == "AR":
            model.on_ar(cycle, *values[:6])
        elif op == "W":
            model.on_w(cycle, values[0], values[1], values[2])
            self.w_cycles[port].add(cycle)
        elif op == "R":
            model.on_r(cycle, values[0], values[1], values[2], values[3])
        else:
            model.on_b(cycle, values[0], values[1])
        if cycle not in self.handshake_set[port]:
            self.handshakes[port].append(cycle)
            self.handshake_set[port].add(cycle)
        self.version[port] += 1

    def _snapshot(self, cycle, port):
        version = self.version[port]
        if version not in self.snaps[port]:
            self.snaps[port][version] = Snap(version, self.models[port], self.chk.time_of)
        self.version_at[port][cycle] = version

    def snap_at(self, port, cycle):
        return self.snaps[port][self.version_at[port][cycle]]


# logs

class Access:
    def __init__(self, cycle, via, write, addr, data, strb, err, lo, hi, line):
        self.cycle = cycle
        self.via = via
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.err = err
        self.lo = lo            # request cycles the access may have had
        self.hi = hi
        self.line = line
        self.port, self.name = decode(addr)
        self.pins = None

    def describe(self):
        return "%s %s NI_%s of port %d" % (self.via, "write" if self.write else "read", self.name, self.port)


def parse_hex(text):
    if not re.fullmatch(r"[0-9A-Fa-f]+", text):
        raise Unparsable(text)
    return int(text, 16)


def parse_dec(text):
    if not re.fullmatch(r"\d+", text):
        raise Unparsable(text)
    return int(text)


PIN_FIELDS = ("port", "capture", "aw_valid", "aw_ready", "aw_id", "aw_addr", "aw_len", "aw_size", "aw_burst",
              "aw_prot", "w_valid", "w_ready", "w_data", "w_strb", "w_last", "ar_valid", "ar_ready", "ar_id",
              "ar_addr", "ar_len", "ar_size", "ar_burst", "ar_prot", "pending")


def parse_log(path):
    """APB accesses and pin records of ni.log; raises Unparsable with the line."""
    accesses = []
    pins = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            try:
                cycle = parse_dec(fields[0])
                kind = fields[1] if len(fields) > 1 else ""
                if kind == "R" and len(fields) == 5:
                    addr, data, err = parse_hex(fields[2]), parse_hex(fields[3]), parse_dec(fields[4])
                    strb = 0
                elif kind == "W" and len(fields) == 6:
                    addr, data, strb, err = (parse_hex(fields[2]), parse_hex(fields[3]), parse_hex(fields[4]),
                                             parse_dec(fields[5]))
                elif kind == "UP" and len(fields) == 2 + len(PIN_FIELDS):
                    record = {"port": parse_hex(fields[2]), "capture": parse_dec(fields[3])}
                    for name, text in zip(PIN_FIELDS[2:], fields[4:]):
                        record[name] = parse_hex(text)
                    pins[(cycle, record["port"])] = record
                    continue
                else:
                    raise Unparsable(line)
                if decode(addr) is None or err > 1:
                    raise Unparsable(line)
            except Unparsable:
                raise Unparsable("%s line %d: %s" % (LOG_NAME, number, line.strip()))
            request = cycle + REQUEST_DELAY
            accesses.append(Access(cycle, "APB", kind == "W", addr, data, strb, err, request, request, line.strip()))
    return accesses, pins


def tap_accesses(cmd_lines):
    """Read-out accesses through the TAP window, with the span of cycles their requests may fall in."""
    out = []
    for index, fields in enumerate(cmd_lines):
        if fields[1] not in ("TAPR", "TAPW"):
            continue
        addr = int(fields[2], 16)
        if decode(addr) is None:
            continue
        status = int(fields[4])
        if status & 2:
            continue    # still busy, the scan did not collect it
        # the access was issued by the scan before the previous line was logged
        earlier = [int(f[0]) for f in cmd_lines[max(0, index - 2):index]]
        lo = min(earlier) if earlier else 0
        out.append(Access(int(fields[0]), "TAP", fields[1] == "TAPW", addr, int(fields[3], 16), 0xF, status & 1,
                          lo, int(fields[0]), " ".join(fields)))
    return out


# the check

class Capture:
    def __init__(self, access, entry, list_id):
        self.access = access
        self.port = access.port
        self.entry = entry
        self.list_id = list_id
        self.cycle = None       # capture cycle, when exact
        self.snap = None
        self.why = None         # what makes the capture undecidable
        self.change = set()
        self.pins = None
        self.entry_reads = []   # (name, data, sec choices, access)
        self.head_reads = []
        self.cands = None

    def label(self):
        where = "cycle %d" % self.cycle if self.cycle is not None else "%s access logged at %d" % (
            self.access.via, self.access.cycle)
        return "port %d capture of entry %d (list %x) at %s" % (self.port, self.entry, self.list_id, where)


class Readout:
    def __init__(self, chk, logdir):
        self.chk = chk
        self.logdir = logdir
        self.failures = []
        self.notes = []
        self.captures = []

    def fail(self, cycle, expected, seen):
        self.failures.append((cycle, expected, seen))

    def count(self, what, n=1):
        self.chk.count(what, n)

    # run-control state at a request cycle: True, False, or None near a change

    def _stopped(self, port, cycle):
        intervals = getattr(self.chk, "port_stop_intervals", None)
        if intervals is None:
            return None
        for start, end in intervals[port]:
            if start - EDGE_SLACK <= cycle <= start or end - EDGE_SLACK <= cycle <= end:
                return None
        return any(start <= cycle < end for start, end in intervals[port])

    @staticmethod
    def _level(changes, cycle, initial=False):
        if any(abs(cycle - when) <= EDGE_SLACK for when, _ in changes):
            return None
        state = initial
        for when, value in changes:
            if when > cycle:
                break
            state = value
        return state

    def answered(self, port, lo, hi):
        states = set()
        for cycle in range(lo, hi + 1):
            stopped = self._stopped(port, cycle)
            enabled = self._level(self.chk.dbg_changes, cycle)
            if stopped is False or enabled is False:
                states.add(False)
            elif stopped is None or enabled is None:
                states.add(None)
            else:
                states.add(True)
            if len(states) > 1 or None in states:
                return None
        return states.pop() if states else None

    def sec_choices(self, lo, hi):
        choices = set()
        for cycle in range(lo, hi + 1):
            level = self._level(self.chk.sec_changes, cycle)
            choices |= {True, False} if level is None else {level}
            if len(choices) == 2:
                break
        return choices

    # NI_CHANGE

    def change_values(self, port, cycle):
        """Values NI_CHANGE may hold in a cycle."""
        chk = self.chk
        start = None
        for fall, release, edge in chk.dbg_windows:
            if fall < cycle:
                start = (release, edge)
        if start is None:
            firsts = [0]
        elif start[0] is None:
            return {0}
        else:
            firsts = [start[0] + 1 + shift + int(start[1]) for shift in CHANGE_RESTART]
        falls = sorted(set(chk.fn_resets))
        values = set()
        cycles = self.replay.handshakes[port]
        for first in firsts:
            last = cycle - CHANGE_LAG
            count = bisect.bisect_right(cycles, last) - bisect.bisect_left(cycles, first)
            # a handshake in the cycle of the fall is flushed before it counts
            count -= sum(1 for fall in falls if first <= fall <= last and fall in self.replay.handshake_set[port])
            options = [0]
            for fall in falls:
                seen = [fall + lag <= cycle and fall + lag >= first + CHANGE_LAG for lag in FN_CHANGE_AT]
                options = [o + n for o in options for n in set(int(s) for s in seen)]
            values |= {(count + o) & FULL for o in options}
        return values

    # withheld requests

    def withheld(self, cap, name, sec):
        """(value, mask) pairs a withheld-request register may read with secure debug sec."""
        pins = cap.pins
        cycle = cap.cycle
        closed = any(fall + 2 <= cycle <= release + 2 for fall, release in self.chk.fn_releases)
        waits = [pins["pending"]]
        if any(fall + 2 <= cycle <= release + 3 for fall, release in self.chk.fn_releases):
            waits = [0]
        elif any(cycle == fall + 1 for fall, _ in self.chk.fn_releases):
            waits = [pins["pending"], 0, 7]
        out = []
        for wait in waits:
            if name in ("AW_CTRL", "AW_ADDR", "AR_CTRL", "AR_ADDR"):
                ch = name[:2].lower()
                valid = bool(pins[ch + "_valid"] and not pins[ch + "_ready"]) and not closed
                cmd = {key: pins["%s_%s" % (ch, key)] for key in ("id", "addr", "len", "size", "burst", "prot")}
                bit = 1 if ch == "aw" else 4
                if name.endswith("CTRL"):
                    out.append((command_word(valid, bool(wait & bit), cmd), FULL))
                else:
                    shown = valid and (sec or not secure(cmd["prot"]))
                    out.append((cmd["addr"] if shown else 0, FULL))
                continue
            valid = bool(pins["w_valid"] and not pins["w_ready"]) and not closed
            nonsecure = cap.snap.owner_nonsecure and (cap.cycle - 1) not in self.replay.w_cycles[cap.port]
            # NONSECURE belongs to the beat and reads zero with no beat withheld
            for flag in ([nonsecure] if valid else [False]):
                shown = valid and (sec or flag)
                if name == "W_CTRL":
                    word = int(valid) | (wait & 2) | int(flag) << 3
                    if valid:
                        word |= pins["w_last"] << 2
                    if shown:
                        word |= (pins["w_strb"] & 0xFF) << 8
                    out.append((word, FULL))
                elif name == "W_DATA_LO":
                    out.append((pins["w_data"] & FULL if shown else 0, FULL))
                else:
                    out.append((pins["w_data"] >> 32 if shown else 0, FULL))
        return out

    # loading

    def load(self):
        path = os.path.join(self.logdir, LOG_NAME)
        accesses, pins = parse_log(path)
        self.compare_command_log(accesses)
        for access in accesses:
            if access.write and access.name == "INDEX" and not access.err:
                access.pins = pins.get((access.cycle, access.port))
        self.accesses = accesses + tap_accesses(self.chk.cmd_lines)
        self.accesses.sort(key=lambda a: (a.cycle, a.via != "TAP"))

    def compare_command_log(self, accesses):
        """The pin logger and the bench's APB master must log the same read-out accesses."""
        ours = {}
        for a in accesses:
            ours.setdefault((a.cycle, a.write, a.addr), []).append((a.data, a.err))
        theirs = {}
        for fields in self.chk.cmd_lines:
            if fields[1] not in ("APBR", "APBW") or decode(int(fields[2], 16)) is None:
                continue
            write = fields[1] == "APBW"
            err = int(fields[6]) if write else int(fields[5])
            theirs.setdefault((int(fields[0]), write, int(fields[2], 16)), []).append((int(fields[3], 16), err))
        for key in sorted(set(ours) | set(theirs)):
            if sorted(ours.get(key, [])) != sorted(theirs.get(key, [])):
                self.fail(key[0], "%s %04x logged alike in cmds.log %s and %s %s" % (
                    "write" if key[1] else "read", key[2], theirs.get(key), LOG_NAME, ours.get(key)), "a difference")
                return
        self.count("read-out accesses logged on the pins", len(accesses))

    # replay

    def requests(self):
        out = []
        for access in self.accesses:
            if not access.write or access.name != "INDEX" or access.err:
                continue
            for request in range(access.lo, access.hi + 1):
                out.append((request + CAPTURE_DELAY - TABLE_LAG, access.port))
        return out

    # access by access

    def run(self):
        try:
            self.load()
        except (Unparsable, ValueError, IndexError) as error:
            self.fail(0, "a read-out log the model can parse", str(error))
            return
        if not self.accesses:
            if self.chk.name.startswith("ni_"):
                self.fail(0, "read-out accesses in %s" % LOG_NAME, "none")
            return
        if getattr(self.chk, "port_stop_intervals", None) is None:
            self.fail(0, "stop intervals of the ports to judge read-out accesses", "none")
            return
        self.replay = Replay(self.chk)
        self.replay.run(self.requests())
        resets = sorted(fall for fall, _, _ in self.chk.dbg_windows)
        for port in range(NUM_PORTS):
            mine = [a for a in self.accesses if a.port == port]
            if mine:
                self.run_port(port, mine, resets)
        for port in range(NUM_PORTS):
            self.resolve(port, [c for c in self.captures if c.port == port])
        self.chk.notes.extend(self.notes[:10])

    def run_port(self, port, accesses, resets):
        index = (0, 0)
        capture = None
        reset_at = 0
        for access in accesses:
            while reset_at < len(resets) and resets[reset_at] < access.cycle:
                index = (0, 0)
                capture = None
                reset_at += 1
            self.count("read-out accesses")
            expect = self.answered(port, access.lo, access.hi)
            if expect is not None and expect == bool(access.err):
                self.fail(access.cycle, "%s %s (request in %s)" % (
                    access.describe(), "answered" if expect else "refused with an error",
                    access.lo if access.lo == access.hi else "%d..%d" % (access.lo, access.hi)),
                    "error %d data %08x" % (access.err, access.data))
                return
            if expect is None:
                self.count("read-out accesses next to a run-control change")
            if access.err:
                self.count("read-out accesses refused")
                if not access.write and access.data != 0:
                    self.fail(access.cycle, "%s refused with zero data" % access.describe(), "%08x" % access.data)
                    return
                continue
            if access.write:
                if access.name == "INDEX":
                    mask = sum(0xFF << (8 * i) for i in range(4) if (access.strb >> i) & 1)
                    word = ((index[0] | index[1] << 8) & ~mask) | (access.data & mask)
                    index = (word & 0x3F, (word >> 8) & 0x3F)
                    capture = self.take(access, index)
                    self.captures.append(capture)
                continue
            if not self.read(access, index, capture):
                return

    def take(self, access, index):
        cap = Capture(access, index[0], index[1])
        port = access.port
        first = access.lo + CAPTURE_DELAY
        last = access.hi + CAPTURE_DELAY
        versions = {self.replay.version_at[port][c - TABLE_LAG] for c in range(first, last + 1)}
        for c in range(first, last + 1):
            cap.change |= self.change_values(port, c)
        if len(versions) > TAP_WINDOW_STATES:
            cap.why = "the port moved within the cycles the capture may have been taken in"
        else:
            cap.snap = self.replay.snap_at(port, first - TABLE_LAG)
        if access.via == "APB":
            cap.cycle = first
            cap.pins = access.pins
            if cap.pins is None:
                self.fail(access.cycle, "pins of the capture cycle in %s for %s" % (LOG_NAME, access.describe()),
                          "none")
            elif cap.pins["capture"] != first:
                self.fail(access.cycle, "pins of capture cycle %d" % first, "cycle %d" % cap.pins["capture"])
        self.count("read-out captures")
        return cap

    def read(self, access, index, cap):
        """Compares one answered read; entry and head reads wait for the table to be resolved."""
        name = access.name
        sec = self.sec_choices(access.lo, access.hi)
        if name == "INDEX":
            return self.compare(access, [(index[0] | index[1] << 8, FULL)])
        if name == "CHANGE":
            values = set()
            for request in range(access.lo, access.hi + 1):
                values |= self.change_values(access.port, request + 1)
            return self.compare(access, [(v, FULL) for v in values])
        if cap is None:
            return self.compare(access, [(0, FULL)])
        if cap.why is not None and (name != "CAP_CHANGE"):
            self.fail(access.cycle, "%s: %s decided" % (access.describe(), cap.label()), cap.why)
            return False
        if name == "CAP_CHANGE":
            return self.compare(access, [(v, FULL) for v in cap.change], cap)
        if name in ENTRY_NAMES:
            if cap.entry >= NUM_ENTRIES:
                return self.compare(access, [(0, FULL)], cap)
            cap.entry_reads.append((name, access.data, sec, access))
            return True
        if name == "SUM_HEADS":
            cap.head_reads.append((access.data, access))
            return True
        if name == "SUM_OPEN":
            return self.compare(access, [(cap.snap.open_word(), FULL)], cap)
        if name == "SUM_UNTR":
            return self.compare(access, [(cap.snap.untracked_word(), FULL)], cap)
        if cap.pins is None:
            self.fail(access.cycle, "%s: pins of %s" % (access.describe(), cap.label()),
                      "none, the capture came through the TAP window")
            return False
        options = []
        for choice in sec:
            options += self.withheld(cap, name, choice)
        return self.compare(access, options, cap)

    def compare(self, access, options, cap=None):
        self.count("read-out registers compared")
        if any((access.data & mask) == (value & mask) for value, mask in options):
            return True
        where = " (%s)" % cap.label() if cap is not None else ""
        self.fail(access.cycle, "%s = %s%s" % (access.describe(), " or ".join(
            "%08x" % v if mask == FULL else "%08x under %08x" % (v, mask) for v, mask in sorted(set(options))), where),
            "%08x" % access.data)
        return False

    # entries, links and heads

    def entry_options(self, cap, seq, name, sec):
        """(value, mask) of an entry register for the transaction seq of the capture's state."""
        view = cap.snap.tracked[seq]
        if name == "ENT_CTRL":
            return [(ctrl_word(view), FULL)]
        if name == "ENT_ADDR":
            return [(view.addr if choice or not secure(view.prot) else 0, FULL) for choice in sec]
        if name == "ENT_ISSUE_LO":
            return [(view.issue & FULL, FULL)]
        if name == "ENT_ISSUE_HI":
            return [(view.issue >> 32, FULL)]
        # the successors are compared once entries are resolved
        word = view.beats | int(seq in cap.snap.next_id) << 15 | int(seq in cap.snap.next_w) << 23
        return [(word, 0x8080FF)]

    def candidates(self, cap):
        reads = cap.entry_reads
        out = []
        if all(data == 0 for _, data, _, _ in reads):
            out.append(None)
        for seq in cap.snap.tracked:
            if all(any((data & mask) == (value & mask) for value, mask in self.entry_options(cap, seq, name, sec))
                   for name, data, sec, _ in reads):
                out.append(seq)
        return out

    def mismatch(self, cap):
        """The closest transaction to an entry that matched none, for the report."""
        reads = {name: data for name, data, _, _ in cap.entry_reads}
        ctrl = reads.get("ENT_CTRL", 0)
        near = [v for v in cap.snap.tracked.values() if v.write == bool(ctrl & 2) and v.ident == (ctrl >> 16) & 0x3F]
        seen = " ".join("%s=%08x" % (name, data) for name, data in sorted(reads.items()))
        if near:
            return "one of %s" % "; ".join(v.describe() for v in near[:4]), seen
        return "an open tracked transaction of %d (or all zero)" % len(cap.snap.tracked), seen

    def resolve(self, port, caps):
        caps = [c for c in caps if c.entry_reads and c.entry < NUM_ENTRIES]
        for cap in caps:
            cap.cands = self.candidates(cap)
            if not cap.cands:
                expected, seen = self.mismatch(cap)
                self.fail(cap.cycle or cap.access.cycle, "%s: %s" % (cap.label(), expected), seen)
                return
        bound = {}
        changed = True
        while changed:
            changed = False
            for cap in caps:
                held = [s for s in cap.snap.tracked if bound.get(s) == cap.entry]
                if len(held) > 1:
                    self.fail(cap.cycle or 0, "%s: one transaction per entry" % cap.label(),
                              "entry %d holds %d open transactions in earlier captures" % (cap.entry, len(held)))
                    return
                cands = [s for s in cap.cands if s is None or bound.get(s, cap.entry) == cap.entry]
                if held:
                    cands = [s for s in cands if s == held[0]]
                if not cands:
                    self.fail(cap.cycle or cap.access.cycle, "%s: %s" % (cap.label(), self.conflict(cap, held, bound)),
                              " ".join("%s=%08x" % (n, d) for n, d, _, _ in cap.entry_reads))
                    return
                if cands != cap.cands:
                    cap.cands = cands
                    changed = True
                if len(cands) == 1 and cands[0] is not None and cands[0] not in bound:
                    bound[cands[0]] = cap.entry
                    changed = True
        self.count("read-out entries resolved", sum(1 for c in caps if len(c.cands) == 1))
        if any(len(c.cands) > 1 for c in caps):
            self.notes.append("port %d: %d captured entries match more than one transaction" % (
                port, sum(1 for c in caps if len(c.cands) > 1)))
        if not self.tables(port, caps):
            return
        self.links(port, caps, bound)

    def conflict(self, cap, held, bound):
        if held:
            view = cap.snap.tracked[held[0]]
            return "entry %d still holding %s, as an earlier capture showed" % (cap.entry, view.describe())
        others = [s for s in cap.cands if s is not None and bound.get(s) not in (None, cap.entry)]
        if others:
            view = cap.snap.tracked[others[0]]
            return "%s, which another capture showed at entry %d" % (view.describe(), bound[others[0]])
        return "an entry consistent with the other captures"

    def tables(self, port, caps):
        """Each state's valid entries are distinct transactions, and a whole table is exactly the open set."""
        by_state = {}
        for cap in caps:
            by_state.setdefault(cap.snap.version, {}).setdefault(cap.entry, []).append(cap)
        for version, entries in by_state.items():
            snap = next(iter(entries.values()))[0].snap
            sets = {}
            for entry, group in entries.items():
                common = set(group[0].cands)
                for cap in group[1:]:
                    common &= set(cap.cands)
                if not common:
                    self.fail(group[-1].cycle or 0, "%s: the same contents as capture at %s" % (
                        group[-1].label(), group[0].cycle), "different contents with no handshake between")
                    return False
                sets[entry] = common
            must = {e: set(c) for e, c in sets.items() if None not in c}
            matched = match(must, set(snap.tracked))
            if len(matched) < len(must):
                cap = entries[min(must)][0]
                self.fail(cap.cycle or 0, "port %d: every valid entry a different open transaction" % port,
                          "%d valid entries for %d transactions in one state" % (len(must), len(matched)))
                return False
            if len(sets) == NUM_ENTRIES:
                self.count("read-out whole tables")
                if len(must) != len(snap.tracked) or len(matched) != len(snap.tracked):
                    missing = sorted(set(snap.tracked) - {s for c in sets.values() for s in c if s is not None})
                    cap = max((c for group in entries.values() for c in group), key=lambda c: c.cycle or 0)
                    self.fail(cap.cycle or 0, "port %d: %d valid entries, one per open tracked transaction%s" % (
                        port, len(snap.tracked), " (none for %s)" % snap.tracked[missing[0]].describe()
                        if missing else ""), "%d valid entries" % len(must))
                    return False
        return True

    def links(self, port, caps, bound):
        unresolved = 0
        for cap in caps:
            links = [data for name, data, _, _ in cap.entry_reads if name == "ENT_LINKS"]
            if not links or None in cap.cands:
                continue
            data = links[-1]
            fits = False
            for seq in cap.cands:
                ok = True
                for succ, valid_bit, lsb in ((cap.snap.next_id.get(seq), 15, 8), (cap.snap.next_w.get(seq), 23, 16)):
                    if succ is None:
                        continue
                    if succ not in bound:
                        unresolved += 1
                    elif (data >> lsb) & 0x3F != bound[succ]:
                        ok = False
                fits = fits or ok
            self.count("read-out links compared")
            if not fits:
                seq = cap.cands[0]
                want = []
                for succ, what in ((cap.snap.next_id.get(seq), "NEXT_ID"), (cap.snap.next_w.get(seq), "NEXT_W")):
                    if succ in bound:
                        want.append("%s %d (%s)" % (what, bound[succ], cap.snap.tracked[succ].describe()))
                self.fail(cap.cycle or 0, "%s: %s" % (cap.label(), ", ".join(want)), "ENT_LINKS %08x" % data)
                return
        for cap in [c for c in self.captures if c.port == port and c.head_reads]:
            if cap.why is not None:
                continue
            snap = cap.snap
            for data, access in cap.head_reads:
                word = 0
                mask = 1 << 7 | 1 << 15 | 1 << 23
                for seq, busy, lsb in ((snap.rd_head.get(cap.list_id), 7, 0), (snap.wr_head.get(cap.list_id), 15, 8),
                                       (snap.w_head, 23, 16)):
                    if seq is None:
                        continue
                    word |= 1 << busy
                    if seq in bound:
                        word |= bound[seq] << lsb
                        mask |= 0x3F << lsb
                    else:
                        unresolved += 1
                if not self.compare(access, [(word, mask)], cap):
                    return
        if unresolved:
            self.count("read-out links to entries never captured", unresolved)
            self.notes.append("port %d: %d successors or heads point at entries no capture showed" % (
                port, unresolved))


def match(edges, right):
    """Largest matching of left keys to right values along edges (left -> set of right)."""
    owner = {}

    def augment(left, seen):
        for value in edges[left]:
            if value not in right or value in seen:
                continue
            seen.add(value)
            if value not in owner or augment(owner[value], seen):
                owner[value] = left
                return True
        return False

    for left in sorted(edges):
        augment(left, set())
    return owner


def check(chk, failures, logdir):
    readout = Readout(chk, logdir)
    readout.run()
    failures.extend(readout.failures)
    return readout
