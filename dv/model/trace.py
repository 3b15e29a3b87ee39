"""Motion trace records and the ring-buffer rules of the trace writer.

record_words() builds the exact record of one frame from the frame path's result. TraceRing
follows the bursts and write responses seen on m_axi and says, for every burst, which slot and
which record it must carry, and after a drain what TRACE_HEAD, CNT_TRACE_OVF and CNT_TRACE_DROP
must read. judge() then decides for every record from the issue rules whether it must be
written, must be dropped, or may go either way where the ports leave the order of two events
open, and flags every record whose outcome the rules rule out.
"""

from bisect import bisect_left, bisect_right
from dataclasses import dataclass, field

MASK48 = (1 << 48) - 1
OKAY = 0
SLVERR = 2
DECERR = 3
OUTSTANDING_MAX = 4
WAITING_MAX = 8
BASE_ALIGN = 0x1000

# cycles by which two events seen at different ports may be misplaced against each other
SKEW = 4

# a marker presented this long after the hand-off with m_axis.tready high was handed off in
# that span, by the enable rule of the motion trace
HANDOFF_SPAN = 17


def slot_bytes(zones):
    return 1024 if zones == 16 else 128


def record_length(zones):
    return 4 + zones * (6 if zones == 16 else 3)


def _field(value, bits, shift):
    return (value & ((1 << bits) - 1)) << shift


def record_words(frame, zones, time):
    """The record of one frame: frame is a frame-path history entry, time the extended time of
    its closing tag. Prediction fields that the model does not know are written as 0."""
    chat = frame.get("chat") or 0
    ahat = frame.get("ahat") or 0
    residual = frame.get("residual") or 0
    below_flags = sum(1 << z for z in range(zones) if frame["below"][z])
    words = [
        (_field(frame["closed"], 16, 0) | _field(frame["frame"], 16, 16)
         | _field(frame["retro_gate"], 4, 32) | _field(frame["inline_gate"], 4, 36)
         | _field(frame["reject"], 4, 40) | _field(frame.get("rate_bin", 0), 4, 44)
         | _field(frame.get("period", 0), 16, 48)),
        _field(time, 48, 0) | _field(frame["amplitude"], 16, 48),
        _field(frame["combined"], 24, 0) | _field(chat, 24, 24) | _field(ahat, 16, 48),
        (_field(residual, 25, 0) | _field(below_flags, 16, 32)
         | _field(frame["zone_enable"], 16, 48)),
    ]
    polarity = frame.get("polarity", 0)
    disagree = frame.get("disagree", 0)
    for z in range(zones):
        cod = 0 if frame["below"][z] else frame["cod"][z]
        if zones == 16:
            words += [frame["sum_w"][z] & MASK48, frame["sum_z"][z] & MASK48,
                      frame["sum_x"][z] & MASK48, frame["sum_y"][z] & MASK48,
                      _field(cod, 32, 0) | _field(frame["cod_x"][z], 32, 32),
                      (_field(frame["cod_y"][z], 32, 0) | _field(polarity >> z, 1, 32)
                       | _field(disagree >> z, 1, 33))]
        else:
            words += [frame["sum_w"][z] & MASK48, frame["sum_z"][z] & MASK48,
                      _field(cod, 32, 0)]
    return words


def record_frame(words):
    return words[0] & 0xFFFF


WORD_NAMES = ["header", "time", "combined", "residual"]


def describe_difference(seen, expected, zones):
    """Names of the record words that differ, for an error message."""
    per_zone = 6 if zones == 16 else 3
    names = []
    for index, (a, b) in enumerate(zip(seen, expected)):
        if a != b:
            if index < 4:
                names.append(f"{WORD_NAMES[index]} {a:#018x} expected {b:#018x}")
            else:
                zone, word = divmod(index - 4, per_zone)
                names.append(f"zone {zone} word {word} {a:#x} expected {b:#x}")
    if len(seen) != len(expected):
        names.append(f"{len(seen)} words, expected {len(expected)}")
    return names


@dataclass
class Burst:
    """One burst seen on m_axi: its slot, the record it carried and its response."""

    slot: int
    frame: int
    words: list
    aw_cycle: int
    since: int = None
    last_beat: int = None
    resp: int = None
    dropped: bool = False
    published: bool = False
    ignored: bool = False


@dataclass
class Record:
    """A record that a frame yields, with what the ports tell about it. marker is the frame's
    ExpectedMarker, whose presented and handoff_from the scoreboard fills in. must is "write"
    or "drop" where the rules decide the outcome, and None where timing decides it."""

    frame: int
    words: list
    close: int
    marker: object = None
    burst: Burst = None
    must: str = None
    reason: str = ""
    formed: tuple = None
    line_from: int = None
    line_end: int = None


@dataclass
class TraceRing:
    """Issue, head and accounting of the ring as the rules fix them from what the bus shows.

    expected maps a frame number (the record's 16-bit frame field, in closing order) to its
    words, and order lists the frames that produce records, in order. Every burst must go to
    the issue slot, must not make the ring full (counting issued records that are not yet
    published), and must carry the next record in frame order after the previous burst's.
    With deferred set to a list, a record whose words differ from the model's goes on it as
    (burst, expected words) instead of into errors, for a test whose frames may take more than
    one allowed outcome.
    """

    zones: int
    base: int = 0
    slots: int = 0
    tail: int = 0
    head: int = 0
    issue: int = 0
    errors: list = field(default_factory=list)
    bursts: list = field(default_factory=list)
    outstanding: list = field(default_factory=list)
    records: list = field(default_factory=list)
    next_record: int = 0
    drop_count: int = 0
    error_seen: bool = False
    rewind: Burst = None
    rewind_cycle: int = 0
    deferred: list = None
    issue_log: list = field(default_factory=lambda: [(-1, 0)])
    tail_log: list = field(default_factory=lambda: [(-1, 0)])
    slots_log: list = field(default_factory=lambda: [(-1, 0)])
    drains: list = field(default_factory=list)
    judged: int = 0

    def configure(self, base, slots, tail=0, cycle=0):
        """A write of TRACE_SLOTS: head and issue to 0, responses still due are ignored."""
        self.base = base & ~(BASE_ALIGN - 1)
        self.slots = slots
        self.tail = tail
        self.head = 0
        self.issue = 0
        if self.rewind is not None:
            self._end_drain(cycle)
        self.rewind = None
        for burst in self.outstanding:
            burst.ignored = True
        self.issue_log.append((cycle, 0))
        self.tail_log.append((cycle, tail))
        self.slots_log.append((cycle, slots))

    def slot_address(self, slot):
        return self.base + slot * slot_bytes(self.zones)

    def produce(self, frame, words, cycle=0):
        """A frame that yields a record, in frame order. cycle is that of its closing beat."""
        record = Record(frame, words, cycle)
        self.records.append(record)
        return record

    def occupied(self):
        """Slots from the tail to the issue pointer, published or not."""
        return (self.issue - self.tail) % self.slots if self.slots else 0

    def address(self, address, cycle, valid_since=None):
        """An AW handshake. valid_since is the cycle in which AWVALID rose. Returns the Burst,
        whose words follow with data()."""
        slot_size = slot_bytes(self.zones)
        if self.slots == 0:
            self.errors.append(f"cycle {cycle}: burst to {address:#x} with no ring configured")
            return None
        slot, offset = divmod(address - self.base, slot_size)
        if offset or not 0 <= slot < self.slots:
            self.errors.append(f"cycle {cycle}: burst to {address:#x} is not a slot start")
            return None
        since = cycle if valid_since is None else valid_since
        burst = Burst(slot, None, [], cycle, since)
        if self.rewind is not None and since <= self.rewind_cycle:
            # issued before the error response reached the block, dropped with it
            burst.dropped = True
            self.drop_count += 1
            if self.drains and self.drains[-1][1] is not None:
                self.drains[-1][1] = None
        else:
            if self.rewind is not None and self.outstanding:
                self.errors.append(f"cycle {cycle}: burst to slot {slot} while responses after "
                                   f"the error on slot {self.rewind.slot} are outstanding")
            if slot != self.issue:
                self.errors.append(f"cycle {cycle}: burst to slot {slot}, issue pointer "
                                   f"{self.issue}")
            if self.occupied() >= self.slots - 1:
                self.errors.append(f"cycle {cycle}: burst to slot {slot} with the ring full "
                                   f"(tail {self.tail}, issue {self.issue})")
            self.rewind = None
            self.issue = (slot + 1) % self.slots
            self.issue_log.append((since, self.issue))
        if len(self.outstanding) >= OUTSTANDING_MAX:
            self.errors.append(f"cycle {cycle}: {len(self.outstanding) + 1} bursts outstanding")
        self.bursts.append(burst)
        self.outstanding.append(burst)
        return burst

    def data(self, burst, words, cycle):
        """Every W beat of a burst has been seen."""
        if burst is None:
            return
        burst.words = list(words)
        burst.frame = record_frame(words)
        burst.last_beat = cycle
        length = record_length(self.zones)
        if len(words) != length:
            self.errors.append(f"cycle {cycle}: burst in slot {burst.slot} has {len(words)} "
                               f"beats, a record has {length}")
        self._match(burst, cycle)

    def _match(self, burst, cycle):
        for index in range(self.next_record, len(self.records)):
            record = self.records[index]
            if record.frame == burst.frame:
                if record.words != burst.words and self.deferred is not None:
                    self.deferred.append((burst, record.words))
                elif record.words != burst.words:
                    detail = "; ".join(describe_difference(burst.words, record.words,
                                                           self.zones)[:6])
                    self.errors.append(f"cycle {cycle}: record of frame {record.frame} in slot "
                                       f"{burst.slot}: {detail}")
                record.burst = burst
                self.next_record = index + 1
                return
        self.errors.append(f"cycle {cycle}: burst in slot {burst.slot} carries frame "
                           f"{burst.frame}, which has no record left after record "
                           f"{self.next_record}")

    def response(self, resp, cycle):
        """A write response, in burst order (the bus has no IDs)."""
        if not self.outstanding:
            self.errors.append(f"cycle {cycle}: write response with no burst outstanding")
            return
        burst = self.outstanding.pop(0)
        burst.resp = resp
        if burst.ignored:
            return
        if self.rewind is not None:
            burst.dropped = True
            if not self.outstanding:
                self._end_drain(cycle)
            return
        if resp != OKAY:
            self.error_seen = True
            burst.dropped = True
            self.drop_count += 1 + len(self.outstanding)
            for later in self.outstanding:
                later.dropped = True
            self.rewind = burst
            self.rewind_cycle = cycle
            self.issue = burst.slot
            self.drains.append([cycle, None])
            if not self.outstanding:
                self._end_drain(cycle)
            return
        burst.published = True
        self.head = (burst.slot + 1) % self.slots

    def _end_drain(self, cycle):
        if self.drains and self.drains[-1][1] is None:
            self.drains[-1][1] = cycle
            self.issue_log.append((cycle, self.issue))

    def set_tail(self, tail, cycle=0):
        self.tail = tail
        self.tail_log.append((cycle, tail))

    # outcome of every record under the issue rules

    @staticmethod
    def _value_at(log, cycle):
        """The last value of a (cycle, value) log set in or before cycle."""
        index = bisect_right(log, (cycle, float("inf"))) - 1
        return log[max(index, 0)][1]

    def _values_near(self, log, cycle, before=None):
        """Every value the log may hold in cycle, given SKEW, ignoring entries from cycle
        before on."""
        if before is not None:
            log = log[:bisect_left(log, (before, -1))] or log[:1]
        first = bisect_right(log, (cycle - SKEW, float("inf")))
        last = bisect_right(log, (cycle + SKEW, float("inf")))
        return {self._value_at(log, cycle - SKEW)} | {value for _, value in log[first:last]}

    def _full(self, cycle, before=None):
        """(may be full, must be full) in cycle: next(issue) = TRACE_TAIL, or fewer than 2
        slots, for every pointer value that the ports leave possible. Issues from cycle before
        on are those of later records."""
        outcomes = set()
        for slots in self._values_near(self.slots_log, cycle):
            for issue in self._values_near(self.issue_log, cycle, before):
                for tail in self._values_near(self.tail_log, cycle):
                    outcomes.add(slots < 2 or (issue + 1) % slots == tail)
        return True in outcomes, outcomes == {True}

    def _draining(self, cycle, now):
        """(may drain, must drain) in cycle. A record waits while an error is drained."""
        may = must = False
        for start, end in self.drains:
            end = now if end is None else end
            if start - SKEW <= cycle <= end + SKEW:
                may = True
            if start + SKEW <= cycle <= end - SKEW:
                must = True
        return may, must

    def _ring_times(self, first, last):
        """Cycles in [first, last] at which _full or _draining can change, with both ends."""
        times = {first, last}
        for log in (self.slots_log, self.issue_log, self.tail_log):
            lower = bisect_left(log, (first - SKEW - 1, -1))
            upper = bisect_right(log, (last + SKEW + 1, float("inf")))
            for cycle, _ in log[lower:upper]:
                times |= {cycle - SKEW, cycle + SKEW + 1}
        for start, end in self.drains:
            for cycle in (start, end):
                if cycle is not None:
                    times |= {cycle - SKEW, cycle - SKEW + 1, cycle + SKEW, cycle + SKEW + 1}
        return sorted(t for t in times if first <= t <= last)

    def _may_overflow(self, first, last, now):
        """The ring may be full in some cycle of [first, last] in which no drain holds the
        record back. last is the issue of the record or of the next one."""
        for cycle in self._ring_times(first, last):
            if self._full(cycle, last)[0] and not self._draining(cycle, now)[1]:
                return True
        return False

    def _must_overflow_once(self, first, last, before, now):
        """The ring is full, and no error is drained, in some cycle of [first, last]."""
        for cycle in self._ring_times(first, last):
            if self._full(cycle, before)[1] and not self._draining(cycle, now)[0]:
                return True
        return False

    def _must_overflow_all(self, first, last, before, now):
        """The ring is full, and no error is drained, in every cycle of [first, last]."""
        return first <= last and all(
            self._full(cycle, before)[1] and not self._draining(cycle, now)[0]
            for cycle in self._ring_times(first, last))

    @staticmethod
    def _formed(record, now):
        """Cycles between which the record is formed: at the hand-off of its marker, which
        comes before the marker is presented on m_axis, and at most HANDOFF_SPAN cycles before
        it when m_axis.tready was high all that time."""
        marker = record.marker
        presented = getattr(marker, "presented", None)
        if presented is None:
            return record.close, now
        handoff = getattr(marker, "handoff_from", None)
        first = record.close if handoff is None else max(record.close, handoff)
        return first - SKEW, presented + SKEW

    def judge(self, now):
        """Decides, for every record not yet judged, whether the issue rules make it written
        or dropped, and records an error where the outcome seen is ruled out. Called once the
        writer is idle, so every record has been issued or left out."""
        records = self.records
        following = now
        for index in range(len(records) - 1, self.judged - 1, -1):
            record = records[index]
            record.formed = self._formed(record, now)
            if record.burst is not None:
                following = record.burst.since
            record.line_end = following
        for index in range(self.judged, len(records)):
            self._judge_one(index, now)
        self.judged = len(records)

    def _held(self, index):
        """(may be held, must be held) counts of the records before index at its formation."""
        record = self.records[index]
        first, last = record.formed
        may = must = 0
        for earlier in self.records[max(0, index - 64):index]:
            burst = earlier.burst
            if burst is not None:
                if burst.since - SKEW > last:
                    must += 1
                if (burst.last_beat if burst.last_beat is not None else record.line_end) \
                        + SKEW >= first:
                    may += 1
            elif earlier.must != "drop" or earlier.reason != "buffer":
                if earlier.line_end + SKEW >= first:
                    may += 1
        return may, must

    def _judge_one(self, index, now):
        record = self.records[index]
        first, last = record.formed
        held_may, held_must = self._held(index)

        # in line from its formation and the previous record's issue or drop
        previous = self.records[index - 1] if index > 0 else None
        if previous is None:
            line_from = last
        elif previous.burst is not None:
            line_from = max(last, previous.burst.since + SKEW)
        elif previous.must == "drop":
            line_from = max(last, previous.formed[1] if previous.reason == "buffer"
                            else previous.line_from + SKEW)
        else:
            line_from = now
        record.line_from = line_from

        buffer_must = held_must >= WAITING_MAX
        buffer_may = held_may >= WAITING_MAX
        ring_may = self._may_overflow(first, record.line_end, now)
        if record.burst is not None:
            ring_must = self._must_overflow_once(line_from, record.line_end - SKEW - 1,
                                                 record.line_end, now)
        else:
            ring_must = self._must_overflow_all(first, line_from, record.line_end, now)

        if buffer_must or ring_must:
            record.must = "drop"
            record.reason = "buffer" if buffer_must else "ring"
        elif not buffer_may and not ring_may:
            record.must = "write"
        label = f"record {index} (frame {record.frame}, closed in cycle {record.close})"
        if record.burst is not None and record.must == "drop":
            why = (f"{held_must} records were held when it was formed" if buffer_must
                   else "the ring was full while it was next in line")
            self.errors.append(f"{label} written in slot {record.burst.slot} in cycle "
                               f"{record.burst.since}, though {why}")
        if record.burst is None and record.must == "write":
            self.errors.append(f"{label} dropped, though at most {held_may} records were held "
                               f"when it was formed and the ring was never full while it was "
                               f"next in line")

    def outcomes(self):
        """The judged records split into (written, dropped), each as the lists of record
        indices that the rules decide and of those left to timing."""
        written, dropped = ([], []), ([], [])
        for index, record in enumerate(self.records[:self.judged]):
            side = written if record.burst is not None else dropped
            side[0 if record.must else 1].append(index)
        return written, dropped

    def finish(self, produced):
        """After a drain: the frames that yielded a record, as a count. Returns the expected
        (head, overflow, drop) and appends any accounting error."""
        if self.outstanding:
            self.errors.append(f"{len(self.outstanding)} bursts never got a response")
        issued = sum(1 for b in self.bursts if not b.dropped)
        overflow = produced - issued - self.drop_count
        if overflow < 0:
            self.errors.append(f"{produced} records produced, {issued} published and "
                               f"{self.drop_count} dropped")
        return self.head, overflow, self.drop_count

    def published_slots(self):
        """Slots from the tail to the head, each with the burst last written to it."""
        last = {}
        for burst in self.bursts:
            last[burst.slot] = burst
        slots = []
        slot = self.tail
        while slot != self.head:
            slots.append((slot, last.get(slot)))
            slot = (slot + 1) % self.slots
        return slots
