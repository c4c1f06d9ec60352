#!/usr/bin/env python3
"""Compare a top-level run's logs against the reference model."""

import argparse
import bisect
import heapq
import os
import sys
from dataclasses import dataclass, field

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import nd_model as m  # noqa: E402
import nd_records as r  # noqa: E402
import nd_loss  # noqa: E402
import nd_ni  # noqa: E402
import nd_ring  # noqa: E402
import nd_sequencer as seq  # noqa: E402
import nd_share  # noqa: E402
import nd_stop_raise  # noqa: E402
import nd_stream  # noqa: E402

NUM_PORTS = 16
NUM_CLUSTERS = 4

# Register blocks
REG_DBG_CTRL = 0x0008
REG_COMMIT = 0x0010
REG_RC_CMD = 0x0100
REG_RC_PORT_EN = 0x0104
REG_RC_SRC_EN = 0x010C
REG_RC_HALT_CTRL = 0x0110
REG_RC_STATUS = 0x0114
REG_RC_IRQ_STATUS = 0x0130
REG_RC_IRQ_EN = 0x0134
REG_TIME_LO = 0x0138
REG_RC_STOP_SRC = 0x0118
REG_RC_STOP_TIME_LO = 0x011C
REG_RC_STOP_TIME_HI = 0x0120
REG_RC_STOPPED = 0x0124
REG_FN_CTRL = 0x0210
REG_FN_LOSS = 0x0240
REG_FN_RECORDS = 0x0280
REG_SNK_RING_SIZE = 0x0414
REG_SEQ = 0x0500
REG_SEQ_END = 0x0600
REG_PORT = 0x1000
PORT_STRIDE = 0x200
PORT_RC = 0x000
PORT_TRACE = 0x008
PORT_HIST = 0x00C
PORT_UNTRACKED = 0x010
FLT_BASE = 0x040
FLT_STRIDE = 0x030
EV_CTRL = 0x100
EV_MATCH = 0x104
EV_CYCLES_LO = 0x114
EV_BUSY_LO = 0x11C
EV_RLAT = 0x124
EV_WLAT = 0x138
EV_CRC = 0x14C
EV_TRIG_STATUS = 0x150
EV_RHIST = 0x180
EV_WHIST = 0x1C0

BUFFER_WORDS = 4096
ID_VALUE = 0x4E440100

# Register timing, in log cycles, for an APB transfer whose PREADY cycle is k: the
# register bus request is in k - 3, a write acts on the inputs of k - 2, dbg_en
# follows DBG_CTRL in k - 1 and an RC_CMD stop blocks the shells from k.
REG_DELAY = -2
REG_BUS_DELAY = -3
DBG_EN_DELAY = -1
COMMIT_DELAY = -1
CMD_STOP_DELAY = 0
PIN_DBG_DELAY = 3      # dbgen and spiden reach dbg_en three cycles after the sampling edge
PIN_STOP_DELAY = 4     # halt and pin edges block two or three cycles after the merge
SNAPSHOT_CUT = 6       # a snapshot written in PREADY cycle k holds handshakes up to k - 6
CLEAR_CUT = 5          # a clear discards handshakes up to k - 5
MERGE_AFTER = 4        # a handshake's triggers and sequencer lines reach the merge four cycles later
FN_LOSS_AFTER = 3      # a functional reset's losses ride on records built after log fall + 3 (cycle 2)

# Timing the specification leaves open
COMMIT_DRAIN = 6       # cycles after a port's last activity before a commit can copy
LOSS_WINDOW = 4        # cycles of slack when placing untracked losses
READ_SETTLE = 8        # live counters are compared only this far from any match
SETTLE_LAG = 12        # event unit work runs this many cycles behind the replay


class Mismatch(Exception):
    def __init__(self, cycle, expected, seen, what=""):
        super().__init__("%s" % what)
        self.cycle = cycle
        self.expected = expected
        self.seen = seen
        self.what = what


@dataclass
class PortRegs:
    shadow: dict = field(default_factory=dict)
    active: dict = field(default_factory=dict)
    commit_at: int = -1
    gran: int = 0


class Env:
    """Register state as the model sees it, in cycle order."""

    def __init__(self):
        self.ports = [PortRegs() for _ in range(NUM_PORTS)]
        self.reset_regs()
        self.dbgen_pin = 1
        self.spiden_pin = 1
        self.cache = {}
        self.saved_filters = {}
        self.saved_before = -1

    def save_filters(self, cycle):
        """Keep the filters for event unit work of earlier cycles that settles after a debug reset."""
        self.saved_filters = {port: self.filters(port) for port in range(NUM_PORTS)}
        self.saved_before = cycle

    def reset_regs(self):
        for regs in self.ports:
            regs.shadow = {}
            regs.active = {}
            regs.commit_at = -1
            regs.gran = 0
        self.dbg_ctrl = 0
        self.rc_port_en = 0xFFFF
        self.rc_src_en = 0x3F
        self.ring_size = 12
        self.cache = {}

    def dbg_en(self, cycle=None):
        return bool(self.dbg_ctrl & 1) and bool(self.dbgen_pin)

    def sec_en(self, cycle=None):
        return self.dbg_en() and bool(self.dbg_ctrl & 2) and bool(self.spiden_pin)

    def _value(self, port, offset):
        return self.ports[port].active.get(offset, 0)

    def filters(self, port, cycle=None):
        if cycle is not None and cycle < self.saved_before and port in self.saved_filters:
            return self.saved_filters[port]
        if port in self.cache:
            return self.cache[port]
        trace = self._value(port, PORT_TRACE)
        out = []
        for f in range(m.NUM_FILTERS):
            base = FLT_BASE + FLT_STRIDE * f
            ctrl = self._value(port, base)
            cfg = m.FilterConfig(
                en=bool(ctrl & 1), addr_en=bool(ctrl & 2), data_en=bool(ctrl & 4),
                id_en=bool(ctrl & 8), dir_en=bool(ctrl & 16), prot_en=bool(ctrl & 32),
                dir_write=bool(ctrl & 64), prot_val=(ctrl >> 8) & 7, prot_mask=(ctrl >> 12) & 7,
                id_val=(ctrl >> 16) & 0x3F, id_mask=(ctrl >> 24) & 0x3F,
                addr_lo=self._value(port, base + 0x4), addr_hi=self._value(port, base + 0x8),
                data_val=self._value(port, base + 0xC) | (self._value(port, base + 0x10) << 32),
                data_mask=self._value(port, base + 0x14) | (self._value(port, base + 0x18) << 32),
                thresh=self._value(port, base + 0x1C), action=self._value(port, base + 0x20) & 0xF,
                trace_en=bool((trace >> f) & 1))
            out.append(cfg)
        self.cache[port] = out
        return out

    def trace_data(self, port):
        return bool((self._value(port, PORT_TRACE) >> 4) & 1)

    def stats(self, port, cycle=None):
        trace = self._value(port, PORT_TRACE)
        hist = self._value(port, PORT_HIST)
        return bool((trace >> 5) & 1), (trace >> 6) & 3, hist & 0xFFFF, (hist >> 16) & 0xF

    def write_port_reg(self, port, offset, data, mask=m.MASK32):
        regs = self.ports[port]
        if offset == PORT_RC:
            regs.gran = ((regs.gran & ~mask) | data) & 3
        elif offset in (PORT_TRACE, PORT_HIST) or FLT_BASE <= offset < FLT_BASE + 4 * FLT_STRIDE:
            if offset >= FLT_BASE and (offset - FLT_BASE) % FLT_STRIDE > 0x20:
                return
            regs.shadow[offset] = (regs.shadow.get(offset, 0) & ~mask) | data

    def commit(self, port):
        regs = self.ports[port]
        regs.active = dict(regs.shadow)
        regs.commit_at = -1
        self.cache.pop(port, None)


def parse_int(text):
    return int(text, 16)


def read_lines(path):
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


class Checker:
    def __init__(self, logdir, name):
        self.logdir = logdir
        self.name = name
        self.env = Env()
        self.ports = [m.PortModel(p, self.env) for p in range(NUM_PORTS)]
        self.events = [m.EventModel(p, self.env) for p in range(NUM_PORTS)]
        self.time_zero = 2          # log cycle with time 0 when the bench starts out of reset
        self.notes = []
        self.stop_requests = []     # (block cycle, source bit, kind) kind: stop/continue
        self.dbg_changes = []       # (cycle, enabled)
        self.sec_changes = []
        self.reads = []             # (cycle, addr, data, err)
        self.snapshots = [[] for _ in range(NUM_PORTS)]
        self.cleared = [0] * NUM_PORTS
        self.match_cycles = [[] for _ in range(NUM_PORTS)]
        self.fn_resets = []
        self.record_context = {}    # txn seq -> (sec_en, trace_data) at completion
        self.loss_events = [[] for _ in range(NUM_PORTS)]
        self.checked = {}
        self.expected_reads = {}
        self.last_cycle = 0
        self.seen_matches = [0] * NUM_PORTS
        self.port_en_changes = [(0, 0xFFFF)]
        self.gran_changes = [[(0, 0)] for _ in range(NUM_PORTS)]
        self.busy_cycle = [-1] * NUM_PORTS
        self.enable_changes = {}
        self.settle_queue = []

        self.halt_triggers = []
        self.raw_match_cycles = [[] for _ in range(NUM_PORTS)]
        self.dbg_reset_cycle = 0
        self.dbg_resets = []
        self.settle_seq = 0
        self.dbg_windows = []       # [fall, release or None, fall on an edge] per debug reset
        self.env.time_of = self.time_of
        self.commit_noted = {}
        self.fn_windows = []
        self.fn_releases = []
        self.seen_done = [0] * NUM_PORTS
        self.writes_seen = []

        self.seq_port_lines = {}    # merge cycle -> sequencer lines of the port filters
        self.seq_writes = []        # (log cycle, op, addr, data, strobe, error) to 0x0500-0x05FF
        self.trigger_actions = []   # (merge cycle, ACTION) of filter triggers that reach the merge
        self.irq_clears = []        # (cycle at whose end, RC_IRQ_STATUS bits) W1C
        self.trace_clears = []      # cycle at whose end RC_STATUS[4] is cleared
        self.stop_reads = []        # (read index, cycle, addr, first cycle after the last debug reset)
        self.seq_trace_fired = False

    def count(self, what, n=1):
        self.checked[what] = self.checked.get(what, 0) + n

    def time_of(self, cycle):
        """Global time of a log cycle.

        Time runs on through cycle 0 of a debug reset (log fall + 1), reads 0 from
        cycle 1 to cycle L+2 and 1 in cycle L+3 (log release + 4). A fall on an edge
        may leave one more running value in cycle 1, which is not modelled.
        """
        zero = 2
        for fall, release, _ in self.dbg_windows:
            if cycle <= fall + 1:
                break
            if release is None or cycle <= release + 3:
                return 0
            zero = release + 3
        return (cycle - zero) & m.TIME_MASK

    def reset_hold(self, fall):
        """Last log cycle in which shells, stop network and dbg_en still run on after a fall."""
        for start, _, edge in self.dbg_windows:
            if start == fall:
                return fall + 2 + int(edge)
        return None

    def shell_release(self, when):
        """First free cycle after dbg_en falls in cycle when, by a write or by a debug reset."""
        hold = self.reset_hold(when)
        return when + 1 if hold is None else hold + 1

    def network_enabled(self, cycle):
        """dbg_en as the clocked debug logic sees it: high up to cycle 0 of a debug reset."""
        if self.debug_enabled(cycle):
            return True
        for fall, _, edge in self.dbg_windows:
            if fall <= cycle <= fall + 1 + int(edge):
                return self.debug_enabled(fall - 1)
        return False

    def reset_drops(self, block_cycle):
        """Stop network pulses from before a fall end with the run-control reset at edge 2."""
        for fall, release, edge in self.dbg_windows:
            last = release + 3 if release is not None else 1 << 62
            if fall + 3 + int(edge) <= block_cycle <= last:
                return True
        return False

    # log replay

    def load(self):
        ports = read_lines(os.path.join(self.logdir, "ports.log"))
        cmds = read_lines(os.path.join(self.logdir, "cmds.log"))
        if ports is None or cmds is None:
            raise Mismatch(0, "ports.log and cmds.log", "missing in %s" % self.logdir, "logs")
        self.port_lines = ports
        self.cmd_lines = cmds
        trace = read_lines(os.path.join(self.logdir, "trace.log"))
        self.trace_present = trace is not None
        self.trace_via = {}
        for fields in trace or []:
            if len(fields) == 2:
                fields = ["APB"] + fields
            self.trace_via.setdefault(fields[0], []).append((parse_int(fields[1]), parse_int(fields[2])))
        via = "MEM" if "MEM" in self.trace_via else "APB" if "APB" in self.trace_via else "TAP"
        # the bench's log of every word the sink took, indexed from the clear without wrapping
        if "SNK" in self.trace_via:
            via = "SNK"
        self.trace_words = self.trace_via.get(via, [])
        self.trace_kind = via
        # an empty trace.log means the bench did not read the trace back
        self.trace_present = bool(self.trace_words)
        # words captured on the trace port stand for the trace whenever there are any
        self.port_stream = nd_stream.load(self.logdir, self.cmd_lines, self.trace_via)
        if self.port_stream is not None:
            self.trace_kind = "PORT"
            self.trace_words = self.port_stream.words
            self.trace_present = True

    def _cmd_cycle(self, fields):
        """Replay cycle of a cmds.log line: the cycle its effect starts."""
        cycle = int(fields[0])
        op = fields[1]
        if op in ("APBW", "TAPW"):
            addr = parse_int(fields[2])
            if addr == REG_DBG_CTRL:
                return cycle + DBG_EN_DELAY
            if addr == REG_COMMIT:
                return cycle + COMMIT_DELAY
            return cycle + REG_DELAY
        if op in ("DBGEN", "SPIDEN"):
            return cycle + PIN_DBG_DELAY
        return cycle

    def settle(self, key, order, action):
        """Queue work that must wait until no functional reset can take back its inputs."""
        self.settle_seq += 1
        heapq.heappush(self.settle_queue, (key, order, self.settle_seq, action))

    def _run_settled(self, upto):
        while self.settle_queue and self.settle_queue[0][0] <= upto:
            heapq.heappop(self.settle_queue)[3]()

    def run(self):
        self.load()
        actions = []
        for order, fields in enumerate(self.cmd_lines):
            if fields[1] in ("TEST", "MARK", "END"):
                continue
            actions.append((self._cmd_cycle(fields), 0, order, "cmd", fields))
        for order, fields in enumerate(self.port_lines):
            actions.append((int(fields[0]), 1, order, "port", fields))
        actions.sort(key=lambda a: (a[0], a[1], self._port_order(a), a[2]))
        cycle_now = None
        cycle_events = {}
        for cycle, _, _, kind, fields in actions:
            if cycle != cycle_now:
                if cycle_now is not None:
                    self._end_cycle(cycle_now, cycle_events)
                cycle_now = cycle
                cycle_events = {}
                self._run_settled(cycle - SETTLE_LAG)
                self._try_commits(cycle)
            self.last_cycle = cycle
            if kind == "cmd":
                self._command(int(fields[0]), cycle, fields)
            else:
                self._port_event(cycle, fields, cycle_events)
        if cycle_now is not None:
            self._end_cycle(cycle_now, cycle_events)
        self._run_settled(1 << 62)

    @staticmethod
    def _port_order(action):
        if action[3] != "port":
            return 0
        order = {"AW": 0, "AR": 1, "W": 2, "B": 3, "R": 4, "BLOCK": 5}
        return order.get(action[4][2], 6)

    def _try_commits(self, cycle):
        for p in range(NUM_PORTS):
            regs = self.env.ports[p]
            if regs.commit_at < 0 or regs.commit_at > cycle:
                continue
            port = self.ports[p]
            if not port.idle():
                continue
            gap = cycle - max(port.last_activity, regs.commit_at)
            if port.last_activity + COMMIT_DRAIN <= cycle:
                self.env.commit(p)
                self.notes.append("port %x commit applied by cycle %d" % (p, cycle))
            elif gap >= 2 and regs.commit_at not in self.commit_noted.setdefault(p, set()):
                self.commit_noted[p].add(regs.commit_at)
                self.notes.append("port %x idle gap of %d cycles at %d while a commit is pending, "
                                  "the copy point is uncertain" % (p, gap, cycle))

    def _set_dbg(self, cycle, value):
        before = self.env.dbg_en()
        before_sec = self.env.sec_en()
        value()
        after = self.env.dbg_en()
        if after != before:
            self.dbg_changes.append((cycle, after))
        if self.env.sec_en() != before_sec:
            self.sec_changes.append((cycle, self.env.sec_en()))

    def _command(self, cycle, at, fields):
        """cycle is the logged cycle, at the replay cycle of its effect."""
        op = fields[1]
        if op in ("APBW", "TAPW"):
            addr = parse_int(fields[2])
            data = parse_int(fields[3])
            if op == "APBW":
                strb, prot, err = parse_int(fields[4]), parse_int(fields[5]), int(fields[6])
            else:
                strb, prot, err = 0xF, 2, parse_int(fields[4])
            # the sequencer replay judges these itself, refused ones included
            if REG_SEQ <= addr < REG_SEQ_END:
                self.seq_writes.append((cycle, op, addr, data, strb, err))
                return
            if err:
                return
            mask = sum(0xFF << (8 * i) for i in range(4) if (strb >> i) & 1)
            secure = op == "APBW" and not (prot >> 1) & 1
            self.writes_seen.append((cycle, addr))
            self._reg_write(cycle, at, addr, data, mask, secure)
        elif op == "APBCUT":
            # a write the debug reset caught in flight, logged at its PREADY cycle had it completed
            addr, data = parse_int(fields[2]), parse_int(fields[3])
            if addr == REG_RC_CMD:
                for bit, kind in ((1, "stop"), (2, "continue"), (4, "step")):
                    if data & bit:
                        self._request(cycle + CMD_STOP_DELAY, 21, kind, None)
        elif op in ("APBR", "TAPR"):
            addr = parse_int(fields[2])
            data = parse_int(fields[3])
            err = int(fields[5]) if op == "APBR" else parse_int(fields[4])
            self.reads.append((cycle, op, addr, data, err))
            if op == "APBR":
                self._observe_read(cycle, addr)
        elif op == "RST":
            which, level = fields[2], int(fields[3])
            if which == "DBG":
                if level == 0:
                    self.dbg_windows.append([cycle, None, len(fields) > 4 and fields[4] == "edge"])
                    self._set_dbg(cycle, self._debug_reset)
                else:
                    self.time_zero = cycle + 3
                    for port in self.ports:
                        port.new_session(cycle)
                    if self.dbg_windows and self.dbg_windows[-1][1] is None:
                        self.dbg_windows[-1][1] = cycle
                    else:
                        self.dbg_windows.append([cycle, cycle, False])
            elif which == "FN":
                if level == 1:
                    self.fn_windows.append((self.fn_resets[-1] if self.fn_resets else 0, cycle + 2))
                    self.fn_releases.append((self.fn_resets[-1] if self.fn_resets else 0, cycle))
                if level == 0:
                    self.fn_resets.append(cycle)
                    for port in self.ports:
                        before = len(port.reset_lost)
                        port.on_fn_reset(cycle)
                        for c, txn in port.reset_lost[before:]:
                            self.loss_events[port.port].append((c, txn, True))
        elif op == "PIN":
            if int(fields[2]) == 1:
                self._request(cycle + PIN_STOP_DELAY, 20, "stop", 5)
        elif op == "HALT":
            cluster, level = int(fields[2]), int(fields[3])
            if level == 1:
                self._request(cycle + PIN_STOP_DELAY, 16 + cluster, "stop", 1 + cluster)
        elif op == "DBGEN":
            self._set_dbg(at, lambda v=int(fields[2]): setattr(self.env, "dbgen_pin", v))
        elif op == "SPIDEN":
            self._set_dbg(at, lambda v=int(fields[2]): setattr(self.env, "spiden_pin", v))

    def _request(self, block_cycle, bit, kind, enable_bit):
        """A stop network request from an enabled source; the enable is sampled when it fires."""
        if enable_bit is not None and not (self.env.rc_src_en >> enable_bit) & 1:
            return
        if not self.network_enabled(block_cycle - 2):
            return
        self.stop_requests.append((block_cycle, bit, kind, None))

    def port_enabled(self, port, cycle):
        value = 0xFFFF
        for when, mask in self.port_en_changes:
            if when > cycle:
                break
            value = mask
        return bool((value >> port) & 1)

    def debug_enabled(self, cycle):
        state = False
        for when, enabled in self.dbg_changes:
            if when > cycle:
                break
            state = enabled
        return state

    def _debug_reset(self):
        reset = self.last_cycle
        self.dbg_reset_cycle = reset
        self.dbg_resets.append(reset)
        self.env.save_filters(reset)
        self.env.reset_regs()
        # RC_PORT_EN keeps its value until edge 2
        self.port_en_changes.append((reset + 3, 0xFFFF))
        self.enable_changes.setdefault(REG_RC_IRQ_EN, []).append((reset + 3, 0))
        self.enable_changes.setdefault(REG_RC_HALT_CTRL, []).append((reset + 3, 0xF00))
        for changes in self.gran_changes:
            changes.append((reset, 0))
        for port in self.ports:
            port.on_dbg_reset(reset)
            port.age_entries()

        # The event unit work of earlier cycles is still queued, so the clear
        # waits in the same queue and runs before anything of the reset cycle.
        self.settle(reset, -1, lambda c=reset: self._clear_all(c))

    def _clear_all(self, cycle):
        for ev in self.events:
            ev.clear()
        self.cleared = [cycle] * NUM_PORTS

    def _reg_write(self, written, cycle, addr, data, mask, secure):
        """Apply a register write logged in cycle written, in the cycle it takes effect."""
        env = self.env
        data &= mask
        if addr == REG_DBG_CTRL:
            new = (env.dbg_ctrl & ~mask) | (data & 0x5)
            new = (new & ~2) | ((data & 2) if secure and mask & 2 else env.dbg_ctrl & 2)
            self._set_dbg(cycle, lambda: setattr(env, "dbg_ctrl", new))
        elif addr == REG_COMMIT:
            for p in range(NUM_PORTS):
                if (data >> p) & 1:
                    env.ports[p].commit_at = cycle
        elif addr == REG_RC_CMD:
            if data & 1:
                self._request(written + CMD_STOP_DELAY, 21, "stop", None)
            if data & 2:
                self._request(written + CMD_STOP_DELAY, 21, "continue", None)
            if data & 4:
                self._request(written + CMD_STOP_DELAY, 21, "step", None)
        elif addr == REG_RC_PORT_EN:
            env.rc_port_en = ((env.rc_port_en & ~mask) | data) & 0xFFFF
            self.port_en_changes.append((cycle, env.rc_port_en))
        elif addr in (REG_RC_IRQ_EN, REG_RC_HALT_CTRL):
            # HALT_ON_TRIG sits in bits 11:8, above HALT_ON_STOP
            changes = self.enable_changes.setdefault(addr, [])
            reset, used = (0, 0x7) if addr == REG_RC_IRQ_EN else (0xF00, 0xF0F)
            old = value_at(changes, cycle - 1, reset)
            changes.append((cycle, ((old & ~mask) | data) & used))
        elif addr == REG_RC_IRQ_STATUS:
            self.irq_clears.append((cycle - 1, data & 0x7))
        elif addr == REG_RC_STATUS:
            if data & 0x10:
                self.trace_clears.append(cycle - 1)
        elif addr == REG_RC_SRC_EN:
            env.rc_src_en = ((env.rc_src_en & ~mask) | data) & 0x3F
        elif addr == REG_SNK_RING_SIZE:
            env.ring_size = ((env.ring_size & ~mask) | data) & 0x1F
        elif addr >= REG_PORT:
            port = (addr - REG_PORT) // PORT_STRIDE
            offset = (addr - REG_PORT) % PORT_STRIDE
            if port >= NUM_PORTS:
                return
            if offset == EV_CTRL:
                if data & 1:
                    cut = written - SNAPSHOT_CUT
                    self.settle(cut, 1, lambda c=cut, p=port: self._snapshot(c, p))
                if data & 2:
                    cut = written - CLEAR_CUT
                    self.settle(cut, 2, lambda c=cut, p=port: self._clear(c, p))
            elif offset < EV_CTRL:
                env.write_port_reg(port, offset, data, mask)
                env.cache.pop(port, None)
                if offset == PORT_RC:
                    self.gran_changes[port].append((cycle, env.ports[port].gran))

    def _clear(self, cycle, port):
        self.events[port].clear()
        self.cleared[port] = cycle + 1

    def _snapshot(self, cycle, port):
        ev = self.events[port]
        snap = {EV_CRC: ev.crc}
        for base, stats in ((EV_RLAT, ev.read), (EV_WLAT, ev.write)):
            snap[base] = stats.minimum
            snap[base + 4] = stats.maximum
            snap[base + 8] = stats.total & m.MASK32
            snap[base + 12] = stats.total >> 32
            snap[base + 16] = stats.count
        for b in range(m.HIST_BINS):
            snap[EV_RHIST + 4 * b] = ev.read.hist[b]
            snap[EV_WHIST + 4 * b] = ev.write.hist[b]
        snap["uncertain"] = ev.uncertain
        snap["cycle"] = cycle
        snap["busy"] = ev.busy
        snap["cleared"] = self.cleared[port]
        self.snapshots[port].append(snap)

    def enabled_cycles(self, start, end):
        """Cycles in [start, end) with debug enabled."""
        total = 0
        state = False
        last = start
        for when, enabled in self.dbg_changes:
            when = max(when, start)
            if when >= end:
                break
            if state:
                total += when - last
            last = when
            state = enabled
        if state:
            total += end - last
        return total

    def _port_event(self, cycle, fields, cycle_events):
        if fields[1] in ("snk", "top"):
            return
        port = int(fields[1], 16)
        op = fields[2]
        model = self.ports[port]
        values = [parse_int(x) for x in fields[3:]] if op != "BLOCK" else fields[3:]
        cycle_events.setdefault(port, []).append((op, values))
        before = len(model.untracked_lost)
        if op == "AW":
            model.on_aw(cycle, *values[:6])
        elif op == "AR":
            model.on_ar(cycle, *values[:6])
        elif op == "W":
            model.on_w(cycle, values[0], values[1], values[2])
        elif op == "R":
            model.on_r(cycle, values[0], values[1], values[2], values[3])
        elif op == "B":
            model.on_b(cycle, values[0], values[1])
        if op in ("W", "R") and self.env.dbg_en() and self.busy_cycle[port] != cycle:
            self.busy_cycle[port] = cycle
            self.settle(cycle, 0, lambda c=cycle, p=port: self.events[p].on_beat(c))
        for c, txn in model.untracked_lost[before:]:
            self.loss_events[port].append((c, txn, txn.tracked is False))

    def _end_cycle(self, cycle, cycle_events):
        for port, model in enumerate(self.ports):
            if port not in cycle_events:
                continue
            matches = model.matches[self.seen_matches[port]:]
            self.seen_matches[port] = len(model.matches)
            if matches:
                self.raw_match_cycles[port].append(cycle)
            done = model.completions[self.seen_done[port]:]
            self.seen_done[port] = len(model.completions)
            done.sort(key=lambda t: (not t.write, t.seq))
            for txn in done:
                self.record_context[(port, txn.seq)] = (self.env.sec_en(), self.env.trace_data(port))
                # the event unit runs behind the replay, and a commit can land in between
                txn.stat_config = self.env.stats(port)
            if matches or done:
                self.settle(cycle, 0, lambda c=cycle, p=port, x=matches, d=done: self._deliver(c, p, x, d))

    def _deliver(self, cycle, port, matches, done):
        """Matches and completions of one handshake cycle reach the event unit."""
        ev = self.events[port]
        matches = [x for x in matches if not x.dropped]
        if matches:
            self.match_cycles[port].append(cycle)
            before = len(ev.triggers)
            ev.on_matches(cycle, matches)
            for trig in ev.triggers[before:]:
                if (trig.action >> m.ACT_STOP) & 1:
                    self._request(cycle + m.STOP_LATENCY, port, "stop", 0)
                if (trig.action >> m.ACT_HALT) & 1 and self.env.rc_src_en & 1 and self.network_enabled(cycle + 4):
                    self.halt_triggers.append(cycle + m.STOP_LATENCY)
                if self.env.rc_src_en & 1 and self.network_enabled(cycle + MERGE_AFTER):
                    self.trigger_actions.append((cycle + MERGE_AFTER, trig.action))

            # one sequencer line per filter with a match, set beside the trigger flops
            if self.network_enabled(cycle + m.MATCH_TO_EVENT):
                lines = self.seq_port_lines.get(cycle + MERGE_AFTER, 0)
                for match in matches:
                    if match.certain:
                        lines |= 1 << seq.port_line(port, match.filt)
                self.seq_port_lines[cycle + MERGE_AFTER] = lines
        for txn in done:
            if not txn.lost and self.env_dbg_at(cycle):
                ev.on_completion(cycle, txn)

    def env_dbg_at(self, cycle):
        return self.debug_enabled(cycle)

    def _observe_read(self, cycle, addr):
        """Record what the model predicts for a register read in this cycle."""
        index = len(self.reads) - 1
        expect = None
        if addr == 0x0000:
            expect = ("exact", ID_VALUE)
        elif addr == 0x0004:
            expect = ("exact", NUM_PORTS | (m.NUM_FILTERS << 8) | (NUM_CLUSTERS << 12) | (48 << 16))
        elif addr == REG_DBG_CTRL and not self._recent_write(cycle, REG_DBG_CTRL):
            expect = ("exact", self.env.dbg_ctrl & 7)
        elif addr == REG_RC_PORT_EN and not self._recent_write(cycle, addr):
            expect = ("exact", self.env.rc_port_en)
        elif addr == REG_RC_SRC_EN and not self._recent_write(cycle, addr):
            expect = ("exact", self.env.rc_src_en)
        elif addr == REG_TIME_LO:
            # the time of the cycle in which the request is on the register bus
            expect = ("exact", self.time_of(cycle + REG_BUS_DELAY) & m.MASK32)
        elif addr in (REG_RC_STOP_SRC, REG_RC_STOP_TIME_LO, REG_RC_STOP_TIME_HI):
            # judged after the sequencer replay, whose stops are not known before
            since = self.reset_hold(self.dbg_reset_cycle) + 1 if self.dbg_reset_cycle else 0
            self.stop_reads.append((index, cycle, addr, since))
        elif REG_PORT <= addr < REG_PORT + NUM_PORTS * PORT_STRIDE:
            port = (addr - REG_PORT) // PORT_STRIDE
            offset = (addr - REG_PORT) % PORT_STRIDE
            if offset == PORT_UNTRACKED:
                since = self.dbg_reset_cycle
                untracked = [t.issue for t in self.ports[port].maybe_untracked if t.issue >= since]
                expect = ("range", sum(1 for c in untracked if c <= cycle - READ_SETTLE), len(untracked))
            elif self._config_untouched(cycle, offset, addr - offset):
                expect = ("exact", 0)
            elif offset >= EV_MATCH:
                self.settle(cycle - READ_SETTLE, 3, lambda: self._set_expect(index, self._event_expect(cycle, port, offset)))
        if expect is not None:
            self.expected_reads[index] = expect

    def _set_expect(self, index, expect):
        if expect is not None:
            self.expected_reads[index] = expect

    def _event_expect(self, cycle, port, offset):
        """Event unit registers, evaluated once the inputs up to the read are settled."""
        quiet = not any(cycle - READ_SETTLE < c <= cycle for c in self.raw_match_cycles[port])
        ev = self.events[port]
        if EV_MATCH <= offset < EV_MATCH + 4 * m.NUM_FILTERS:
            f = (offset - EV_MATCH) // 4
            if quiet:
                return ("range", ev.counts[f], min(ev.counts[f] + ev.spare_counts[f], m.MASK32))
            return None
        if offset == EV_TRIG_STATUS:
            return ("exact", ev.trig_status) if quiet and not any(ev.spare_counts) else None
        if EV_CYCLES_LO <= offset < 0x200:
            reset = max([c for c in self.dbg_resets if c <= cycle], default=-1)
            taken = [x for x in self.snapshots[port] if x["cycle"] <= cycle - READ_SETTLE]
            if taken and taken[-1]["cycle"] >= reset:
                return ("snapshot", port, len(taken) - 1, offset)
            return ("exact", 0xFFFFFFFF if offset in (EV_RLAT, EV_WLAT) else 0)
        return None

    def _config_untouched(self, cycle, offset, block):
        """A filter register of a block not written since the last debug reset reads zero."""
        if not self.dbg_resets or not FLT_BASE <= offset < FLT_BASE + m.NUM_FILTERS * FLT_STRIDE:
            return False
        reset = self.dbg_resets[-1]
        return not any(reset <= c <= cycle and block <= a < block + EV_CTRL for c, a in self.writes_seen)

    def _recent_write(self, cycle, addr):
        return any(c >= cycle - 2 * READ_SETTLE for c, a in self.writes_seen if a == addr)

    def resolve_stop_reads(self):
        for index, cycle, addr, since in self.stop_reads:
            self._set_expect(index, self._stop_source_expect(cycle, addr, since))

    def _stop_source_expect(self, cycle, addr, since):
        """RC_STOP_SRC and RC_STOP_TIME: the merge cycle of the last running-to-stopped change.

        Pin and halt edges reach the merge two or three cycles after the change, so
        their requests are tried at both block cycles.
        """
        if any(cycle - READ_SETTLE < x[0] <= cycle + 2 for x in self.stop_requests):
            return None
        candidates = set()
        for shift in (0, 1):
            requests = [(x[0] + shift if 16 <= x[1] <= 20 else x[0],) + x[1:] for x in self.stop_requests]
            when = self._last_transition(cycle - READ_SETTLE, requests, since)
            if when is None:
                candidates.add(0)
            elif addr == REG_RC_STOP_SRC:
                candidates.add(sum(1 << x[1] for x in {(x[0], x[1]) for x in requests
                                                        if x[0] == when and x[2] == "stop"}))
            elif addr == REG_RC_STOP_TIME_LO:
                candidates.add(self.time_of(when) & m.MASK32)
            else:
                candidates.add(self.time_of(when) >> 32)
        return ("set", candidates)

    def _last_transition(self, cycle, requests, since):
        """Block cycle of the last stop that found the network running, since the debug reset.

        The network state is cleared at the fall, so pulses still due in cycles 0 and 1 set
        nothing, and since is the first cycle after the last reset's cycle 1.
        """
        releases = [(self.shell_release(when), 21, "continue", None) for when, enabled in self.dbg_changes
                    if not enabled]
        state = False
        last = None
        by_cycle = {}
        for x in requests + releases:
            if since <= x[0] <= cycle:
                by_cycle.setdefault(x[0], []).append(x)
        for when in sorted(by_cycle):
            kinds = {x[2] for x in by_cycle[when]}
            if "stop" in kinds:
                if not state:
                    last = when
                state = True
            elif "continue" in kinds:
                state = False
        return last


# comparisons

def compare_reads(chk, failures):
    """Registers the model predicts, checked against every read of them."""
    for index, (cycle, op, addr, data, err) in enumerate(chk.reads):
        expect = chk.expected_reads.get(index)
        if expect is not None and expect[0] == "snapshot":
            expect, why = snapshot_expect(chk, *expect[1:])
            if expect is None:
                chk.notes.append("cycle %d: %s %04x not compared, %s" % (cycle, op, addr, why))
                chk.count("snapshot reads not compared")
                continue
            if not err:
                chk.count("snapshot reads")
        if expect is not None and not err:
            chk.count("register reads")
            kind = expect[0]
            ok = (data == expect[1] if kind == "exact" else
                  expect[1] <= data <= expect[2] if kind == "range" else data in expect[1])
            if not ok:
                if kind == "exact":
                    want = "%08x" % expect[1]
                elif kind == "range":
                    want = "%x..%x" % (expect[1], expect[2])
                else:
                    want = "one of " + ",".join("%x" % v for v in sorted(expect[1]))
                failures.append((cycle, "%s %04x = %s" % (op, addr, want), "%08x" % data))
            continue

def check_snapshots_compared(chk, failures):
    """A test built around the statistics must have every snapshot read compared."""
    compared = chk.checked.get("snapshot reads", 0)
    skipped = chk.checked.get("snapshot reads not compared", 0)
    if skipped or not compared:
        failures.append((0, "every snapshot read compared", "%d compared, %d not" % (compared, skipped)))


def snapshot_expect(chk, port, index, offset):
    """Expected value of a snapshot register, or a note when it is open."""
    snap = chk.snapshots[port][index]
    when = snap["cycle"]
    model = chk.ports[port]
    if offset in (EV_CYCLES_LO, EV_CYCLES_LO + 4):
        lo = chk.enabled_cycles(snap["cleared"] + LOSS_WINDOW, when - LOSS_WINDOW)
        hi = chk.enabled_cycles(snap["cleared"] - LOSS_WINDOW, when + LOSS_WINDOW)
    elif offset in (EV_BUSY_LO, EV_BUSY_LO + 4):
        near_before = len(set(c for c in model.beat_cycles if when - LOSS_WINDOW <= c < when))
        near_after = len(set(c for c in model.beat_cycles if when <= c <= when + LOSS_WINDOW))
        lo, hi = snap["busy"] - near_before, snap["busy"] + near_after
    else:
        if snap["uncertain"]:
            return None, "tracking of some transaction is free"
        if any(abs(t.done - when) <= LOSS_WINDOW for t in model.completions):
            return None, "a completion falls next to the snapshot"
        return ("exact", snap[offset]), None
    if offset in (EV_CYCLES_LO, EV_BUSY_LO):
        if lo >> 32 != hi >> 32:
            return None, "the low word wraps inside the window"
        return ("range", lo & m.MASK32, hi & m.MASK32), None
    return ("range", lo >> 32, hi >> 32), None


class TraceChecker:
    """Per-port comparison of the decoded trace stream against the model."""

    def __init__(self, chk):
        self.chk = chk
        self.failures = []
        self.records = [[] for _ in range(NUM_PORTS)]
        self.loss_total = [0] * NUM_PORTS
        self.all_records = [0] * NUM_PORTS
        self.traced = [(0, 0)] * NUM_PORTS
        self.delivered = [set() for _ in range(NUM_PORTS)]
        self.complete = True
        self.held = 0           # records the trace port replaced
        self.slack = 0          # records and losses missing from a port's stream without a count there
        self.clears = 0

    def fail(self, cycle, expected, seen):
        self.failures.append((cycle, expected, seen))

    def decode_port(self):
        """Records on the trace port pins. Every CLEAR starts a block and may bring a sync request."""
        stream = self.chk.port_stream
        for cycle, expected, seen in stream.problems:
            self.fail(cycle, expected, seen)
        held, lost = nd_stream.port_counts(self.chk)
        self.held = held or 0
        self.slack = self.held + (lost or 0)
        if self.sink_may_stop():
            self.slack += nd_stream.FUNNEL_FIFO_RECORDS
        self.clears = nd_stream.clears(self.chk.cmd_lines)
        self.complete = stream.complete
        self.total_words = stream.total_words
        return r.Stream(records=stream.records)

    def decode(self):
        chk = self.chk
        if chk.trace_kind == "PORT":
            return self.decode_port()
        words = chk.trace_words
        size = BUFFER_WORDS
        if chk.trace_kind == "MEM":
            size = max(1, (1 << chk.env.ring_size) // 8)
        if chk.trace_kind == "SNK":
            size = 1 << 48
        for via, other in chk.trace_via.items():
            if via == chk.trace_kind:
                continue
            mine = dict(words)
            for index, word in other:
                if index in mine and mine[index] != word:
                    raise Mismatch(0, "%s word %x = %016x as read by %s" % (via, index, mine[index], chk.trace_kind),
                                   "%016x" % word, "trace")
        if not words:
            return r.Stream(records=[])
        indices = [i for i, _ in words]
        start = indices[0]
        if any((b - a) % size != 1 for a, b in zip(indices, indices[1:])):
            raise Mismatch(0, "consecutive trace.log indices", "a gap in trace.log", "trace")
        self.complete = start == 0 and len(words) < size
        stream = r.decode_stream([w for _, w in words], start_index=start, aligned=start % r.BLOCK_WORDS == 0)
        if stream.truncated:
            self.complete = False
        self.total_words = len(words)
        return stream

    def session_start(self):
        """First log cycle whose completions can reach the trace read out.

        A debug reset clears the encoders, the funnel, the sink's buffer and its
        pointers, so the stream holds nothing completed before its edge 2.
        """
        falls = [fall for fall, _, _ in self.chk.dbg_windows]
        return falls[-1] + 2 if falls else 0

    def expected_for(self, port):
        model = self.chk.ports[port]
        start = self.session_start()
        txns = [t for t in model.completions if t.traced and t.tracked is not False and not t.lost and t.done > start]
        txns.sort(key=lambda t: (t.done, not t.write, t.seq))
        return txns

    def run(self):
        try:
            stream = self.decode()
        except r.RecordError as error:
            self.fail(0, "well-formed trace stream", str(error))
            return
        self.stream = stream
        by_port = [[] for _ in range(NUM_PORTS)]
        for record in stream.records:
            by_port[record.port].append(record)
        quarter = BUFFER_WORDS // 4
        if self.chk.env.ring_size:
            quarter = max(1, (1 << self.chk.env.ring_size) // 8 // 4)
        self.sync_budget = getattr(self, "total_words", 0) // quarter + 1 + self.clears
        for port in range(NUM_PORTS):
            self.check_port(port, by_port[port], self.expected_for(port))

    def check_port(self, port, records, expected):
        chk = self.chk
        enc = m.EncoderModel(port, chk.time_of)
        synced = self.complete
        addr_known = self.complete
        events = sorted((e for e in chk.loss_events[port] if e[0] > self.session_start()), key=lambda e: e[0])
        pending = list(events)  # loss events no record has carried yet
        resets = set(chk.fn_resets)
        cursor = 0
        stream_losses = 0
        model_losses_lo = 0
        model_losses_hi = 0
        sync_extra = 0
        delivered = 0
        enables = [c for c, on in chk.dbg_changes if on]
        last_ref = -1
        last_full = -1
        owed = 0
        for record in records:
            if not synced:
                if record.kind != r.TYPE_FULL:
                    continue
                synced = True
            ref = record.time + chk.time_zero if record.kind != r.TYPE_COMPACT else None
            if ref is None:
                ref = self._cycle_of(record, enc)
            if any(last_ref < c <= ref for c in enables):
                enc.enable()
            last_ref = ref
            if record.kind == r.TYPE_LOSS:
                cycle = record.time + chk.time_zero
                # transactions done well before a loss record can only have been lost
                before = [t for t in expected[cursor:] if t.done + LOSS_WINDOW < cycle]
                near = [t for t in expected[cursor + len(before):] if t.done - LOSS_WINDOW <= cycle]
                cursor += len(before)
                model_losses_lo += sum(1 for t in before if t.tracked is True)
                model_losses_hi += len(before)
                certain, possible = self._carried(pending, cycle, resets)
                lo = model_losses_lo + len(certain)
                hi = model_losses_hi + len(near) + len(possible)
                stream_losses += record.tail
                owed = self._settle_losses(port, record, cycle, stream_losses, lo, hi, owed)
                excess = stream_losses - model_losses_hi
                from_events = min(excess, len(possible))
                self._consume(pending, certain, possible, from_events)
                cursor += max(0, min(len(near), excess - from_events))
                model_losses_lo = model_losses_hi = stream_losses
                if record.time < enc.time_base:
                    self.fail(cycle, "port %d loss record time >= %x" % (port, enc.time_base), record.describe())
                enc.enter(record)
                continue
            found = None
            for index in range(cursor, len(expected)):
                txn = expected[index]
                if self._same_txn(record, txn, enc):
                    found = index
                    break
            if found is None:
                self.fail(self._cycle_of(record, enc), "port %d record of a model transaction (next %s)" % (
                    port, expected[cursor].describe() if cursor < len(expected) else "none"), record.describe())
                return
            skipped = expected[cursor:found]
            txn = expected[found]
            cursor = found + 1
            model_losses_lo += sum(1 for t in skipped if t.tracked is True)
            model_losses_hi += len(skipped)
            for _ in skipped:
                enc.lose()
            certain, possible = self._carried(pending, txn.done, resets)
            for _ in certain:
                enc.lose()
            sec_en, trace_data = chk.record_context.get((port, txn.seq), (False, False))
            # Secure debug falling since the last full record asks for a full one. That record is built
            # a few cycles after its DONE, so it may answer a fall that comes just after DONE.
            falls = [c for c, on in chk.sec_changes if not on and last_full + LOSS_WINDOW < c <= txn.done + LOSS_WINDOW]
            if any(c + LOSS_WINDOW < txn.done for c in falls):
                enc.request_full()
            sec_near = any(txn.done - LOSS_WINDOW <= c <= txn.done + 2 * LOSS_WINDOW for c, _ in chk.sec_changes)
            sec_choices = [sec_en, not sec_en] if sec_near and txn.secure else [sec_en]
            required = all(enc.full_required(txn, choice) for choice in sec_choices)
            if not addr_known and record.kind == r.TYPE_COMPACT:
                required = False
            if record.kind == r.TYPE_COMPACT and required:
                self.fail(txn.done, "port %d full record for %s" % (port, txn.describe()), record.describe())
                return
            # a full record that no other rule asks for answers a sync request
            if record.kind == r.TYPE_FULL and not required and not falls:
                sync_extra += 1
                enc.sync()
            if record.kind == r.TYPE_FULL:
                lo = model_losses_lo + len(certain)
                hi = model_losses_hi + len(possible)
                stream_losses += record.tail
                owed = self._settle_losses(port, record, txn.done, stream_losses, lo, hi, owed)

                # Losses above the skipped transactions are events the record carries. A later
                # event stays for the records after this one.
                self._consume(pending, certain, possible, stream_losses - model_losses_lo)
                model_losses_lo = model_losses_hi = stream_losses
            # a redacted record may or may not keep a zeroed data word
            wants = []
            for choice in sec_choices:
                for data_word in (False, True):
                    want = enc.build(txn, record.kind == r.TYPE_FULL, choice, trace_data, data_word)
                    if record.kind == r.TYPE_FULL:
                        want.tail = record.tail
                    if not addr_known and record.kind == r.TYPE_COMPACT:
                        want.addr = record.addr
                    wants.append(want)
            chk.count("trace records")
            if not any(record.words == r.encode(want) for want in wants):
                self.fail(txn.done, "port %d %s" % (port, wants[0].describe()), record.describe())
                return
            if record.kind == r.TYPE_FULL:
                last_full = txn.done
            enc.enter(record, txn)
            if record.kind == r.TYPE_FULL and not record.redacted:
                addr_known = True
            delivered += 1
            self.delivered[port].add(txn.seq)
        if sync_extra > self.sync_budget:
            self.fail(0, "port %d at most %d full records from sync requests" % (port, self.sync_budget),
                      "%d" % sync_extra)
        self.records[port] = delivered
        self.all_records[port] = len(records)
        self.loss_total[port] = stream_losses
        traced_lo = sum(1 for t in expected if t.tracked is True)
        traced_lo += sum(1 for e in events if e[2])
        traced_hi = len(expected) + len(events)
        self.traced[port] = (traced_lo, traced_hi)
        if self.complete:
            chk.count("trace accounting")
            if delivered + stream_losses > traced_hi:
                self.fail(0, "port %d records %d + losses %d <= traced %d" % (
                    port, delivered, stream_losses, traced_hi), "more")
            elif delivered + stream_losses < traced_lo - self.slack and not self.sink_may_stop():
                self.fail(0, "port %d records %d + losses %d in stream = traced %d..%d" % (
                    port, delivered, stream_losses, traced_lo, traced_hi), "fewer")

    def sink_may_stop(self):
        """The stream may end early: a trace trigger fired or the buffer filled."""
        fired = any((t.action >> m.ACT_TRACE) & 1 for ev in self.chk.events for t in ev.triggers)
        fired = fired or self.chk.seq_trace_fired
        if self.chk.trace_kind == "PORT":
            return fired
        return fired or getattr(self, "total_words", 0) >= BUFFER_WORDS

    def _carried(self, pending, cycle, resets):
        """Pending loss events a record of this cycle must carry, and those it may carry.

        A functional reset's losses reach the encoder in cycle 2 of the reset, and no
        record is built from then until the queue takes completions again, so they ride
        on no record before the reset and on every record after it. An untracked loss is
        placed within LOSS_WINDOW cycles of its command.
        """
        certain = []
        possible = []
        for event in pending:
            if event[0] in resets and event[1].tracked is not False:
                if cycle > event[0] + FN_LOSS_AFTER:
                    certain.append(event)
                    possible.append(event)
                continue
            if event[2] and event[0] + LOSS_WINDOW < cycle:
                certain.append(event)
            if event[0] - LOSS_WINDOW <= cycle:
                possible.append(event)
        return certain, possible

    def _consume(self, pending, certain, possible, amount):
        """Take amount events off pending, certain ones first."""
        maybe = [e for e in possible if not any(e is x for x in certain)]
        for event in (certain + maybe)[:max(0, amount)]:
            for index, other in enumerate(pending):
                if other is event:
                    del pending[index]
                    break

    def _flushed_before(self, cycle):
        """A record of this cycle may be built in the cycle after a secure flush."""
        return any(c - 2 * LOSS_WINDOW <= cycle <= c + LOSS_WINDOW for c, on in self.chk.sec_changes if not on)

    def _settle_losses(self, port, record, cycle, total, lo, hi, owed=0):
        """Checks a record's cumulative loss count and returns the count still owed to later records.

        The counts that records dropped in a secure flush carried come back on fn_drop_loss two
        cycles after the drop, and the encoder registers them, so they ride on records built from
        the fourth cycle after the drop on. A record built in between may fall short by them, and
        the records after it make up the difference.
        """
        self.chk.count("loss counts")
        late = total < lo - self.slack and self._flushed_before(cycle)
        if late:
            self.chk.count("loss counts short after a secure flush")
        elif not lo - self.slack <= total <= hi + owed:
            self.fail(cycle, "port %d cumulative losses in [%d, %d]" % (port, lo, hi + owed),
                      "%d after %s" % (total, record.describe()))
        if late:
            return owed + lo - total
        return max(0, owed - max(0, total - hi))

    def _cycle_of(self, record, enc):
        if record.kind == r.TYPE_FULL:
            return record.time + self.chk.time_zero
        return enc.time_base + record.tail + self.chk.time_zero

    def _same_txn(self, record, txn, enc):
        if (record.write != txn.write or record.ident != txn.ident or record.length != txn.length
                or record.size != txn.size or record.burst != txn.burst or record.resp != txn.resp
                or record.latency != txn.latency):
            return False
        done = self.chk.time_of(txn.done)
        if record.kind == r.TYPE_FULL:
            return record.time == done
        return (enc.time_base + record.tail) & m.TIME_MASK == done


def check_funnel_counts(chk, trace, failures):
    """FN_LOSS and FN_RECORDS read after the traffic against the decoded stream."""
    if not trace.complete or any(f[1] == "APBW" and parse_int(f[2]) == REG_FN_CTRL for f in chk.cmd_lines):
        chk.notes.append("funnel counters not compared (stream incomplete or counters cleared)")
        return
    quiet_from = max((int(f[0]) for f in chk.port_lines), default=0) + 64
    for cycle, op, addr, data, err in chk.reads:
        if err or cycle < quiet_from:
            continue
        # a port whose records failed to compare has no count to compare against
        if not isinstance(trace.records[(addr - REG_FN_LOSS) // 4 % NUM_PORTS], int):
            continue
        if REG_FN_RECORDS <= addr < REG_FN_RECORDS + 4 * NUM_PORTS:
            port = (addr - REG_FN_RECORDS) // 4
            chk.count("funnel counters")
            if not trace.all_records[port] <= data <= trace.all_records[port] + trace.held:
                failures.append((cycle, "FN_RECORDS[%d] = %x (records decoded)" % (port, trace.all_records[port]),
                                 "%x" % data))
        elif REG_FN_LOSS <= addr < REG_FN_LOSS + 4 * NUM_PORTS:
            port = (addr - REG_FN_LOSS) // 4
            lo, hi = trace.traced[port]
            chk.count("funnel counters")
            total = trace.records[port] + data
            if not lo - trace.slack <= total <= hi or data < trace.loss_total[port]:
                failures.append((cycle, "FN_LOSS[%d]: records %d + loss in [%d, %d] and loss >= %d in stream" % (
                    port, trace.records[port], lo, hi, trace.loss_total[port]), "%x" % data))


# Log cycles from a functional reset's release (logged at c, edge L) to the first handshake: the shells
# open in cycle L+2, whose handshakes are logged at c + 3, and the sink raises AWVALID from cycle L+3.
FN_OPEN_AFTER = 3
SNK_OPEN_AFTER = 4
# The sink port and its memory side still take the handshakes of edges 0 and 1, logged at a and a + 1.
SNK_QUIET_FROM = 2


def check_reset_quiet(chk, failures):
    """No handshake on any port from the fall of the functional reset to cycle L+1.

    The sink port still takes the handshakes of edges 0 and 1 and has none from edge 2 to L+2. A reset
    logged at cycle a is first seen by the edge of cycle a.
    """
    for start, release in chk.fn_releases:
        for fields in chk.port_lines:
            cycle = int(fields[0])
            if fields[1] == "top" or fields[2] == "BLOCK":
                continue
            first = start + (SNK_QUIET_FROM if fields[1] == "snk" else 0)
            last = release + (SNK_OPEN_AFTER if fields[1] == "snk" else FN_OPEN_AFTER) - 1
            if not first <= cycle <= last:
                continue
            failures.append((cycle, "no handshake from cycle %d to %d (functional reset)" % (first, last),
                             " ".join(fields[1:4])))
            return
        chk.count("quiet functional resets")


def check_reset_edges(chk, trace, failures):
    """Functional resets moved between clock edges: traced first commands and exact accounting."""
    lost = sum(len(port.reset_lost) for port in chk.ports)
    if lost == 0:
        failures.append((0, "a traced transaction open at some functional reset", "none"))
    chk.count("functional-reset losses", lost)

    if trace is None or not trace.complete:
        failures.append((0, "a complete trace stream", "none or incomplete"))
        return
    first = 0
    for _, release in chk.fn_releases:
        for port in chk.ports:
            for txn in port.all_txns:
                if txn.issue != release + FN_OPEN_AFTER or not txn.traced or txn.lost:
                    continue
                first += 1
                if txn.seq not in trace.delivered[port.port]:
                    failures.append((txn.issue, "port %d record of %s, accepted in the first cycle after release" % (
                        port.port, txn.describe()), "no record"))
                    return
    if first == 0:
        failures.append((0, "a traced command in the first cycle after some release", "none"))
    chk.count("traced first commands", first)

    # every traced transaction is one record or one loss
    quiet_from = max((int(f[0]) for f in chk.port_lines), default=0) + 64
    for cycle, op, addr, data, err in chk.reads:
        if err or cycle < quiet_from or not REG_FN_LOSS <= addr < REG_FN_LOSS + 4 * NUM_PORTS:
            continue
        port = (addr - REG_FN_LOSS) // 4
        traced = trace.traced[port][1]
        chk.count("exact record accounting")
        if trace.records[port] + data != traced:
            failures.append((cycle, "port %d records %d + FN_LOSS = %d traced" % (port, trace.records[port], traced),
                             "FN_LOSS %d" % data))


def check_record_accounting(chk, trace, failures):
    """Every transaction traced in the session read out is one record in the ring or one FN_LOSS count."""
    if trace is None or not trace.complete:
        failures.append((0, "a complete trace stream from a block boundary", "none or incomplete"))
        return
    if sum(n for n in trace.records if isinstance(n, int)) == 0:
        failures.append((0, "transaction records in the ring", "none"))
        return
    quiet_from = max((int(f[0]) for f in chk.port_lines), default=0) + 64
    compared = 0
    for cycle, op, addr, data, err in chk.reads:
        if err or cycle < quiet_from or not REG_FN_LOSS <= addr < REG_FN_LOSS + 4 * NUM_PORTS:
            continue
        port = (addr - REG_FN_LOSS) // 4
        if not isinstance(trace.records[port], int):
            continue
        lo, hi = trace.traced[port]
        compared += 1
        chk.count("records plus losses")
        if not lo <= trace.records[port] + data == hi:
            failures.append((cycle, "port %d records %d + FN_LOSS = %d traced (at least %d)" % (
                port, trace.records[port], hi, lo), "FN_LOSS %d" % data))
            return
    if compared == 0:
        failures.append((0, "FN_LOSS read after the sink port was quiet", "none"))


# Top-level tests of the trace port whose whole stream is captured on the pins and drained.
STREAM_TESTS = ("stream_w1", "stream_w2", "stream_w4", "stream_w8", "stream_w16", "stream_clk_drift",
                "stream_clk_quarter", "stream_clk_ratio", "stream_clk_stop", "stream_throughput", "stream_ram_full",
                "fairness_stream", "fairness_mesh_stream", "stream_trigger", "stream_enable_drain",
                "stream_mode_change")


def value_at(changes, cycle, default=0):
    value = default
    for when, data in changes:
        if when > cycle:
            break
        value = data
    return value


def predicted_halt(chk):
    """Changes of halt_req as (cycle, value): set in the first blocked cycle, cleared by continue."""
    halt_ctrl = chk.enable_changes.get(REG_RC_HALT_CTRL, [])
    edits = []
    for start, end in getattr(chk, "stop_intervals", []):
        edits.append((start, 1, value_at(halt_ctrl, start - 1, 0xF00) & 0xF))
        if end < 1 << 60:
            edits.append((end, 0, 0xF))
    # a continue clears the requests even when the network is running, for example after a halt action
    for when, kind in getattr(chk, "stop_decisions", {}).items():
        if kind == "continue":
            edits.append((when, 0, 0xF))
    for when in chk.halt_triggers:
        edits.append((when, 1, (value_at(halt_ctrl, when - 1, 0xF00) >> 8) & 0xF))
    for when, enabled in chk.dbg_changes:
        if not enabled:
            edits.append((chk.shell_release(when), 0, 0xF))
    value = 0
    changes = []
    by_cycle = {}
    for when, kind, mask in edits:
        by_cycle.setdefault(when, []).append((kind, mask))
    for when in sorted(by_cycle):
        new = value
        for kind, mask in by_cycle[when]:
            if kind == 0:
                new &= ~mask
        for kind, mask in by_cycle[when]:
            if kind == 1:
                new |= mask
        if new != value:
            changes.append((when, new))
            value = new
    return changes


def check_outputs(chk, failures):
    """halt_req against its predicted changes (irq is compared by the network replay)."""
    seen_halt = []
    for fields in chk.port_lines:
        if fields[1] != "top" or fields[2] != "HALTREQ":
            continue
        cycle = int(fields[0])
        value = parse_int(fields[3])
        if cycle > 1 or value:
            seen_halt.append((cycle, value))
    if not any(f[1] == "top" for f in chk.port_lines):
        return
    want = predicted_halt(chk)

    # Stop pulses from before a debug reset may or may not arrive in its cycles 0 and 1, so
    # changes up to the clear at edge 2 are not paired. From cycle 2 the request must be low.
    windows = [(fall + 1, chk.reset_hold(fall) + 1) for fall, _, _ in chk.dbg_windows]
    for low, high in windows:
        if value_at(seen_halt, high) != 0:
            failures.append((high, "halt_req 0 from cycle 2 of the debug reset", "%x" % value_at(seen_halt, high)))
            return
    want = [x for x in want if not any(low <= x[0] <= high for low, high in windows)]
    seen_halt = [x for x in seen_halt if not any(low <= x[0] <= high for low, high in windows)]

    # one cycle of slack each way on every change
    chk.count("halt request changes", len(want))
    for index in range(max(len(want), len(seen_halt))):
        expected = want[index] if index < len(want) else None
        seen = seen_halt[index] if index < len(seen_halt) else None
        if expected is None or seen is None or expected[1] != seen[1] or abs(expected[0] - seen[0]) > 1:
            where = (expected or seen)[0]
            failures.append((where, "halt_req %s" % ("%x at %d" % (expected[1], expected[0]) if expected else "no change"),
                             "%x at %d" % (seen[1], seen[0]) if seen else "no change"))
            return


def port_intervals(chk, decisions):
    """Cycles [start, end) in which each shell is stopped.

    A port takes a stop or continue when its RC_PORT_EN bit was set in the fan-out
    cycle, the one before the block cycle. Clearing the bit releases a stopped
    port from the cycle after the register changes, and a fall of dbg_en releases
    every port.
    """
    releases = {}
    for index, (when, mask) in enumerate(chk.port_en_changes):
        before = chk.port_en_changes[index - 1][1] if index else 0xFFFF
        for port in range(NUM_PORTS):
            if (before >> port) & 1 and not (mask >> port) & 1:
                releases.setdefault(port, set()).add(when + 1)
    dbg_releases = {chk.shell_release(when) for when, enabled in chk.dbg_changes if not enabled}
    out = []
    for port in range(NUM_PORTS):
        cycles = sorted(set(decisions) | releases.get(port, set()) | dbg_releases)
        intervals = []
        stopped_at = None
        for cycle in cycles:
            kind = decisions.get(cycle)
            enabled = chk.port_enabled(port, cycle - 1)
            released = cycle in dbg_releases or cycle in releases.get(port, set())
            if kind == "stop" and enabled and cycle not in dbg_releases:
                if stopped_at is None:
                    stopped_at = cycle
            elif stopped_at is not None and (released or (kind == "continue" and enabled)):
                intervals.append((stopped_at, cycle))
                stopped_at = None
        if stopped_at is not None:
            intervals.append((stopped_at, 1 << 62))
        out.append(intervals)
    return out


def check_stops(chk, failures):
    """Shell blocking against the predicted stop and continue points."""
    # a fall of dbg_en releases every shell and clears the stop
    releases = [(chk.shell_release(when), 21, "continue", None) for when, enabled in chk.dbg_changes if not enabled]
    kept = [x for x in chk.stop_requests if not chk.reset_drops(x[0])]
    requests = sorted(kept + releases, key=lambda x: x[0])
    by_cycle = {}
    for cycle, bit, kind, src in requests:
        by_cycle.setdefault(cycle, []).append((bit, kind, src))
    intervals = []
    decisions = {}
    stopped_at = None
    for cycle in sorted(by_cycle):
        items = by_cycle[cycle]
        enabled = [(b, k) for b, k, s in items if s is None or (chk.env.rc_src_en >> s) & 1]
        stops = [b for b, k in enabled if k == "stop"]
        conts = [b for b, k in enabled if k == "continue"]
        if stops:
            decisions[cycle] = "stop"
        elif conts:
            decisions[cycle] = "continue"
        if stops and stopped_at is None:
            stopped_at = cycle
        elif conts and not stops and stopped_at is not None:
            intervals.append((stopped_at, cycle))
            stopped_at = None
    if stopped_at is not None:
        intervals.append((stopped_at, 1 << 62))
    chk.stop_intervals = intervals
    chk.stop_decisions = decisions
    chk.port_stop_intervals = port_intervals(chk, decisions)
    lines = [f for f in chk.port_lines if f[1] not in ("snk", "top")]
    for fields in lines:
        if fields[2] != "BLOCK":
            continue
        cycle = int(fields[0])
        port = int(fields[1], 16)
        chk.count("block events")
        if any(start <= cycle <= end for start, end in chk.fn_windows):
            continue
        legal = any(start <= cycle < end for start, end in chk.port_stop_intervals[port])
        # Nothing is withheld from the cycle after dbg_en or the port's enable falls, so the fall cycle
        # itself may still block.
        enabled = chk.network_enabled(cycle) or chk.network_enabled(cycle - 1)
        port_on = chk.port_enabled(port, cycle) or chk.port_enabled(port, cycle - 1)
        legal = legal and port_on and enabled
        if not legal:
            failures.append((cycle, "port %d no BLOCK outside a stop (stops %s)" % (
                port, ", ".join("%d-%d" % iv for iv in chk.port_stop_intervals[port][:4]) or "none"),
                "BLOCK %s" % fields[3]))
            return
    steps = [c for c, b, k, s in requests if k == "step"]
    by_port = [[] for _ in range(NUM_PORTS)]
    for fields in lines:
        by_port[int(fields[1], 16)].append((int(fields[0]), fields[2], fields[3] if fields[2] == "BLOCK" else
                                            fields[5] if fields[2] == "W" else None))
    for port in range(NUM_PORTS):
        events = sorted(by_port[port], key=lambda e: e[0])
        cycles = [e[0] for e in events]
        pairing = WritePairing(events, chk.fn_resets)
        for start, end in chk.port_stop_intervals[port]:
            if any(start <= c < end for c in steps):
                chk.notes.append("stop of port %d at %d has steps, handshake counts not checked" % (port, start))
                continue
            seen = {"AW": 0, "AR": 0}
            coupled = 0
            limit = pairing.waiting_burst(start)
            # the continue point rests on an assumed command latency, so keep clear of it
            for index in range(bisect.bisect_left(cycles, start), bisect.bisect_left(cycles, end - 3)):
                op = events[index][1]
                # the first AW may be the one that was waiting at the stop
                if op == "AW" and seen["AW"] and limit is not None and pairing.within(index, limit):
                    coupled += 1
                if op in seen:
                    seen[op] += 1
            chk.count("stopped ports")
            gran = value_at(chk.gran_changes[port], start - 1)
            if gran == 0 and coupled:
                chk.count("AWs let through by a W beat waiting at a stop", coupled)
                chk.notes.append("port %d stop at %d: %d AW passed for the W beat waiting at the stop" % (
                    port, start, coupled))
            if seen["AR"] > 1 or (gran == 0 and seen["AW"] - coupled > 1):
                failures.append((start, "port %d at most one AR, and one AW not coupled to a waiting W beat, "
                                        "after stop at %d" % (port, start),
                                 "AW %d (%d coupled) AR %d" % (seen["AW"], coupled, seen["AR"])))
                return


class WritePairing:
    """AW commands and W bursts of one port, numbered in AW order from the last functional reset."""

    def __init__(self, events, fn_resets):
        self.events = events
        self.cycles = [e[0] for e in events]
        self.falls = sorted(fn_resets)
        self.segment = []
        self.number = []
        commands = bursts = 0
        for cycle, op, detail in events:
            segment = bisect.bisect_right(self.falls, cycle)
            if self.segment and segment != self.segment[-1]:
                commands = bursts = 0
            self.segment.append(segment)
            self.number.append(commands if op == "AW" else bursts if op == "W" else None)
            if op == "AW":
                commands += 1
            elif op == "W" and detail == "1":
                bursts += 1

    def waiting_burst(self, start):
        """Segment and burst number of a W beat that can be waiting at a stop, or None.

        Only a beat raised before the stop can be waiting after it, and it is the next W
        handshake. A BLOCK W or a functional reset before that handshake means that nothing
        was waiting.
        """
        for index in range(bisect.bisect_left(self.cycles, start), len(self.events)):
            cycle, op, detail = self.events[index]
            if op == "BLOCK" and detail == "W":
                return None
            if op == "W":
                if bisect.bisect_right(self.falls, cycle) != bisect.bisect_right(self.falls, start - 1):
                    return None
                return self.segment[index], self.number[index]
        return None

    def within(self, index, limit):
        """True when the AW at index is at most the own AW of the waiting burst."""
        return self.segment[index] == limit[0] and self.number[index] <= limit[1]


# Stop network registers and the trigger sequencer

SEQ_READ_WINDOW = (3, 1)   # an APB read in PREADY cycle k sees a register as it stood in k - 3 to k - 1
TAP_WINDOW = (500, 100)    # a TAP access is on the bus 100 to 500 cycles before its log line
PIN_MERGE = (2, 3)         # halt and pin edges reach the merge two or three cycles after the change
STOP_SRC_SEQ = 22
TAP_BUSY = 2
TAP_ERROR = 1
LATENCY_WINDOW = 64        # cycles after a sequenced stop searched for its first BLOCK line
SEQ_DYNAMIC = (seq.SEQ_CTRL, seq.SEQ_STATUS, seq.SEQ_DONE_TIME_LO, seq.SEQ_DONE_TIME_HI)
SEQ_STAGE_WORDS = (seq.STAGE_END - seq.STAGE_BASE) // 4


class Timeline:
    """A value that changes at the start of given cycles, recorded in cycle order."""

    def __init__(self, initial):
        self.starts = [-(1 << 62)]
        self.values = [initial]

    def set(self, cycle, value):
        if value == self.values[-1]:
            return
        if self.starts[-1] == cycle:
            self.values[-1] = value
        else:
            self.starts.append(cycle)
            self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.starts, cycle) - 1]

    def within(self, first, last):
        low = bisect.bisect_right(self.starts, first) - 1
        high = bisect.bisect_right(self.starts, last)
        return self.values[low:high]

    def changes(self):
        return list(zip(self.starts[1:], self.values[1:]))


class NetworkInputs:
    """What the network replay takes from the logs, the same for every halt and pin timing."""

    def __init__(self, chk):
        self.chk = chk
        ends = [int(f[0]) for f in chk.cmd_lines if f[1] == "END"]
        self.last = max([chk.last_cycle] + ends)

        # rising edges only, and none that a debug reset hides from the synchronizers
        windows = [(fall, (release if release is not None else 1 << 62) + 2) for fall, release, _ in chk.dbg_windows]
        self.edges = []
        levels = {}
        for fields in chk.cmd_lines:
            if fields[1] == "PIN":
                line, level = seq.LINE_PIN, int(fields[2])
            elif fields[1] == "HALT":
                line, level = seq.LINE_HALT + int(fields[2]), int(fields[3])
            else:
                continue
            cycle = int(fields[0])
            if level and not levels.get(line) and not any(low <= cycle <= high for low, high in windows):
                self.edges.append((cycle, line))
            levels[line] = level

        self.merges = {}
        for block, bit, kind, _ in chk.stop_requests:
            if not chk.reset_drops(block):
                self.merges.setdefault(block - 2, []).append((bit, kind))
        self.trigger_actions = {}
        for cycle, action in chk.trigger_actions:
            self.trigger_actions[cycle] = self.trigger_actions.get(cycle, 0) | action
        self.irq_clears = {}
        for cycle, bits in chk.irq_clears:
            self.irq_clears[cycle] = self.irq_clears.get(cycle, 0) | bits
        self.trace_clears = set(chk.trace_clears)
        self.irq_enables = chk.enable_changes.get(REG_RC_IRQ_EN, [])

        # a debug reset clears the sequencer and the stop network's registers at edge 2, and from
        # cycle 0 nothing merged changes the network's state until the reset is over
        self.clears = set()
        self.quiet = []
        for fall, release, _ in chk.dbg_windows:
            self.clears.add(chk.reset_hold(fall) + 1)
            self.quiet.append((fall + 1, release + 3 if release is not None else 1 << 62))
        self.tap_writes = any(w[1] == "TAPW" for w in chk.seq_writes)

        # A TAP write is issued after the bench's previous access has ended, and reaches the bus
        # well before its own log line, which follows a second scan.
        previous = {}
        last_access = 0
        for fields in chk.cmd_lines:
            if fields[1] == "TAPW":
                previous[(int(fields[0]), parse_int(fields[2]), parse_int(fields[3]))] = last_access
            if fields[1] in ("APBW", "APBR", "TAPW", "TAPR"):
                last_access = int(fields[0])
        self.tap_window = {}
        for index, (cycle, op, addr, data, _, _) in enumerate(chk.seq_writes):
            if op == "TAPW":
                early = max(cycle - TAP_WINDOW[0], previous.get((cycle, addr, data), 0) + 1)
                self.tap_window[index] = (early, max(early, cycle - TAP_WINDOW[1]))

        points = set([1])
        for cycle in list(self.merges) + list(self.trigger_actions) + list(self.irq_clears):
            points.update((cycle - 1, cycle, cycle + 1))
        points.update(self.trace_clears)
        points.update(self.clears)
        for low, high in self.quiet:
            points.update((low - 1, low, high, high + 1))
        for when, _ in chk.dbg_changes:
            points.update(range(when - 2, when + 4))
        for fall, _, _ in chk.dbg_windows:
            points.update(range(fall - 1, fall + 5))
        for when, _ in self.irq_enables:
            points.update((when - 1, when, when + 1))
        self.points = points

    def in_quiet(self, cycle):
        return any(low <= cycle <= high for low, high in self.quiet)


class NetworkReplay:
    """The merge, RC_IRQ_STATUS, RC_STATUS, irq and the trigger sequencer, cycle by cycle.

    pin_delay is the cycle of the merge after a halt or pin change, tap_early places every TAP
    write to the sequencer at the early end of its window instead of the late one.
    """

    def __init__(self, inputs, pin_delay, tap_early=False):
        self.inputs = inputs
        self.chk = inputs.chk
        self.pin_delay = pin_delay
        self.tap_early = tap_early
        self.seq_requests = []
        self.seq_halts = []
        self.seq_trace = False
        self.completions = []       # (merge cycle, Outcome, lines of the stage that completed it)
        self.transitions = set()    # merge cycles of stops that found the network running
        self.refused = {}           # index in chk.seq_writes -> refused
        self.dynamic = Timeline((0, 0, 0, 0))
        self.config = Timeline((0,) * SEQ_STAGE_WORDS)
        self.irq_status = Timeline(0)
        self.rc_status = Timeline(0)
        self.irq = Timeline(0)
        self.events = []            # (cycle, text) for the verbose listing

    def run(self):
        inputs = self.inputs
        chk = self.chk
        sequencer = seq.Sequencer(NUM_PORTS, NUM_CLUSTERS)
        lines = dict(chk.seq_port_lines)
        for cycle, line in inputs.edges:
            lines[cycle + self.pin_delay] = lines.get(cycle + self.pin_delay, 0) | (1 << line)
        shift = self.pin_delay - 2
        merges = {}
        for cycle, items in inputs.merges.items():
            for bit, kind in items:
                at = cycle + shift if 16 <= bit <= 20 else cycle
                merges.setdefault(at, set()).add(kind)
        writes = {}
        for index, (cycle, op, _, _, _, _) in enumerate(chk.seq_writes):
            if op == "APBW":
                bus = cycle + REG_BUS_DELAY
            else:
                bus = inputs.tap_window[index][0 if self.tap_early else 1]
            writes.setdefault(bus, []).append(index)
        points = sorted(inputs.points | set(merges) | {c + d for c in merges for d in (-1, 1)}
                        | {c + d for c in writes for d in (0, 1, 2)})

        stopped = False
        status = 0
        trace = False
        cycle = 1
        while cycle <= inputs.last:
            if cycle in inputs.clears:
                sequencer.reset()
                status = 0
                trace = False
                stopped = False
                self.config.set(cycle, (0,) * SEQ_STAGE_WORDS)
                self.dynamic.set(cycle, (0,) * len(SEQ_DYNAMIC))
                self.irq_status.set(cycle, 0)
                self.rc_status.set(cycle, 0)
            net_en = chk.network_enabled(cycle)
            quiet = inputs.in_quiet(cycle)
            irq_next = net_en and bool(status & value_at(inputs.irq_enables, cycle))

            batch = writes.get(cycle, [])
            present = lines.get(cycle, 0)
            bus = [(chk.seq_writes[i][2] & 0xFF, chk.seq_writes[i][3], chk.seq_writes[i][4]) for i in batch]
            out = sequencer.step(present, stopped, net_en, bus, chk.time_of(cycle))
            for index, refused in zip(batch, out.refused):
                self.refused[index] = refused
            if batch:
                stage_words = tuple(sequencer.read(seq.STAGE_BASE + 4 * i) for i in range(SEQ_STAGE_WORDS))
                self.config.set(cycle + 1, stage_words)

            set_bits = 0
            trace_set = False
            seq_stop = False
            if out.completed is not None:
                self.completions.append((cycle, out, present & sequencer.stages[out.completed].mask))
                self.events.append((cycle, "stage %d complete%s, actions %x" % (
                    out.completed, ", done" if out.done else "", out.actions)))
                seq_stop = bool(out.actions & seq.ACTION_STOP)
                if seq_stop:
                    self.seq_requests.append((cycle + 2, STOP_SRC_SEQ, "stop", None))
                if out.actions & seq.ACTION_HALT:
                    self.seq_halts.append(cycle + 2)
                if out.actions & seq.ACTION_IRQ:
                    set_bits |= 1
                if out.actions & seq.ACTION_TRACE:
                    trace_set = True
                    self.seq_trace = True
                if out.done:
                    set_bits |= 4
            elif out.restarted:
                self.events.append((cycle, "stage %d restarted" % sequencer.stage))
            elif out.timed_out:
                self.events.append((cycle, "timeout, back to stage 0"))
            action = inputs.trigger_actions.get(cycle, 0)
            if (action >> m.ACT_IRQ) & 1:
                set_bits |= 1
            if (action >> m.ACT_TRACE) & 1:
                trace_set = True

            # merge of this cycle
            kinds = merges.get(cycle, ())
            if quiet or not net_en:
                stopped = False
                set_bits = 0
                trace_set = False
            elif "stop" in kinds or seq_stop:
                if not stopped:
                    set_bits |= 2
                    self.transitions.add(cycle)
                stopped = True
            elif "continue" in kinds:
                stopped = False
            before = (status, trace, stopped)
            status = (status & ~inputs.irq_clears.get(cycle, 0)) | set_bits
            trace = (trace and cycle not in inputs.trace_clears) or trace_set

            self.dynamic.set(cycle + 1, tuple(sequencer.read(offset) for offset in SEQ_DYNAMIC))
            self.irq_status.set(cycle + 1, status)
            self.rc_status.set(cycle + 1, int(stopped) | (int(trace) << 4))
            self.irq.set(cycle + 1, int(irq_next))

            # irq follows the status one cycle later, so a change is followed for a cycle
            changed = before != (status, trace, stopped) or self.irq.at(cycle) != int(irq_next)
            if changed or sequencer.arming or (sequencer.en and not sequencer.done):
                cycle += 1
            else:
                index = bisect.bisect_right(points, cycle)
                cycle = points[index] if index < len(points) else inputs.last + 1
        return self

    # comparisons

    def seq_values(self, addr, first, last):
        offset = addr & 0xFC
        if offset in SEQ_DYNAMIC:
            position = SEQ_DYNAMIC.index(offset)
            return {v[position] for v in self.dynamic.within(first, last)}
        if seq.STAGE_BASE <= offset < seq.STAGE_END:
            position = (offset - seq.STAGE_BASE) // 4
            return {v[position] for v in self.config.within(first, last)}
        return {0}

    def expected(self, addr, first, last):
        if REG_SEQ <= addr < REG_SEQ_END:
            return self.seq_values(addr - REG_SEQ, first, last), m.MASK32
        if addr == REG_RC_IRQ_STATUS:
            return set(self.irq_status.within(first, last)), m.MASK32
        if addr == REG_RC_IRQ_EN:
            enables = self.inputs.irq_enables
            return {value_at(enables, c) for c in range(first, last + 1)}, m.MASK32
        if addr == REG_RC_STATUS:
            values = set()
            for c in range(first, last + 1):
                values.add(self.rc_status.at(c) | (self.irq.at(c) << 3))
            return values, 0x19
        return None, 0

    def compare(self):
        """Failures and counts of every check that depends on this replay."""
        chk = self.chk
        failures = []
        counts = {}

        def count(what, n=1):
            counts[what] = counts.get(what, 0) + n

        # writes to the sequencer: accepted or refused as predicted
        for index, (cycle, op, addr, data, strobe, err) in enumerate(chk.seq_writes):
            refused = self.refused.get(index)
            if refused is None:
                continue
            count("sequencer writes")
            if op == "TAPW" and err & TAP_BUSY:
                failures.append((cycle, "TAPW %04x not busy" % addr, "status %d" % err))
                continue
            seen = bool(err & TAP_ERROR) if op == "TAPW" else bool(err)
            if seen != refused:
                failures.append((cycle, "%s %04x %08x %s" % (op, addr, data, "refused" if refused else "accepted"),
                                 "%s %d" % ("status" if op == "TAPW" else "pslverr", err)))

        marks = [(int(f[0]), f[2]) for f in chk.cmd_lines
                 if f[1] == "MARK" and len(f) > 2 and f[2] in ("seq_expect_done", "seq_expect_not_done")]
        for index, (cycle, op, addr, data, err) in enumerate(chk.reads):
            if op == "APBR":
                first, last = cycle - SEQ_READ_WINDOW[0], cycle - SEQ_READ_WINDOW[1]
            else:
                first, last = cycle - TAP_WINDOW[0], cycle
            values, mask = self.expected(addr, first, last)
            if values is None:
                continue
            if err:
                failures.append((cycle, "%s %04x without error" % (op, addr), "error %d" % err))
                continue
            count("sequencer reads" if REG_SEQ <= addr < REG_SEQ_END else "run-control status reads")
            if addr == REG_SEQ + seq.SEQ_STATUS:
                count("sequencer status reads")
                due = [x for x in marks if x[0] <= cycle]
                if due:
                    marks = [x for x in marks if x[0] > cycle]
                    want = due[-1][1] == "seq_expect_done"
                    done = {bool(v & seq.STATUS_DONE) for v in values}
                    if done != {want}:
                        failures.append((cycle, "stimulus: sequence %s at this read (%s)" % (
                            "done" if want else "not done", due[-1][1]), "model predicts %s" % (
                            "done" if True in done else "not done")))
            if data & mask not in {v & mask for v in values}:
                want = ",".join("%x" % v for v in sorted({v & mask for v in values}))
                failures.append((cycle, "%s %04x = %s%s" % (op, addr, "" if len(values) == 1 else "one of ", want)
                                 + (" (mask %x)" % mask if mask != m.MASK32 else ""), "%08x" % data))

        self.compare_irq(failures, count)
        return failures, counts

    def compare_irq(self, failures, count):
        chk = self.chk
        if not any(f[1] == "top" for f in chk.port_lines):
            return
        seen = [(int(f[0]), parse_int(f[3])) for f in chk.port_lines if f[1] == "top" and f[2] == "IRQ"]
        seen = [x for x in seen if x[0] > 1 or x[1]]
        want = self.irq.changes()

        # pulses from before a debug reset may still set the interrupt in cycles 0 and 1
        windows = [(fall + 1, chk.reset_hold(fall) + 1) for fall, _, _ in chk.dbg_windows]
        for low, high in windows:
            if value_at(seen, high) != 0:
                failures.append((high, "irq 0 from cycle 2 of the debug reset", "%x" % value_at(seen, high)))
                return
        want = [x for x in want if not any(low <= x[0] <= high for low, high in windows)]
        seen = [x for x in seen if not any(low <= x[0] <= high for low, high in windows)]
        count("irq changes", len(want))
        for index in range(max(len(want), len(seen))):
            expected = want[index] if index < len(want) else None
            got = seen[index] if index < len(seen) else None
            if expected is None or got is None or expected != got:
                where = (expected or got)[0]
                want = "%d at %d" % (expected[1], expected[0]) if expected else "no change"
                failures.append((where, "irq %s" % want, "%d at %d" % (got[1], got[0]) if got else "no change"))
                return

    def stop_latencies(self):
        """Cycles from the event that completed a sequenced stop to the first BLOCK line after it."""
        blocks = sorted(int(f[0]) for f in self.chk.port_lines if f[1] not in ("snk", "top") and f[2] == "BLOCK")
        out = []
        for cycle, outcome, hit in self.completions:
            if not outcome.actions & seq.ACTION_STOP or cycle not in self.transitions:
                continue
            source = cycle - MERGE_AFTER if hit & ((1 << seq.LINE_HALT) - 1) else cycle - self.pin_delay

            # a BLOCK line in the merge cycle belongs to a stop that a continue is still ending
            index = bisect.bisect_left(blocks, cycle + 1)
            if index < len(blocks) and blocks[index] <= cycle + LATENCY_WINDOW:
                out.append(blocks[index] - source)
        return out


def check_sequencer(chk, failures, verbose=False):
    """Replay the network with the sequencer and add its stops and halts to the model's own."""
    inputs = NetworkInputs(chk)
    delays = PIN_MERGE if inputs.edges else PIN_MERGE[:1]
    placements = (False, True) if inputs.tap_writes else (False,)
    tried = []
    for delay in delays:
        replays = [NetworkReplay(inputs, delay, early).run() for early in placements]
        found = []
        for replay in replays:
            found.extend(replay.compare()[0])
        tried.append((replays[0], found))
        if not found:
            break
    chosen, found = next((x for x in tried if not x[1]), tried[0])
    failures.extend(found)
    for what, n in chosen.compare()[1].items():
        chk.count(what, n)
    if len(delays) > 1:
        chk.notes.append("sequencer halt/pin lines at c+%d%s" % (
            chosen.pin_delay, "" if not found else ", no timing explains the run"))

    chk.stop_requests.extend(chosen.seq_requests)
    chk.halt_triggers.extend(chosen.seq_halts)
    chk.seq_trace_fired = chosen.seq_trace
    latencies = chosen.stop_latencies()
    stops = sum(1 for c, o, _ in chosen.completions if o.actions & seq.ACTION_STOP and c in chosen.transitions)
    if stops:
        chk.count("sequenced stops", stops)
    if latencies:
        # printed on every run, because the worst latency over seeds is collected from model.log
        print("sequenced stop latency %d..%d cycles over %d stops with a BLOCK line" % (
            min(latencies), max(latencies), len(latencies)))
    if chk.name.startswith("seq_") and not chk.checked.get("sequencer status reads"):
        failures.append((0, "a compared SEQ_STATUS read", "none"))
    if verbose:
        for cycle, text in chosen.events:
            print("sequencer %d: %s" % (cycle, text))


def check_stopped_reads(chk, failures):
    """RC_STOPPED against the ports' stop intervals, when no shell.log replays the shells."""
    for cycle, op, addr, data, err in chk.reads:
        if op != "APBR" or addr != REG_RC_STOPPED or err:
            continue
        values = set()
        for when in range(cycle - SEQ_READ_WINDOW[0], cycle - SEQ_READ_WINDOW[1] + 1):
            values.add(sum(1 << port for port in range(NUM_PORTS)
                           if any(start <= when < end for start, end in chk.port_stop_intervals[port])))
        chk.count("stopped-bit reads")
        if data not in values:
            failures.append((cycle, "APBR %04x = %s" % (addr, ",".join("%04x" % v for v in sorted(values))),
                             "%08x" % data))


# Trace port: review cases and resets

PORT_REVIEW_TESTS = ("stream_secure", "stale_buffer", "stale_memory", "stale_stream", "stream_fn_reset",
                     "stream_reset_phase", "stream_partial_block", "stream_dbg_reset", "stream_clear_staged",
                     "stream_clear_stopped")
REG_SNK_CTRL = 0x0400
REG_SNK_STATUS = 0x0404
REG_SNK_BUF_ADDR = 0x0424
REG_SNK_BUF_DATA_LO = 0x0428
REG_SNK_BUF_DATA_HI = 0x042C
REG_SNK_PORT_HELD = 0x0438
REG_SNK_PORT_LOST = 0x043C
SNK_ENABLE = 0x01
SNK_CLEAR = 0x08
MODE_BUFFER = 0
MODE_MEMORY = 1
MODE_STREAM = 2
STATUS_SECURE = 0x20
STATUS_LOCKED = 0x40
STATUS_IDLE = 0x80
BURST_WORDS = 16
PORT_FIFO_WORDS = 4
PORT_SECURE_WORDS = 8      # secure words that may still leave once the sink sees sec_dbg_en low
SEC_SLACK = 2              # cycles between the model's sec_dbg_en change and the reader's view of it
RESET_EDGE = 2             # sink registers take a debug reset at edge 2 (log fall + 2)
READ_SAMPLE = (5, 1)       # an APB read with PREADY in k samples the sink in k - 5 .. k - 1
IDLE_RISE = 4              # STATUS.IDLE is high at most 4 cycles after the last transfer
IDLE_SURE = 8              # a word that ends this far after a read was still in flight when read
CANDIDATE_LIMIT = 256
IN_FLIGHT_WORDS = 2        # old words that may end inside a window: one ending at the fall, one in flight


def sink_mode(ctrl):
    mode = ((ctrl >> 1) & 1) | (((ctrl >> 5) & 1) << 1)
    return MODE_STREAM if mode == 3 else mode


@dataclass
class PortSession:
    """Words the sink keeps from one CLEAR or debug reset to the next, in RAM order."""
    start: int
    mode: int
    opened_by: str
    window: tuple = (0, -1)
    words: list = field(default_factory=list)
    written: list = field(default_factory=list)   # cycle each word reached the RAM (pads: the cycle before)
    headers: list = field(default_factory=list)
    pins: list = field(default_factory=list)      # (cycle, start flag, word) in order
    cut: bool = False
    pad_points: list = field(default_factory=list)
    end: int = 1 << 62

    def add_record(self, record):
        """Place one record (list of (cycle, word)) after block and burst pads."""
        while self.pad_points and self.pad_points[0] < record[0][0]:
            self.pad_to(BURST_WORDS, self.pad_points.pop(0))
        header = record[0][1]
        count = ((header >> 8) & 3) + 1
        if len(self.words) % r.BLOCK_WORDS + count > r.BLOCK_WORDS:
            self.pad_to(r.BLOCK_WORDS, record[0][0] - 1)
        self.headers.append(len(self.words))
        for cycle, word in record:
            self.words.append(word)
            self.written.append(cycle)

    def pad_to(self, size, cycle):
        cycle = max([cycle] + self.written[-1:])
        while len(self.words) % size:
            self.words.append(0)
            self.written.append(cycle)


class PortReview:
    """Sink staging, buffer reads and the trace port pins against the bench logs.

    The bench logs every word the sink takes from the funnel (stage.log) and the capture device
    logs every word on the pins (trc_words.log). The sessions come from cmds.log: each accepted
    CLEAR and each debug reset starts one, and the MARK trc_window lines give the cycles in which
    the word in flight at that reset may still finish or be cut.
    """

    def __init__(self, chk):
        self.chk = chk
        self.failures = []
        self.sessions = []
        self.windows = []
        self.cuts = []
        self.pins = []
        self.candidates = {}     # session index -> list of (words, replaced headers, low at each push)
        self.read_positions = {}  # session index -> [RAM positions read, words written at the last read]

    def fail(self, cycle, expected, seen):
        self.failures.append((cycle, expected, seen))

    # logs

    def load(self):
        chk = self.chk
        stage = read_lines(os.path.join(chk.logdir, "stage.log"))
        pins = read_lines(os.path.join(chk.logdir, "trc_words.log"))
        if stage is None:
            raise Mismatch(0, "stage.log", "missing in %s" % chk.logdir, "port")
        self.pins = []
        for fields in pins or []:
            if fields[0] == "CUT":
                self.cuts.append((int(fields[1]), int(fields[2])))
            else:
                self.pins.append((int(fields[0]), int(fields[1]), parse_int(fields[2])))
        self.build_sessions(stage)

    def build_sessions(self, stage):
        chk = self.chk
        sessions = [PortSession(start=0, mode=MODE_BUFFER, opened_by="start")]
        enable = False
        for fields in chk.cmd_lines:
            cycle, op = int(fields[0]), fields[1]
            if op == "MARK" and len(fields) == 5 and fields[2] == "trc_window":
                self.windows.append((int(fields[3]), int(fields[4])))
            elif op == "APBW" and parse_int(fields[2]) == REG_SNK_CTRL and not int(fields[6]):
                data = parse_int(fields[3])
                if data & SNK_CLEAR and not enable:
                    sessions.append(PortSession(start=cycle + REG_DELAY, mode=sink_mode(data), opened_by="CLEAR"))
                if enable and not data & SNK_ENABLE and sessions[-1].mode == MODE_MEMORY:
                    sessions[-1].pad_points.append(cycle + REG_DELAY)
                enable = bool(data & SNK_ENABLE)
            elif op == "RST" and fields[2] == "DBG" and fields[3] == "0":
                sessions.append(PortSession(start=cycle + RESET_EDGE, mode=MODE_BUFFER, opened_by="debug reset"))
                enable = False
        for previous, session in zip(sessions, sessions[1:]):
            previous.end = session.start
            inside = [w for w in self.windows if w[0] - 4 <= session.start <= w[1]]
            if inside:
                session.window = inside[0]

        # records by the cycle of their first word
        records = []
        for fields in stage:
            cycle, sop, word = int(fields[0]), int(fields[1]), parse_int(fields[2])
            if sop or not records:
                records.append([])
            records[-1].append((cycle, word))
        starts = [s.start for s in sessions]
        for record in records:
            index = bisect.bisect_right(starts, record[0][0]) - 1
            sessions[index].add_record(record)
        for session in sessions:
            for cycle in session.pad_points:
                session.pad_to(BURST_WORDS, cycle)
        self.sessions = sessions

    def snk_stream(self):
        """Every word since the last debug reset, each session from a block boundary, for the TraceChecker."""
        since = max([i for i, s in enumerate(self.sessions) if s.opened_by != "CLEAR"], default=0)
        words = []
        for session in self.sessions[since:]:
            words.extend([0] * (-len(words) % r.BLOCK_WORDS))
            words.extend(session.words)
        return list(enumerate(words))

    def feed_trace(self):
        chk = self.chk
        words = self.snk_stream()
        chk.trace_via = {"SNK": words}
        chk.trace_words = words
        chk.trace_kind = "SNK"
        chk.trace_present = bool(words)

    # pins

    def assign_pins(self):
        """Hand every word on the pins to the session it belongs to.

        Inside a reset's window the session before it may still finish the word that was on the
        pins when the port reset fell, and the one before that if it ended just before the fall,
        or have its word cut. After the window only the new session's words come, from its first.
        """
        current = 0
        finished = 0
        cut = False
        events = sorted([(c, 0, s, w) for c, s, w in self.pins] + [(c, 1, n, None) for c, n in self.cuts])
        for cycle, is_cut, flag, word in events:
            while current + 1 < len(self.sessions) and cycle >= self.sessions[current + 1].start and \
                    cycle > self.sessions[current + 1].window[1]:
                current += 1
                finished = 0
                cut = False
            following = self.sessions[current + 1] if current + 1 < len(self.sessions) else None
            in_window = following is not None and following.window[0] <= cycle <= following.window[1]
            session = self.sessions[current]
            if is_cut:
                if not in_window or cut:
                    self.fail(cycle, "a cut word only inside a declared port reset window", "CUT after %d transfers" % flag)
                    return False
                cut = True
                session.cut = True
                continue
            if in_window:
                finished += 1
                if cut or finished > IN_FLIGHT_WORDS:
                    self.fail(cycle, "at most %d words of the old session ending after %s at %d, none after a cut" % (
                        IN_FLIGHT_WORDS, following.opened_by, following.start), "%016x" % word)
                    return False
            if session.mode != MODE_STREAM:
                self.fail(cycle, "no word on the pins outside stream mode (session from %d)" % session.start,
                          "%016x" % word)
                return False
            position = len(session.pins)
            if position >= len(session.words):
                self.fail(cycle, "at most %d words of the session from %d" % (len(session.words), session.start),
                          "word %d %016x" % (position, word))
                return False
            if flag != int(position % r.BLOCK_WORDS == 0):
                self.fail(cycle, "trc_start %d on word %d of the session from %d" % (
                    int(position % r.BLOCK_WORDS == 0), position, session.start), "%d" % flag)
                return False
            session.pins.append((cycle, flag, word))
        return True

    # secure records

    def sec_changes(self):
        return sorted(self.chk.sec_changes)

    def sec_at(self, cycle):
        state = False
        for when, enabled in self.sec_changes():
            if when > cycle:
                break
            state = enabled
        return state

    def push_window(self, session, index):
        """Cycles in which the reader may have pushed word index into the FIFO.

        The FIFO holds four words, so word i goes in only after word i - 4 has been loaded into the
        shift register, which happens after the last transfer of word i - 5.
        """
        low = max(session.start, session.written[index])
        if index > PORT_FIFO_WORDS and index - PORT_FIFO_WORDS - 1 < len(session.pins):
            low = max(low, session.pins[index - PORT_FIFO_WORDS - 1][0] - 1)
        high = session.pins[index][0] if index < len(session.pins) else session.end
        return low, high

    def replace(self, session, low_at):
        """Pin words and replaced headers when header h was pushed with sec_dbg_en low exactly if low_at[h].

        A CLEAR holds every port, and a port is released by a full record with an address or a
        loss record that goes out whole.
        """
        out = list(session.words)
        held = set(range(NUM_PORTS)) if session.opened_by == "CLEAR" else set()
        replaced = []
        for h in session.headers:
            header = session.words[h]
            kind, port = header & 0xF, (header >> 4) & 0xF
            count = ((header >> 8) & 3) + 1
            secure = bool((header >> 10) & 1)
            if (secure and low_at[h]) or (kind == r.TYPE_COMPACT and port in held):
                for k in range(h, min(h + count, len(out))):
                    out[k] = 0
                held.add(port)
                replaced.append(h)
            elif kind == r.TYPE_LOSS or (kind == r.TYPE_FULL and not (header >> 13) & 1):
                held.discard(port)
        return out, replaced

    def push_choices(self, session):
        """Every assignment of sec_dbg_en at the header pushes that keeps the pushes in order.

        Each header gets the number of sec_dbg_en changes before its push (its epoch). A change
        inside the push window of some headers splits them once: those in front were pushed
        before it.
        """
        changes = self.sec_changes()
        known = {}
        loose = []
        groups = {}
        for h in session.headers:
            low, high = self.push_window(session, h)
            known[h] = sum(1 for when, _ in changes if when < low - SEC_SLACK)
            inside = [k for k, (when, _) in enumerate(changes) if low - SEC_SLACK <= when <= high + SEC_SLACK]
            if inside:
                loose.append((h, inside))
                for k in inside:
                    groups.setdefault(k, []).append(h)
        splits = [{}]
        for k, group in sorted(groups.items()):
            splits = [{**split, k: n} for split in splits for n in range(len(group) + 1)]
            if len(splits) > CANDIDATE_LIMIT:
                self.chk.notes.append("session from %d: too many push orders, %d tried" % (
                    session.start, CANDIDATE_LIMIT))
                splits = splits[:CANDIDATE_LIMIT]
                break
        choices = []
        for split in splits:
            epoch = dict(known)
            ordered = True
            for h, inside in loose:
                after = [groups[k].index(h) >= split.get(k, 0) for k in inside]
                ordered = ordered and after == sorted(after, reverse=True)
                epoch[h] += sum(after)
            epochs = [epoch[h] for h in session.headers]
            if not ordered or any(a > b for a, b in zip(epochs, epochs[1:])):
                continue
            choice = {}
            for h in session.headers:
                choice[h] = not (changes[epoch[h] - 1][1] if epoch[h] else False)
            choices.append(choice)
        return choices

    def match_session(self, index, session):
        """Pin words against the staged words with the replacement rules; keeps the matching choices."""
        seen = [word for _, _, word in session.pins]
        best = None
        matching = []
        for choice in self.push_choices(session):
            out, replaced = self.replace(session, choice)
            if out[:len(seen)] == seen:
                matching.append((out, replaced, choice))
                continue
            wrong = next(k for k, word in enumerate(seen) if word != out[k])
            if best is None or wrong > best[0]:
                best = (wrong, out)
        self.candidates[index] = matching
        if not matching and best is not None:
            k, out = best
            self.fail(session.pins[k][0], "pin word %d of the session from %d = %016x (staged %016x)" % (
                k, session.start, out[k], session.words[k]), "%016x" % seen[k])
        return bool(matching)

    def secure_bound(self, index, session):
        """Words with secure content that leave after the sink sees sec_dbg_en fall."""
        worst = 0
        for when, enabled in self.sec_changes():
            if enabled or not session.pins or not session.start < when < session.pins[-1][0]:
                continue
            count = 0
            for h in session.headers:
                header = session.words[h]
                if not (header >> 10) & 1 or self.push_window(session, h)[0] >= when + SEC_SLACK:
                    continue
                for k in range(h, min(h + ((header >> 8) & 3) + 1, len(session.pins))):
                    cycle, _, word = session.pins[k]
                    count += int(cycle > when + 1 and word != 0)
            self.chk.count("port secure bounds")
            worst = max(worst, count)
            if count > PORT_SECURE_WORDS:
                self.fail(when, "at most %d words with secure content after sec_dbg_en falls" % PORT_SECURE_WORDS,
                          "%d" % count)
        return worst

    def held_only(self, index, candidate):
        """Replaced records that the SECURE rule alone would have let through."""
        session = self.sessions[index]
        _, replaced, low_at = candidate
        return sum(1 for h in replaced if not ((session.words[h] >> 10) & 1 and low_at[h]))

    # registers

    def session_at(self, cycle):
        starts = [s.start for s in self.sessions]
        return bisect.bisect_right(starts, cycle) - 1

    def held_range(self, index, cycle, register):
        """SNK_PORT_HELD or SNK_PORT_LOST values a read sampling at cycle may return."""
        session = self.sessions[index]
        values = set()
        for _, replaced, _ in self.candidates.get(index, []) or [(None, [], None)]:
            sure = maybe = 0
            for h in replaced:
                header = session.words[h]
                amount = 1
                if register == REG_SNK_PORT_LOST:
                    amount = header >> 35 if header & 0xF == r.TYPE_FULL else 0
                low, high = self.push_window(session, h)
                if high < cycle - READ_SAMPLE[0]:
                    sure += amount
                if low <= cycle:
                    maybe += amount
            values.add((min(sure, m.MASK32), min(maybe, m.MASK32)))
        return values

    def check_held_reads(self):
        for cycle, op, addr, data, err in self.chk.reads:
            if err or op != "APBR" or addr not in (REG_SNK_PORT_HELD, REG_SNK_PORT_LOST):
                continue
            index = self.session_at(cycle - READ_SAMPLE[0])
            if self.session_at(cycle - READ_SAMPLE[1]) != index:
                continue
            ranges = self.held_range(index, cycle, addr)
            self.chk.count("port held and lost reads")
            if not any(lo <= data <= hi for lo, hi in ranges):
                self.fail(cycle, "APBR %04x in %s" % (addr, ", ".join("%d..%d" % x for x in sorted(ranges))),
                          "%d" % data)

    def check_idle(self, index, session):
        """STATUS.IDLE low while a staged word waits to leave, high once every one has left."""
        if not session.written:
            return
        for cycle, op, addr, data, err in self.chk.reads:
            if err or op != "APBR" or addr != REG_SNK_STATUS:
                continue
            sample_lo, sample_hi = cycle - READ_SAMPLE[0], cycle - READ_SAMPLE[1]
            if self.session_at(sample_lo) != index or self.session_at(sample_hi) != index:
                continue
            taken = bisect.bisect_right(session.written, sample_hi + 2)
            if taken > bisect.bisect_right(session.written, sample_lo - 6) or taken == 0:
                continue
            if taken > len(session.pins):
                if index != len(self.sessions) - 1:
                    continue
                want = 0
            else:
                out = max(c for c, _, _ in session.pins[:taken])
                if out < sample_lo - IDLE_RISE - 1:
                    want = STATUS_IDLE
                elif out > sample_hi + IDLE_SURE:
                    want = 0
                else:
                    continue
            self.chk.count("port idle reads")
            if data & STATUS_IDLE != want:
                self.fail(cycle, "STATUS.IDLE %d (%d words staged, the last of them left the pins in cycle %s)" % (
                    bool(want), taken, session.pins[taken - 1][0] if taken <= len(session.pins) else "none"),
                    "%08x" % data)
                return

    def locked_at(self, index, cycle):
        """STATUS.SECURE and LOCKED of a session in a cycle, None when one of them changes nearby."""
        session = self.sessions[index]
        first = next((session.written[h] for h in session.headers if (session.words[h] >> 10) & 1), None)
        if first is None or first > cycle + 8:
            return False, False
        low_from = first if not self.sec_at(first) else next(
            (when for when, enabled in self.sec_changes() if when > first and not enabled), None)
        if first >= cycle - 8 or (low_from is not None and cycle - 8 <= low_from <= cycle + 8):
            return None
        return True, low_from is not None and low_from < cycle

    def ram_word(self, index, cycle, position):
        """RAM word at a position as the session has written it by a cycle, None while it is written."""
        written = self.sessions[index].written
        if bisect.bisect_right(written, cycle) > bisect.bisect_left(written, cycle - 12):
            return None
        count = bisect.bisect_right(written, cycle)
        if count <= position:
            return 0
        return self.sessions[index].words[position + BUFFER_WORDS * ((count - 1 - position) // BUFFER_WORDS)]

    def check_buffer_reads(self):
        """SNK_BUF_DATA_LO/HI and SNK_BUF_ADDR against the RAM contents of each session."""
        addr_reg = 0
        latch = 0
        known = True
        for fields in self.chk.cmd_lines:
            cycle, op = int(fields[0]), fields[1]
            if op == "RST" and fields[2] == "DBG" and fields[3] == "0":
                addr_reg, latch, known = 0, 0, True
                continue
            if op not in ("APBW", "TAPW", "APBR", "TAPR"):
                continue
            addr, data = parse_int(fields[2]), parse_int(fields[3])
            err = int(fields[6]) if op == "APBW" else int(fields[5]) if op == "APBR" else parse_int(fields[4])
            if err:
                continue
            if op in ("APBW", "TAPW"):
                if addr == REG_SNK_BUF_ADDR:
                    addr_reg, known = data & (BUFFER_WORDS - 1), True
                elif addr == REG_SNK_CTRL and data & SNK_CLEAR:
                    latch = 0
                continue
            if addr not in (REG_SNK_BUF_ADDR, REG_SNK_BUF_DATA_LO, REG_SNK_BUF_DATA_HI) or not known:
                continue
            secure = op == "APBR" and not (parse_int(fields[4]) >> 1) & 1
            index = self.session_at(cycle - READ_SAMPLE[0])
            state = self.locked_at(index, cycle - READ_SAMPLE[1])
            if state is None or self.session_at(cycle - READ_SAMPLE[1]) != index:
                self.chk.notes.append("cycle %d: %s %04x not compared, sink state changing" % (cycle, op, addr))
                known = False
                continue
            blocked = state[1] and not secure
            if addr == REG_SNK_BUF_ADDR:
                want = addr_reg
            elif blocked:
                want = 0
            elif addr == REG_SNK_BUF_DATA_LO:
                word = self.ram_word(index, cycle - READ_SAMPLE[0], addr_reg)
                if word is None:
                    self.chk.notes.append("cycle %d: buffer word %x not compared, written meanwhile" % (cycle, addr_reg))
                    known = False
                    continue
                want, latch = word & m.MASK32, word >> 32
                written = bisect.bisect_right(self.sessions[index].written, cycle - READ_SAMPLE[0])
                self.read_positions.setdefault(index, [set(), 0])[0].add(addr_reg)
                self.read_positions[index][1] = min(written, BUFFER_WORDS)
            else:
                want = latch
                addr_reg = (addr_reg + 1) % BUFFER_WORDS
            if addr == REG_SNK_BUF_ADDR:
                self.chk.count("buffer address reads")
            else:
                self.chk.count("buffer reads, %s" % ("locked" if blocked else "zero" if want == 0 else "nonzero"))
            if data != want:
                self.fail(cycle, "%s %04x = %08x (session from %d%s)" % (
                    op, addr, want, self.sessions[index].start, ", locked" if blocked else ""), "%08x" % data)
                return

    def check_stale_coverage(self):
        """Every RAM word not written since the CLEAR or debug reset is read after each of them."""
        kinds = set()
        for index, (read, written) in sorted(self.read_positions.items()):
            if written >= BUFFER_WORDS:
                continue
            session = self.sessions[index]
            kinds.add(session.opened_by)
            missing = sorted(set(range(written, BUFFER_WORDS)) - read)
            self.chk.count("stale words read", BUFFER_WORDS - written - len(missing))
            if missing:
                self.fail(session.start, "every stale word read after the %s at %d" % (session.opened_by, session.start),
                          "%d not read, first %03x" % (len(missing), missing[0]))
        if not {"CLEAR", "debug reset"} <= kinds:
            self.fail(0, "stale words read after a CLEAR and after a debug reset", ", ".join(sorted(kinds)) or "none")

    def check_status_bits(self):
        for cycle, op, addr, data, err in self.chk.reads:
            if err or addr != REG_SNK_STATUS:
                continue
            index = self.session_at(cycle - READ_SAMPLE[0])
            state = self.locked_at(index, cycle - READ_SAMPLE[1])
            if state is None or self.session_at(cycle - READ_SAMPLE[1]) != index:
                continue
            want = (STATUS_SECURE if state[0] else 0) | (STATUS_LOCKED if state[1] else 0)
            self.chk.count("status secure and locked reads")
            if data & (STATUS_SECURE | STATUS_LOCKED) != want:
                self.fail(cycle, "STATUS.SECURE %d LOCKED %d" % state, "%08x" % data)
                return

    # accounting

    def check_accounting(self, trace):
        """Records on the pins + FN_LOSS + SNK_PORT_HELD = records offered, per port, and the loss
        counts carried by records on the pins + SNK_PORT_LOST = FN_LOSS, over all ports."""
        streams = [i for i, s in enumerate(self.sessions) if s.mode == MODE_STREAM]
        if trace is None or not trace.complete or len(streams) != 1 or not self.candidates.get(streams[0]):
            self.fail(0, "one complete stream session with matching pins for the accounting", "none")
            return
        session = self.sessions[streams[0]]
        replaced = set(self.candidates[streams[0]][0][1])
        delivered = [0] * NUM_PORTS
        withheld = [0] * NUM_PORTS
        carried = 0
        for h in session.headers:
            header = session.words[h]
            kind, port = header & 0xF, (header >> 4) & 0xF
            transaction = kind in (r.TYPE_COMPACT, r.TYPE_FULL)
            if h in replaced:
                withheld[port] += int(transaction)
            else:
                delivered[port] += int(transaction)
                carried += header >> 35 if kind in (r.TYPE_FULL, r.TYPE_LOSS) else 0
        quiet_from = max((int(f[0]) for f in self.chk.port_lines), default=0) + 64
        loss = {}
        registers = {}
        for cycle, op, addr, data, err in self.chk.reads:
            if err or cycle < quiet_from:
                continue
            if REG_FN_LOSS <= addr < REG_FN_LOSS + 4 * NUM_PORTS:
                loss[(addr - REG_FN_LOSS) // 4] = data
            elif addr in (REG_SNK_PORT_HELD, REG_SNK_PORT_LOST):
                registers[addr] = data
        if len(loss) != NUM_PORTS or len(registers) != 2:
            self.fail(0, "FN_LOSS of every port, SNK_PORT_HELD and SNK_PORT_LOST read after the traffic",
                      "%d ports, %d sink registers" % (len(loss), len(registers)))
            return
        for port in range(NUM_PORTS):
            lo, hi = trace.traced[port]
            total = delivered[port] + loss[port] + withheld[port]
            self.chk.count("port record accounting")
            if not lo <= total <= hi:
                self.fail(0, "port %d records on the pins %d + FN_LOSS %d + replaced %d = offered %d..%d" % (
                    port, delivered[port], loss[port], withheld[port], lo, hi), "%d" % total)
                return
        if sum(withheld) != registers[REG_SNK_PORT_HELD]:
            self.fail(0, "SNK_PORT_HELD %d records replaced" % sum(withheld), "%d" % registers[REG_SNK_PORT_HELD])
        if carried + registers[REG_SNK_PORT_LOST] != sum(loss.values()):
            self.fail(0, "loss counts on the pins %d + SNK_PORT_LOST = FN_LOSS %d" % (carried, sum(loss.values())),
                      "SNK_PORT_LOST %d" % registers[REG_SNK_PORT_LOST])
        self.chk.count("port loss accounting")

    def run(self, trace, test):
        if not self.assign_pins():
            return
        last_stream = max([i for i, s in enumerate(self.sessions) if s.mode == MODE_STREAM], default=None)
        worst = 0
        for index, session in enumerate(self.sessions):
            if session.mode != MODE_STREAM:
                continue
            self.chk.count("port words compared", len(session.pins))
            self.match_session(index, session)
            worst = max(worst, self.secure_bound(index, session))
            self.check_idle(index, session)
            if index == last_stream and not test.startswith("stale_"):
                if len(session.pins) != len(session.words):
                    self.fail(session.pins[-1][0] if session.pins else session.start,
                              "every one of the %d staged words on the pins" % len(session.words),
                              "%d" % len(session.pins))
        if not self.chk.checked.get("port words compared") and not test.startswith("stale_"):
            self.fail(0, "words on the trace port pins", "none")
        self.check_held_reads()
        self.check_buffer_reads()
        self.check_status_bits()
        if test == "stream_secure":
            self.check_accounting(trace)
            held = sum(len(c[0][1]) for c in self.candidates.values() if c)
            by_port = sum(self.held_only(i, c[0]) for i, c in self.candidates.items() if c)
            carried = sum(self.sessions[i].words[h] >> 35 for i, c in self.candidates.items() if c
                          for h in c[0][1] if self.sessions[i].words[h] & 0xF == r.TYPE_FULL)
            print("stream_secure: %d records replaced, %d of them by the port rule alone, %d losses carried by them, "
                  "at most %d secure words after a fall of sec_dbg_en" % (held, by_port, carried, worst))
            if not by_port:
                self.fail(0, "records replaced by the port rule alone (compact, pushed with sec_dbg_en high or "
                          "without SECURE)", "none of %d" % held)
            if not carried:
                self.fail(0, "a replaced full record carrying a loss count", "none")
        if test == "stream_partial_block" and last_stream is not None:
            if len(self.sessions[last_stream].words) % r.BLOCK_WORDS == 0:
                self.fail(0, "a partial block staged when the traffic stopped", "whole blocks")
        if test.startswith("stale_"):
            self.check_stale_coverage()
        dropped = sum(1 for s in self.sessions if s.cut)
        self.chk.count("cut words", dropped)
        for session in self.sessions[1:]:
            if session.mode == MODE_STREAM and session.pins and session.opened_by != "start":
                self.chk.count("port resets followed by a block start")



def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--logdir", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--verbose", action="store_true")
    parser.add_argument("--no-valid-log", action="store_true", help="hand-written logs without valid.log")
    args = parser.parse_args()
    chk = Checker(args.logdir, args.test)
    failures = []
    try:
        chk.run()
        errors = sorted(e for p in chk.ports for e in p.errors)
        if errors:
            failures.append((errors[0][0], "AXI4 legal traffic at the monitor", errors[0][1]))
            chk.notes.append("%d protocol errors in ports.log" % len(errors))
        check_sequencer(chk, failures, args.verbose)
        chk.resolve_stop_reads()
        compare_reads(chk, failures)
        if args.test == "dbg_reset_open_stats":
            check_snapshots_compared(chk, failures)
        check_stops(chk, failures)
        # every read-out test must leave its log, and other tests check it when they wrote one
        if os.path.exists(os.path.join(args.logdir, nd_ni.LOG_NAME)):
            nd_ni.check(chk, failures, args.logdir)
        elif args.test.startswith("ni_"):
            failures.append((0, "a read-out log %s" % nd_ni.LOG_NAME, "none in the log folder"))
        nd_stop_raise.check(chk, failures, required=not args.no_valid_log)
        check_outputs(chk, failures)
        nd_ring.check(chk, failures)
        if os.path.exists(os.path.join(args.logdir, "shell.log")):
            import nd_shell_status
            nd_shell_status.check(chk, failures)
        else:
            check_stopped_reads(chk, failures)
        review = None
        if args.test in PORT_REVIEW_TESTS:
            review = PortReview(chk)
            review.load()
            review.feed_trace()
        if chk.trace_present:
            trace = TraceChecker(chk)
            trace.run()
            failures.extend(trace.failures)
            nd_loss.check(chk, trace, failures, args.test.startswith("loss_"))
            check_funnel_counts(chk, trace, failures)
            if chk.trace_kind == "PORT":
                nd_stream.check(chk, trace, failures, args.test in STREAM_TESTS)
                if args.test in STREAM_TESTS and not trace.sink_may_stop() and not trace.held:
                    check_record_accounting(chk, trace, failures)
        if args.test in STREAM_TESTS and chk.trace_kind != "PORT":
            failures.append((0, "words captured on the trace port", "none"))
        if review is not None:
            review.run(trace if chk.trace_present else None, args.test)
            failures.extend(review.failures)
        if args.test.startswith("fn_reset_edge") or args.test == "sink_port_fn_reset":
            check_reset_quiet(chk, failures)
        if args.test.startswith(("sink_port_", "loss_")):
            check_record_accounting(chk, trace if chk.trace_present else None, failures)
        if args.test in ("fn_reset_edge", "fn_reset_edge_dir"):
            check_reset_edges(chk, trace if chk.trace_present else None, failures)
        if args.test.startswith(("fairness_", "sink_share_")):
            failures.extend(nd_share.check(chk, trace if chk.trace_present else None, args.test))
    except Mismatch as error:
        failures.append((error.cycle, error.expected, error.seen))
    paired = sum(len(p.completions) for p in chk.ports)
    if paired:
        chk.count("transactions paired", paired)
    if args.verbose:
        for port, model in enumerate(chk.ports):
            ev = chk.events[port]
            if not model.all_txns:
                continue
            print("port %x: %d commands, %d completed, %d untracked, matches %s, triggers %s" % (
                port, len(model.all_txns), len(model.completions), len(model.maybe_untracked), ev.counts,
                ["%d:f%d" % (t.cycle, t.filt) for t in ev.triggers][:8]))
        for start, end in getattr(chk, "stop_intervals", []):
            print("stop from cycle %d to %s" % (start, end if end < 1 << 60 else "end"))
    if args.verbose or failures:
        for key, value in sorted(chk.checked.items()):
            print("checked %s: %d" % (key, value))
        for note in chk.notes[:20]:
            print("note: %s" % note)
        if not chk.trace_present:
            print("note: no trace.log, trace not compared")
    if not chk.checked and not failures:
        failures.append((0, "something to compare", "no checked item in %s" % args.logdir))
    if failures:
        failures.sort(key=lambda f: f[0])
        cycle, expected, seen = failures[0]
        print("RESULT FAIL %s cycle=%d expected %s seen %s" % (args.test, cycle, expected, seen))
        return 1
    print("RESULT PASS %s" % args.test)
    return 0


if __name__ == "__main__":
    sys.exit(main())
