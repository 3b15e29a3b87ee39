import pyuvm

from env.polarity import ALL_ZONES, record_polarity
from env.uvm import stimulus_seed
from model import config
from model.fw_model import OKAY, SLVERR
from test_trace import TraceTest

POLARITY_REGISTERS = ("POL_CTRL", "POL_LOCK", "POL_FLOOR")


@pyuvm.test()
class test_polarity_fields_clinical(TraceTest):
    """The clinical variant has no automatic polarity. Its polarity registers, the record
    version and interrupt bit 8 read 0 whatever is written, a shadow write while the frame
    commit is pending is still refused, and a scan with every field written as ones combines
    with POLARITY and carries no polarity bit in its records."""

    seed = 78
    ready = 1.0

    async def run(self):
        bench = self.bench
        config_word = await bench.read_exact("CONFIG")
        assert config_word >> config.CONFIG_REC_VERSION_SHIFT == 0, f"CONFIG {config_word:#x}"
        for name in POLARITY_REGISTERS:
            await bench.write(name, 0xFFFF_FFFF, expect=OKAY)
            assert await bench.read_exact(name) == 0, f"{name} kept a write"
        await bench.write("IRQ_ENABLE", 0x1FF, expect=OKAY)
        assert await bench.read_exact("IRQ_ENABLE") == 0xFF, "IRQ_ENABLE kept bit 8"
        await bench.write("POL_DISAGREE", ALL_ZONES, expect=OKAY)
        await bench.write("POL_EFFECTIVE", ALL_ZONES, expect=SLVERR)
        for name in ("CNT_POL_FLIP", "CNT_POL_DISAGREE"):
            await bench.write(name, 1, expect=OKAY)

        # a scan of the trace test with polarity set in two zones
        await self.setup_scan(POLARITY=0b0110)
        await self.setup_trace(slots=64)
        phantom = self.phantom(40, stimulus_seed(self.seed), 10.0, 8.0)
        await self.start_scan()
        self.send(phantom.beats(self.lanes, single=0.1))
        await bench.until(lambda: len(bench.model.frame_path.history) >= 10, 200_000,
                          lambda: "scan never reached frame 10", step=16)
        await bench.commit_frame(wait=False)
        resp = await bench.write("POL_CTRL", ALL_ZONES, expect=SLVERR)
        frames = await self.finish(39)
        await self.settle()

        for name in POLARITY_REGISTERS + ("POL_EFFECTIVE", "POL_DISAGREE", "CNT_POL_FLIP",
                                          "CNT_POL_DISAGREE"):
            assert await bench.read_exact(name) == 0, f"{name} not 0 after the scan"
        status = await bench.read("IRQ_STATUS")
        vectors = {record_polarity(self.slot_words(k), self.zones) for k in range(len(frames))}
        self.log.info(f"clinical: {len(frames)} frames, record polarity bits {vectors}, "
                      f"IRQ_STATUS {status:#x}, pending write answered {resp}")
        assert vectors == {(0, 0)}, f"record polarity bits {vectors}"
        assert all(f["polarity"] == 0b0110 for f in frames), "vector other than POLARITY"
        assert not status >> config.IRQ_POLARITY & 1
