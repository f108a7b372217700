"""Front-end sample capture, DC removal and requantization (no AGC, histograms or decimator)."""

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


def front_end(codes_i, codes_q, blank, shift, enable=True, notches=None):
    """Released samples of one band for ADC codes already captured per tick. notches holds the
    (control, start) words of the two notch filters, or None when both are off."""
    dc_i = DcRemoval(shift, enable)
    dc_q = DcRemoval(shift, enable)
    if notches:
        return kg_notch.front_end(codes_i, codes_q, blank, dc_i, dc_q, notches, requantize)
    out_i = np.array([dc_i.step(int(c), int(b)) for c, b in zip(codes_i, blank)], dtype=np.int64)
    out_q = np.array([dc_q.step(int(c), int(b)) for c, b in zip(codes_q, blank)], dtype=np.int64)
    return out_i, out_q
