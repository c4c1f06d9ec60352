"""Downstream VALIDs a stopped shell may raise, from valid.log and ports.log."""

import os

NUM_PORTS = 16
CHANNELS = ("AW", "W", "AR")
PORT_DIGITS = tuple("0123456789abcdef")
GRAN_BURST = 1
GRAN_NAMES = ("beat", "burst", "transaction", "transaction")


def value_at(changes, cycle, default=0):
    value = default
    for when, data in changes:
        if when > cycle:
            break
        value = data
    return value


def load_raises(logdir):
    """(cycle, port, channel) of every new downstream VALID and the first bad line, or None without valid.log."""
    path = os.path.join(logdir, "valid.log")
    if not os.path.exists(path):
        return None, None
    raises = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if (len(fields) != 4 or not fields[0].isdigit() or fields[1] not in PORT_DIGITS
                    or fields[2] != "RAISE" or fields[3] not in CHANNELS):
                return raises, line.strip()
            raises.append((int(fields[0]), int(fields[1], 16), fields[3]))
    return raises, None


class ShellView:
    """Pairing counters and offers of one port, from the handshakes and rises before a cycle."""

    def __init__(self):
        self.aw = 0
        self.bursts = 0
        self.w_open = False
        self.offered = {ch: False for ch in CHANNELS}

    def owed(self):
        return self.aw > self.bursts

    def data_ahead(self):
        return self.bursts > self.aw or (self.bursts == self.aw and self.w_open)

    def allowed(self, channel, gran, waiting):
        """Whether the Stopping table lets channel raise a new VALID while stopped with no step."""
        if channel == "AR":
            return False
        if channel == "AW":
            # a waiting W beat whose own AW has not passed
            if waiting["W"] and self.aw <= self.bursts:
                return True
            return gran >= GRAN_BURST and self.data_ahead()
        # the waiting AW's own data has not started
        if waiting["AW"] and (self.bursts < self.aw or (self.bursts == self.aw and not self.w_open)):
            return True
        return gran >= GRAN_BURST and (self.owed() or self.w_open)

    def handshake(self, channel, last):
        self.offered[channel] = False
        if channel == "AW":
            self.aw += 1
        elif channel == "W":
            if last:
                self.bursts += 1
                self.w_open = False
            else:
                self.w_open = True


def port_events(chk, raises):
    """Events of every port by cycle: functional-reset falls, then rises, then handshakes."""
    events = [{} for _ in range(NUM_PORTS)]
    for port in range(NUM_PORTS):
        for fall in chk.fn_resets:
            events[port].setdefault(fall, []).append((0, "FALL", None))
    for cycle, port, channel in raises:
        events[port].setdefault(cycle, []).append((1, "RAISE", channel))
    for fields in chk.port_lines:
        if fields[1] in ("snk", "top") or fields[2] not in CHANNELS:
            continue
        last = fields[2] == "W" and fields[5] == "1"
        events[int(fields[1], 16)].setdefault(int(fields[0]), []).append((2, fields[2], last))
    return events


def reset_cut(chk, start, end):
    """The part of a stop that is certain around a debug reset, or None.

    A pulse merged before the fall may reach the shells in cycles 0 and 1 of the reset or not at
    all, so a stop that starts there is not certain. A fall on an edge may release the ports one
    cycle before the model's release.
    """
    for fall, _, edge in chk.dbg_windows:
        hold = chk.reset_hold(fall)
        if fall < start <= hold:
            return None
        if edge and end == hold + 1:
            end -= 1
    return start, end


def checked_windows(chk, port, steps):
    """(start, end, gran) of every stop of the port, cut after the first step command in it."""
    windows = []
    for interval in chk.port_stop_intervals[port]:
        start = interval[0]
        interval = reset_cut(chk, *interval)
        if interval is None:
            chk.notes.append("port %d stop at %d may not come in cycles 0 and 1 of a debug reset, VALID rises "
                             "not checked" % (port, start))
            continue
        start, end = interval
        inside = [s for s in steps if start < s < end]
        if inside:
            # the step command's own cycle still withholds, admissions start one cycle later
            chk.notes.append("port %d stop at %d: VALID rises checked up to the step at %d" % (port, start, inside[0]))
            end = inside[0] + 1
        windows.append((start, end, min(value_at(chk.gran_changes[port], start - 1), 2)))
    return windows


def check_port(chk, events, port, steps, failures):
    windows = checked_windows(chk, port, steps)
    view = ShellView()
    index = 0
    for cycle in sorted(events):
        while index < len(windows) and windows[index][1] <= cycle:
            index += 1
        window = windows[index] if index < len(windows) and windows[index][0] <= cycle else None
        ordered = sorted(events[cycle], key=lambda e: e[0])
        if ordered[0][1] == "FALL":
            # the gates drop every VALID, so an offer left waiting is gone
            view = ShellView()
        waiting = dict(view.offered)
        for _, what, detail in ordered:
            if what == "FALL":
                continue
            if what == "RAISE":
                if view.offered[detail]:
                    failures.append((cycle, "port %d no new %s VALID while one waits (valid.log against ports.log)"
                                     % (port, detail), "RAISE %s" % detail))
                    return
                if window is not None:
                    chk.count("VALID rises while stopped")
                    if not view.allowed(detail, window[2], waiting):
                        failures.append((cycle, "port %d stopped at %d (%s granularity, no step) raises no new "
                                                "%s VALID downstream (AW %d, W bursts %d%s, waiting %s)" % (
                                                    port, window[0], GRAN_NAMES[window[2]], detail, view.aw,
                                                    view.bursts, ", burst open" if view.w_open else "",
                                                    " ".join(ch for ch in CHANNELS if waiting[ch]) or "none"),
                                         "RAISE %s" % detail))
                        return
                view.offered[detail] = True
            else:
                if not view.offered[what]:
                    failures.append((cycle, "port %d %s handshake of a VALID in valid.log" % (port, what),
                                     "no RAISE %s" % what))
                    return
                chk.count("request handshakes paired with their VALID rise")
                view.handshake(what, detail)
    chk.count("port stops with VALID rises replayed", len(windows))


def check(chk, failures, required=True):
    """No stopped shell raises a request VALID downstream that the Stopping table withholds.

    Runs after check_stops, which sets the ports' stop intervals. Hand-written logs without
    valid.log pass required=False and skip the check with a note.
    """
    raises, bad = load_raises(chk.logdir)
    stopped = any(chk.port_stop_intervals[port] for port in range(NUM_PORTS))
    if bad is not None:
        failures.append((0, "valid.log lines <cycle> <port> RAISE <AW|W|AR>", bad))
        return
    if raises is None:
        if stopped and required:
            failures.append((0, "valid.log with the downstream VALID rises of a run with stops", "no valid.log"))
        elif stopped:
            chk.notes.append("no valid.log, VALIDs raised while stopped not checked")
        return
    steps = sorted(x[0] for x in chk.stop_requests if x[2] == "step" and not chk.reset_drops(x[0]))
    events = port_events(chk, raises)
    for port in range(NUM_PORTS):
        check_port(chk, events[port], port, steps, failures)
