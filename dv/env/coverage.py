"""Cover points of the top-level tests.

Hits are tallied in plain counters while the test runs and handed to cocotb-coverage once at the
end, because sampling through the decorators on every word costs too much simulation time.
"""

from collections import Counter

from cocotb_coverage.coverage import CoverPoint, coverage_db

from model.fw_model import EMPTY, EVENT, KEEP, MARKER, RANGE, RESERVED, TIME_TAG

WORD_CLASSES = [EVENT, RANGE, TIME_TAG, MARKER, RESERVED, KEEP, EMPTY]
SLVERR_REASONS = ["wstrb", "unmapped", "read only", "enabled", "pending", "illegal value",
                  "write only"]
MARKER_BINS = ["none", "one", "few", "many"]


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


class Coverage:
    """Tallies of one test, flushed into the coverage database by flush()."""

    def __init__(self):
        self.word_class = Counter()
        self.event_gate = Counter()
        self.marker_inline = Counter()
        self.marker_retro = Counter()
        self.slverr = Counter()
        self.two_closes = 0
        self.markers = 0

    def flush(self, filename=None):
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
        _markers(marker_bin(self.markers))
        if filename:
            coverage_db.export_to_yaml(filename=filename)
