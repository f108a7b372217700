"""Front-end sample capture, saturation blanking, DC removal and requantization (no AGC,
histograms or decimator)."""

import numpy as np

import kg_notch


def capture(cycle_valid, cycle_i, cycle_q, first_cycle):
    """Per-cycle strobe and sample arrays in, one sample per tick out, from the window starting
    at first_cycle. Returns the samples, blank flags and the missing and extra counts."""
    ticks = (len(cycle_valid) - first_cycle) // 4
    samples_i = np.zeros(ticks, dtype=np.int64)
    samples_q = np.zeros(ticks, dtype=np.int64)
    blank = np.zeros(ticks, dtype=np.int64)
    missing = 0
    extra = 0
    for tick in range(ticks):
        window = slice(first_cycle + 4 * tick, first_cycle + 4 * tick + 4)
        strobes = np.nonzero(np.asarray(cycle_valid[window]))[0]
        if len(strobes) == 0:
            blank[tick] = 1
            missing += 1
            continue
        if len(strobes) > 1:
            extra += len(strobes) - 1
        last = first_cycle + 4 * tick + strobes[-1]
        samples_i[tick] = cycle_i[last]
        samples_q[tick] = cycle_q[last]
    return samples_i, samples_q, blank, missing, extra


def first_window(cycle_valid):
    """After reset the time base starts at the first sampled E1 strobe."""
    strobes = np.nonzero(np.asarray(cycle_valid))[0]
    return int(strobes[0]) if len(strobes) else None


class DcRemoval:
    """DC estimate of one component in 2^-16 of an ADC step, and requantization to +/-7."""

    def __init__(self, shift, enable=True):
        self.shift = shift
        self.enable = enable
        self.estimate = 0

    def step(self, code, blank):
        return 0 if blank else requantize(self.wide(code, blank))

    def wide(self, code, blank):
        """Output before requantization, 2^-4 step."""
        if blank:
            return 0
        if not self.enable:
            self.estimate = 0
            return code * 16
        difference = code * (1 << 16) - self.estimate
        self.estimate += difference >> self.shift
        return difference >> 12


def requantize(value):
    """y/16 rounded half up, clamped to the symmetric correlator range."""
    return max(-7, min(7, (value + 8) >> 4))


BLANK_DEPTH = 16


class Blanking:
    """Saturation-triggered blanking of one band, as the front-end document defines it. A sample
    triggers when at least min_count of the last window samples (itself included) had an I or Q
    code of -8 or +7, and is held for hold samples after the last trigger. A sample is blanked
    when it or one of the pre samples after it is triggered or held."""

    def __init__(self, enable=False, window=1, min_count=1, pre=0, hold=0):
        self.enable = enable
        self.window = window
        self.min_count = max(min_count, 1)
        self.pre = pre
        self.hold = hold

    def run(self, codes_i, codes_q, missing):
        """Per-tick codes and missing flags in. Returns, for every sample, the stage's blank
        decision, and the blanked sample and pulse counts. Sample n leaves the stage when sample
        n + BLANK_DEPTH arrives, so only the first len - BLANK_DEPTH decisions are released."""
        count = len(codes_i)
        codes_i = np.asarray(codes_i, dtype=np.int64)
        codes_q = np.asarray(codes_q, dtype=np.int64)
        missing = np.asarray(missing, dtype=bool)
        full = lambda c: (c == -8) | (c == 7)
        sat = ((~missing) & (full(codes_i) | full(codes_q))).astype(np.int64)

        def window_sum(x, back, ahead):
            """Sum of x over [n - back, n + ahead] for every n, zero outside the run."""
            total = np.concatenate(([0], np.cumsum(x)))
            high = np.minimum(np.arange(count) + ahead + 1, count)
            low = np.maximum(np.arange(count) - back, 0)
            return total[high] - total[low]

        if not self.enable:
            return np.zeros(count, dtype=bool), 0, 0
        trigger = window_sum(sat, self.window - 1, 0) >= self.min_count
        held = window_sum(trigger.astype(np.int64), self.hold, 0) > 0
        blanked = window_sum(held.astype(np.int64), 0, self.pre) > 0
        released = max(0, count - BLANK_DEPTH)
        stage = blanked[:released]
        pulses = int(np.sum(stage & ~np.concatenate(([False], stage[:-1])))) if released else 0
        return blanked, int(np.sum(stage)), pulses


def front_end(codes_i, codes_q, blank, shift, enable=True, blanking=None, notches=None):
    """Released samples of one band for ADC codes already captured per tick. With a Blanking
    stage, the samples it blanks come out as zero and also carry the blank flag. notches holds
    the (control, start) words of the two notch filters, or None when both are off."""
    if blanking is not None:
        stage, _, _ = blanking.run(codes_i, codes_q, blank)
        blank = np.asarray(blank, dtype=bool) | stage
    dc_i = DcRemoval(shift, enable)
    dc_q = DcRemoval(shift, enable)
    if notches:
        return kg_notch.front_end(codes_i, codes_q, blank, dc_i, dc_q, notches, requantize)
    out_i = np.array([dc_i.step(int(c), int(b)) for c, b in zip(codes_i, blank)], dtype=np.int64)
    out_q = np.array([dc_q.step(int(c), int(b)) for c, b in zip(codes_q, blank)], dtype=np.int64)
    return out_i, out_q
