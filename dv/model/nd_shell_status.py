"""Shell status bits and step admission predicted from the port, wait and command logs."""

import os

NUM_PORTS = 16

REG_RC_CMD = 0x0100
REG_RC_STEP_MASK = 0x0108
REG_RC_STOPPED = 0x0124
REG_RC_SETTLED = 0x0128
REG_RC_STEP_PENDING = 0x012C
REG_RC_QUIESCENT = 0x0140
REG_PORT = 0x1000
PORT_STRIDE = 0x200
PORT_RC = 0x000
PORT_STATUS = 0x004
PORT_STATUS_MASK = 0x3FF

REG_DELAY = -2          # a register write acts on the inputs of its PREADY cycle minus two
READ_WINDOW = 6         # a status read samples somewhere in the cycles k - 6 .. k of PREADY cycle k

GRAN_BEAT = 0
GRAN_BURST = 1
GRAN_TXN = 2

WAIT_AW = 1
WAIT_W = 2
WAIT_AR = 4

# HELD bits of shell.log: VALID raised upstream and withheld
HELD_AW = 1
HELD_W = 2
HELD_AR = 4

WRITE_SIDE = "write"
READ_SIDE = "read"


def gran_of(value):
    return GRAN_TXN if value >= GRAN_TXN else value


def value_at(changes, cycle, default):
    value = default
    for when, data in changes:
        if when > cycle:
            break
        value = data
    return value


class Step:
    def __init__(self, port, cycle, closing, gran):
        self.port = port
        self.cycle = cycle
        self.closing = closing
        self.gran = gran
        self.unit_at = None
        self.unit_done = False
        self.handshakes = []
        self.pick = None
        self.pick_at = None
        self.turn = WRITE_SIDE


class PortState:
    """Counters of one shell as the specification defines them, from the handshakes before a cycle."""

    def __init__(self):
        self.aw = 0
        self.b = 0
        self.ar = 0
        self.rlast = 0
        self.w_bursts = 0
        self.w_open = False
        self.wait = 0

    def data_ahead(self):
        return self.w_bursts > self.aw or (self.w_bursts == self.aw and self.w_open)

    def open_write(self):
        return self.aw != self.w_bursts or self.w_open

    def outstanding_writes(self):
        return self.aw - self.b

    def outstanding_reads(self):
        return self.ar - self.rlast

    def quiescent(self):
        return self.outstanding_writes() == 0 and self.outstanding_reads() == 0 and not self.open_write()

    def settled_condition(self, gran):
        if self.wait:
            return False
        if gran >= GRAN_BURST and self.open_write():
            return False
        if gran >= GRAN_TXN and (self.outstanding_writes() or self.outstanding_reads()):
            return False
        return True

    def w_owed(self):
        return self.aw > self.w_bursts

    def pick(self, gran, held, turn):
        """Unit a step on a settled port takes from the withheld VALIDs of one cycle, or None."""
        write = None
        if gran == GRAN_BEAT and held & HELD_W and self.w_owed():
            write = "W"
        elif held & HELD_AW and (gran != GRAN_BEAT or not self.w_owed()):
            write = "AW"
        read = "AR" if held & HELD_AR else None
        if write and read:
            return write if turn == WRITE_SIDE else read
        return write or read

    def wait_bits(self):
        bits = self.wait & 7
        bits |= int(self.open_write()) << 3
        bits |= int(self.outstanding_writes() > 0) << 4
        bits |= int(self.outstanding_reads() > 0) << 5
        return bits


class ShellStatus:
    def __init__(self, chk, failures):
        self.chk = chk
        self.failures = failures
        self.step_mask = [(0, 0xFFFF)]
        self.gran = [[(0, 0)] for _ in range(NUM_PORTS)]
        self.handshakes = [[] for _ in range(NUM_PORTS)]
        self.waits = [[] for _ in range(NUM_PORTS)]
        self.held = [[] for _ in range(NUM_PORTS)]
        self.held_logged = False
        self.queries = []
        self.values = [dict() for _ in range(NUM_PORTS)]
        self.steps = []

    def load(self):
        chk = self.chk
        path = os.path.join(chk.logdir, "shell.log")
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 4 and fields[2] == "WAIT":
                    self.waits[int(fields[1], 16)].append((int(fields[0]), int(fields[3], 16)))
                elif len(fields) == 4 and fields[2] == "HELD":
                    self.held[int(fields[1], 16)].append((int(fields[0]), int(fields[3], 16)))
                    self.held_logged = True
        for fields in chk.port_lines:
            if fields[1] in ("snk", "top") or fields[2] == "BLOCK":
                continue
            op = fields[2]
            last = op in ("W", "R") and fields[-1] == "1"
            self.handshakes[int(fields[1], 16)].append((int(fields[0]), op, last))
        for fields in chk.cmd_lines:
            cycle = int(fields[0])
            if fields[1] == "RST" and fields[2] in ("DBG", "FN") and fields[3] == "0" and cycle > 1:
                raise ValueError("shell status model does not follow resets after start-up (cycle %d)" % cycle)
            if fields[1] == "APBW" and int(fields[6]) == 0:
                addr = int(fields[2], 16)
                data = int(fields[3], 16)
                if addr == REG_RC_STEP_MASK:
                    self.step_mask.append((cycle + REG_DELAY, data & 0xFFFF))
                elif REG_PORT <= addr < REG_PORT + NUM_PORTS * PORT_STRIDE and (addr - REG_PORT) % PORT_STRIDE == PORT_RC:
                    port = (addr - REG_PORT) // PORT_STRIDE
                    self.gran[port].append((cycle + REG_DELAY, data & 3))
            elif fields[1] == "APBR" and int(fields[5]) == 0:
                addr = int(fields[2], 16)
                status = (REG_RC_STOPPED, REG_RC_SETTLED, REG_RC_STEP_PENDING, REG_RC_QUIESCENT)
                if addr in status or (REG_PORT <= addr < REG_PORT + NUM_PORTS * PORT_STRIDE
                                      and (addr - REG_PORT) % PORT_STRIDE == PORT_STATUS):
                    self.queries.append((cycle, addr, int(fields[3], 16)))

    def stop_windows(self, port):
        """Cycles [start, end) in which the port is stopped."""
        return list(self.chk.port_stop_intervals[port])

    def run_port(self, port):
        chk = self.chk
        state = PortState()
        windows = self.stop_windows(port)
        step_cycles = {block for block, _, kind, _ in chk.stop_requests if kind == "step"}
        others = {block for block, _, kind, _ in chk.stop_requests if kind in ("stop", "continue")}
        effects = {}
        observed = {}
        for cycle, op, last in self.handshakes[port]:
            effects.setdefault(cycle + 1, []).append((op, last))
            observed.setdefault(cycle, []).append(op)
        for cycle, bits in self.waits[port]:
            effects.setdefault(cycle + 1, []).append(("WAIT", bits))
        held_at = dict(self.held[port])
        wanted = set()
        for cycle, _, _ in self.queries:
            wanted.update(range(cycle - READ_WINDOW, cycle + 1))
        cycles = set(effects) | set(observed) | wanted | step_cycles | set(held_at)
        for start, end in windows:
            cycles.update((start, end))
        step = None
        latched = 0
        window_index = 0
        held = 0
        turn = WRITE_SIDE
        for cycle in sorted(cycles):
            held = held_at.get(cycle, held)
            for op, value in effects.get(cycle, []):
                if op == "AW":
                    state.aw += 1
                elif op == "B":
                    state.b += 1
                elif op == "AR":
                    state.ar += 1
                elif op == "R" and value:
                    state.rlast += 1
                elif op == "W":
                    if value:
                        state.w_bursts += 1
                        state.w_open = False
                    else:
                        state.w_open = True
                elif op == "WAIT":
                    state.wait = value
            while window_index < len(windows) and windows[window_index][1] <= cycle:
                window_index += 1
                step = None
            stopped = window_index < len(windows) and windows[window_index][0] <= cycle
            if stopped and cycle == windows[window_index][0]:
                latched = gran_of(value_at(self.gran[port], cycle - 1, 0))
                step = None
                turn = WRITE_SIDE

            # step command of this cycle
            if (cycle in step_cycles and cycle not in others and stopped and windows[window_index][0] < cycle
                    and step is None and (value_at(self.step_mask, cycle - 1, 0xFFFF) >> port) & 1
                    and chk.port_enabled(port, cycle - 1)):
                new = gran_of(value_at(self.gran[port], cycle - 1, 0))
                closing = new != latched or not state.settled_condition(latched)
                step = Step(port, cycle, closing, max(new, latched))
                step.turn = turn
                latched_after = new
                self.steps.append(step)

            # A step on a settled port picks its unit in the first cycle from its own on in which
            # an eligible channel is withheld. The other side goes first on the next step.
            if self.held_logged and step is not None and not step.closing and step.pick is None:
                step.pick = state.pick(step.gran, held, step.turn)
                if step.pick is not None:
                    step.pick_at = cycle
                    turn = READ_SIDE if step.pick in ("AW", "W") else WRITE_SIDE

            # request handshakes of this cycle
            for op in observed.get(cycle, []):
                if op not in ("AW", "W", "AR"):
                    continue
                in_step = step is not None and step.cycle < cycle
                if in_step:
                    step.handshakes.append((cycle, op))
                if op == "AR" and stopped:
                    admitted = in_step and not step.closing and not step.unit_done
                    if not (state.wait & WAIT_AR) and not admitted:
                        self.failures.append((cycle, "port %d AR withheld (stopped, AR not waiting, no step admits it)"
                                              % port, "AR handshake"))
                if in_step and not step.closing and not step.unit_done:
                    if op == "AR" or op == "W" or step.gran > GRAN_BEAT or state.data_ahead():
                        step.unit_done = True
                        step.unit_at = cycle

            settled = stopped and step is None and state.settled_condition(latched)
            if cycle in wanted:
                self.values[port][cycle] = (stopped, settled, state.quiescent(), step is not None, state.wait_bits())

            # a step ends at the edge after the cycle in which its unit has passed and the port is settled
            if step is not None:
                ready = step.closing or (step.unit_done and (step.gran == GRAN_BEAT or step.unit_at < cycle))
                if ready and state.settled_condition(step.gran):
                    if step.closing:
                        latched = latched_after
                    step = None

    def register_value(self, addr, cycle):
        if REG_PORT <= addr:
            port = (addr - REG_PORT) // PORT_STRIDE
            stopped, settled, quiescent, pending, wait = self.values[port][cycle]
            return (int(stopped) | int(settled) << 1 | int(quiescent) << 2 | int(pending) << 3 | wait << 4), \
                PORT_STATUS_MASK
        index = {REG_RC_STOPPED: 0, REG_RC_SETTLED: 1, REG_RC_QUIESCENT: 2, REG_RC_STEP_PENDING: 3}[addr]
        value = 0
        for port in range(NUM_PORTS):
            if self.values[port][cycle][index]:
                value |= 1 << port
        return value, 0xFFFF

    def compare(self):
        chk = self.chk
        for cycle, addr, data in self.queries:
            seen = set(self.register_value(addr, c) for c in range(cycle - READ_WINDOW, cycle + 1))
            if len(seen) != 1:
                chk.notes.append("cycle %d: status read of %04x not compared, the value changes while it is sampled"
                                 % (cycle, addr))
                continue
            want, mask = seen.pop()
            chk.count("shell status reads")
            if data & mask != want:
                self.failures.append((cycle, "%04x = %x (under mask %x)" % (addr, want, mask), "%x" % (data & mask)))

    def check_pick(self, step):
        """The first handshakes a step admits against the unit the specification picks."""
        chk = self.chk
        if not step.handshakes:
            return
        first = step.handshakes[0][0]
        ops = [op for cycle, op in step.handshakes if cycle == first]
        seen = " ".join("%s@%d" % (op, cycle) for cycle, op in step.handshakes)
        if step.pick is None:
            self.failures.append((step.cycle, "port %d step admits nothing while no eligible channel is withheld"
                                  % step.port, seen))
            return
        chk.count("step picks")
        if step.pick == "AR":
            good = ops == ["AR"]
        elif step.pick == "W":
            good = ops == ["W"]
        else:
            # The first W beats of the picked AW may pass ahead of it while it waits downstream
            order = [op for _, op in step.handshakes]
            good = "AW" in order and all(op == "W" for op in order[:order.index("AW")])
        if not good:
            self.failures.append((step.cycle, "port %d step picks %s in cycle %d (%s side first)"
                                  % (step.port, step.pick, step.pick_at, step.turn), seen))

    def check_steps(self):
        chk = self.chk
        for step in self.steps:
            ops = [op for _, op in step.handshakes]
            if self.held_logged and not step.closing:
                self.check_pick(step)
            if step.closing:
                chk.count("closing steps")
                if "AR" in ops:
                    self.failures.append((step.cycle, "port %d closing step admits no AR" % step.port,
                                          "AR at %d" % [c for c, op in step.handshakes if op == "AR"][0]))
                continue
            if step.gran != GRAN_BEAT:
                chk.count("steps")
                if ops.count("AR") + ops.count("AW") > 1:
                    self.failures.append((step.cycle, "port %d one command per step" % step.port, " ".join(ops)))
                continue
            chk.count("beat steps")
            if ops.count("AR") > 1 or ("AR" in ops and len(ops) > 1) or ops.count("AW") > 1 or ops.count("W") > 1:
                self.failures.append((step.cycle, "port %d one beat unit per step (AR, W, AW or AW with its first W)"
                                      % step.port, " ".join("%s@%d" % (op, c) for c, op in step.handshakes)))

    def run(self):
        self.load()
        for port in range(NUM_PORTS):
            self.run_port(port)
        self.compare()
        self.check_steps()


def check(chk, failures):
    """Compare every status read and step of a run that wrote shell.log."""
    ShellStatus(chk, failures).run()
