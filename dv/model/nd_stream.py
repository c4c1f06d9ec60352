"""Words a capture device took from the trace port, decoded like the trace buffer."""

import os
from dataclasses import dataclass, field

import nd_records as r

LOG_NAME = "trc_words.log"
NUM_PORTS = 16
REG_FN_LOSS = 0x0240
REG_SNK_CTRL = 0x0400
REG_SNK_PORT_HELD = 0x0438
REG_SNK_PORT_LOST = 0x043C
CTRL_CLEAR = 0x8
QUIET_AFTER = 64        # reads this many cycles after the last handshake see settled counters
FUNNEL_FIFO_RECORDS = 8     # records of one source a frozen sink can leave in the funnel, neither sent nor lost
BUFFER_MARK = "buffer_session"


@dataclass
class Capture:
    """Lines of trc_words.log: (cycle, start, word) per word, and (cycle, None, transfers) per cut word."""
    items: list = field(default_factory=list)

    def words(self):
        return [item for item in self.items if item[1] is not None]

    def cuts(self):
        return [item for item in self.items if item[1] is None]


def read_capture(path):
    if not os.path.exists(path):
        return None
    capture = Capture()
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "CUT":
                capture.items.append((int(fields[1]), None, int(fields[2])))
            else:
                capture.items.append((int(fields[0]), int(fields[1]), int(fields[2], 16)))
    return capture


def buffer_segment(cmd_lines, trace_via):
    """The buffer read back between two stream sessions, as (cycle, [(index, word)]), or None.

    A test that changes to buffer mode marks the read-out with MARK buffer_session, and its
    words go into the stream at that cycle, one block start every 64 words.
    """
    marks = [int(f[0]) for f in cmd_lines if len(f) >= 3 and f[1] == "MARK" and f[2] == BUFFER_MARK]
    if not marks:
        return None
    if len(marks) > 1:
        raise r.RecordError("one buffer session per run, %d marked" % len(marks))
    return marks[0], list(trace_via.get("APB", []))


def merge(capture, segment):
    """Capture items with the buffer words of segment placed at its cycle."""
    items = list(capture.items)
    if segment is None:
        return items, True
    cycle, words = segment
    at = next((k for k, item in enumerate(items) if item[0] > cycle), len(items))
    inserted = [(cycle, int(index % r.BLOCK_WORDS == 0), word) for index, word in words]
    aligned = not words or words[0][0] == 0
    return items[:at] + inserted + items[at:], aligned


@dataclass
class PortStream:
    """Records of the pins in delivery order, with synthetic indices of 64 per block."""
    records: list = field(default_factory=list)
    words: list = field(default_factory=list)       # (index, word) of every word taken
    cycles: dict = field(default_factory=dict)      # index -> cycle of the word's last transfer
    complete: bool = True
    blocks: int = 0
    held_words: int = 0     # zero words with a record after them in their block
    truncated: int = 0      # records cut off by a port reset
    skipped: int = 0        # words outside any block
    pin_cycles: list = field(default_factory=list)  # cycles of the words captured on the pins
    problems: list = field(default_factory=list)    # (cycle, expected, seen)

    @property
    def total_words(self):
        return len(self.words)


def decode_block(stream, block, base, followed):
    """Records of one block; followed says a later block exists, so a short block was reset."""
    stream.blocks += 1
    for offset, (cycle, _, word) in enumerate(block):
        stream.words.append((base + offset, word))
        stream.cycles[base + offset] = cycle
    if len(block) > r.BLOCK_WORDS:
        stream.problems.append((block[r.BLOCK_WORDS][0], "a block start every %d words" % r.BLOCK_WORDS,
                                "%d words in the block from index %d" % (len(block), base)))
    words = [word for _, _, word in block[:r.BLOCK_WORDS]]
    position = 0
    while position < len(words):
        cycle = block[position][0]
        if words[position] == 0:
            run = position
            while position < len(words) and words[position] == 0:
                position += 1
            # A pad reaches the block end, so zeros with a record after them were a replaced record.
            if position < len(words):
                stream.held_words += position - run
            continue
        rec, count = r.decode_header(words[position])
        if rec.kind not in (r.TYPE_COMPACT, r.TYPE_FULL, r.TYPE_LOSS):
            stream.problems.append((cycle, "a record header at word %d of a block" % position,
                                    "%016x" % words[position]))
            return
        if position + count > r.BLOCK_WORDS:
            stream.problems.append((cycle, "no record across a block boundary",
                                    "%d-word record at word %d" % (count, position)))
            return
        if position + count > len(words):
            if followed:
                stream.truncated += 1
                stream.complete = False
            else:
                stream.problems.append((cycle, "the capture ending at a record boundary",
                                        "%d of %d words of %016x" % (len(words) - position, count, words[position])))
            return
        try:
            rec = r.decode_record(words[position:position + count])
        except r.RecordError as error:
            stream.problems.append((cycle, "a well-formed record", str(error)))
            return
        rec.index = base + position
        stream.records.append(rec)
        position += count


def decode(items, aligned=True):
    """Blocks start at a word with trc_start and end before the next one, at a cut or at the end.

    Words before the first block start, and words after a cut up to the next block start, belong
    to no block and make the stream incomplete.
    """
    stream = PortStream(complete=aligned)
    position = 0
    base = 0
    while position < len(items):
        if items[position][1] != 1:
            if items[position][1] is None:
                stream.complete = False
            else:
                stream.skipped += 1
                stream.complete = False
            position += 1
            continue
        end = position + 1
        while end < len(items) and items[end][1] == 0:
            end += 1
        decode_block(stream, items[position:end], base, end < len(items))
        base += r.BLOCK_WORDS * max(1, -(-(end - position) // r.BLOCK_WORDS))
        position = end
    return stream


def load(logdir, cmd_lines, trace_via):
    """The decoded stream of a run, or None when nothing left the pins."""
    capture = read_capture(os.path.join(logdir, LOG_NAME))
    if capture is None or not capture.words():
        return None
    try:
        segment = buffer_segment(cmd_lines, trace_via)
    except r.RecordError as error:
        stream = PortStream(complete=False)
        stream.problems.append((0, "a well-formed buffer session", str(error)))
        return stream
    items, aligned = merge(capture, segment)
    stream = decode(items, aligned)
    stream.pin_cycles = [item[0] for item in capture.words()]
    return stream


def clears(cmd_lines):
    return sum(1 for f in cmd_lines if len(f) >= 7 and f[1] == "APBW" and int(f[2], 16) == REG_SNK_CTRL
               and int(f[3], 16) & CTRL_CLEAR and f[6] == "0")


def final_read(chk, addr):
    """The last error-free read of addr once the ports were quiet, or None."""
    quiet_from = max((int(f[0]) for f in chk.port_lines), default=0) + QUIET_AFTER
    value = None
    for cycle, _, read_addr, data, err in chk.reads:
        if read_addr == addr and not err and cycle >= quiet_from:
            value = data
    return value


def session_bounds(chk):
    """Cycles of the CLEAR writes and debug resets, which clear SNK_PORT_HELD and SNK_PORT_LOST."""
    bounds = []
    for f in chk.cmd_lines:
        if len(f) >= 7 and f[1] == "APBW" and int(f[2], 16) == REG_SNK_CTRL and int(f[3], 16) & CTRL_CLEAR \
                and f[6] == "0":
            bounds.append(int(f[0]))
        elif len(f) >= 4 and f[1] == "RST" and f[2] == "DBG" and f[3] == "0":
            bounds.append(int(f[0]))
    return sorted(bounds)


def port_counts(chk):
    """SNK_PORT_HELD and SNK_PORT_LOST summed over the sessions, or None for both.

    Each session that put words on the pins adds the last reads of both registers after its last
    word and before the CLEAR or debug reset that ends it.
    """
    bounds = session_bounds(chk)
    word_cycles = chk.port_stream.pin_cycles if chk.port_stream else []
    held = lost = 0
    for first, last in zip([0] + bounds, bounds + [1 << 62]):
        words = [c for c in word_cycles if first < c <= last]
        if not words:
            continue
        values = {}
        for cycle, _, addr, data, err in chk.reads:
            if addr in (REG_SNK_PORT_HELD, REG_SNK_PORT_LOST) and not err and words[-1] < cycle <= last:
                values[addr] = data
        if len(values) < 2:
            return None, None
        held += values[REG_SNK_PORT_HELD]
        lost += values[REG_SNK_PORT_LOST]
    return held, lost


def check(chk, trace, failures, strict):
    """Records on the pins, losses at the sources and the port's own counts against the records offered.

    Once the sources are idle and every staged word has left, the records on the pins plus FN_LOSS
    plus SNK_PORT_HELD equal the records offered, and the losses the pins carried plus
    SNK_PORT_LOST equal FN_LOSS. strict asks for the whole stream from a CLEAR, drained to the
    last word.
    """
    stream = chk.port_stream
    held, lost = port_counts(chk)
    print("trace port: %d words in %d blocks, %d records, %d words replaced inside blocks, %d records cut off, "
          "SNK_PORT_HELD %s, SNK_PORT_LOST %s" % (stream.total_words, stream.blocks, len(stream.records),
                                                 stream.held_words, stream.truncated, held, lost))
    if held is None or lost is None:
        failures.append((0, "SNK_PORT_HELD and SNK_PORT_LOST read after the last word of every session", "no read"))
        return
    if stream.held_words and not held:
        failures.append((0, "SNK_PORT_HELD counting the %d zero words inside blocks" % stream.held_words, "0"))
    if not trace.complete:
        if strict:
            failures.append((0, "the whole stream from a CLEAR on the pins", "an incomplete capture"))
        else:
            chk.notes.append("trace port stream incomplete, records not accounted")
        return
    if trace.failures or trace.sink_may_stop():
        return

    # every offered record is delivered, counted at its source or counted by the port
    fn_loss = [final_read(chk, REG_FN_LOSS + 4 * port) for port in range(NUM_PORTS)]
    if None in fn_loss:
        failures.append((0, "FN_LOSS of every source read after the drain", "port %d not read" % fn_loss.index(None)))
        return
    delivered = sum(trace.records)
    carried = sum(trace.loss_total)
    offered_lo = sum(lo for lo, _ in trace.traced)
    offered_hi = sum(hi for _, hi in trace.traced)
    total = delivered + sum(fn_loss) + held
    print("port accounting: %d records + FN_LOSS %d + SNK_PORT_HELD %d = %d, offered %d..%d; "
          "%d losses carried + SNK_PORT_LOST %d" % (delivered, sum(fn_loss), held, total, offered_lo, offered_hi,
                                                    carried, lost))
    chk.count("trace port accounting")
    if not offered_lo <= total <= offered_hi:
        failures.append((0, "records + FN_LOSS + SNK_PORT_HELD = offered %d..%d" % (offered_lo, offered_hi),
                         "%d" % total))

    # Per port the replaced records are not known, only their sum.
    for port in range(NUM_PORTS):
        lo, hi = trace.traced[port]
        if not lo - held <= trace.records[port] + fn_loss[port] <= hi:
            failures.append((0, "port %d records %d + FN_LOSS in [%d, %d]" % (port, trace.records[port], lo - held, hi),
                             "FN_LOSS %d" % fn_loss[port]))
            break
    if carried + lost != sum(fn_loss):
        failures.append((0, "losses carried %d + SNK_PORT_LOST %d = FN_LOSS" % (carried, lost),
                         "FN_LOSS %d" % sum(fn_loss)))
