"""Trigger sequencer of the stop network, one step per clock cycle."""

from dataclasses import dataclass, field

NUM_STAGES = 4
NUM_FILTERS = 4
NUM_LINES = 69
LINE_HALT = 64
LINE_PIN = 68
COUNT_MASK = 0xFFFF
TIMEOUT_MASK = 0xFFFFFFFF
TIME_MASK = (1 << 48) - 1

ACTION_STOP = 1 << 0
ACTION_HALT = 1 << 1
ACTION_IRQ = 1 << 2
ACTION_TRACE = 1 << 3

# Offsets inside the block at 0x0500
SEQ_CTRL = 0x00
SEQ_STATUS = 0x04
SEQ_DONE_TIME_LO = 0x08
SEQ_DONE_TIME_HI = 0x0C
STAGE_BASE = 0x40
STAGE_STRIDE = 0x20
STAGE_END = STAGE_BASE + NUM_STAGES * STAGE_STRIDE
MASK_LO = 0x00
MASK_HI = 0x04
MASK_EXT = 0x08
COUNT = 0x0C
TIMEOUT = 0x10
ACTION = 0x14

CTRL_EN = 1 << 0
CTRL_ARM = 1 << 1
LAST_LSB = 8
STATUS_DONE = 1 << 4
STATUS_COUNT_LSB = 16
RESTART = 1 << 8


def port_line(port, filt):
    return NUM_FILTERS * port + filt


def line_bits(lines):
    """A set of line numbers, or a bit mask already, as a bit mask."""
    if isinstance(lines, int):
        return lines
    out = 0
    for line in lines:
        out |= 1 << line
    return out


def strobe_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)


@dataclass
class Stage:
    mask: int = 0
    count: int = 0
    timeout: int = 0
    action: int = 0
    restart: bool = False


@dataclass
class Outcome:
    """What one cycle did. actions holds the ACTION bits that join this cycle's merge."""
    counted: bool = False
    event: bool = False
    completed: int = None
    done: bool = False
    restarted: bool = False
    timed_out: bool = False
    actions: int = 0
    refused: list = field(default_factory=list)


class Sequencer:
    def __init__(self, num_ports=16, num_clusters=4):
        self.num_ports = num_ports
        self.num_clusters = num_clusters
        self.present = ((1 << (NUM_FILTERS * num_ports)) - 1) | (((1 << num_clusters) - 1) << LINE_HALT)
        self.present |= 1 << LINE_PIN
        self.reset()

    def reset(self):
        """Debug reset: every register and all state."""
        self.en = False
        self.last = 0
        self.stages = [Stage() for _ in range(NUM_STAGES)]
        self.stage = 0
        self.count = 0
        self.timer = 0
        self.done = False
        self.done_time = 0
        self.arming = False

    # registers

    def status(self):
        if self.done:
            return self.last | STATUS_DONE
        return self.stage | (self.count << STATUS_COUNT_LSB)

    def read(self, offset):
        offset &= 0xFC
        if offset == SEQ_CTRL:
            return int(self.en) | (self.last << LAST_LSB)
        if offset == SEQ_STATUS:
            return self.status()
        if offset == SEQ_DONE_TIME_LO:
            return self.done_time & 0xFFFFFFFF
        if offset == SEQ_DONE_TIME_HI:
            return self.done_time >> 32
        if not STAGE_BASE <= offset < STAGE_END:
            return 0
        stage = self.stages[(offset - STAGE_BASE) // STAGE_STRIDE]
        field_offset = (offset - STAGE_BASE) % STAGE_STRIDE
        if field_offset == MASK_LO:
            return stage.mask & 0xFFFFFFFF
        if field_offset == MASK_HI:
            return (stage.mask >> 32) & 0xFFFFFFFF
        if field_offset == MASK_EXT:
            return stage.mask >> LINE_HALT
        if field_offset == COUNT:
            return stage.count
        if field_offset == TIMEOUT:
            return stage.timeout
        if field_offset == ACTION:
            return stage.action | (RESTART if stage.restart else 0)
        return 0

    def refuses(self, offset, data, strobe=0xF):
        """A write is refused while EN is set if it touches a stage or changes LAST."""
        if not self.en:
            return False
        offset &= 0xFC
        if STAGE_BASE <= offset < STAGE_END:
            return True
        if offset == SEQ_CTRL and strobe & 2:
            return (data >> LAST_LSB) & 3 != self.last
        return False

    def _write(self, offset, data, strobe):
        """Apply an accepted write at the end of its bus cycle."""
        offset &= 0xFC
        mask = strobe_mask(strobe)
        data &= mask
        if offset == SEQ_CTRL:
            en = bool(data & CTRL_EN) if strobe & 1 else self.en
            arm = bool(data & CTRL_ARM)
            if strobe & 2:
                self.last = (data >> LAST_LSB) & 3
            if (en and not self.en) or (arm and en and self.en):
                self.arming = True
            self.en = en
            return
        if not STAGE_BASE <= offset < STAGE_END:
            return
        stage = self.stages[(offset - STAGE_BASE) // STAGE_STRIDE]
        field_offset = (offset - STAGE_BASE) % STAGE_STRIDE

        def merge(old, width_mask):
            return ((old & ~mask) | data) & width_mask

        if field_offset == MASK_LO:
            stage.mask = (stage.mask & ~0xFFFFFFFF) | merge(stage.mask & 0xFFFFFFFF, 0xFFFFFFFF)
        elif field_offset == MASK_HI:
            high = merge((stage.mask >> 32) & 0xFFFFFFFF, 0xFFFFFFFF)
            stage.mask = (stage.mask & ~(0xFFFFFFFF << 32)) | (high << 32)
        elif field_offset == MASK_EXT:
            ext = merge(stage.mask >> LINE_HALT, 0x1F)
            stage.mask = (stage.mask & ((1 << LINE_HALT) - 1)) | (ext << LINE_HALT)
        elif field_offset == COUNT:
            stage.count = merge(stage.count, COUNT_MASK)
        elif field_offset == TIMEOUT:
            stage.timeout = merge(stage.timeout, TIMEOUT_MASK)
        elif field_offset == ACTION:
            old = stage.action | (RESTART if stage.restart else 0)
            value = merge(old, 0xF | RESTART)
            stage.action = value & 0xF
            stage.restart = bool(value & RESTART)
        stage.mask &= self.present

    def write(self, offset, data, strobe=0xF):
        """A write on its own, between steps. Returns False when it is refused."""
        if self.refuses(offset, data, strobe):
            return False
        self._write(offset, data, strobe)
        return True

    # one cycle

    def _enter(self, stage):
        self.stage = stage
        self.count = 0
        self.timer = 0

    def step(self, lines=0, stopped=False, dbg_en=True, writes=(), time=0):
        """One clock cycle.

        lines: the event lines present in this cycle (set of numbers or bit mask).
        stopped: the network's stopped flag for the timer in this cycle.
        writes: (offset, data, strobe) carried by the register bus in this cycle.
        time: global time of this cycle.
        """
        out = Outcome()
        lines = line_bits(lines) & self.present
        arming = self.arming
        self.arming = False
        out.counted = self.en and dbg_en and not self.done and not arming

        if out.counted:
            s = self.stage
            stage = self.stages[s]
            out.event = bool(lines & stage.mask)
            restart = s > 0 and stage.restart and bool(lines & self.stages[s - 1].mask)
            advancing = not stopped
            timer = self.timer + 1 if advancing else self.timer
            timeout = s > 0 and stage.timeout != 0 and advancing and timer >= stage.timeout

            if out.event and self.count + 1 >= max(stage.count, 1):
                out.completed = s
                out.actions = stage.action
                if s >= self.last:
                    self.done = True
                    self.done_time = (time + 2) & TIME_MASK
                    out.done = True
                    self._enter(s)
                else:
                    self._enter(s + 1)
            elif restart:
                out.restarted = True
                self._enter(s)
            elif timeout:
                out.timed_out = True
                self._enter(0)
            else:
                if out.event:
                    self.count += 1
                self.timer = timer

        if not dbg_en and self.en:
            self._enter(0)
        if arming:
            self._enter(0)
            self.done = False

        # writes act at the end of their bus cycle, judged on EN as it stood in it
        for offset, data, strobe in writes:
            refused = self.refuses(offset, data, strobe)
            out.refused.append(refused)
            if not refused:
                self._write(offset, data, strobe)
        return out
