import pyuvm

import test_frame
from test_frame import gate_ctrl, threshold_regs

GATE_COUNTS = range(2, 17)
REJECT_GATE = 15
THRESHOLD_STEP = 300
THRESHOLD_FIRST = -2100
DWELL = 6


def spaced_thresholds(count):
    return [THRESHOLD_FIRST + THRESHOLD_STEP * i for i in range(count - 1)]


def gate_amplitudes(count):
    """One amplitude inside each gate, half a step from its lower threshold."""
    thresholds = spaced_thresholds(count)
    return [THRESHOLD_FIRST - THRESHOLD_STEP // 2] + [t + THRESHOLD_STEP // 2 for t in thresholds]


# the amplitude staircase of the hysteresis test sets A frame by frame through zone 0 alone
@pyuvm.test()
class test_cover_gate_counts(test_frame.test_hysteresis):
    seed = 41
    gaps = 0.1
    backpressure = 0.1
    max_cycles = 900_000

    async def run(self):
        lo, hi = self.bounds[0]
        self.pairs = test_frame.level_table(self.table, lo, hi)
        self.levels = sorted(self.pairs)
        self.origin = min(self.levels, key=lambda level: abs(level - (lo + hi) // 2))
        self.tag = 0
        base = self.regs(ZONE_ENABLE=1, POLARITY=0, SECTIONS=0, BASELINE=15, MIN_COUNT=10,
                         WEIGHT0=16384, HYSTERESIS=0)

        # every gate of every gate count, then a low-count frame for the reject gate
        scans = {}
        for count in GATE_COUNTS:
            reject = 1 if count < 16 else 0
            regs = dict(base, GATE_CTRL=gate_ctrl(count, reject=reject),
                        **threshold_regs(spaced_thresholds(count)))
            amplitudes = [0] + gate_amplitudes(count) + [None, 0]
            scans[count] = await self.scan([(regs, amplitudes)])

        # events of the next few frames leave ahead of a marker, so with 16 gates each amplitude
        # is held for several frames, and the last one longer, until the events carry it.
        regs = dict(base, GATE_CTRL=gate_ctrl(16), **threshold_regs(spaced_thresholds(16)))
        held = [amplitude for amplitude in gate_amplitudes(16) for _ in range(DWELL)]
        held += held[-1:] * DWELL
        await self.scan([(regs, [0] + held)])
        expected = len(held) + 1 + sum(count + 3 for count in GATE_COUNTS)

        frames = await self.finish(expected)
        history = self.bench.model.frame_path.history
        missed = []
        for count, (first, last) in scans.items():
            scan = history[first:last]
            wanted = set(range(count)) | ({REJECT_GATE} if count < 16 else set())
            for kind in ("retro_gate", "inline_gate"):
                seen = {frame[kind] for frame in scan}
                if not wanted <= seen:
                    missed.append(f"{count} gates, {kind} {sorted(wanted - seen)}")
        event_gates = set(self.bench.coverage.event_gate)
        if event_gates != set(range(16)):
            missed.append(f"event gates {sorted(set(range(16)) - event_gates)}")
        self.log.info(f"gate counts: {len(frames)} frames in {len(scans) + 1} scans")
        assert not missed, "gates not reached: " + "; ".join(missed)
