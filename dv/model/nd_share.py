"""Funnel fairness and sink share of the top-level trace tests, measured on the decoded stream."""

import os

import nd_records as r

NUM_PORTS = 16
FAIR_WINDOW = 8192
FAIR_TOLERANCE = 0.05
FAIR_MIN_RECORDS = 20
SHARE_WINDOW = 1024
SHARE_RESET = 256
REG_FN_WEIGHT = 0x0200
REG_SNK_SHARE = 0x041C
# The bench fails these tests when a source's funnel FIFO reads empty while measured.
HELD_TESTS = ("fairness_mesh", "fairness_mesh_stream")


def register_writes(chk, base, count):
    """(cycle, index, data, strobes) of every APB write to count registers from base."""
    writes = []
    for fields in chk.cmd_lines:
        if len(fields) < 5 or fields[1] != "APBW":
            continue
        addr = int(fields[2], 16)
        if base <= addr < base + 4 * count:
            writes.append((int(fields[0]), (addr - base) // 4, int(fields[3], 16), int(fields[4], 16)))
    return writes


def weights(chk):
    value = [1] * NUM_PORTS
    for _, index, data, strobes in register_writes(chk, REG_FN_WEIGHT, NUM_PORTS // 4):
        for lane in range(4):
            if (strobes >> lane) & 1:
                value[4 * index + lane] = (data >> (8 * lane)) & 0xFF
    return [w if w else 1 for w in value]


def marks(chk, name):
    return [int(f[0]) for f in chk.cmd_lines if len(f) >= 3 and f[1] == "MARK" and f[2] == name]


def sink_beats(chk):
    """Cycles of the W handshakes on the sink port, in order."""
    return [int(f[0]) for f in chk.port_lines if len(f) >= 3 and f[1] == "snk" and f[2] == "W"]


def delivery_cycles(chk):
    """Word index to the cycle the word reached the sink (buffer mode), memory (memory mode) or the pins."""
    if chk.trace_kind == "PORT":
        return chk.port_stream.cycles
    if chk.trace_kind == "MEM":
        return dict(enumerate(sink_beats(chk)))
    cycles = {}
    with open(os.path.join(chk.logdir, "trace.log")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 4 and fields[0] == "SNK":
                cycles[int(fields[1], 16)] = int(fields[3])
    return cycles


def check_fairness(chk, test, failures):
    if chk.trace_kind not in ("SNK", "MEM", "PORT"):
        failures.append((0, "the whole stream at the sink or in the ring", "trace read only through %s" % chk.trace_kind))
        return
    if test.endswith("_stream") and chk.trace_kind != "PORT":
        failures.append((0, "the stream captured on the trace port", "trace read through %s" % chk.trace_kind))
        return
    words = chk.trace_words
    if chk.trace_kind == "PORT":
        stream = r.Stream(records=chk.port_stream.records)
    else:
        stream = r.decode_stream([w for _, w in words], start_index=words[0][0])
    cycles = delivery_cycles(chk)
    starts = marks(chk, "fair_from")
    ends = marks(chk, "fair_to")
    if len(starts) != 1 or len(ends) != 1 or ends[0] - starts[0] < FAIR_WINDOW:
        failures.append((0, "one measured interval of at least one window", "marks %s to %s" % (starts, ends)))
        return
    start, span = starts[0], ends[0] - starts[0]
    weight = weights(chk)

    lengths = {}
    kinds = {}
    arrivals = []
    for record in stream.records:
        lengths[record.nwords()] = lengths.get(record.nwords(), 0) + 1
        kinds[record.kind] = kinds.get(record.kind, 0) + 1
        if record.index not in cycles:
            failures.append((0, "a delivery cycle for stream word %d" % record.index, "none logged"))
            return
        arrivals.append((cycles[record.index], record.port, record.kind))

    # The target counts every delivered record, loss records included. A busy source sends a
    # standalone loss record only once its FIFO has drained, so under saturation transaction
    # records alone must meet the same tolerance.
    by = {"MEM": "W handshake of the header in the ring", "PORT": "last transfer of the header on the trace port"}.get(
        chk.trace_kind, "cycle the sink took the header")
    print("fairness: weights %s, windows by %s" % (" ".join(str(w) for w in weight), by))
    for name, types in (("transaction records", (r.TYPE_COMPACT, r.TYPE_FULL)),
                        ("all records", (r.TYPE_COMPACT, r.TYPE_FULL, r.TYPE_LOSS))):
        picked = [(cycle, port) for cycle, port, kind in arrivals if kind in types]
        window_share(chk, name, picked, start, span, weight, failures)
    print("records: %d compact, %d full, %d loss; %s" % (
        kinds.get(r.TYPE_COMPACT, 0), kinds.get(r.TYPE_FULL, 0), kinds.get(r.TYPE_LOSS, 0),
        ", ".join("%d of %d words" % (lengths[n], n) for n in sorted(lengths))))

    # In the held tests the bench watched every FIFO from some time before the measured records
    # were granted, and an encoder builds a loss record only when its FIFO is empty.
    measured = [(cycle, port) for cycle, port, kind in arrivals if kind == r.TYPE_LOSS and 0 <= cycle - start < span]
    print("loss records delivered while measured: %d%s" % (
        len(measured), "" if not measured else " (first from source %d in cycle %d)" % (measured[0][1], measured[0][0])))
    if test in HELD_TESTS:
        if measured:
            failures.append((measured[0][0], "no standalone loss record while every funnel FIFO held a record",
                             "one from source %d, %d in all" % (measured[0][1], len(measured))))


def window_share(chk, name, arrivals, start, span, weight, failures):
    """Every source's count in every window of the measured span against its weight share."""
    weight_sum = sum(weight)
    prefix = [[0] * (span + 1) for _ in range(NUM_PORTS)]
    for cycle, port in arrivals:
        if 0 <= cycle - start < span:
            prefix[port][cycle - start + 1] += 1
    for port in range(NUM_PORTS):
        row = prefix[port]
        for k in range(1, span + 1):
            row[k] += row[k - 1]

    worst = 0.0
    worst_at = (start, 0)
    worst_count = (0, 0.0, 0)
    fewest = None
    checked = 0
    first_fail = None
    for t in range(0, span - FAIR_WINDOW + 1):
        got = [prefix[p][t + FAIR_WINDOW] - prefix[p][t] for p in range(NUM_PORTS)]
        total = sum(got)
        for port in range(NUM_PORTS):
            expected = total * weight[port] / weight_sum
            deviation = abs(got[port] - expected) / expected if expected else 1.0
            checked += 1
            if deviation > worst:
                worst, worst_at, worst_count = deviation, (start + t, port), (got[port], expected, total)
            if fewest is None or got[port] < fewest:
                fewest = got[port]
            if first_fail is None and (deviation > FAIR_TOLERANCE or got[port] < FAIR_MIN_RECORDS):
                first_fail = (start + t, "source %d (weight %d) %.1f %s in the window from cycle %d, "
                              "at least %d and within %.0f %%" % (port, weight[port], expected, name, start + t,
                                                                 FAIR_MIN_RECORDS, 100 * FAIR_TOLERANCE),
                              "%d" % got[port])
    print("fairness of %s: %d source windows of %d cycles checked, worst deviation %.2f%% of the weight share "
          "(source %d, window from cycle %d, %d records against %.1f expected of %d), fewest in a window %d"
          % (name, checked, FAIR_WINDOW, 100 * worst, worst_at[1], worst_at[0], worst_count[0], worst_count[1],
             worst_count[2], fewest))
    if first_fail:
        failures.append(first_fail)
    chk.count("fairness windows of %s" % name, checked)


def check_share(chk, failures):
    beats = sink_beats(chk)
    writes = register_writes(chk, REG_SNK_SHARE, 1)
    share = SHARE_RESET
    for _, _, data, strobes in writes:
        if strobes & 1:
            share = (share & ~0xFF) | (data & 0xFF)
        if strobes & 2:
            share = (share & 0xFF) | (data & 0x700)
    if writes and beats and writes[-1][0] >= beats[0]:
        failures.append((writes[-1][0], "SNK_SHARE written before the first W beat", "written later"))
        return
    if share >= SHARE_WINDOW:
        failures.append((0, "a share below %d" % SHARE_WINDOW, "%d turns the regulator off" % share))
        return
    limit = max(2, share)
    sustained = limit - max(1, limit // 16)
    most = 0
    most_at = 0
    first = 0
    for last, cycle in enumerate(beats):
        while cycle - beats[first] >= SHARE_WINDOW:
            first += 1
        if last - first + 1 > most:
            most, most_at = last - first + 1, beats[first]
    stalls = marks(chk, "stall")
    print("sink share %d: %d W beats, most in any %d-cycle window %d (%.1f %%), %d stalls" % (
        share, len(beats), SHARE_WINDOW, most, 100.0 * most / SHARE_WINDOW, len(stalls)))
    chk.count("sink W beats", len(beats))
    if most > limit:
        failures.append((most_at, "at most %d W beats in the window from cycle %d" % (limit, most_at), "%d" % most))
    elif most < sustained:
        failures.append((0, "the sink reaching its sustained %d beats in some window" % sustained,
                         "at most %d, so the regulator was never the limit" % most))


def check_accounting(trace, failures):
    if trace.failures:
        return
    if not trace.complete:
        failures.append((0, "the whole stream from the first word", "an incomplete stream"))
        return
    records = losses = 0
    for port in range(NUM_PORTS):
        low, high = trace.traced[port]
        total = trace.records[port] + trace.loss_total[port]
        records += trace.records[port]
        losses += trace.loss_total[port]
        if not low - trace.slack <= total <= high:
            failures.append((0, "port %d records %d + losses %d in the traced range %d..%d" % (
                port, trace.records[port], trace.loss_total[port], low, high), "%d" % total))
    print("accounting: %d transaction records and %d losses in the stream, each port within its traced range"
          % (records, losses))


def check(chk, trace, test):
    """Failures of the fairness or share test; trace is the model's trace checker of the run."""
    failures = []
    if trace is None:
        return [(0, "a trace stream", "none in trace.log")]
    if test.startswith("fairness_"):
        check_fairness(chk, test, failures)
    if chk.trace_kind == "MEM":
        check_share(chk, failures)
    check_accounting(trace, failures)
    return failures
