"""Transaction-level model of the block: register file and stream path.

The model is fed in cycle order. At each clock edge the testbench first applies the writes whose
BVALID was first seen at that edge, then evaluates the reads whose address was accepted
READ_VIEW_DELAY edges earlier, then the beat accepted on s_axis. Closed frames are handed to the
frame path, whose results become the expected gate markers. Values that depend on where markers
land in the output stream (inline gate, per-gate counts, marker count) are taken from the checked
output stream through the observe_* methods. An enable marks the first forwarded beat accepted in
or after its BVALID cycle as the first beat of the scan, which clears the inline gate where it
leaves.

Counters and interrupt status bits that are driven by beats are kept as tallies of stamped
occurrences, so a read gives the range of values that the register may hold in its cycle.
CNT_STALL and IRQ_STATUS.STALL are tallied from the cycles in which the testbench sees a beat
held on s_axis behind a closing beat. A held cycle with more than FRAME_LIMIT frames in process
is counted for certain. Only the testbench can tell which of the others must have waited for a
bank, so they raise the highest count only.
"""

from bisect import bisect_left, bisect_right
from collections import deque
from dataclasses import dataclass, field

from model import config
from model.breathing import Block, ModelGroup, WINDOW_STATUS, WINDOW_THETA
from model.config import (ADDRESS_MASK, COEF_BASE, COMMIT_PROCESSING, COEF_END, COEF_WORDS,
                          FRAME_LIMIT, HOST_PUSH_BIT, MODEL_BASE, MODEL_END, MODEL_SETTLE,
                          MODEL_STRIDE, RATE_BINS, REACH_MAX, REACH_MIN, RING_BASE, RING_END,
                          VARIANTS, XTAL_BASE, XTAL_END, build_register_map, decode_frame_config,
                          register_address)
from model.frame_path import BreathingModels, FramePath, marker_word
from model.trace import TraceRing, record_words

OKAY = 0
SLVERR = 2

TYPE_EVENT = 0
TYPE_TIME_TAG = 1
TYPE_MARKER = 2
TYPE_RESERVED = 3

GATE_SHIFT = 9
GATE_MASK = 0xF << GATE_SHIFT

# word classes
EVENT = "event"
RANGE = "range"
TIME_TAG = "time_tag"
MARKER = "marker"
RESERVED = "reserved"
KEEP = "keep"
EMPTY = "empty"

# pending states of a commit group: FLIGHT may have completed, CAPTURED has not
IDLE = 0
WAITING = 1
FLIGHT = 2
CAPTURED = 3


def word_type(word):
    return (word >> 62) & 3


def event_indices(word):
    return ((word >> 52) & 0x3FF, (word >> 42) & 0x3FF, (word >> 32) & 0x3FF,
            (word >> 22) & 0x3FF)


@dataclass
class ExpectedWord:
    """One input word as it must leave: exact, or exact apart from the gate field."""

    value: int
    kind: str
    taggable: bool = False
    enabled: bool = False
    scan: int = 0


@dataclass
class ExpectedBeat:
    """An input beat as it must leave. lanes holds an ExpectedWord or None per lane, and
    scan_first the scan whose first beat it is (None for any other beat)."""

    lanes: list
    tlast: int
    index: int
    cycle: int
    scan_first: int = None


@dataclass
class ExpectedMarker:
    word: int
    closed: int
    close_beat: int
    close_cycle: int
    scan: int
    result: dict = field(default_factory=dict)
    seen: int = None
    presented: int = None
    handoff_from: int = None


TRACE_LOCKED = ("TRACE_BASE_LO", "TRACE_BASE_HI", "TRACE_SLOTS")

# counters kept as tallies, and the interrupt bits set by beats
TALLY_COUNTERS = ("KEEP", "TYPE", "RANGE", "GAP", "STALL", "FRAMES", "MARKERS", "ABORT",
                  "PIVOT")
TALLY_IRQS = (config.IRQ_FRAME_DONE, config.IRQ_MALFORMED, config.IRQ_TAG_GAP,
              config.IRQ_STALL, config.IRQ_PIVOT, config.IRQ_POLARITY)

# a disable counts CNT_ABORT as part of the write, in its BVALID cycle
EFFECT_REACH = (0, 0)
BEAT_REACH = (REACH_MIN, REACH_MAX)

# a host sample and its solve finish within MODEL_SETTLE cycles of the push
SOLVE_REACH = (0, MODEL_SETTLE)

# a frame sets its results while it is processed, within COMMIT_PROCESSING cycles of its close
FRAME_REACH = (0, COMMIT_PROCESSING)


class Tally:
    """Occurrences behind one counter or interrupt status bit.

    Each occurrence is stamped with the cycle of its cause and reaches the register between
    reach[0] and reach[1] cycles later. An occurrence that is not certain may or may not be
    counted at all, so it raises only the highest count. A clear in cycle B removes an
    occurrence that reached the register before B for certain, keeps one stamped in or after B,
    and may do either with the rest (for beats, those stamped in the REACH_MAX cycles before B).
    bounds(view) gives the lowest and highest count the register may hold in cycle view,
    narrowed by the last read: a count never falls between clears, and it grows only by
    occurrences that may have reached the register after that read.
    """

    def __init__(self):
        self.settled = 0
        self.optional = 0
        self.recent = deque()
        self.either = []
        self.cleared = None
        self.seen = None

    def add(self, cycle, amount=1, reach=BEAT_REACH, certain=True):
        self.recent.append((cycle, amount, reach[0], reach[1], certain))
        if len(self.recent) > 64:
            self._settle(cycle)

    def _settle(self, now):
        # in every later read and out of every later clear
        while self.recent:
            cycle, amount, _, latest, certain = self.recent[0]
            if cycle + latest >= now - 2:
                break
            self.recent.popleft()
            if certain:
                self.settled += amount
            else:
                self.optional += amount
            seen = self.seen
            if seen is not None and seen[2] is not None and cycle + latest > seen[0]:
                seen[2] += amount

    def clear(self, cycle):
        kept = deque()
        either = []
        for entry in list(self.either) + list(self.recent):
            stamp, _, earliest, latest, _ = entry
            if stamp + latest < cycle:
                continue
            if stamp >= cycle:
                kept.append(entry)
            else:
                either.append(entry)
        self.recent = kept
        self.either = either
        self.settled = 0
        self.optional = 0
        self.cleared = cycle
        self.seen = None

    def bounds(self, view):
        self._settle(view)
        low = self.settled
        high = self.settled + self.optional
        for stamp, amount, earliest, latest, certain in self.recent:
            if certain and stamp + latest <= view:
                low += amount
            if stamp + earliest <= view:
                high += amount
        for stamp, amount, earliest, _, _ in self.either:
            if stamp + earliest <= view:
                high += amount
        if self.seen is not None and self.seen[0] <= view:
            seen_view, value, extra = self.seen
            low = max(low, value)
            if extra is not None:
                later = sum(entry[1] for entry in list(self.recent) + self.either
                            if entry[0] + entry[3] > seen_view and entry[0] + entry[2] <= view)
                high = min(high, value + extra + later)
        return low, high

    def observe(self, view, value, flag=False):
        """A read of cycle view returned value (for a status bit, flag set: value is the bit)."""
        if flag:
            self.seen = [view, 1, None] if value else [view, 0, 0]
        else:
            self.seen = [view, value, 0]


@dataclass
class Expect:
    """Expected read: value under care mask, or a range of counts, and the response."""

    address: int
    value: int = 0
    care: int = 0xFFFF_FFFF
    resp: int = OKAY
    read_limit: int = None
    on_read: object = None
    reason: str = ""
    low: int = None
    high: int = None

    def matches(self, data, resp):
        if self.resp is not None and resp != self.resp:
            return False
        if self.low is not None:
            return (data - self.low) & 0xFFFF_FFFF <= self.high - self.low
        return (data ^ self.value) & self.care == 0

    @property
    def exact(self):
        if self.low is not None:
            return self.low == self.high
        return self.care == 0xFFFF_FFFF

    def describe(self):
        if self.low is not None:
            return f"{self.low} to {self.high}"
        return f"{self.value:#010x} (care {self.care:#010x})"


class FwModel:
    """Reference model of one variant.

    frame_path_factory(variant) builds the frame-path model; its close_frame(frame, events, cfg)
    gives the marker fields of each closed frame, abort(cfg) restarts it at a scan start or an
    abandoned frame, and its low_zone and rejected_frames attributes feed the counters.
    """

    def __init__(self, variant, frame_path_factory=FramePath):
        self.variant = VARIANTS[variant] if isinstance(variant, int) else variant
        self.lanes = self.variant.lanes
        self.frame_path_factory = frame_path_factory
        self.regmap = build_register_map(self.variant)
        self.frame_addresses = [a for a, r in self.regmap.items() if r.access == config.FRAME_GROUP]
        self.model_addresses = [a for a, r in self.regmap.items() if r.access == config.MODEL_GROUP]
        self.output_stalls = None
        self.reset()

    # reset

    def reset(self):
        self.regs = {a: r.reset for a, r in self.regmap.items()}
        self.active = {a: self.regmap[a].reset for a in self.frame_addresses}
        self.coef_shadow = [[0] * COEF_WORDS for _ in range(RATE_BINS)]
        self.coef_active = [[0] * COEF_WORDS for _ in range(RATE_BINS)]
        self.coef_written = False
        self.ring_table = [0] * self.variant.rings
        self.xtal_table = [0] * self.variant.xtals
        self.pending = {config.COMMIT_FRAME: IDLE, config.COMMIT_MODEL: IDLE}
        self.commit_serial = {config.COMMIT_FRAME: 0, config.COMMIT_MODEL: 0}
        self.done_clears = 0
        self.frame_commit_deadline = None
        self.frame_commit_since = None
        self.commit_log = []
        self.counters = {name: 0 for name in config.COUNTERS if name not in TALLY_COUNTERS}
        self.tallies = {name: Tally() for name in TALLY_COUNTERS}
        self.gate_events = [Tally() for _ in range(16)]
        self.gate_dwell = [Tally() for _ in range(16)]
        self.irq_tallies = {bit: Tally() for bit in TALLY_IRQS}
        self.irq_status = 0
        self.irq_unknown = 0
        self.commit_done_cleared = False
        self.enabled = False
        self.scanning = False
        self.scan = 0
        self.frame = 0
        self.tags_in_frame = 0
        self.frame_cfg = None
        self.frame_events = []
        self.previous_tag = None
        self.time_hi = 0
        self.time_lo = 0
        self.inline_gate = 0
        self.scan_clear = None
        self.scan_start_cycle = None
        self.frame_path = self.frame_path_factory(self.variant)
        self.frame_path.host_u = self._host_u
        self.trace = TraceRing(self.variant.zones)
        self.trace_produced = 0
        self.trace_settled = True
        self.trace_clear = dict(overflow=0, drop=0, error=False, overflow_irq=0)
        self.low_zone_base = 0
        self.reject_base = 0
        self.pol_flip_base = 0
        self.pol_disagree_base = 0
        self.pol_disagree = [Tally() for _ in range(16)]
        self.beats = deque()
        self.markers = deque()
        self.beat_index = 0
        self.quiescent = True
        self.closed_frames = []
        self.close_cycles = []
        self.marker_cycles = []
        self.last_kinds = []
        self.last_beat_cycle = None
        self.now = 0
        self.model_group = ModelGroup.from_registers(self.reg_by_name)
        self.breathing = Block(self.variant.zones, self.model_group)
        models = getattr(self.frame_path, "models", None)
        if isinstance(models, BreathingModels):
            models.attach(self.breathing)
        self.push_pending = IDLE
        self.model_busy_until = None
        self.pivot_flags = [Tally() for _ in range(16)]

    # helpers

    def reg(self, name):
        return self.regs[register_address(name)]

    def reg_by_name(self, name):
        return self.regs[register_address(name)]

    def _count(self, name, amount=1, reach=BEAT_REACH, certain=True):
        if name in self.tallies:
            self.tallies[name].add(self.now, amount, reach, certain)
        else:
            self.counters[name] = (self.counters[name] + amount) & 0xFFFF_FFFF

    def _irq(self, bit, certain=True):
        if bit in self.irq_tallies:
            self.irq_tallies[bit].add(self.now, certain=certain)
        else:
            self.irq_status |= 1 << bit

    def counter_bounds(self, name, view=None):
        """Lowest and highest value a tally counter (CNT_ name or GATE_ name) may read."""
        return self._tally(name).bounds(self.now if view is None else view)

    def _tally(self, name):
        if name.startswith("GATE_EVENTS"):
            return self.gate_events[int(name[11:])]
        if name.startswith("GATE_DWELL"):
            return self.gate_dwell[int(name[10:])]
        return self.tallies.get(name[4:])

    def frame_config(self):
        xtals = self.xtal_table if self.variant.number == config.VARIANT_TOTAL_BODY else None
        return decode_frame_config(self.active, self.coef_active, self.ring_table,
                                   zones=self.variant.zones, xtal_table=xtals)

    def _apply_frame_group(self, captured=False):
        before = self.frame_config()
        self.active = {a: self.regs[a] for a in self.frame_addresses}
        if self.coef_written:
            self.coef_active = [list(row) for row in self.coef_shadow]
            self.coef_written = False
        note = getattr(self.frame_path, "note_commit", None)
        if note is not None:
            note(before, self.frame_config())
        self.pending[config.COMMIT_FRAME] = CAPTURED if captured else FLIGHT
        self.frame_commit_deadline = None
        if not captured:
            self._set_commit_deadline(self.now)

    def _set_commit_deadline(self, since):
        """The frame commit reads 0 at the latest COMMIT_PROCESSING cycles after cycle since,
        so a read whose value is taken after the deadline must see it cleared."""
        deadline = since + COMMIT_PROCESSING - 1
        if self.frame_commit_deadline is None or deadline < self.frame_commit_deadline:
            self.frame_commit_deadline = deadline
            self.frame_commit_since = since

    def _low_zone(self):
        return (self.low_zone_base + self.frame_path.low_zone) & 0xFFFF_FFFF

    # register writes

    def write_responses(self, address, data, strb=0xF):
        """Set of responses the block may give to this write in its present state."""
        reason = self.slverr_reason(address, data, strb)
        if reason is None:
            return {OKAY}
        if reason == "maybe pending":
            return {OKAY, SLVERR}
        return {SLVERR}

    def slverr_reason(self, address, data, strb=0xF):
        """Why a write is refused, None if it is accepted, "maybe pending" if undecided."""
        variant = self.variant
        address &= ADDRESS_MASK
        if strb != 0xF:
            return "wstrb"
        if COEF_BASE <= address < COEF_END:
            return self._pending_reason(config.COMMIT_FRAME)
        if RING_BASE <= address < RING_END:
            if (address - RING_BASE) // 4 >= variant.rings:
                return "unmapped"
            return "enabled" if self.enabled else None
        if XTAL_BASE <= address < XTAL_END:
            if variant.number == config.VARIANT_CLINICAL:
                return "unmapped"
            return "enabled" if self.enabled else None
        if MODEL_BASE <= address < MODEL_END:
            return "read only"
        reg = self.regmap.get(address)
        if reg is None:
            return "unmapped"
        if reg.access == config.RO:
            return "read only"
        if reg.name == "HOST_PUSH" and (data >> HOST_PUSH_BIT) & 1:
            return self._pending_reason_of(self.push_pending)
        value = data & reg.writable(variant)
        if reg.name in ("RING_COUNT", "XTAL_COUNT") and self.enabled:
            return "enabled"
        if reg.name in TRACE_LOCKED and self.reg("CTRL") >> config.CTRL_TRACE_ENABLE & 1:
            return "trace enabled"
        if reg.access == config.COMMIT:
            reasons = [self._pending_reason(bit) for bit in (0, 1) if (data >> bit) & 1]
            if "pending" in reasons:
                return "pending"
            if "maybe pending" in reasons:
                return "maybe pending"
            return None
        if reg.access == config.FRAME_GROUP:
            pending = self._pending_reason(config.COMMIT_FRAME)
            if pending == "pending":
                return pending
        elif reg.access == config.MODEL_GROUP:
            pending = self._pending_reason(config.COMMIT_MODEL)
            if pending == "pending":
                return pending
        else:
            pending = None
        if reg.check is not None and not reg.check(value):
            return "illegal value"
        return pending

    def _pending_reason(self, bit):
        return self._pending_reason_of(self.pending[bit])

    @staticmethod
    def _pending_reason_of(state):
        if state in (WAITING, CAPTURED):
            return "pending"
        if state == FLIGHT:
            return "maybe pending"
        return None

    def write(self, address, data, strb=0xF, seen=None):
        """Apply a write at its BVALID cycle. seen is the response given by the block.

        Returns the set of allowed responses. Where the model cannot tell whether a commit has
        completed, the response seen decides it.
        """
        self.tick()
        address &= ADDRESS_MASK
        allowed = self.write_responses(address, data, strb)
        resp = seen if seen in allowed else min(allowed, key=lambda r: r != OKAY)
        if len(allowed) > 1:
            self._resolve_by_write(address, data, resp)
        if resp == OKAY:
            self._do_write(address, data & 0xFFFF_FFFF)
        return allowed

    def _resolve_by_write(self, address, data, resp):
        reg = self.regmap.get(address)
        if COEF_BASE <= address < COEF_END or (reg and reg.access == config.FRAME_GROUP):
            bits = [config.COMMIT_FRAME]
        elif reg and reg.access == config.MODEL_GROUP:
            bits = [config.COMMIT_MODEL]
        elif reg and reg.name == "HOST_PUSH":
            if resp == OKAY:
                self.push_pending = IDLE
            return
        else:
            bits = [b for b in (0, 1) if (data >> b) & 1 and self.pending[b] == FLIGHT]
        if resp == OKAY:
            for bit in bits:
                self._commit_done(bit)

    def _commit_done(self, bit):
        if self.pending[bit] == FLIGHT:
            self.pending[bit] = IDLE
            self._irq(config.IRQ_COMMIT_DONE)
            if bit == config.COMMIT_FRAME:
                self.frame_commit_deadline = None

    def _do_write(self, address, data):
        if COEF_BASE <= address < COEF_END:
            index = (address - COEF_BASE) // 4
            self.coef_shadow[index // COEF_WORDS][index % COEF_WORDS] = data & 0x3FFFF
            self.coef_written = True
            return
        if RING_BASE <= address < RING_END:
            self.ring_table[(address - RING_BASE) // 4] = data & 0xFFFF
            return
        if XTAL_BASE <= address < XTAL_END:
            self.xtal_table[(address - XTAL_BASE) // 4] = data
            return
        reg = self.regmap[address]
        value = data & reg.writable(self.variant)
        if reg.access == config.CNT:
            self._clear_counter(reg.name)
        elif reg.name == "PIVOT_FLAGS":
            for context, tally in enumerate(self.pivot_flags):
                if (value >> context) & 1:
                    tally.clear(self.now)
        elif reg.name == "POL_DISAGREE":
            for zone, tally in enumerate(self.pol_disagree):
                if (value >> zone) & 1:
                    tally.clear(self.now)
        elif reg.name == "HOST_PUSH":
            self.regs[address] = value & 0xF
            if (value >> HOST_PUSH_BIT) & 1:
                self._host_push(value & 0xF)
        elif reg.access == config.W1C:
            for bit, tally in self.irq_tallies.items():
                if (value >> bit) & 1:
                    tally.clear(self.now)
            self.irq_status &= ~value
            if (value >> config.IRQ_TRACE_ERROR) & 1:
                self.trace_clear["error"] = self.trace.error_seen
            if (value >> config.IRQ_TRACE_OVERFLOW) & 1:
                self.trace_clear["overflow_irq"] = self._trace_counts()[0]
            if (value >> config.IRQ_COMMIT_DONE) & 1:
                self.done_clears += 1
                if any(s == FLIGHT for s in self.pending.values()):
                    self.irq_unknown |= 1 << config.IRQ_COMMIT_DONE
                else:
                    self.irq_unknown &= ~(1 << config.IRQ_COMMIT_DONE)
        elif reg.access == config.COMMIT:
            self._commit(value)
        elif reg.name == "CTRL":
            old = self.regs[address]
            self.regs[address] = value
            self._set_enable(bool(value & 1), bool(old & 1))
        else:
            self.regs[address] = value
            if reg.name.startswith("TRACE_"):
                self._trace_register(reg.name)

    def _trace_register(self, name):
        trace = self.trace
        if name == "TRACE_TAIL":
            trace.set_tail(self.reg("TRACE_TAIL"), self.now)
        else:
            base = self.reg("TRACE_BASE_LO") | (self.reg("TRACE_BASE_HI") << 32)
            if name == "TRACE_SLOTS":
                trace.configure(base, self.reg("TRACE_SLOTS"), self.reg("TRACE_TAIL"),
                                self.now)
            else:
                trace.base = base & ~0xFFF

    def _clear_counter(self, name):
        tally = self._tally(name)
        if tally is not None:
            tally.clear(self.now)
            return
        key = name[4:]
        if key in ("TRACE_OVF", "TRACE_DROP"):
            overflow, drop = self._trace_counts()
            self.trace_clear["overflow" if key == "TRACE_OVF" else "drop"] = \
                overflow if key == "TRACE_OVF" else drop
            if not self.trace_settled:
                self.trace_clear["unknown"] = True
            return
        if key == "LOW_ZONE":
            self.low_zone_base = -self.frame_path.low_zone
        elif key == "POL_FLIP":
            self.pol_flip_base = -self.frame_path.polarity.flips
        elif key == "POL_DISAGREE":
            self.pol_disagree_base = -self.frame_path.polarity.disagreements
        elif key == "REJECT":
            self.reject_base = -self.frame_path.rejected_frames
        else:
            self.counters[key] = 0

    def _commit(self, value):
        for bit in (config.COMMIT_FRAME, config.COMMIT_MODEL):
            if value & (1 << bit):
                self.commit_serial[bit] += 1
        if value & (1 << config.COMMIT_FRAME):
            if self.scanning:
                self.pending[config.COMMIT_FRAME] = WAITING
                self.commit_log.append(dict(effect=self.now, captured=None, closed=None))
            else:
                self._apply_frame_group()
        if value & (1 << config.COMMIT_MODEL):
            self._commit_model()

    def _host_u(self, zone):
        return config.sext(self.reg("HOST_U"), 24)

    def tick(self):
        """Advance timed state to self.now: a frame commit clears by its deadline, which is
        COMMIT_PROCESSING cycles after the first frame that uses it has closed, after it took
        effect outside a scan, or after a disable that found it pending, whichever comes
        first. Where output_stalls(since, now) is given, the cycles in which m_axis.tready was
        low do not count."""
        deadline = self.frame_commit_deadline
        if deadline is not None and self.output_stalls is not None:
            deadline += self.output_stalls(self.frame_commit_since, self.now)
        if deadline is not None and self.now > deadline:
            self.frame_commit_deadline = None
            self._commit_done(config.COMMIT_FRAME)

    def _set_enable(self, enable, was):
        if enable and not was:
            self.enabled = True
            self.scanning = False
            self.scan += 1
            self.scan_clear = self.scan
        elif was and not enable:
            self.enabled = False
            if self.scanning:
                self._count("ABORT", reach=EFFECT_REACH)
                self.frame_path.abort(self.frame_cfg)
                self.frame_events = []
                self.breathing.tag(f"frame {self.frame}")
                self.breathing.scan_ended()
                self.breathing.tag(f"disable in frame {self.frame}")
            self.scanning = False
            state = self.pending[config.COMMIT_FRAME]
            if state == WAITING:
                self._apply_frame_group()
                self.commit_log[-1]["disabled"] = self.now
            elif state in (CAPTURED, FLIGHT):
                self.pending[config.COMMIT_FRAME] = FLIGHT
                self._set_commit_deadline(self.now)
                if state == CAPTURED:
                    self.commit_log[-1]["disabled"] = self.now

    # register reads

    def read(self, address):
        """Expected read of an address whose value is taken in this cycle (self.now)."""
        self.tick()
        expect = Expect(address)
        address &= ADDRESS_MASK
        if COEF_BASE <= address < XTAL_END:
            expect.resp = SLVERR
            expect.value = 0
            expect.reason = "write only"
            return expect
        if MODEL_BASE <= address < MODEL_END:
            self._expect_model_window(expect, address)
            return expect
        reg = self.regmap.get(address)
        if reg is None:
            expect.resp = SLVERR
            expect.value = 0
            expect.reason = "unmapped"
            return expect
        name = reg.name
        stream_state = not self.quiescent
        if name == "COMMIT":
            expect.value, expect.care = self._pending_bits()
            expect.on_read = self._resolve_pending_read(0)
        elif name == "STATUS":
            bits, care = self._pending_bits()
            expect.value = int(self.enabled) | (int(self.scanning) << 1) | (bits << 2)
            expect.care = 0xFFFF_FFF3 | (care << 2)
            expect.on_read = self._resolve_pending_read(2)
        elif name == "IRQ_STATUS":
            self._expect_irq_status(expect)
        elif name == "PIVOT_FLAGS":
            self._expect_flags(expect, self.pivot_flags)
        elif name == "POL_DISAGREE":
            self._expect_flags(expect, self.pol_disagree)
        elif name == "POL_EFFECTIVE":
            self._expect_effective(expect)
        elif name == "HOST_PUSH":
            expect.value = (self.regs[reg.address] & 0xF) | (
                int(self.push_pending != IDLE) << HOST_PUSH_BIT)
            if self.push_pending == FLIGHT:
                expect.care = ~(1 << HOST_PUSH_BIT) & 0xFFFF_FFFF
                expect.on_read = self._resolve_push_read
        elif name in ("TIME_LO", "TIME_HI", "FRAME", "INLINE_GATE") and stream_state:
            expect.care = 0
        elif name in ("TRACE_HEAD", "CNT_TRACE_OVF", "CNT_TRACE_DROP"):
            self._expect_trace(name, expect)
        elif reg.access == config.CNT and self._tally(name) is not None:
            tally = self._tally(name)
            expect.low, expect.high = tally.bounds(self.now)
            expect.value = expect.low & 0xFFFF_FFFF
            expect.on_read = lambda data, view=self.now: tally.observe(view, data)
        elif reg.access == config.CNT:
            if stream_state:
                expect.care = 0
            expect.value = self._counter_value(name)
        else:
            expect.value = self._plain_value(reg)
        expect.value &= 0xFFFF_FFFF
        return expect

    def _expect_trace(self, name, expect):
        if not self.trace_settled:
            expect.care = 0
            return
        if name == "TRACE_HEAD":
            expect.value = self.trace.head
            return
        overflow, drop = self._trace_counts()
        if name == "CNT_TRACE_OVF":
            expect.value = overflow - self.trace_clear["overflow"]
        else:
            expect.value = drop - self.trace_clear["drop"]

    def _plain_value(self, reg):
        name = reg.name
        if name == "TIME_LO":
            return self.time_lo
        if name == "TIME_HI":
            return self.time_hi
        if name == "FRAME":
            return self.frame & 0xFFFF
        if name == "INLINE_GATE":
            return self.inline_gate
        return self.regs[reg.address]

    def _expect_effective(self, expect):
        """The vector after the last conditioned frame, kept between scans and 0 after reset.
        It is exact once the stream has drained."""
        if self.variant.number == config.VARIANT_CLINICAL:
            expect.value = 0
        elif not self.quiescent:
            expect.care = 0
        else:
            expect.value = self.frame_path.polarity.effective

    def _counter_value(self, name):
        if name == "CNT_LOW_ZONE":
            return self._low_zone()
        if name == "CNT_POL_FLIP":
            return (self.pol_flip_base + self.frame_path.polarity.flips) & 0xFFFF_FFFF
        if name == "CNT_POL_DISAGREE":
            return (self.pol_disagree_base
                    + self.frame_path.polarity.disagreements) & 0xFFFF_FFFF
        if name == "CNT_REJECT":
            return (self.reject_base + self.frame_path.rejected_frames) & 0xFFFF_FFFF
        return self.counters[name[4:]]

    def _expect_irq_status(self, expect):
        value = self.irq_status
        unknown = self.irq_unknown
        if any(state == FLIGHT for state in self.pending.values()):
            unknown |= 1 << config.IRQ_COMMIT_DONE
        view = self.now
        for bit, tally in self.irq_tallies.items():
            low, high = tally.bounds(view)
            if low:
                value |= 1 << bit
            elif high:
                unknown |= 1 << bit
        trace_bits = (1 << config.IRQ_TRACE_ERROR) | (1 << config.IRQ_TRACE_OVERFLOW)
        if not self.trace_settled or self.trace_clear.get("unknown"):
            unknown |= trace_bits
        else:
            overflow, _ = self._trace_counts()
            value &= ~trace_bits
            if self.trace.error_seen and not self.trace_clear["error"]:
                value |= 1 << config.IRQ_TRACE_ERROR
            if overflow > self.trace_clear["overflow_irq"]:
                value |= 1 << config.IRQ_TRACE_OVERFLOW
        expect.value = value
        expect.care = ~unknown & 0xFFFF_FFFF

        def observe(data):
            for bit, tally in self.irq_tallies.items():
                tally.observe(view, (data >> bit) & 1, flag=True)
        expect.on_read = observe

    def _pending_bits(self):
        value = care = 0
        for bit, state in self.pending.items():
            if state in (WAITING, CAPTURED):
                value |= 1 << bit
            if state != FLIGHT:
                care |= 1 << bit
        return value, care | 0xFFFF_FFFC

    def _resolve_pending_read(self, shift):
        """A bit that may have cleared is decided by the value of the sampling cycle. The data
        arrives later, so a 0 completes only the commit that was open in that cycle, and a
        COMMIT_DONE cleared since then stays cleared."""
        open_commits = {bit: self.commit_serial[bit] for bit, state in self.pending.items()
                        if state == FLIGHT}
        clears = self.done_clears

        def resolve(data):
            for bit, serial in open_commits.items():
                if (data >> (shift + bit)) & 1 or self.commit_serial[bit] != serial:
                    continue
                if clears == self.done_clears:
                    self._commit_done(bit)
                elif self.pending[bit] == FLIGHT:
                    self.pending[bit] = IDLE
                    if bit == config.COMMIT_FRAME:
                        self.frame_commit_deadline = None
        return resolve

    def _expect_flags(self, expect, tallies):
        value = unknown = 0
        view = self.now
        for bit, tally in enumerate(tallies):
            low, high = tally.bounds(view)
            if low:
                value |= 1 << bit
            elif high:
                unknown |= 1 << bit
        expect.value = value
        expect.care = ~unknown & 0xFFFF_FFFF

        def observe(data):
            for bit, tally in enumerate(tallies):
                tally.observe(view, (data >> bit) & 1, flag=True)
        expect.on_read = observe

    # breathing model

    def _context_idle(self, context):
        """Idle in the sense of the model commit: a host-sample context with no sample since
        its last reset, or a frame-path context whose zone is off or with no scan."""
        ctx = self.breathing.contexts[context]
        if (ctx.group.host_sample >> context) & 1:
            return ctx.idle_host
        if not self.scanning:
            return True
        cfg = self.frame_cfg
        return cfg is None or not (cfg.zone_enable >> context) & 1

    def _commit_model(self):
        group = ModelGroup.from_registers(self.reg_by_name)
        self.model_group = group
        self.breathing.tag(f"frame {self.frame}" if self.scanning else "host")
        self.breathing.commit(group, self._context_idle)
        self.breathing.tag(f"commit in frame {self.frame}" if self.scanning else "commit")
        self.model_busy_until = self.now + MODEL_SETTLE
        self.pending[config.COMMIT_MODEL] = WAITING if self._host_commit_pending() else FLIGHT

    def _host_commit_pending(self):
        """A running host-sample context still owes the group. Frame-path contexts take it at
        block ends that this model does not follow, so they leave the pending bit open."""
        return any(ctx.committing and (ctx.group.host_sample >> ctx.index) & 1
                   for ctx in self.breathing.contexts)

    def _host_push(self, context):
        self.push_pending = FLIGHT
        y = config.sext(self.reg("HOST_Y"), 24)
        u = config.sext(self.reg("HOST_U"), 24)
        record = self.breathing.host_push(context, y, u)
        if record is None and context >= self.variant.zones:
            return
        self.model_busy_until = self.now + MODEL_SETTLE
        if record is not None and record.pivot_low:
            self._count("PIVOT", reach=SOLVE_REACH)
            self.irq_tallies[config.IRQ_PIVOT].add(self.now, reach=SOLVE_REACH)
            self.pivot_flags[context].add(self.now, reach=SOLVE_REACH)
        if self.pending[config.COMMIT_MODEL] == WAITING and not self._host_commit_pending():
            self.pending[config.COMMIT_MODEL] = FLIGHT

    def _resolve_push_read(self, data):
        if not (data >> HOST_PUSH_BIT) & 1:
            self.push_pending = IDLE

    def model_settled(self):
        return self.model_busy_until is None or self.now > self.model_busy_until

    def _expect_model_window(self, expect, address):
        """Model read-back. Host-sample contexts are exact once their last push or commit
        has had MODEL_SETTLE cycles; frame-path contexts are left to the frame-path model."""
        expect.read_limit = config.MODEL_READ_LIMIT
        context, offset = divmod(address - MODEL_BASE, MODEL_STRIDE)
        expect.care = 0
        if context >= self.variant.zones:
            expect.resp = None
            return
        if offset > WINDOW_STATUS or WINDOW_THETA - 0x20 <= offset < WINDOW_THETA:
            expect.care = 0xFFFF_FFFF
            return
        ctx = self.breathing.contexts[context]
        if not (ctx.group.host_sample >> context) & 1 or not self.model_settled():
            return
        value = ctx.window(offset, idle=self._context_idle(context))
        if value is not None:
            expect.value = value
            expect.care = 0xFFFF_FFFF

    # stream

    def accept_beat(self, cycle, data, keep, tlast):
        """Process a beat accepted on s_axis at this cycle."""
        self.tick()
        self.quiescent = False
        self.last_beat_cycle = cycle
        lanes = []
        any_word = False
        closes = []
        self.last_kinds = kinds = []
        for lane in range(self.lanes):
            lane_keep = (keep >> (8 * lane)) & 0xFF
            word = (data >> (64 * lane)) & ((1 << 64) - 1)
            if lane_keep == 0:
                lanes.append(None)
                kinds.append(EMPTY)
                continue
            if lane_keep != 0xFF:
                self._count("KEEP")
                self._irq(config.IRQ_MALFORMED)
                lanes.append(None)
                kinds.append(KEEP)
                continue
            any_word = True
            expected = self._word(word)
            lanes.append(expected)
            kinds.append(expected.kind)
            if expected.kind == TIME_TAG:
                if self._time_tag(word & 0xFFFF_FFFF):
                    closes.append(self.closed_frames[-1])
        index = self.beat_index
        self.beat_index += 1
        for closed in closes:
            self._marker(closed, index, cycle)
        if any_word or tlast:
            beat = ExpectedBeat(lanes, tlast, index, cycle, self.scan_clear)
            self.scan_clear = None
            self.beats.append(beat)
        return closes

    def would_close(self, data, keep):
        """True if a beat presented now would close a frame (no state changes)."""
        if not self.enabled:
            return False
        scanning = self.scanning
        count = self.tags_in_frame
        length = self.frame_cfg.frame_len if self.frame_cfg else 1
        for lane in range(self.lanes):
            word = (data >> (64 * lane)) & ((1 << 64) - 1)
            if (keep >> (8 * lane)) & 0xFF != 0xFF or word_type(word) != TYPE_TIME_TAG:
                continue
            if not scanning:
                scanning = True
                count = 0
                length = decode_frame_config(
                    self.regs if self.pending[config.COMMIT_FRAME] == WAITING else self.active,
                    self.coef_active, self.ring_table, zones=self.variant.zones).frame_len
                continue
            count += 1
            if count >= length:
                return True
        return False

    def _word(self, word):
        kind = word_type(word)
        if kind == TYPE_EVENT:
            ring_a, xtal_a, ring_b, xtal_b = event_indices(word)
            rings = self.reg("RING_COUNT")
            xtals = self.reg("XTAL_COUNT")
            if ring_a >= rings or ring_b >= rings or xtal_a >= xtals or xtal_b >= xtals:
                self._count("RANGE")
                self._irq(config.IRQ_MALFORMED)
                return ExpectedWord(word, RANGE)
            if self.scanning:
                self.frame_events.append(word)
            return ExpectedWord(word, EVENT, taggable=self.enabled, enabled=self.enabled,
                                scan=self.scan)
        if kind == TYPE_TIME_TAG:
            return ExpectedWord(word, TIME_TAG, enabled=self.enabled, scan=self.scan)
        if kind == TYPE_MARKER:
            return ExpectedWord(word, MARKER)
        self._count("TYPE")
        self._irq(config.IRQ_MALFORMED)
        return ExpectedWord(word, RESERVED)

    def _time_tag(self, tag):
        """Track time and frames for one tag. Returns True if the tag closes a frame."""
        if self.previous_tag is not None:
            if tag != (self.previous_tag + 1) & 0xFFFF_FFFF:
                self._count("GAP")
                self._irq(config.IRQ_TAG_GAP)
            if tag < self.previous_tag:
                self.time_hi = (self.time_hi + 1) & 0xFFFF
        self.previous_tag = tag
        self.time_lo = tag
        if not self.enabled:
            return False
        if not self.scanning:
            self.scanning = True
            self.scan_start_cycle = self.now
            self.frame_path.abort(None)
            self.frame = 0
            self._frame_start()
            return False
        self.tags_in_frame += 1
        if self.tags_in_frame < self.frame_cfg.frame_len:
            return False
        self._close_frame()
        self.frame = (self.frame + 1) & 0xFFFF
        self._frame_start()
        return True

    def _frame_start(self):
        if self.pending[config.COMMIT_FRAME] == WAITING:
            self._apply_frame_group(captured=True)
            self.commit_log[-1]["captured"] = self.now
        self.frame_cfg = self.frame_config()
        self.tags_in_frame = 0
        self.frame_events = []

    def _close_frame(self):
        if self.pending[config.COMMIT_FRAME] == CAPTURED:
            self.pending[config.COMMIT_FRAME] = FLIGHT
            self.frame_commit_deadline = self.now + COMMIT_PROCESSING
            self.frame_commit_since = self.now
            self.commit_log[-1]["closed"] = self.now
        result = self.frame_path.close_frame(self.frame, self.frame_events, self.frame_cfg)
        if self.pending[config.COMMIT_MODEL] == WAITING and not self._host_commit_pending():
            self.pending[config.COMMIT_MODEL] = FLIGHT
        time = (self.time_hi << 32) | self.time_lo
        self.frame_path.last["time"] = time
        for zone in self.frame_path.last.get("pivots", []):
            self._count("PIVOT", reach=SOLVE_REACH)
            self.irq_tallies[config.IRQ_PIVOT].add(self.now, reach=SOLVE_REACH)
            self.pivot_flags[zone].add(self.now, reach=SOLVE_REACH)
        disagree = self.frame_path.last.get("disagree", 0)
        if disagree:
            self.irq_tallies[config.IRQ_POLARITY].add(self.now, reach=FRAME_REACH)
            for zone, tally in enumerate(self.pol_disagree):
                if (disagree >> zone) & 1:
                    tally.add(self.now, reach=FRAME_REACH)
        record = None
        if self.reg("CTRL") >> config.CTRL_TRACE_ENABLE & 1:
            record = self.trace.produce(self.frame & 0xFFFF,
                                        record_words(self.frame_path.last, self.variant.zones,
                                                     time), self.now)
            self.trace_produced += 1
            self.trace_settled = False
        self._count("FRAMES")
        self.closed_frames.append(dict(result, closed=self.frame, events=len(self.frame_events),
                                       scan=self.scan, trace_record=record))

    def _marker(self, closed, index, cycle):
        self.close_cycles.append(cycle)
        word = marker_word(closed)
        marker = ExpectedMarker(word, closed["closed"], index, cycle, closed["scan"], closed)
        if closed.get("trace_record") is not None:
            closed["trace_record"].marker = marker
        self.markers.append(marker)

    def frames_in_process(self, cycle):
        """Frames in process in cycle, from the closing beats taken and the markers seen so far.
        A frame counts from its closing beat up to the cycle after its marker."""
        closed = bisect_right(self.close_cycles, cycle)
        ended = bisect_left(self.marker_cycles, cycle - 1)
        return closed - ended

    def stall_wait(self, cycle, certain=False):
        """A beat behind a closing beat was presented on s_axis and not accepted in this cycle.
        CNT_STALL counts the cycle for certain while more than FRAME_LIMIT frames are in
        process. A wait for a bank shows at the ports only where no other cause can hold
        s_axis.tready low, so certain says whether the testbench saw one."""
        self.now = cycle
        certain = certain or self.frames_in_process(cycle) > FRAME_LIMIT
        self._count("STALL", certain=certain)
        self._irq(config.IRQ_STALL, certain=certain)

    # observations of the checked output stream

    def observe_marker(self, marker):
        self.marker_cycles.append(self.now)
        self._count("MARKERS")
        self._irq(config.IRQ_FRAME_DONE)
        self.inline_gate = marker.result["inline_gate"]

    def observe_scan_first(self):
        self.inline_gate = 0

    def observe_event(self):
        self.gate_events[self.inline_gate].add(self.now)

    def observe_time_tag(self):
        self.gate_dwell[self.inline_gate].add(self.now)

    def set_quiescent(self):
        """Called once the output has drained, so stream-derived registers are exact."""
        self.quiescent = True

    def trace_settle(self):
        """Called once the host memory is idle after a drain, so the trace registers are exact.
        Returns the expected (head, overflow count, drop count)."""
        self.trace_settled = True
        self.trace.judge(self.now)
        return self.trace.finish(self.trace_produced)

    def _trace_counts(self):
        _, overflow, drop = self.trace.finish(self.trace_produced)
        return overflow, drop
