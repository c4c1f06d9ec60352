"""Memory mode of the trace sink, replayed from the sink port and the register log."""

REG_SNK_CTRL = 0x0400
REG_SNK_STATUS = 0x0404
REG_SNK_WRPTR = 0x040C
REG_SNK_RING_BASE = 0x0410
REG_SNK_RING_SIZE = 0x0414
REG_SNK_ERR_ADDR = 0x0420
REG_SNK_WORDS = 0x0430

CTRL_ENABLE = 0x1
CTRL_MODE = 0x2
CTRL_CLEAR = 0x8

BURST_BEATS = 16
BURST_BYTES = 8 * BURST_BEATS
RING_SIZE_MIN = 12
RING_SIZE_MAX = 24
MASK32 = (1 << 32) - 1

REG_DELAY = -2          # a write logged at PREADY cycle k acts in k - 2
READ_SETTLE = 8         # a read is compared only when the value held for this many cycles
RESET_EDGE = 2          # the writer and the sink registers take a reset at edge 2 (log fall + 2)
STALE_AW_MAX = 2        # AWs after a debug reset: one waiting at the fall and one raised at edge 0 or 1
STATUS_RESET = 0x80
AW_FIELDS = {"id": 0, "len": 15, "size": 3, "burst": 1, "cache": 2, "prot": 2}


class Ring:
    """Acknowledged pointer, word count and error address of the sink in memory mode.

    Bursts are issued in ring order after the last acknowledged one, at most one
    response per burst. A functional reset abandons at edge 2 every burst without
    a response, and the sink issues them again with the same data. A debug reset
    leaves the memory side live: the bursts raised before edge 2 are stale, get
    their beats (strobes only on the beat already loaded at edge 1) and their
    responses, and move no pointer. STATUS reads 0 until they are answered, and
    a CLEAR is ignored until then, so no burst of a new ring comes before.
    """

    def __init__(self, chk, failures):
        self.chk = chk
        self.failures = failures
        self.base_reg = 0
        self.size_reg = RING_SIZE_MIN
        self.enable = False
        self.memory = False
        self.known = True
        self.history = []       # (cycle, wrptr, words low, words high, err_addr, stopped, after debug reset, stale open)
        self.failures_seen = False
        self.stale = []         # bursts raised before a debug reset's edge 2 and not yet answered
        self.stale_from = None  # edge 2 of the last debug reset while its bursts may still be raised
        self.stale_aw_left = 0
        self.stale_next = 0
        self.dbg_fall = None     # log cycle of the last debug reset's edge 0 until its edge 2
        self.early = []          # W beats taken ahead of their AW, which the sink may raise together
        self.stale_strobe_free = False
        self.after_debug = False
        self.clear_state(0)

    def clear_state(self, cycle):
        self.base = self.base_reg & ~((1 << self.size_reg) - 1)
        self.size = self.size_reg
        self.acked = 0
        self.acked_bursts = 0
        self.words = 0
        self.words_after_error = 0
        self.err_addr = 0
        self.stopped = False
        self.outstanding = []
        self.staged = {}        # burst number since the clear -> beats of its longest earlier attempt
        self.note(cycle)

    def note(self, cycle):
        value = (self.acked, self.words, min(self.words + self.words_after_error, MASK32), self.err_addr,
                 self.stopped, self.after_debug, bool(self.stale))
        if not self.history or self.history[-1][1:] != value:
            self.history.append((cycle,) + value)

    def fail(self, cycle, expected, seen):
        if not self.failures_seen:
            self.failures.append((cycle, expected, seen))
        self.failures_seen = True

    # register writes and resets

    def write(self, cycle, addr, data, strb):
        mask = sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1)
        data &= mask
        if addr == REG_SNK_RING_BASE:
            self.base_reg = ((self.base_reg & ~mask) | data) & ~0xFFF & MASK32
        elif addr == REG_SNK_RING_SIZE and strb & 1:
            self.size_reg = min(max(data & 0x1F, RING_SIZE_MIN), RING_SIZE_MAX)
        elif addr == REG_SNK_CTRL and strb & 1:
            # a CLEAR needs the sink idle, which it is not while stale bursts are open
            if data & CTRL_CLEAR and not self.enable and not self.stale:
                self.memory = bool(data & CTRL_MODE)
                self.known = True
                self.stale_from = None
                self.after_debug = False
                self.clear_state(cycle)
            self.enable = bool(data & CTRL_ENABLE)
            if self.enable and self.after_debug:
                self.after_debug = False
                self.note(cycle)

    def debug_reset(self, cycle):
        """At the fall: the writer runs on at edges 0 and 1, one more AW may be raised."""
        if self.memory and self.known:
            self.stale_aw_left = STALE_AW_MAX
            self.dbg_fall = cycle

    def debug_reset_edge2(self, cycle):
        """Edge 2: the sink registers are cleared, and every open burst is stale."""
        if self.memory and self.known and self.dbg_fall is not None:
            self.stale_next = self.expected_addr()
            self.stale.extend(self.outstanding)
            self.stale_from = cycle
            self.stale_strobe_free = True
        self.dbg_fall = None
        self.outstanding = []
        self.base_reg = 0
        self.size_reg = RING_SIZE_MIN
        self.enable = False
        self.memory = False
        self.after_debug = True
        self.clear_state(cycle)

    def keep_attempt(self, burst):
        if len(burst["beats"]) > len(self.staged.get(burst["seq"], [])):
            self.staged[burst["seq"]] = list(burst["beats"])

    def functional_reset(self, cycle):
        """Edge 2: the memory side was in reset, so every burst without a response is abandoned."""
        for burst in self.outstanding:
            self.keep_attempt(burst)
        self.outstanding = []
        self.stale = []
        self.stale_from = None
        self.early = []

    # sink port

    def expected_addr(self):
        offset = (self.acked + BURST_BYTES * len(self.outstanding)) % (1 << self.size)
        return self.base + offset

    def on_aw(self, cycle, fields):
        if not self.known:
            return
        values = dict(zip(("id", "addr", "len", "size", "burst", "cache", "prot"), (int(x, 16) for x in fields)))
        if self.stale_from is not None:
            self.on_stale_aw(cycle, values)
            return
        if self.dbg_fall is not None:
            if self.stale_aw_left == 0:
                self.fail(cycle, "at most one AW raised at edge 0 or 1 of the debug reset", "AW %08x" % values["addr"])
            self.stale_aw_left = max(0, self.stale_aw_left - 1)
        want = self.expected_addr()
        self.chk.count("sink bursts")
        if not self.memory:
            self.fail(cycle, "no sink burst in buffer mode", "AW %08x" % values["addr"])
        elif self.stopped:
            self.fail(cycle, "no sink burst after an error response", "AW %08x" % values["addr"])
        elif values["addr"] != want:
            self.fail(cycle, "sink AW at %08x (acknowledged offset %x, %d bursts outstanding)" % (
                want, self.acked, len(self.outstanding)), "%08x" % values["addr"])
        for name, value in AW_FIELDS.items():
            if values[name] != value:
                self.fail(cycle, "sink AW %s %x" % (name, value), "%x" % values[name])
        seq = self.acked_bursts + len(self.outstanding)
        if seq in self.staged:
            self.chk.count("sink bursts written again")
        self.outstanding.append({"addr": values["addr"], "seq": seq, "beats": []})
        self.replay_early(cycle)

    def replay_early(self, cycle):
        early, self.early = self.early, []
        for fields in early:
            self.on_w(cycle, fields)

    def on_stale_aw(self, cycle, values):
        if self.stale_aw_left == 0:
            self.fail(cycle, "no AW raised from edge 2 of the debug reset", "AW %08x" % values["addr"])
            return
        self.stale_aw_left -= 1
        if values["addr"] != self.stale_next:
            self.fail(cycle, "stale AW at %08x, the next burst of the ring in use" % self.stale_next,
                      "%08x" % values["addr"])
        self.stale_next = self.base + (self.stale_next - self.base + BURST_BYTES) % (1 << self.size)
        self.stale.append({"addr": values["addr"], "seq": None, "beats": []})
        self.chk.count("sink stale bursts")
        self.note(cycle)
        self.replay_early(cycle)

    def on_stale_w(self, cycle, burst, strb, last):
        burst["beats"].append(strb)
        if strb not in (0x00, 0xFF):
            self.fail(cycle, "sink WSTRB ff or 00", "%02x" % strb)
        elif strb and not self.stale_strobe_free:
            self.fail(cycle, "WSTRB 00 on every stale beat after the first one from edge 2", "%02x" % strb)
        self.stale_strobe_free = False
        if bool(last) != (len(burst["beats"]) == BURST_BEATS):
            self.fail(cycle, "sink WLAST on beat %d only" % BURST_BEATS, "WLAST %d on beat %d" % (
                last, len(burst["beats"])))
        self.chk.count("sink stale beats")

    def on_w(self, cycle, fields):
        if not self.known:
            return
        data, strb, last = int(fields[0], 16), int(fields[1], 16), int(fields[2])
        stale = next((b for b in self.stale if len(b["beats"]) < BURST_BEATS), None)
        if stale is not None:
            self.on_stale_w(cycle, stale, strb, last)
            return
        if not self.memory and self.stale_from is None:
            return
        burst = next((b for b in self.outstanding if len(b["beats"]) < BURST_BEATS), None)
        if burst is None or not self.memory:
            if len(self.early) >= BURST_BEATS:
                self.fail(cycle, "a sink W beat of an issued burst", "W with no burst open")
            self.early.append(fields)
            self.chk.count("sink beats ahead of their AW")
            return
        burst["beats"].append(data)
        beat = len(burst["beats"]) - 1
        earlier = self.staged.get(burst["seq"], [])
        if beat < len(earlier) and earlier[beat] != data:
            self.fail(cycle, "burst at %08x written again with beat %d %016x" % (burst["addr"], beat, earlier[beat]),
                      "%016x" % data)
        if strb != 0xFF:
            self.fail(cycle, "sink WSTRB ff", "%02x" % strb)
        if bool(last) != (len(burst["beats"]) == BURST_BEATS):
            self.fail(cycle, "sink WLAST on beat %d only" % BURST_BEATS, "WLAST %d on beat %d" % (
                last, len(burst["beats"])))
        if len(burst["beats"]) == BURST_BEATS:
            self.keep_attempt(burst)

    def on_b(self, cycle, fields):
        if not self.known:
            return
        if self.stale:
            burst = self.stale.pop(0)
            if len(burst["beats"]) != BURST_BEATS:
                self.fail(cycle, "stale B after the last of %d beats" % BURST_BEATS, "after %d" % len(burst["beats"]))
            self.chk.count("sink stale responses")
            self.note(cycle)
            return
        if not self.memory:
            return
        resp = int(fields[1], 16)
        if not self.outstanding:
            self.fail(cycle, "a sink burst waiting for its response", "B with none outstanding")
            return
        burst = self.outstanding.pop(0)
        if len(burst["beats"]) != BURST_BEATS:
            self.fail(cycle, "sink B after the last of %d beats" % BURST_BEATS, "after %d" % len(burst["beats"]))
        if resp & 2:
            if not self.stopped:
                self.err_addr = burst["addr"]
                self.stopped = True
                self.chk.count("sink error responses")
        elif self.stopped:
            # the specification leaves open whether SNK_WORDS counts bursts acknowledged after the error
            self.words_after_error += BURST_BEATS
        else:
            self.acked = (self.acked + BURST_BYTES) % (1 << self.size)
            self.acked_bursts += 1
            self.words = min(self.words + BURST_BEATS, MASK32)
        self.note(cycle)

    # register reads

    def value_window(self, cycle):
        """Values held from cycle - READ_SETTLE to cycle, or None when they changed."""
        seen = set()
        for index, entry in enumerate(self.history):
            after = self.history[index + 1][0] if index + 1 < len(self.history) else 1 << 62
            if after > cycle - READ_SETTLE and entry[0] <= cycle:
                seen.add(entry[1:])
        return seen.pop() if len(seen) == 1 else None

    def read(self, cycle, addr, data):
        if not self.known:
            return
        held = self.value_window(cycle)
        if held is None:
            self.chk.notes.append("cycle %d: sink register %04x not compared, it changed while read" % (cycle, addr))
            return
        acked, words_lo, words_hi, err_addr, stopped, after_debug, stale_open = held
        if addr == REG_SNK_STATUS:
            self.read_status(cycle, data, stopped, after_debug, stale_open)
            return
        if addr == REG_SNK_ERR_ADDR:
            ok, want = data == err_addr, "%08x" % err_addr
        elif after_debug:
            ok, want = data == 0, "00000000 after the debug reset"
        elif not self.memory:
            return
        elif addr == REG_SNK_WRPTR:
            ok, want = data == acked, "%08x" % acked
        else:
            ok = words_lo <= data <= words_hi
            want = "%x..%x" % (words_lo, words_hi) if words_hi > words_lo else "%08x" % words_lo
        self.chk.count("sink pointer reads")
        if not ok:
            self.fail(cycle, "APBR %04x = %s" % (addr, want), "%08x" % data)

    def read_status(self, cycle, data, stopped, after_debug, stale_open):
        """ERROR in memory mode. After a debug reset until ENABLE or CLEAR, 0 while stale bursts are open and 0x80 after."""
        self.chk.count("sink status reads")
        if after_debug:
            want = 0 if stale_open else STATUS_RESET
            if data != want:
                self.fail(cycle, "APBR %04x = %08x after the debug reset%s" % (
                    REG_SNK_STATUS, want, ", stale bursts open" if stale_open else ""), "%08x" % data)
        elif self.memory and bool(data & 0x8) != stopped:
            self.fail(cycle, "APBR %04x with ERROR %d" % (REG_SNK_STATUS, stopped), "%08x" % data)

    def run(self):
        events = []
        for order, fields in enumerate(self.chk.cmd_lines):
            cycle = int(fields[0])
            op = fields[1]
            if op == "APBW" and int(fields[6]) == 0:
                addr = int(fields[2], 16)
                if addr in (REG_SNK_CTRL, REG_SNK_RING_BASE, REG_SNK_RING_SIZE):
                    events.append((cycle + REG_DELAY, 0, order, "write", (addr, int(fields[3], 16),
                                                                          int(fields[4], 16))))
            elif op == "APBR" and int(fields[5]) == 0:
                addr = int(fields[2], 16)
                if addr in (REG_SNK_WRPTR, REG_SNK_WORDS, REG_SNK_ERR_ADDR, REG_SNK_STATUS):
                    events.append((cycle, 3, order, "read", (addr, int(fields[3], 16))))
            elif op == "RST" and fields[3] == "0" and fields[2] == "FN":
                events.append((cycle + RESET_EDGE, 1, order, "FN", None))
            elif op == "RST" and fields[3] == "0" and fields[2] == "DBG":
                events.append((cycle, 1, order, "DBG", None))
                events.append((cycle + RESET_EDGE, 1, order, "DBG2", None))
        for order, fields in enumerate(self.chk.port_lines):
            if fields[1] == "snk":
                events.append((int(fields[0]), 2, order, fields[2], fields[3:]))
        for cycle, _, _, kind, payload in sorted(events, key=lambda e: e[:3]):
            if kind == "write":
                self.write(cycle, *payload)
            elif kind == "FN":
                self.functional_reset(cycle)
            elif kind == "DBG":
                self.debug_reset(cycle)
            elif kind == "DBG2":
                self.debug_reset_edge2(cycle)
            elif kind == "AW":
                self.on_aw(cycle, payload)
            elif kind == "W":
                self.on_w(cycle, payload)
            elif kind == "B":
                self.on_b(cycle, payload)
            elif kind == "read":
                self.read(cycle, *payload)


def check(chk, failures):
    """Sink bursts and the pointer registers of a run, when it wrote the ring."""
    if not any(fields[1] == "snk" for fields in chk.port_lines):
        return
    Ring(chk, failures).run()
