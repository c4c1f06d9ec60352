"""Memory mode of the trace sink, replayed from the sink port and the register log."""

REG_SNK_CTRL = 0x0400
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
AW_FIELDS = {"id": 0, "len": 15, "size": 3, "burst": 1, "cache": 2, "prot": 2}
FN_RESET_DELAY = 2      # both sides of the sink port still take the handshakes of edges 0 and 1


class Ring:
    """Acknowledged pointer, word count and error address of the sink in memory mode.

    Bursts are issued in ring order after the last acknowledged one, at most one
    response per burst. A functional reset abandons every burst without a
    response, and the sink issues them again with the same data.
    """

    def __init__(self, chk, failures):
        self.chk = chk
        self.failures = failures
        self.base_reg = 0
        self.size_reg = RING_SIZE_MIN
        self.enable = False
        self.memory = False
        self.known = True       # false after a debug reset in memory mode, until the next CLEAR
        self.history = []       # (cycle, wrptr, words low, words high, err_addr)
        self.failures_seen = False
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
        value = (self.acked, self.words, min(self.words + self.words_after_error, MASK32), self.err_addr)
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
            if data & CTRL_CLEAR and not self.enable:
                self.memory = bool(data & CTRL_MODE)
                self.known = True
                self.clear_state(cycle)
            self.enable = bool(data & CTRL_ENABLE)

    def debug_reset(self, cycle):
        if self.memory and self.outstanding:
            self.known = False
        self.base_reg = 0
        self.size_reg = RING_SIZE_MIN
        self.enable = False
        self.memory = False
        self.clear_state(cycle)

    def keep_attempt(self, burst):
        if len(burst["beats"]) > len(self.staged.get(burst["seq"], [])):
            self.staged[burst["seq"]] = list(burst["beats"])

    def functional_reset(self, cycle):
        for burst in self.outstanding:
            self.keep_attempt(burst)
        self.outstanding = []

    # sink port

    def expected_addr(self):
        offset = (self.acked + BURST_BYTES * len(self.outstanding)) % (1 << self.size)
        return self.base + offset

    def on_aw(self, cycle, fields):
        if not self.known:
            return
        values = dict(zip(("id", "addr", "len", "size", "burst", "cache", "prot"), (int(x, 16) for x in fields)))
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

    def on_w(self, cycle, fields):
        if not self.known or not self.memory:
            return
        data, strb, last = int(fields[0], 16), int(fields[1], 16), int(fields[2])
        burst = next((b for b in self.outstanding if len(b["beats"]) < BURST_BEATS), None)
        if burst is None:
            self.fail(cycle, "a sink W beat of an issued burst", "W with no burst open")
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
        if not self.known or not self.memory:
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
        acked, words_lo, words_hi, err_addr = held
        if addr == REG_SNK_ERR_ADDR:
            ok, want = data == err_addr, "%08x" % err_addr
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
                if addr in (REG_SNK_WRPTR, REG_SNK_WORDS, REG_SNK_ERR_ADDR):
                    events.append((cycle, 3, order, "read", (addr, int(fields[3], 16))))
            elif op == "RST" and fields[3] == "0" and fields[2] == "FN":
                events.append((cycle + FN_RESET_DELAY, 1, order, "FN", None))
            elif op == "RST" and fields[3] == "0" and fields[2] == "DBG":
                events.append((cycle, 1, order, "DBG", None))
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
