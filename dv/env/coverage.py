"""Cover points of the top-level tests.

Hits are tallied in plain counters while the test runs and handed to cocotb-coverage once at the
end, because sampling through the decorators on every word costs too much simulation time.

cocotb-coverage keeps one database for the whole simulator process, and a suite runs all its
tests in one process. flush() therefore zeroes every bin before it samples, so each file it
writes holds the hits of one test only, and a bin's count in it is 1 if that test hit the bin.

Frame, commit and stall points are read from the bench and its model by sample_bench(), which a
test calls once its stream has drained and which flush() calls again for a bench given to the
constructor. It is idempotent, so a frame or commit is counted once however often it runs.
reset_seen() must be called just before a reset, because the model forgets its frames then.
Gate count, sections and the gates per gate count need each frame's configuration, so they are
sampled only where the frame path keeps it with the frame (key "cfg", as the frame tests do).
"""

from collections import Counter

from cocotb_coverage.coverage import CoverPoint, coverage_db

from model import config
from model.fw_model import CAPTURED, EMPTY, EVENT, KEEP, MARKER, RANGE, RESERVED, TIME_TAG, WAITING
from model.polarity import COARSE, FLOOR, SHIFTED_MIN, WEAK

WORD_CLASSES = [EVENT, RANGE, TIME_TAG, MARKER, RESERVED, KEEP, EMPTY]
SLVERR_REASONS = ["wstrb", "unmapped", "read only", "enabled", "pending", "illegal value",
                  "write only"]
MARKER_BINS = ["none", "one", "few", "many"]
REJECT_BINS = ["none", "low count", "out of range", "low count and out of range"]
REJECT_NAMES = {0: "none", 1: "low count", 4: "out of range", 5: "low count and out of range"}
GATE_COUNTS = list(range(2, 17))
DELAYS = list(range(8))
SECTION_COUNTS = list(range(5))
STALL_BINS = ["none", "stalled"]
COMMIT_TIMINGS = ["while disabled", "scan start", "at close", "carried by abort",
                  "pending at disable"]
RESET_BINS = ["idle", "mid traffic"]
POLARITY_EVENTS = ["flip", "rejected at the rho2 edge", "rejected at the floor edge",
                   "rejected by the shifted variance", "rejected at the shifted variance edge",
                   "broken run", "disagreement after the lock", "LEN raised after the lock",
                   "commit meets a flip"]
REJECT_GATE = 15

# every gate of every gate count, and the reject gate wherever rejection is possible
GATE_BY_COUNT = [(count, gate) for count in GATE_COUNTS for gate in range(count)]
GATE_BY_COUNT += [(count, REJECT_GATE) for count in GATE_COUNTS if count < 16]


def marker_bin(count):
    if count == 0:
        return "none"
    if count == 1:
        return "one"
    return "few" if count < 10 else "many"


@CoverPoint("top.stream.word_class", bins=WORD_CLASSES)
def _word_class(kind):
    pass


@CoverPoint("top.stream.event_gate", bins=list(range(16)))
def _event_gate(gate):
    pass


@CoverPoint("top.stream.marker_inline_gate", bins=list(range(16)))
def _marker_inline(gate):
    pass


@CoverPoint("top.stream.marker_retro_gate", bins=list(range(16)))
def _marker_retro(gate):
    pass


@CoverPoint("top.stream.markers_per_test", bins=MARKER_BINS)
def _markers(kind):
    pass


@CoverPoint("top.regs.slverr", bins=SLVERR_REASONS)
def _slverr(reason):
    pass


@CoverPoint("top.stream.two_closes_one_beat", bins=[True])
def _two_closes(hit):
    pass


@CoverPoint("top.stream.frame_limit_hold", bins=[True])
def _frame_limit_hold(hit):
    pass


@CoverPoint("top.stream.drain_hold", bins=[True])
def _drain_hold(hit):
    pass


@CoverPoint("top.stream.stall", bins=STALL_BINS)
def _stall(kind):
    pass


@CoverPoint("top.reset.traffic", bins=RESET_BINS)
def _reset(kind):
    pass


@CoverPoint("top.frame.reject_flags", bins=REJECT_BINS)
def _reject(kind):
    pass


@CoverPoint("top.frame.gate_count", bins=GATE_COUNTS)
def _gate_count(count):
    pass


@CoverPoint("top.frame.delay", bins=DELAYS)
def _delay(delay):
    pass


@CoverPoint("top.frame.sections", bins=SECTION_COUNTS)
def _sections(sections):
    pass


@CoverPoint("top.frame.retro_gate_by_count", bins=GATE_BY_COUNT)
def _retro_by_count(pair):
    pass


@CoverPoint("top.frame.inline_gate_by_count", bins=GATE_BY_COUNT)
def _inline_by_count(pair):
    pass


@CoverPoint("top.regs.commit_timing", bins=COMMIT_TIMINGS)
def _commit_timing(kind):
    pass


@CoverPoint("top.polarity.events", bins=POLARITY_EVENTS)
def _polarity(kind):
    pass


def polarity_events(entry):
    """Automatic polarity events of one frame-path history entry. A test is rejected at an
    edge when it would pass with RHO2 one lower, or with POL_FLOOR one lower, or with the
    smaller shifted variance one higher."""
    events = set()
    if entry.get("flips"):
        events.add("flip")
    if entry.get("broken"):
        events.add("broken run")
    if entry.get("disagree"):
        events.add("disagreement after the lock")
    if entry.get("overridden"):
        events.add("commit meets a flip")
    cfg = entry.get("cfg")
    if (cfg is not None and cfg.pol_auto and not entry.get("lock")
            and entry.get("lock_count", 0) < cfg.pol_lock_len):
        events.add("LEN raised after the lock")
    for verdict in entry.get("verdicts", {}).values():
        if verdict.outcome == WEAK and verdict.margin + verdict.square_a * verdict.square_v >= 0:
            events.add("rejected at the rho2 edge")
        if verdict.outcome == FLOOR and verdict.floor_gap == 1:
            events.add("rejected at the floor edge")
        if verdict.outcome == COARSE:
            events.add("rejected by the shifted variance")
        if verdict.outcome == COARSE and min(verdict.square_a,
                                             verdict.square_v) == SHIFTED_MIN - 1:
            events.add("rejected at the shifted variance edge")
    return events


def _clear_database():
    """Zero every bin and the totals above it. cocotb-coverage has no reset of its own."""
    for item in list(coverage_db.values()):
        hits = getattr(item, "_hits", None)
        if hits is None:
            continue
        before = item.coverage
        for key in hits:
            hits[key] = 0
        if item._parent is not None:
            item._parent._update_coverage(item.coverage - before)


class Coverage:
    """Tallies of one test, flushed into the coverage database by flush()."""

    def __init__(self, bench=None):
        self.bench = bench
        self.word_class = Counter()
        self.event_gate = Counter()
        self.marker_inline = Counter()
        self.marker_retro = Counter()
        self.slverr = Counter()
        self.two_closes = 0
        self.frame_limit_holds = 0
        self.drain_holds = 0
        self.markers = 0
        self.stalls = 0
        self.resets = Counter()
        self.reject = Counter()
        self.gate_count = Counter()
        self.delay = Counter()
        self.sections = Counter()
        self.retro_by_count = Counter()
        self.inline_by_count = Counter()
        self.commit_timing = Counter()
        self.polarity = Counter()
        self._frames_seen = (None, 0)
        self._commits_seen = (None, 0)

    # samples taken from the bench

    def commit_written(self, model, scanning=None):
        """Call for a frame commit answered OKAY, in its BVALID cycle or, with scanning given,
        later. A commit that finds no scan running is applied at once; one made during a scan
        is classified later from the commit log."""
        if scanning is None:
            scanning = model.pending[config.COMMIT_FRAME] in (WAITING, CAPTURED)
        if scanning:
            return
        self.commit_timing["scan start" if model.enabled else "while disabled"] += 1

    def reset_seen(self, bench):
        """Call just before a reset. Samples what the model would forget, and whether words,
        markers or a register access were in flight."""
        self.sample_bench(bench)
        busy = (bench.scoreboard.pending() or not bench.source.idle()
                or bench.pending_reads or bench.pending_aw or bench.pending_w)
        self.resets["mid traffic" if busy else "idle"] += 1

    def sample_bench(self, bench):
        model = bench.model
        if bench.closing_waits:
            self.stalls = max(self.stalls, bench.closing_waits)
        self._sample_frames(model.frame_path)
        self._sample_commits(model)

    def _sample_frames(self, frame_path):
        history = frame_path.history
        seen, done = self._frames_seen
        for entry in history[done if seen is history else 0:]:
            self.reject[REJECT_NAMES.get(entry["reject"], "none")] += 1
            self.delay[(entry["closed"] - entry["frame"]) & 0xFFFF] += 1
            for kind in polarity_events(entry):
                self.polarity[kind] += 1
            cfg = entry.get("cfg")
            if cfg is None:
                continue
            self.gate_count[cfg.gate_count] += 1
            self.sections[cfg.sections] += 1
            self.retro_by_count[(cfg.gate_count, entry["retro_gate"])] += 1
            self.inline_by_count[(cfg.gate_count, entry["inline_gate"])] += 1
        self._frames_seen = (history, len(history))

    def _sample_commits(self, model):
        log = model.commit_log
        seen, done = self._commits_seen
        done = done if seen is log else 0
        for index in range(done, len(log)):
            entry = log[index]
            last = index == len(log) - 1
            if entry["closed"] is not None:
                self.commit_timing["at close"] += 1
            elif entry["captured"] is not None:
                if last and model.scanning:
                    break
                self.commit_timing["carried by abort"] += 1
            elif last and model.pending[config.COMMIT_FRAME] == WAITING:
                break
            else:
                self.commit_timing["pending at disable"] += 1
            done = index + 1
        self._commits_seen = (log, done)

    # database

    def flush(self, filename=None):
        if self.bench is not None:
            self.sample_bench(self.bench)
        _clear_database()
        for kind in self.word_class:
            _word_class(kind)
        for gate in self.event_gate:
            _event_gate(gate)
        for gate in self.marker_inline:
            _marker_inline(gate)
        for gate in self.marker_retro:
            _marker_retro(gate)
        for reason in self.slverr:
            if reason in SLVERR_REASONS:
                _slverr(reason)
        if self.two_closes:
            _two_closes(True)
        if self.frame_limit_holds:
            _frame_limit_hold(True)
        if self.drain_holds:
            _drain_hold(True)
        _markers(marker_bin(self.markers))
        _stall("stalled" if self.stalls else "none")
        for kind in self.resets:
            _reset(kind)
        for kind in self.reject:
            _reject(kind)
        for count in self.gate_count:
            _gate_count(count)
        for delay in self.delay:
            _delay(delay)
        for sections in self.sections:
            _sections(sections)
        for pair in self.retro_by_count:
            _retro_by_count(pair)
        for pair in self.inline_by_count:
            _inline_by_count(pair)
        for kind in self.commit_timing:
            _commit_timing(kind)
        for kind in self.polarity:
            _polarity(kind)
        if filename:
            coverage_db.export_to_yaml(filename=filename)
