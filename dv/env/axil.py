"""AXI4-Lite master with cycle control.

One write and one read may be in flight together, one transaction per channel. Delays are in
clock cycles counted from the call; a write drives AW and W in the cycles given, so both can
start together, either can lead, and a read can be started in the same cycle as a write.
"""

import cocotb
from cocotb.triggers import Lock, RisingEdge

OKAY = 0
SLVERR = 2


class AxilMaster:
    def __init__(self, dut, clock, prefix="s_axil"):
        self.clock = clock
        self.sig = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "awaddr", "awprot", "awvalid", "awready", "wdata", "wstrb", "wvalid", "wready",
            "bresp", "bvalid", "bready", "araddr", "arprot", "arvalid", "arready", "rdata",
            "rresp", "rvalid", "rready")}
        self.write_lock = Lock()
        self.read_lock = Lock()
        self.epoch = 0
        self.idle()

    def abandon(self):
        """Drop every access in progress, as a reset does; their calls return None."""
        self.epoch += 1
        self.idle()

    def idle(self):
        for name in ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready",
                     "araddr", "arprot", "arvalid", "rready"):
            self.sig[name].value = 0

    async def _cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.clock)

    async def _handshake(self, valid, ready, delay, fields):
        epoch = self.epoch
        await self._cycles(delay)
        if epoch != self.epoch:
            return False
        for name, value in fields.items():
            self.sig[name].value = value
        self.sig[valid].value = 1
        while True:
            await RisingEdge(self.clock)
            if epoch != self.epoch:
                return False
            if self.sig[ready].value:
                break
        self.sig[valid].value = 0
        return True

    async def _response(self, ready, valid, delay, epoch):
        await self._cycles(delay)
        if epoch != self.epoch:
            return False
        self.sig[ready].value = 1
        while True:
            await RisingEdge(self.clock)
            if epoch != self.epoch:
                return False
            if self.sig[valid].value:
                return True

    async def write(self, address, data, strb=0xF, aw_delay=0, w_delay=0, b_delay=0, prot=0):
        """Write one word; returns BRESP."""
        async with self.write_lock:
            epoch = self.epoch
            aw = cocotb.start_soon(self._handshake(
                "awvalid", "awready", aw_delay, {"awaddr": address, "awprot": prot}))
            w = cocotb.start_soon(self._handshake(
                "wvalid", "wready", w_delay, {"wdata": data & 0xFFFF_FFFF, "wstrb": strb}))
            done_aw = await aw
            done_w = await w
            if not (done_aw and done_w) or not await self._response("bready", "bvalid",
                                                                    b_delay, epoch):
                return None
            resp = int(self.sig["bresp"].value)
            self.sig["bready"].value = 0
            return resp

    async def read(self, address, ar_delay=0, r_delay=0, prot=0):
        """Read one word; returns (data, RRESP)."""
        async with self.read_lock:
            epoch = self.epoch
            if not await self._handshake("arvalid", "arready", ar_delay,
                                         {"araddr": address, "arprot": prot}):
                return None, None
            if not await self._response("rready", "rvalid", r_delay, epoch):
                return None, None
            data = int(self.sig["rdata"].value)
            resp = int(self.sig["rresp"].value)
            self.sig["rready"].value = 0
            return data, resp
