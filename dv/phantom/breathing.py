import numpy as np


class BreathingTrace:
    """Irregular breathing with slow drift, sampled on a fine time grid.

    Time is counted in time-tag periods. The breath period and depth wander from breath to
    breath, the waveform has the long end-exhale rest of cos^(2n) models, and a drift that the
    baseline removal must follow is kept apart from the breathing itself. Holds, where given,
    freeze the phase over a span of time. Jumps, given as (time, shift), move the phase ahead by
    shift tag periods from that time on, and steps, given as (start, length, scale), scale the
    depth over a span, each without easing.
    """

    def __init__(self, duration, rng, period=16.0, period_spread=0.15, depth_spread=0.2,
                 drift=0.3, drift_period=None, shape=2, holds=(), jumps=(), steps=(),
                 oversample=16):
        self.duration = float(duration)
        self.oversample = oversample
        count = int(np.ceil(duration * oversample)) + 2
        self.time = np.arange(count) / oversample

        # breath by breath period and depth
        breaths = int(duration / (period * (1 - 2 * period_spread))) + 4
        periods = period * np.exp(rng.normal(0.0, period_spread, breaths))
        depths = np.clip(1.0 + rng.normal(0.0, depth_spread, breaths), 0.3, 2.0)
        starts = np.concatenate([[0.0], np.cumsum(periods)]) - rng.uniform(0.0, periods[0])

        # hold spans stretch time for the phase only
        phase_time = self.time.copy()
        for start, length in holds:
            inside = np.clip(self.time - start, 0.0, length)
            phase_time -= inside
        for start, shift in jumps:
            phase_time += np.where(self.time >= start, shift, 0.0)
        index = np.clip(np.searchsorted(starts, phase_time, side="right") - 1, 0, breaths - 1)
        fraction = (phase_time - starts[index]) / periods[index]
        self.phase = index + fraction

        # depth eases across each breath to avoid steps
        next_depth = depths[np.minimum(index + 1, breaths - 1)]
        depth = depths[index] + (next_depth - depths[index]) * (1 - np.cos(np.pi * fraction)) / 2
        self.breathing = depth * (1.0 - np.cos(np.pi * fraction) ** (2 * shape))
        for start, length, scale in steps:
            inside = (self.time >= start) & (self.time < start + length)
            self.breathing = np.where(inside, scale * self.breathing, self.breathing)

        if drift_period is None:
            drift_period = duration * 1.5
        offset = rng.uniform(0.0, 2 * np.pi)
        self.drift = drift * (self.time / max(duration, 1.0)
                              + 0.5 * np.sin(2 * np.pi * self.time / drift_period + offset))
        self.period_mean = float(np.mean(periods))

    def at(self, times):
        return (np.interp(times, self.time, self.breathing),
                np.interp(times, self.time, self.drift))

    def peak_after(self, start):
        """Time of the first breath peak (half way through a breath) at or after start."""
        fraction = self.phase % 1.0
        rising = np.nonzero((fraction[:-1] < 0.5) & (fraction[1:] >= 0.5))[0] + 1
        later = rising[self.time[rising] >= start]
        if not len(later):
            raise ValueError(f"no breath peak after {start}")
        return float(self.time[later[0]])

    def mean_over(self, start, end):
        """Mean breathing value over [start, end) in time-tag periods."""
        mask = (self.time >= start) & (self.time < end)
        if not mask.any():
            return float(np.interp(start, self.time, self.breathing))
        return float(np.mean(self.breathing[mask]))
