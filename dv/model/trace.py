"""Motion trace records and the ring-buffer rules of the trace writer.

record_words() builds the exact record of one frame from the frame path's result. TraceRing
follows the bursts and write responses seen on m_axi and says, for every burst, which slot and
which record it must carry, and after a drain what TRACE_HEAD, CNT_TRACE_OVF and CNT_TRACE_DROP
must read. Which records are lost to an overflow depends on timing that the ports do not show,
so the ring accepts a skipped record only where the rules allow a drop and accounts for it.
"""

from dataclasses import dataclass, field

MASK48 = (1 << 48) - 1
OKAY = 0
SLVERR = 2
DECERR = 3
OUTSTANDING_MAX = 4
WAITING_MAX = 8
BASE_ALIGN = 0x1000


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
    for z in range(zones):
        cod = 0 if frame["below"][z] else frame["cod"][z]
        if zones == 16:
            words += [frame["sum_w"][z] & MASK48, frame["sum_z"][z] & MASK48,
                      frame["sum_x"][z] & MASK48, frame["sum_y"][z] & MASK48,
                      _field(cod, 32, 0) | _field(frame["cod_x"][z], 32, 32),
                      _field(frame["cod_y"][z], 32, 0)]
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
    resp: int = None
    dropped: bool = False
    published: bool = False
    ignored: bool = False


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

    def configure(self, base, slots, tail=0):
        """A write of TRACE_SLOTS: head and issue to 0, responses still due are ignored."""
        self.base = base & ~(BASE_ALIGN - 1)
        self.slots = slots
        self.tail = tail
        self.head = 0
        self.issue = 0
        self.rewind = None
        for burst in self.outstanding:
            burst.ignored = True

    def slot_address(self, slot):
        return self.base + slot * slot_bytes(self.zones)

    def produce(self, frame, words):
        """A frame that yields a record, in frame order."""
        self.records.append((frame, words))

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
        burst = Burst(slot, None, [], cycle)
        since = cycle if valid_since is None else valid_since
        if self.rewind is not None and since <= self.rewind_cycle:
            # issued before the error response reached the block, dropped with it
            burst.dropped = True
            self.drop_count += 1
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
        length = record_length(self.zones)
        if len(words) != length:
            self.errors.append(f"cycle {cycle}: burst in slot {burst.slot} has {len(words)} "
                               f"beats, a record has {length}")
        self._match(burst, cycle)

    def _match(self, burst, cycle):
        for index in range(self.next_record, len(self.records)):
            frame, words = self.records[index]
            if frame == burst.frame:
                if words != burst.words and self.deferred is not None:
                    self.deferred.append((burst, words))
                elif words != burst.words:
                    detail = "; ".join(describe_difference(burst.words, words, self.zones)[:6])
                    self.errors.append(f"cycle {cycle}: record of frame {frame} in slot "
                                       f"{burst.slot}: {detail}")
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
            return
        burst.published = True
        self.head = (burst.slot + 1) % self.slots

    def set_tail(self, tail):
        self.tail = tail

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
