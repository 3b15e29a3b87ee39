"""Host memory behind the trace write master: an AXI4 write slave on m_axi of fw_ddg_tb.

The slave drives AWREADY, WREADY and BVALID from its own random streams, takes W beats ahead of
their address, holds responses back by a random number of cycles (or until released), and
answers chosen bursts with SLVERR or DECERR. Bytes land in a cocotbext-axi SparseMemory unless
the burst is answered with an error. Every burst and response is handed to a TraceRing, which
checks slot, order and content against the model. A reset drops every burst in progress and
every response still held, as an interconnect reset with the block would.
"""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi.sparse_memory import SparseMemory

from env.ports import read_int
from model.trace import DECERR, OKAY, SLVERR

BEAT_BYTES = 8
MASK64 = (1 << 64) - 1


@dataclass
class Pending:
    address: int
    length: int
    aw_cycle: int
    burst: object
    words: list = field(default_factory=list)
    resp: int = OKAY
    due: int = None


class HostMemory:
    """ready gives the probability of AWREADY and of WREADY in a cycle, delay the range of
    cycles a response is held after the burst's last beat. errors maps a burst number (from 0,
    counted since the last reset) to SLVERR or DECERR. With hold set, no response leaves until
    release() is called."""

    def __init__(self, bench, seed=1, ready=0.7, delay=(0, 12), errors=None):
        self.bench = bench
        self.dut = bench.dut
        self.port = {name: getattr(self.dut, f"m_axi_{name}") for name in (
            "awaddr", "awlen", "awsize", "awburst", "awcache", "awprot", "awvalid", "awready",
            "wdata", "wstrb", "wlast", "wvalid", "wready", "bresp", "bvalid", "bready")}
        self.rst_n = self.dut.rst_n
        self.driven = {}
        self.rng = random.Random(seed)
        self.ready = ready
        self.delay = delay
        self.errors = dict(errors or {})
        self.hold = False
        self.memory = SparseMemory(1 << 64)
        self.protocol_errors = []
        self.bursts_seen = 0
        self.responses = 0
        self.max_outstanding = 0
        self.cycle = 0
        self._clear()
        self.task = None

    @property
    def ring(self):
        return self.bench.model.trace

    def _clear(self):
        self.addresses = deque()
        self.beats = deque()
        self.writing = deque()
        self.waiting = deque()
        self.aw_since = None
        self.aw_held = None
        self.w_held = None
        self.b_valid = False
        self.burst_number = 0

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def release(self):
        self.hold = False

    def error(self, message):
        self.protocol_errors.append(message)
        self.bench.error(f"m_axi: {message}")

    def idle(self):
        return not (self.addresses or self.beats or self.writing or self.waiting)

    async def wait_idle(self, limit=50_000):
        start = self.cycle
        while not self.idle() or int(self.dut.m_axi_awvalid.value) \
                or int(self.dut.m_axi_wvalid.value):
            if self.cycle - start > limit:
                self.error(f"trace writer still busy after {limit} cycles")
                return False
            await RisingEdge(self.dut.clk)
        return True

    async def _run(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            self.cycle += 1
            if not read_int(self.rst_n):
                self._clear()
                self._set("awready", 0)
                self._set("wready", 0)
                self._set("bvalid", 0)
                continue
            cycle = self.bench.cycle
            self._sample_aw(cycle)
            self._sample_w(cycle)
            self._sample_b(cycle)
            self._complete(cycle)
            self._drive(cycle)

    def _sample_aw(self, cycle):
        port = self.port
        valid = read_int(port["awvalid"])
        if not valid:
            if self.aw_held is not None:
                self.error(f"cycle {cycle}: AWVALID dropped before AWREADY")
            self.aw_since = None
            self.aw_held = None
            return
        fields = (read_int(port["awaddr"]), read_int(port["awlen"]),
                  read_int(port["awsize"]), read_int(port["awburst"]),
                  read_int(port["awcache"]), read_int(port["awprot"]))
        if self.aw_since is None:
            self.aw_since = cycle
        if self.aw_held is not None and self.aw_held != fields:
            self.error(f"cycle {cycle}: AW changed while waiting")
        if not read_int(port["awready"]):
            self.aw_held = fields
            return
        address, length, size, burst_type, cache, prot = fields
        if (size, burst_type, cache, prot) != (3, 1, 0, 0):
            self.error(f"cycle {cycle}: AWSIZE {size} AWBURST {burst_type} AWCACHE {cache} "
                       f"AWPROT {prot}, expected 3, 1, 0 and 0")
        if (address & 0xFFF) + (length + 1) * BEAT_BYTES > 0x1000:
            self.error(f"cycle {cycle}: burst at {address:#x} of {length + 1} beats crosses 4 KB")
        burst = self.ring.address(address, cycle, self.aw_since)
        pending = Pending(address, length + 1, cycle, burst)
        pending.resp = self.errors.get(self.burst_number, OKAY)
        self.burst_number += 1
        self.bursts_seen += 1
        self.addresses.append(pending)
        self.aw_since = None
        self.aw_held = None
        outstanding = len(self.addresses) + len(self.writing) + len(self.waiting)
        self.max_outstanding = max(self.max_outstanding, outstanding)

    def _sample_w(self, cycle):
        port = self.port
        if not read_int(port["wvalid"]):
            if self.w_held is not None:
                self.error(f"cycle {cycle}: WVALID dropped before WREADY")
            self.w_held = None
            return
        beat = (read_int(port["wdata"]), read_int(port["wstrb"]),
                read_int(port["wlast"]))
        if self.w_held is not None and self.w_held != beat:
            self.error(f"cycle {cycle}: W changed while waiting")
        if not read_int(port["wready"]):
            self.w_held = beat
            return
        self.w_held = None
        if beat[1] != 0xFF:
            self.error(f"cycle {cycle}: WSTRB {beat[1]:#x}")
        self.beats.append(beat)

    def _complete(self, cycle):
        # W beats join their bursts in order, since AXI4 has no write interleaving
        while self.beats:
            if not self.writing:
                if not self.addresses:
                    break
                self.writing.append(self.addresses.popleft())
            pending = self.writing[0]
            data, _, last = self.beats.popleft()
            pending.words.append(data & MASK64)
            done = len(pending.words) == pending.length
            if bool(last) != done:
                self.error(f"cycle {cycle}: WLAST {last} on beat {len(pending.words)} of "
                           f"{pending.length}")
            if done:
                self.writing.popleft()
                if pending.resp == OKAY:
                    data = b"".join(w.to_bytes(BEAT_BYTES, "little") for w in pending.words)
                    self.memory.write(pending.address, data)
                self.ring.data(pending.burst, pending.words, cycle)
                pending.due = cycle + self.rng.randint(*self.delay)
                self.waiting.append(pending)

    def _sample_b(self, cycle):
        port = self.port
        if self.b_valid and read_int(port["bready"]):
            pending = self.waiting.popleft()
            self.responses += 1
            self.ring.response(pending.resp, cycle)
            self.b_valid = False

    def _drive(self, cycle):
        self._set("awready", int(self.rng.random() < self.ready))
        self._set("wready", int(self.rng.random() < self.ready))
        if not self.b_valid and self.waiting and not self.hold \
                and self.waiting[0].due <= cycle:
            self.b_valid = True
        self._set("bvalid", int(self.b_valid))
        self._set("bresp", self.waiting[0].resp if self.b_valid else 0)

    def _set(self, name, value):
        # the slave is the only writer of these inputs once it runs, so an unchanged value is
        # not written again, which saves four handle writes per cycle
        if self.driven.get(name) != value:
            self.port[name].value = value
            self.driven[name] = value

    def read_words(self, address, count):
        data = self.memory.read(address, count * BEAT_BYTES)
        return [int.from_bytes(data[i:i + BEAT_BYTES], "little")
                for i in range(0, len(data), BEAT_BYTES)]


__all__ = ["HostMemory", "OKAY", "SLVERR", "DECERR"]
