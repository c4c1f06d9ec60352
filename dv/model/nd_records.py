"""Trace record encoder and decoder for the nd_fabric_debug trace stream."""

from dataclasses import dataclass, field

MASK64 = (1 << 64) - 1
MASK48 = (1 << 48) - 1
MASK32 = (1 << 32) - 1
TAIL_W = 29
TAIL_MAX = (1 << TAIL_W) - 1
BLOCK_WORDS = 64

TYPE_PAD = 0
TYPE_COMPACT = 1
TYPE_FULL = 2
TYPE_LOSS = 3
TYPE_NAMES = {TYPE_PAD: "pad", TYPE_COMPACT: "compact", TYPE_FULL: "full", TYPE_LOSS: "loss"}


class RecordError(Exception):
    pass


@dataclass
class Record:
    kind: int
    port: int = 0
    secure: bool = False
    write: bool = False
    has_data: bool = False
    redacted: bool = False
    resp: int = 0
    length: int = 0
    size: int = 0
    burst: int = 0
    ident: int = 0
    tail: int = 0
    addr: int = 0
    latency: int = 0
    time: int = 0
    data: int = 0
    index: int = -1
    words: list = field(default_factory=list)

    def nwords(self):
        if self.kind == TYPE_PAD:
            return 1
        if self.kind == TYPE_LOSS:
            return 2
        base = 2 if self.kind == TYPE_COMPACT else 3
        return base + (1 if self.has_data else 0)

    def describe(self):
        name = TYPE_NAMES.get(self.kind, "type%d" % self.kind)
        if self.kind == TYPE_PAD:
            return "pad"
        if self.kind == TYPE_LOSS:
            return "loss(port=%d count=%d time=%x)" % (self.port, self.tail, self.time)
        text = "%s(port=%d %s id=%x len=%x size=%d burst=%d resp=%d tail=%x addr=%x lat=%x" % (
            name, self.port, "W" if self.write else "R", self.ident, self.length,
            self.size, self.burst, self.resp, self.tail, self.addr, self.latency)
        if self.kind == TYPE_FULL:
            text += " time=%x" % self.time
        if self.has_data:
            text += " data=%x" % self.data
        if self.secure:
            text += " secure"
        if self.redacted:
            text += " redacted"
        return text + ")"


def _header(rec):
    word = rec.kind & 0xF
    word |= (rec.port & 0xF) << 4
    word |= ((rec.nwords() - 1) & 0x3) << 8
    word |= int(rec.secure) << 10
    if rec.kind in (TYPE_COMPACT, TYPE_FULL):
        word |= int(rec.write) << 11
        word |= int(rec.has_data) << 12
        word |= int(rec.redacted) << 13
        word |= (rec.resp & 0x3) << 14
        word |= (rec.length & 0xFF) << 16
        word |= (rec.size & 0x7) << 24
        word |= (rec.burst & 0x3) << 27
        word |= (rec.ident & 0x3F) << 29
    word |= (rec.tail & TAIL_MAX) << 35
    return word


def encode(rec):
    """Return the list of 64-bit words of one record."""
    if rec.kind == TYPE_PAD:
        return [0]
    words = [_header(rec)]
    if rec.kind == TYPE_LOSS:
        words.append(rec.time & MASK48)
    elif rec.kind == TYPE_COMPACT:
        words.append((rec.addr & MASK32) | ((rec.latency & MASK32) << 32))
    elif rec.kind == TYPE_FULL:
        words.append(rec.time & MASK48)
        words.append((rec.addr & MASK32) | ((rec.latency & MASK32) << 32))
    else:
        raise RecordError("cannot encode type %d" % rec.kind)
    if rec.kind in (TYPE_COMPACT, TYPE_FULL) and rec.has_data:
        words.append(rec.data & MASK64)
    return words


def decode_header(word):
    rec = Record(kind=word & 0xF)
    rec.port = (word >> 4) & 0xF
    rec.secure = bool((word >> 10) & 1)
    rec.write = bool((word >> 11) & 1)
    rec.has_data = bool((word >> 12) & 1)
    rec.redacted = bool((word >> 13) & 1)
    rec.resp = (word >> 14) & 0x3
    rec.length = (word >> 16) & 0xFF
    rec.size = (word >> 24) & 0x7
    rec.burst = (word >> 27) & 0x3
    rec.ident = (word >> 29) & 0x3F
    rec.tail = (word >> 35) & TAIL_MAX
    return rec, ((word >> 8) & 0x3) + 1


def decode_record(words):
    """Decode one record from its words (header first)."""
    rec, count = decode_header(words[0])
    if rec.kind == TYPE_PAD:
        if words[0] != 0:
            raise RecordError("pad word not zero: %016x" % words[0])
        return rec
    if len(words) != count:
        raise RecordError("record of %d words given %d" % (count, len(words)))
    if rec.nwords() != count:
        raise RecordError("header NWORDS %d disagrees with type %d/data %d" % (count, rec.kind, rec.has_data))
    if rec.kind == TYPE_LOSS:
        if words[0] & ~((TAIL_MAX << 35) | 0x3FF) & MASK64:
            raise RecordError("loss header has stray bits: %016x" % words[0])
        rec.time = words[1] & MASK48
        if words[1] >> 48:
            raise RecordError("loss time word has stray bits: %016x" % words[1])
    elif rec.kind == TYPE_COMPACT:
        rec.addr = words[1] & MASK32
        rec.latency = words[1] >> 32
    elif rec.kind == TYPE_FULL:
        rec.time = words[1] & MASK48
        if words[1] >> 48:
            raise RecordError("full time word has stray bits: %016x" % words[1])
        rec.addr = words[2] & MASK32
        rec.latency = words[2] >> 32
    else:
        raise RecordError("unknown record type %d" % rec.kind)
    if rec.kind in (TYPE_COMPACT, TYPE_FULL) and rec.has_data:
        rec.data = words[-1]
    rec.words = list(words)
    return rec


def pack_blocks(records, start_index=0):
    """Lay records into 64-word blocks the way the sink does, padding block ends."""
    words = []
    index = start_index
    for rec in records:
        body = encode(rec)
        room = BLOCK_WORDS - (index % BLOCK_WORDS)
        if len(body) > room:
            words.extend([0] * room)
            index += room
        words.extend(body)
        index += len(body)
    return words


@dataclass
class Stream:
    records: list
    skipped_words: int = 0
    truncated: bool = False
    pads: int = 0


def decode_stream(words, start_index=0, aligned=True):
    """Decode a word stream.

    start_index is the buffer index of words[0]. With aligned False the
    decoder skips forward to the first block boundary (a wrapped buffer).
    Records must not cross a block boundary and pads may only fill the end
    of a block; both are errors.
    """
    position = 0
    index = start_index
    skipped = 0
    if not aligned or index % BLOCK_WORDS:
        while position < len(words) and index % BLOCK_WORDS:
            position += 1
            index += 1
            skipped += 1
    records = []
    pads = 0
    truncated = False
    while position < len(words):
        word = words[position]
        if word == 0:
            block_end = index - (index % BLOCK_WORDS) + BLOCK_WORDS
            while position < len(words) and index < block_end:
                if words[position] != 0:
                    raise RecordError("word %d: nonzero word %016x after a pad in the same block"
                                      % (index, words[position]))
                position += 1
                index += 1
                pads += 1
            continue
        rec, count = decode_header(word)
        if rec.kind not in (TYPE_COMPACT, TYPE_FULL, TYPE_LOSS):
            raise RecordError("word %d: bad record type %d in %016x" % (index, rec.kind, word))
        if (index % BLOCK_WORDS) + count > BLOCK_WORDS:
            raise RecordError("word %d: %d-word record crosses a block boundary" % (index, count))
        if position + count > len(words):
            truncated = True
            break
        rec = decode_record(words[position:position + count])
        rec.index = index
        records.append(rec)
        position += count
        index += count
    return Stream(records=records, skipped_words=skipped, truncated=truncated, pads=pads)
