"""Transaction-level reference model of nd_fabric_debug."""

import zlib
from dataclasses import dataclass, field

import nd_records as rec

NUM_FILTERS = 4
NUM_OUTSTANDING = 32
TABLE_SPARE = 6
WAHEAD_BEATS = 256
WAHEAD_BURSTS = 4
FREE_DELAY = 2
STOP_LATENCY = 6
MATCH_TO_EVENT = 3  # cycles from handshake to the event unit's input
RESET_PIPE_KEEP = 1  # a handshake this many cycles before the first reset edge still leaves the monitor
SYNC_PERIOD = 256
TIME_MASK = (1 << 48) - 1
NEVER = 1 << 62
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

ACT_STOP = 0
ACT_HALT = 1
ACT_IRQ = 2
ACT_TRACE = 3

HIST_BINS = 16


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


# AXI4 beat addresses

def beat_address(addr, length, size, burst, beat):
    """Address of beat number beat (0 first) of an AXI4 burst."""
    nbytes = 1 << size
    aligned = (addr // nbytes) * nbytes
    if burst == BURST_FIXED or beat == 0:
        return addr & MASK32
    if burst == BURST_WRAP:
        span = nbytes * (length + 1)
        lower = (addr // span) * span
        return (lower + ((aligned - lower) + beat * nbytes) % span) & MASK32
    return (aligned + beat * nbytes) & MASK32


def beat_addresses(addr, length, size, burst):
    return [beat_address(addr, length, size, burst, beat) for beat in range(length + 1)]


def is_secure(prot):
    return not (prot >> 1) & 1


# Filter configuration, laid out as the cfg_filter bundle

@dataclass
class FilterConfig:
    en: bool = False
    addr_en: bool = False
    data_en: bool = False
    id_en: bool = False
    dir_en: bool = False
    prot_en: bool = False
    dir_write: bool = False
    prot_val: int = 0
    prot_mask: int = 0
    id_val: int = 0
    id_mask: int = 0
    addr_lo: int = 0
    addr_hi: int = 0
    data_val: int = 0
    data_mask: int = 0
    action: int = 0
    thresh: int = 0
    trace_en: bool = False

    @classmethod
    def from_bundle(cls, value):
        return cls(
            en=bool(bits(value, 0, 1)),
            addr_en=bool(bits(value, 1, 1)),
            data_en=bool(bits(value, 2, 1)),
            id_en=bool(bits(value, 3, 1)),
            dir_en=bool(bits(value, 4, 1)),
            prot_en=bool(bits(value, 5, 1)),
            dir_write=bool(bits(value, 6, 1)),
            prot_val=bits(value, 7, 3),
            prot_mask=bits(value, 10, 3),
            id_val=bits(value, 13, 6),
            id_mask=bits(value, 19, 6),
            addr_lo=bits(value, 25, 32),
            addr_hi=bits(value, 57, 32),
            data_val=bits(value, 89, 64),
            data_mask=bits(value, 153, 64),
            action=bits(value, 217, 4),
            thresh=bits(value, 221, 32),
            trace_en=bool(bits(value, 253, 1)),
        )

    def to_bundle(self):
        value = int(self.en)
        value |= int(self.addr_en) << 1
        value |= int(self.data_en) << 2
        value |= int(self.id_en) << 3
        value |= int(self.dir_en) << 4
        value |= int(self.prot_en) << 5
        value |= int(self.dir_write) << 6
        value |= (self.prot_val & 7) << 7
        value |= (self.prot_mask & 7) << 10
        value |= (self.id_val & 0x3F) << 13
        value |= (self.id_mask & 0x3F) << 19
        value |= (self.addr_lo & MASK32) << 25
        value |= (self.addr_hi & MASK32) << 57
        value |= (self.data_val & MASK64) << 89
        value |= (self.data_mask & MASK64) << 153
        value |= (self.action & 0xF) << 217
        value |= (self.thresh & MASK32) << 221
        value |= int(self.trace_en) << 253
        return value


class FilterModel:
    """One filter's matching rules."""

    def __init__(self, config, any_beat_address=True):
        self.config = config
        self.any_beat_address = any_beat_address

    def command_ok(self, txn, dbg_en, sec_en):
        """Conditions on the transaction's own fields and the enables."""
        cfg = self.config
        if not dbg_en or not cfg.en:
            return False
        if txn.secure and not sec_en and (cfg.addr_en or cfg.data_en):
            return False
        if cfg.id_en and (txn.ident & cfg.id_mask) != (cfg.id_val & cfg.id_mask):
            return False
        if cfg.dir_en and txn.write != cfg.dir_write:
            return False
        if cfg.prot_en and (txn.prot & cfg.prot_mask) != (cfg.prot_val & cfg.prot_mask):
            return False
        return True

    def address_ok(self, addr):
        cfg = self.config
        return not cfg.addr_en or cfg.addr_lo <= addr <= cfg.addr_hi

    def data_ok(self, data):
        cfg = self.config
        return not cfg.data_en or (data & cfg.data_mask) == (cfg.data_val & cfg.data_mask)

    def beat_ok(self, txn, beat, data):
        return self.address_ok(txn.beat_address(beat)) and self.data_ok(data)

    def command_match(self, txn, dbg_en, sec_en):
        """Match decided at the command, for a filter without a data condition."""
        if self.config.data_en or not self.command_ok(txn, dbg_en, sec_en):
            return False
        if not self.config.addr_en:
            return True
        if self.any_beat_address:
            return any(self.address_ok(a) for a in txn.addresses())
        return self.address_ok(txn.addr)


# Transactions

@dataclass
class Txn:
    port: int
    write: bool
    ident: int
    addr: int
    length: int
    size: int
    burst: int
    prot: int
    issue: int
    seq: int = 0
    tracked: bool = True
    beats: list = field(default_factory=list)
    early_beats: int = 0
    resp: int = 0
    done: int = -1
    match_cycle: list = field(default_factory=lambda: [None] * NUM_FILTERS)
    traced: bool = False
    lost: bool = False
    stale: bool = False
    stat_config: tuple = None
    clock: object = field(default=None, repr=False, compare=False)

    @property
    def secure(self):
        return is_secure(self.prot)

    @property
    def nbeats(self):
        return self.length + 1

    def beat_address(self, beat):
        return beat_address(self.addr, self.length, self.size, self.burst, beat)

    def addresses(self):
        return beat_addresses(self.addr, self.length, self.size, self.burst)

    @property
    def match_mask(self):
        return sum(1 << f for f in range(NUM_FILTERS) if self.match_cycle[f] is not None)

    @property
    def first_data(self):
        return self.beats[0][1] if self.beats else None

    @property
    def latency(self):
        # DONE and ISSUE are global times, which a debug reset holds at 0 for a while
        if self.clock is None:
            return min(self.done - self.issue, MASK32)
        return min((self.clock(self.done) - self.clock(self.issue)) & TIME_MASK, MASK32)

    def describe(self):
        return "%s id=%x addr=%08x len=%d size=%d burst=%d prot=%d issue=%d done=%d" % (
            "W" if self.write else "R", self.ident, self.addr, self.length, self.size,
            self.burst, self.prot, self.issue, self.done)


@dataclass
class Match:
    cycle: int
    port: int
    filt: int
    txn: Txn
    certain: bool = True
    dropped: bool = False


class PortModel:
    """Pairing, outstanding table and filter matching of one port.

    env supplies the active configuration in a given cycle:
    env.filters(port, cycle) -> list of FilterConfig, env.dbg_en(cycle),
    env.sec_en(cycle).
    """

    def __init__(self, port, env, num_outstanding=NUM_OUTSTANDING + TABLE_SPARE,
                 wahead_beats=WAHEAD_BEATS, wahead_bursts=WAHEAD_BURSTS, free_delay=FREE_DELAY,
                 any_beat_address=True, exact=True):
        self.port = port
        self.env = env
        self.num_outstanding = num_outstanding
        self.wahead_beats = wahead_beats
        self.wahead_bursts = wahead_bursts
        self.free_delay = free_delay
        self.any_beat_address = any_beat_address
        self.exact = exact
        self.early_freeing = []   # (cycle from which usable, beats, slot)
        self.writes = []          # AW order, waiting for W or B
        self.reads = []           # AR order, waiting for R
        self.early = []           # W bursts ahead of their AW: dicts
        self.freeing = []         # cycles at which freed entries become usable
        self.occupied = 0
        self.seq = 0
        self.matches = []
        self.completions = []
        self.maybe_untracked = []
        self.untracked_lost = []  # (cycle, txn) untracked commands matching a traced filter
        self.reset_lost = []      # (cycle, txn) traced transactions ended by a functional reset
        self.beat_cycles = []
        self.all_txns = []
        self.last_activity = -1
        self.errors = []
        self.stale_until = None   # last cycle whose commands belong to the session before a debug reset

    # table

    def _entries_in_use(self, cycle):
        self.freeing = [c for c in self.freeing if c > cycle]
        return self.occupied + len(self.freeing)

    def _early_held(self, cycle):
        """Beats and slots of the early-write buffer in use for a W beat in this cycle."""
        self.early_freeing = [x for x in self.early_freeing if x[0] > cycle]
        beats = sum(b["held"] for b in self.early) + sum(x[1] for x in self.early_freeing)
        slots = sum(1 for b in self.early if b["slot"]) + sum(x[2] for x in self.early_freeing)
        return beats, slots

    def _filters(self, cycle):
        return [FilterModel(cfg, self.any_beat_address) for cfg in self.env.filters(self.port, cycle)]

    def idle(self):
        return not self.writes and not self.reads and not self.early

    # matching

    def _record_match(self, cycle, txn, filt, certain=True):
        txn.match_cycle[filt] = cycle
        self.matches.append(Match(cycle, self.port, filt, txn, certain))

    def _command_matches(self, cycle, txn):
        dbg_en = self.env.dbg_en(cycle)
        sec_en = self.env.sec_en(cycle)
        for index, flt in enumerate(self._filters(cycle)):
            if flt.command_match(txn, dbg_en, sec_en):
                self._record_match(cycle, txn, index)

    def _beat_matches(self, cycle, txn, beats):
        """beats: list of (beat number, data) judged in this cycle."""
        if txn.stale:
            return
        dbg_en = self.env.dbg_en(cycle)
        sec_en = self.env.sec_en(cycle)
        for index, flt in enumerate(self._filters(cycle)):
            if txn.match_cycle[index] is not None or not flt.config.data_en:
                continue
            if not flt.command_ok(txn, dbg_en, sec_en):
                continue
            if any(flt.beat_ok(txn, beat, data) for beat, data in beats):
                self._record_match(cycle, txn, index, certain=txn.tracked is not None)

    def _is_traced(self, cycle, txn):
        cfgs = self.env.filters(self.port, cycle)
        return any(txn.match_cycle[f] is not None and cfgs[f].trace_en for f in range(NUM_FILTERS))

    # commands

    def _new_txn(self, cycle, write, ident, addr, length, size, burst, prot):
        self.seq += 1
        txn = Txn(self.port, write, ident, addr, length, size, burst, prot, cycle, seq=self.seq,
                  clock=getattr(self.env, "time_of", None))
        txn.stale = self.stale_until is not None and cycle <= self.stale_until
        self.all_txns.append(txn)
        self.last_activity = cycle
        return txn

    def _allocate(self, cycle, txn, early_overflow=False):
        """Take a table entry, or leave the command untracked.

        With exact False the table size is taken as a guaranteed minimum, and a
        command past it may go either way (tracked None).
        """
        if early_overflow or self._entries_in_use(cycle) >= self.num_outstanding:
            txn.tracked = False if self.exact else None
            self.maybe_untracked.append(txn)
            if self._is_traced_at_command(cycle, txn):
                self.untracked_lost.append((cycle, txn))
            if self.exact:
                self._command_matches(cycle, txn)
                return
        self.occupied += 1
        self._command_matches(cycle, txn)

    def _is_traced_at_command(self, cycle, txn):
        dbg_en = self.env.dbg_en(cycle)
        sec_en = self.env.sec_en(cycle)
        for cfg in self.env.filters(self.port, cycle):
            if cfg.trace_en and FilterModel(cfg, self.any_beat_address).command_match(txn, dbg_en, sec_en):
                return True
        return False

    def on_aw(self, cycle, ident, addr, length, size, burst, prot):
        txn = self._new_txn(cycle, True, ident, addr, length, size, burst, prot)
        early = self.early.pop(0) if self.early else None
        self._allocate(cycle, txn, early_overflow=bool(early and early["dropped"]))
        txn.w_done = False
        if early:
            self.early_freeing.append((cycle + 1, early["held"], int(early["slot"])))
            txn.early_beats = len(early["beats"])
            numbered = []
            for cyc, data, last in early["beats"]:
                txn.beats.append((cyc, data))
                numbered.append((len(txn.beats) - 1, data))
            if txn.tracked is not False:
                self._beat_matches(cycle, txn, numbered)
            txn.w_done = early["done"]
        self.writes.append(txn)
        return txn

    def on_ar(self, cycle, ident, addr, length, size, burst, prot):
        txn = self._new_txn(cycle, False, ident, addr, length, size, burst, prot)
        self._allocate(cycle, txn)
        self.reads.append(txn)
        return txn

    # data beats

    def on_w(self, cycle, data, strb, last):
        self.beat_cycles.append(cycle)
        self.last_activity = cycle
        owner = next((t for t in self.writes if not t.w_done), None)
        if owner is None:
            held, slots = self._early_held(cycle)
            if not self.early or self.early[-1]["done"]:
                # a new early burst needs a slot and room for one beat
                fits = slots < self.wahead_bursts and held < self.wahead_beats
                self.early.append({"beats": [], "done": False, "dropped": not fits,
                                   "slot": fits, "held": 0})
            elif not self.early[-1]["dropped"] and held >= self.wahead_beats:
                self.early[-1]["dropped"] = True
            burst = self.early[-1]
            burst["beats"].append((cycle, data, last))
            if not burst["dropped"]:
                burst["held"] += 1
            burst["done"] = bool(last)
            return
        beat = len(owner.beats)
        owner.beats.append((cycle, data))
        if owner.tracked is False:
            if last:
                owner.w_done = True
            return
        if beat >= owner.nbeats:
            self._protocol(cycle, "W beat %d beyond AWLEN %d" % (beat, owner.length))
        if bool(last) != (beat == owner.length):
            self._protocol(cycle, "WLAST %d on beat %d of AWLEN %d" % (last, beat, owner.length))
        self._beat_matches(cycle, owner, [(beat, data)])
        if last:
            owner.w_done = True

    def on_r(self, cycle, ident, data, resp, last):
        self.beat_cycles.append(cycle)
        self.last_activity = cycle
        owner = next((t for t in self.reads if t.ident == ident), None)
        if owner is None:
            self._protocol(cycle, "R id %x with no outstanding read" % ident)
            return
        beat = len(owner.beats)
        owner.beats.append((cycle, data))
        if bool(last) != (beat == owner.length):
            self._protocol(cycle, "RLAST %d on beat %d of ARLEN %d" % (last, beat, owner.length))
        if owner.tracked is not False:
            self._beat_matches(cycle, owner, [(beat, data)])
        if last:
            owner.resp = resp
            self._complete(cycle, owner)
            self.reads.remove(owner)

    def on_b(self, cycle, ident, resp):
        self.last_activity = cycle
        owner = next((t for t in self.writes if t.ident == ident), None)
        if owner is None:
            self._protocol(cycle, "B id %x with no outstanding write" % ident)
            return
        if not owner.w_done:
            self._protocol(cycle, "B id %x before the last W beat" % ident)
        owner.resp = resp
        self._complete(cycle, owner)
        self.writes.remove(owner)

    def _protocol(self, cycle, text):
        """Illegal traffic is recorded, and the model goes on with its best guess."""
        self.errors.append((cycle, "port %x: %s" % (self.port, text)))

    def _complete(self, cycle, txn):
        txn.done = cycle
        if txn.tracked is not False:
            self.occupied -= 1
            self.freeing.append(cycle + self.free_delay)
        txn.traced = (txn.tracked is not False and not txn.stale and self.env.dbg_en(cycle)
                      and self._is_traced(cycle, txn))
        self.completions.append(txn)

    def on_dbg_reset(self, cycle):
        """A debug reset asserted in cycle ends the matches still in the pipeline.

        Tracking goes on, but a match whose count would reach the event unit in
        the reset cycle or later never counts and fires nothing. Returns them.
        """
        late = [x for x in self.matches if x.cycle + MATCH_TO_EVENT >= cycle and not x.dropped]
        for match in late:
            match.dropped = True
        return late

    def age_entries(self):
        """A debug reset fell: every open command is old, and so is every later one until new_session.

        Old transactions keep pairing but complete as untracked and make no
        further match. A late fall moves the clearing edge to edge 3 but not the
        boundary, because the release is not late.
        """
        self.stale_until = NEVER
        for txn in self.writes + self.reads:
            txn.stale = True

    def new_session(self, release):
        """A debug reset released in log cycle release (cycle L-1 of the reset).

        Commands up to cycle L+1 carry ISSUE 0 from the held time base and are
        old. The first new command is taken in cycle L+2, log release + 3.
        """
        self.stale_until = release + 2

    def on_fn_reset(self, cycle):
        """A functional reset whose input fell before edge cycle ends every open transaction.

        The shells close the ports at the fall and the tracking clears just after the
        following edge, so every handshake logged before cycle leaves the monitor, the
        last ones in cycles 0 and 1 of the reset. Their completions become records or
        encoder losses. A transaction still open counts as lost when it is tracked
        and matched a traced filter.
        """
        last = cycle - RESET_PIPE_KEEP
        late = [t for t in self.completions if t.done > last]
        self.completions = [t for t in self.completions if t.done <= last]
        for match in self.matches:
            if match.cycle > last:
                match.dropped = True
        self.matches = [x for x in self.matches if x.cycle <= last]
        cfgs = self.env.filters(self.port, cycle)
        for txn in self.writes + self.reads + late:
            if txn.tracked is False or txn.stale:
                continue
            txn.match_cycle = [c if c is not None and c <= last else None for c in txn.match_cycle]
            traced = any(txn.match_cycle[f] is not None and cfgs[f].trace_en for f in range(NUM_FILTERS))
            txn.lost = True
            txn.traced = False
            if traced:
                self.reset_lost.append((cycle, txn))
        self.writes = []
        self.reads = []
        self.early = []
        self.early_freeing = []
        self.occupied = 0
        self.freeing = []


# Event unit

def hist_bin(latency, base, shift):
    if latency < base:
        return 0
    return min(HIST_BINS - 1, (latency - base) >> shift)


def crc_bytes(txn, sec_en=True):
    """The 16 bytes of one matched transaction in the signature."""
    redact = txn.secure and not sec_en
    addr = 0 if redact else txn.addr
    data = 0 if redact or txn.first_data is None else txn.first_data
    out = bytearray(addr.to_bytes(4, "little"))
    out.append(txn.ident & 0x3F)
    out.append(txn.length & 0xFF)
    out.append(((txn.resp & 3) << 6) | (int(txn.write) << 5) | ((txn.burst & 3) << 3) | (txn.size & 7))
    out.append(txn.match_mask & 0xF)
    out += data.to_bytes(8, "little")
    return bytes(out)


@dataclass
class LatencyStats:
    minimum: int = MASK32
    maximum: int = 0
    total: int = 0
    count: int = 0
    hist: list = field(default_factory=lambda: [0] * HIST_BINS)

    def add(self, latency, base, shift):
        self.minimum = min(self.minimum, latency)
        self.maximum = max(self.maximum, latency)
        self.total = min(self.total + latency, TIME_MASK)
        self.count = min(self.count + 1, MASK32)
        index = hist_bin(latency, base, shift)
        self.hist[index] = min(self.hist[index] + 1, MASK32)


@dataclass
class Trigger:
    cycle: int
    port: int
    filt: int
    action: int


class EventModel:
    """Match counters, triggers, cycle counts, latency statistics and CRC of one port.

    Matches of transactions whose tracking the design may choose either way
    are kept apart in spare_counts, and statistics they touch are marked
    uncertain.
    """

    def __init__(self, port, env):
        self.port = port
        self.env = env
        self.triggers = []
        self.clear()

    def clear(self):
        self.counts = [0] * NUM_FILTERS
        self.spare_counts = [0] * NUM_FILTERS
        self.trig_status = 0
        self.busy = 0
        self.read = LatencyStats()
        self.write = LatencyStats()
        self.crc = 0
        self.crc_count = 0
        self.uncertain = False

    def on_matches(self, cycle, matches):
        """matches: the Match objects of this cycle."""
        cfgs = self.env.filters(self.port, cycle)
        for filt in range(NUM_FILTERS):
            new = sum(1 for x in matches if x.filt == filt and x.certain)
            spare = sum(1 for x in matches if x.filt == filt and not x.certain)
            self.spare_counts[filt] += spare
            if not new:
                continue
            before = self.counts[filt]
            after = min(before + new, MASK32)
            self.counts[filt] = after
            thresh = cfgs[filt].thresh
            if thresh and before < thresh <= after:
                self.trig_status |= 1 << filt
                self.triggers.append(Trigger(cycle, self.port, filt, cfgs[filt].action))

    def on_beat(self, cycle):
        self.busy = min(self.busy + 1, TIME_MASK)

    def on_completion(self, cycle, txn):
        """Completions of one cycle must be given write first."""
        if txn.tracked is False or txn.stale:
            return
        if txn.tracked is None:
            self.uncertain = True
        stat_en, stat_sel, base, shift = txn.stat_config or self.env.stats(self.port, cycle)
        if not stat_en or txn.match_cycle[stat_sel] is not None:
            (self.write if txn.write else self.read).add(txn.latency, base, shift)
        if txn.match_mask:
            self.crc = zlib.crc32(crc_bytes(txn, self.env.sec_en(cycle)), self.crc)
            self.crc_count += 1


# Trace encoder

class EncoderModel:
    """Record choice and delta bases of one port's encoder."""

    def __init__(self, port, clock=None):
        self.port = port
        self.clock = clock or (lambda cycle: cycle)
        self.enable()

    def enable(self):
        self.time_base = 0
        self.addr_base = 0
        self.addr_known = False
        self.addr_secure = False
        self.compact_run = 0
        self.need_full = True
        self.pending_loss = 0

    def lose(self, count=1):
        self.pending_loss = min(self.pending_loss + count, rec.TAIL_MAX)
        self.need_full = True
        self.addr_known = False

    def request_full(self):
        """A fall of secure debug."""
        self.need_full = True

    def sync(self):
        """A sink sync request.

        A decoder may start at the block after the request, so it has seen no address base
        yet. When the record that answers the request is redacted, the next record that
        carries an address must be full as well, as after a loss.
        """
        self.need_full = True
        self.addr_known = False

    def full_required(self, txn, sec_en=True):
        delta = self.clock(txn.done) - self.time_base
        redacted = txn.secure and not sec_en
        return (self.need_full or self.compact_run >= SYNC_PERIOD - 1
                or delta < 0 or delta > rec.TAIL_MAX
                or (not redacted and not self.addr_known)
                or (not redacted and not txn.secure and self.addr_secure))

    def build(self, txn, full, sec_en, trace_data, redacted_data_word=False):
        redacted = txn.secure and not sec_en
        with_data = bool(trace_data and txn.first_data is not None and (redacted_data_word or not redacted))
        record = rec.Record(kind=rec.TYPE_FULL if full else rec.TYPE_COMPACT)
        record.port = self.port
        record.secure = txn.secure and not redacted
        record.write = txn.write
        record.has_data = with_data
        record.redacted = redacted
        record.resp = txn.resp
        record.length = txn.length
        record.size = txn.size
        record.burst = txn.burst
        record.ident = txn.ident
        record.latency = txn.latency
        record.data = txn.first_data if with_data and not redacted else 0
        if full:
            record.tail = self.pending_loss
            record.time = self.clock(txn.done) & TIME_MASK
            record.addr = 0 if redacted else txn.addr
        else:
            record.tail = (self.clock(txn.done) - self.time_base) & rec.TAIL_MAX
            record.addr = 0 if redacted else (txn.addr - self.addr_base) & MASK32
        return record

    def enter(self, record, txn=None):
        """Update the bases for a record that entered the funnel."""
        if record.kind == rec.TYPE_LOSS:
            # the losses it reports came after the last full record, so the next record is full
            self.time_base = record.time
            self.pending_loss = 0
            self.need_full = True
            self.addr_known = False
            return
        self.time_base = self.clock(txn.done) & TIME_MASK
        if not record.redacted:
            self.addr_base = txn.addr
            self.addr_secure = txn.secure
        if record.kind == rec.TYPE_FULL:
            self.compact_run = 0
            self.need_full = False
            self.pending_loss = 0
            if not record.redacted:
                self.addr_known = True
        else:
            self.compact_run += 1


# Stop network

@dataclass
class StopEvent:
    cycle: int          # first blocked cycle
    source: str
    port: int = -1
    filt: int = -1


class StopModel:
    """Stop points from triggers and commands."""

    def __init__(self, latency=STOP_LATENCY):
        self.latency = latency
        self.stops = []

    def trigger(self, trig, source_enabled=True):
        if source_enabled and (trig.action >> ACT_STOP) & 1:
            self.stops.append(StopEvent(trig.cycle + self.latency, "port%d" % trig.port, trig.port, trig.filt))

    def command(self, cycle, source, delay):
        self.stops.append(StopEvent(cycle + delay, source))

    def first_stops(self):
        seen = {}
        for stop in sorted(self.stops, key=lambda s: s.cycle):
            seen.setdefault(stop.cycle, []).append(stop)
        return seen
