"""Standalone loss records against the idle rule of the trace encoder and the drain bound."""

import bisect
import os
from dataclasses import dataclass, field

import nd_records as r

NUM_PORTS = 16
BUFFER_WORDS = 4096
REG_FN_WEIGHT = 0x0200
REG_FN_CTRL = 0x0210
REG_FN_LOSS = 0x0240
REG_SNK_CTRL = 0x0400
SNK_ENABLE = 0x1
SNK_MEMORY = 0x2
SNK_STOP = 0x4
SNK_CLEAR = 0x8
SNK_STREAM = 0x20
REG_DELAY = -2          # a write logged at PREADY cycle k acts in k - 2
WEIGHT_RESET = 0x01010101

# Cycles and words the specification gives
PRESENT_DELAY = 3       # a completion reaches the encoder three cycles after its B or last R handshake
QUIET_CYCLES = 16       # no traced completion presented or queued in the 16 cycles before the build
QUEUE_CYCLES = 4        # a completion waits at most four cycles in the queue
PUSH_DELAY = 1          # a record is pushed in the cycle after it is built
SINK_DELAY = 3          # and is on fn_data three cycles after its push at the earliest
DRAIN_WORDS = 32        # a FIFO drains within 32 words of the sink per unit of the weight sum

# Our reading where the specification gives no figure
FUNNEL_OUT_WORDS = 1    # words of a source loaded for the sink and so no longer in its FIFO
FREE_LAG = 2            # cycles from the last word leaving a FIFO until fn_free reads it empty
QUIET_TAIL = 64         # a ready sink that took no word for this long had every FIFO empty
RAM_MARGIN = 64         # staged words below the RAM size at which a memory-mode sink surely has room


@dataclass
class Inputs:
    """What the checks need from one run, per port where it is a list of 16."""
    records: list                                   # decoded records in delivery order
    time_zero: int                                  # log cycle of time 0
    presented: list                                 # sorted cycles certain traced completions reached the encoder
    possible: list                                  # the same for every completion that may be traced
    other_losses: list                              # cycles of losses not tied to a completion (monitor, resets)
    delivered: dict = field(default_factory=dict)   # word index -> cycle the sink took it from the funnel
    weights: list = field(default_factory=lambda: [(0, 16)])  # (cycle, sum of the funnel weights)
    fn_loss: list = None                            # FN_LOSS per port after the traffic, or None
    complete: bool = False                          # the stream holds every record delivered
    drained: tuple = None                           # (last word taken, sink stop), the sink ready in between


def port_times(records, time_zero):
    """(record, cycle) for one port's records in delivery order.

    The cycle is the DONE cycle of a transaction record and the build cycle of a loss record. A
    compact record has none before the port's first full or loss record.
    """
    out = []
    base = None
    for rec in records:
        if rec.kind == r.TYPE_COMPACT:
            base = None if base is None else base + rec.tail
        else:
            base = rec.time
        out.append((rec, None if base is None else base + time_zero))
    return out


def check_quiet(port, build, presented):
    """No traced completion of the port reached the encoder in the 16 cycles before the build."""
    k = bisect.bisect_left(presented, build)
    if k and presented[k - 1] >= build - QUIET_CYCLES:
        return (build, "port %d loss record built no earlier than cycle %d, %d cycles after the traced completion "
                "presented in cycle %d" % (port, presented[k - 1] + QUIET_CYCLES + 1, QUIET_CYCLES + 1,
                                           presented[k - 1]), "built in cycle %d" % build)
    return None


def check_order(port, timed):
    """No record behind a loss record whose completion reached the encoder before that record was built."""
    build = None
    for rec, cycle in timed:
        if rec.kind == r.TYPE_LOSS:
            build = cycle if build is None else max(build, cycle)
        elif build is not None and cycle is not None and cycle + PRESENT_DELAY < build:
            return (cycle, "port %d records behind its loss record built in cycle %d presented in cycle %d or later" % (
                port, build, build), "%s presented in cycle %d" % (rec.describe(), cycle + PRESENT_DELAY))
    return None


def check_drained(port, timed, delivered):
    """A loss record is built once the records before it have left the FIFO, and reaches the sink
    no earlier than four cycles after its build."""
    previous = None
    for rec, cycle in timed:
        if rec.kind == r.TYPE_LOSS:
            head = delivered.get(rec.index)
            if head is not None and head < cycle + PUSH_DELAY + SINK_DELAY:
                return (head, "port %d loss record built in cycle %d on fn_data from cycle %d" % (
                    port, cycle, cycle + PUSH_DELAY + SINK_DELAY), "taken by the sink in cycle %d" % head)
            if previous is not None:
                for k in range(previous.nwords() - FUNNEL_OUT_WORDS):
                    taken = delivered.get(previous.index + k)
                    if taken is not None and taken >= cycle:
                        return (cycle, "port %d loss record built with its FIFO empty, word %d of %s taken by cycle %d"
                                % (port, k, previous.describe(), cycle - 1), "taken in cycle %d" % taken)
        previous = rec
    return None


def weight_sum(weights, first, last):
    """Largest sum of the funnel weights in force between two cycles."""
    k = max(0, bisect.bisect_right([c for c, _ in weights], first) - 1)
    return max(total for c, total in weights[k:] if c <= last)


def check_bound(port, build, idle, taken, weights, other_losses):
    """The loss record of a port idle since cycle idle comes by max(idle + 17, FIFO empty), and the
    FIFO empties within DRAIN_WORDS words of the sink per unit of the weight sum.

    idle is the cycle the last traced completion reached the encoder. Returns (failure, checked).
    """
    if build <= idle + QUIET_CYCLES + 1:
        return None, True
    if any(idle <= c <= build for c in other_losses):
        return None, False
    allowed = DRAIN_WORDS * weight_sum(weights, idle, build)
    first = idle + QUEUE_CYCLES + PUSH_DELAY + 1
    count = bisect.bisect_left(taken, build - FREE_LAG) - bisect.bisect_left(taken, first)
    if count > allowed:
        return (build, "port %d loss record within %d words of the sink after its last completion reached "
                "the encoder in cycle %d" % (port, allowed, idle),
                "built in cycle %d after %d words" % (build, count)), True
    return None, True


def check_reported(port, fn_loss, carried, idle, drained):
    """A count pending when the source went idle is in a loss record once the sink stayed idle and ready."""
    if fn_loss is None or fn_loss <= carried:
        return None, fn_loss is not None
    if drained is None:
        return None, False
    last_word, stop = drained
    if stop - last_word < QUIET_TAIL or (idle is not None and stop - idle < QUIET_CYCLES + 1 + QUIET_TAIL):
        return None, False
    return (stop, "port %d FN_LOSS %d all carried by records once the sink was idle from cycle %d" % (
        port, fn_loss, last_word), "%d carried" % carried), True


def review(inputs, strict=False):
    """Failures as (cycle, expected, seen) and the counts of what was checked."""
    failures = []
    counts = {}

    def count(what, n=1):
        counts[what] = counts.get(what, 0) + n

    by_port = [[] for _ in range(NUM_PORTS)]
    for rec in inputs.records:
        if rec.kind != r.TYPE_PAD:
            by_port[rec.port].append(rec)
    taken = sorted(inputs.delivered.values())
    unreported = []
    for port in range(NUM_PORTS):
        timed = port_times(by_port[port], inputs.time_zero)
        found = []
        for rec, cycle in timed:
            if rec.kind != r.TYPE_LOSS:
                continue
            count("standalone loss records")
            found.append(check_quiet(port, cycle, inputs.presented[port]))
            k = bisect.bisect_left(inputs.possible[port], cycle)
            if taken and k:
                failure, checked = check_bound(port, cycle, inputs.possible[port][k - 1], taken, inputs.weights,
                                               inputs.other_losses[port])
                found.append(failure)
                count("loss records within the drain bound" if checked else "loss records, bound not checked")
        found.append(check_order(port, timed))
        if inputs.delivered:
            found.append(check_drained(port, timed, inputs.delivered))
        if inputs.complete and inputs.fn_loss is not None:
            carried = sum(rec.tail for rec in by_port[port] if rec.kind in (r.TYPE_FULL, r.TYPE_LOSS))
            idle = inputs.possible[port][-1] if inputs.possible[port] else None

            # A count given back by a dropped record must not ride on two records.
            if carried > inputs.fn_loss[port]:
                found.append((0, "port %d TAIL counts of full and loss records at most FN_LOSS %d"
                              % (port, inputs.fn_loss[port]), "%d carried" % carried))
            failure, checked = check_reported(port, inputs.fn_loss[port], carried, idle, inputs.drained)
            found.append(failure)
            if checked:
                count("ports with every loss reported")
            else:
                unreported.append(port)
        failures.extend(f for f in found if f is not None)
    if strict:
        if not counts.get("standalone loss records"):
            failures.append((0, "standalone loss records in the stream", "none"))
        if not inputs.delivered:
            failures.append((0, "the cycle of every word the sink took (SNK lines of trace.log)", "none"))
        if not inputs.complete or inputs.fn_loss is None:
            failures.append((0, "a complete stream and FN_LOSS of every port read after the drain", "missing"))
        elif unreported:
            failures.append((0, "a sink idle and ready long enough to show every pending count reported",
                             "ports %s not shown" % ",".join("%d" % p for p in unreported)))
    return failures, counts


# inputs from the logs

def read_delivered(logdir, words):
    """Word index -> cycle from the SNK lines of trace.log that carry a cycle, when they match words."""
    path = os.path.join(logdir, "trace.log")
    if not os.path.exists(path):
        return {}
    known = dict(words)
    cycles = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 4 or fields[0] != "SNK":
                continue
            index, word, cycle = int(fields[1], 16), int(fields[2], 16), int(fields[3])
            if known.get(index) != word:
                return {}
            # pads are framed by the bench and carry no cycle
            if word and cycle:
                cycles[index] = cycle
    return cycles


def read_weights(cmd_lines):
    """(cycle, weight sum) from FN_WEIGHT writes. A weight of 0 acts as 1, and a debug reset restores 1."""
    words = [WEIGHT_RESET] * (NUM_PORTS // 4)
    changes = [(0, NUM_PORTS)]
    for fields in cmd_lines:
        cycle, op = int(fields[0]), fields[1]
        if op == "RST" and fields[2] == "DBG" and fields[3] == "0":
            words = [WEIGHT_RESET] * (NUM_PORTS // 4)
        elif op == "APBW" and REG_FN_WEIGHT <= int(fields[2], 16) < REG_FN_WEIGHT + NUM_PORTS and fields[6] == "0":
            strb = int(fields[4], 16)
            mask = sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1)
            k = (int(fields[2], 16) - REG_FN_WEIGHT) // 4
            words[k] = (words[k] & ~mask) | (int(fields[3], 16) & mask)
            cycle += REG_DELAY
        else:
            continue
        total = sum(max(1, (word >> (8 * lane)) & 0xFF) for word in words for lane in range(4))
        changes.append((cycle, total))
    return changes


def sink_stop(chk):
    """Cycle the sink last stopped taking words (ENABLE cleared), the end of the logs when it never did,
    and the SNK_CTRL value of the last CLEAR."""
    enabled = False
    stop = None
    mode = 0
    for fields in chk.cmd_lines:
        if fields[1] != "APBW" or int(fields[2], 16) != REG_SNK_CTRL or fields[6] != "0":
            continue
        data = int(fields[3], 16)
        if data & SNK_CLEAR and not enabled:
            mode = data
        if enabled and not data & SNK_ENABLE:
            stop = int(fields[0]) + REG_DELAY
        if data & SNK_ENABLE:
            stop = None
        enabled = bool(data & SNK_ENABLE)
    if stop is None:
        stop = max((int(f[0]) for f in chk.cmd_lines), default=0)
    return stop, mode


def ready_until_stop(chk, trace, delivered, stop, mode):
    """(last word taken, stop) when the logs show the sink ready from its last word to its stop.

    A buffer-mode sink is ready unless STOP filled it or a trace trigger froze it. A memory-mode
    sink is ready while its RAM has room, which the B responses on its port show.
    """
    if not delivered or mode & SNK_STREAM:
        return None
    clears = [int(f[0]) for f in chk.cmd_lines if f[1] == "APBW" and int(f[2], 16) == REG_SNK_CTRL
              and int(f[3], 16) & SNK_CLEAR and f[6] == "0"]
    since = clears[-1] if clears else 0
    fired = [t.cycle for ev in chk.events for t in ev.triggers if (t.action >> 3) & 1]
    if chk.seq_trace_fired or any(c >= since for c in fired):
        return None
    last_index, last_word = max(delivered.items(), key=lambda item: item[1])
    if mode & SNK_MEMORY:
        acked = sum(1 for f in chk.port_lines if f[1] == "snk" and f[2] == "B" and int(f[0]) <= last_word
                    and not int(f[4], 16) & 2)
        if last_index + 1 - 16 * acked > BUFFER_WORDS - RAM_MARGIN:
            return None
    elif mode & SNK_STOP and last_index + 4 >= BUFFER_WORDS:
        return None
    return last_word, stop


def final_losses(chk):
    """FN_LOSS of every port read once the ports were quiet, or None."""
    if any(f[1] == "APBW" and int(f[2], 16) == REG_FN_CTRL for f in chk.cmd_lines):
        return None
    quiet_from = max((int(f[0]) for f in chk.port_lines), default=0) + 64
    values = [None] * NUM_PORTS
    for cycle, _, addr, data, err in chk.reads:
        if not err and cycle >= quiet_from and REG_FN_LOSS <= addr < REG_FN_LOSS + 4 * NUM_PORTS:
            values[(addr - REG_FN_LOSS) // 4] = data
    return None if None in values else values


def gather(chk, trace):
    start = trace.session_start()
    presented = []
    possible = []
    other = []
    for port in range(NUM_PORTS):
        done = [t for t in chk.ports[port].completions if t.traced and t.tracked is not False and t.done > start]
        presented.append(sorted(t.done + PRESENT_DELAY for t in done if t.tracked is True))
        possible.append(sorted(t.done + PRESENT_DELAY for t in done))
        other.append(sorted([e[0] for e in chk.loss_events[port]] + list(chk.fn_resets)))
    delivered = read_delivered(chk.logdir, chk.trace_words) if chk.trace_kind == "SNK" else {}
    stop, mode = sink_stop(chk)
    complete = trace.complete and not getattr(trace.stream, "truncated", False)
    return Inputs(records=list(trace.stream.records), time_zero=chk.time_zero, presented=presented,
                  possible=possible, other_losses=other, delivered=delivered, weights=read_weights(chk.cmd_lines),
                  fn_loss=final_losses(chk), complete=complete,
                  drained=ready_until_stop(chk, trace, delivered, stop, mode))


def check(chk, trace, failures, strict=False):
    """Standalone loss records of a run. strict asks that every check could be applied."""
    if getattr(trace, "stream", None) is None:
        if strict:
            failures.append((0, "a decoded trace stream", "none"))
        return
    found, counts = review(gather(chk, trace), strict)
    for what, n in counts.items():
        chk.count(what, n)
    failures.extend(found)
