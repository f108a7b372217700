#!/usr/bin/env python3
"""Sample streams and set-up files for the top-level tests."""
import argparse
import copy
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import interference
import cw_tones

FS = 24_000_000
E1_LEN, E5_LEN = 4092, 10230
E1_SEC, E5_SEC = 25, 100
TWO32 = 1 << 32
E1_NOMINAL = 1.023e6 / FS

# Front-end band limit (two-sided) of each band. The signal is formed at four times the tick
# rate, filtered and taken at every fourth sample, so its correlation with the replica is the
# band-limited function of the specification. The noise stays white.
BAND_LIMIT_HZ = (16.0e6, 20.0e6)
OVERSAMPLE = 4
FILTER_HALF = 384
FILTER_BLOCK = 1 << 18


_BAND_LOSS_DB = {}


def band_loss_db(band):
    """Signal power outside the band limit, from the ideal band-pass of the float model."""
    if band not in _BAND_LOSS_DB:
        import kg_multipath
        _BAND_LOSS_DB[band] = kg_multipath.Correlation("e1" if band == 0 else "e5a").loss_db
    return _BAND_LOSS_DB[band]


def in_band_cn0(sat, band):
    """C/N0 of a satellite's direct signal as the correlators see it, in dB-Hz."""
    cn0 = 10 * math.log10(sat.amp ** 2 * FS / (2 * 2.0 ** 2))
    return cn0 - band_loss_db(band) if sat.band_limit else cn0


def band_filter(band):
    """Linear-phase low-pass at 96 MHz, cut at half the band, unit gain at DC."""
    cutoff = BAND_LIMIT_HZ[band] / 2.0 / (FS * OVERSAMPLE)
    k = np.arange(-FILTER_HALF, FILTER_HALF + 1)
    h = 2.0 * cutoff * np.sinc(2.0 * cutoff * k) * np.kaiser(2 * FILTER_HALF + 1, 8.0)
    return h / h.sum()


class Ray:
    """One reflection: delay in E1 chips behind the direct signal, amplitude relative to it, and
    phase (cycles) and fading rate (Hz) on E1. On E5a the same delay in time, and phase and
    fading rate scaled by the carrier ratio 115/154."""

    def __init__(self, delay_chips, amplitude, phase_cycles=0.0, fading_hz=0.0):
        self.delay = delay_chips
        self.amplitude = amplitude
        self.phase = phase_cycles
        self.fading = fading_hz

    def factor(self, band, t):
        scale = 1.0 if band == 0 else 115.0 / 154.0
        cycles = scale * (self.phase + self.fading * t / FS)
        return self.amplitude * np.exp(2j * np.pi * cycles)


def lfsr_period(mask):
    x = 1
    for n in range(1, (1 << 14) + 1):
        x = (((bin(x & mask).count("1") & 1) << 13) | (x >> 1))
        if x == 1:
            return n
    return 0


def maximal_masks(rng, count):
    masks = []
    while len(masks) < count:
        mask = int(rng.integers(0, 1 << 14)) | 1 | (1 << 13)
        if lfsr_period(mask) == (1 << 14) - 1:
            masks.append(mask)
    return masks


def lfsr_code(seed_a, seed_b, mask_a, mask_b):
    out = np.zeros(E5_LEN, dtype=np.uint8)
    a, b = seed_a, seed_b
    for k in range(E5_LEN):
        out[k] = (a ^ b) & 1
        a = ((bin(a & mask_a).count("1") & 1) << 13) | (a >> 1)
        b = ((bin(b & mask_b).count("1") & 1) << 13) | (b >> 1)
    return out


def pack_words(bits):
    words = []
    for w in range((len(bits) + 31) // 32):
        value = 0
        for k in range(32):
            j = 32 * w + k
            if j < len(bits) and bits[j]:
                value |= 1 << k
        words.append(value)
    return words


class Setup:
    def __init__(self):
        self.lines = []

    def add(self, key, index, value):
        self.lines.append(f"{key} {index & 0xFFFFFFFF:x} {value & 0xFFFFFFFFFFFFFFFF:x}")

    def write(self, path):
        with open(path, "w") as f:
            f.write("\n".join(self.lines) + "\n")


class Satellite:
    """One satellite on both bands, defined exactly in NCO units.

    The E1 code position is G1(n) = g1 + r1 n in 2^-32 chip, counted from
    period 0, secondary index 0, chip 0. The E5a position is ten times that,
    and the carriers run at f1 and f1 * 115/154 cycles per tick.
    """

    def __init__(self, rng, slot, doppler_hz, start_chip_e1, cn0_db):
        self.slot = slot
        self.e1c = rng.integers(0, 2, E1_LEN).astype(np.uint8)
        self.e1b = rng.integers(0, 2, E1_LEN).astype(np.uint8)
        self.sec1 = rng.integers(0, 2, E1_SEC).astype(np.uint8)
        self.sec5p = rng.integers(0, 2, E5_SEC).astype(np.uint8)
        self.sec5d = rng.integers(0, 2, 20).astype(np.uint8)
        self.doppler = doppler_hz
        self.f1 = int(round(doppler_hz / FS * TWO32))
        self.f5 = int(round(doppler_hz * 115 / 154 / FS * TWO32))
        self.r1 = int(round((E1_NOMINAL * (1 + doppler_hz / 1575.42e6)) * TWO32))
        self.r5 = 10 * self.r1
        self.g1 = int(start_chip_e1 * TWO32)
        self.theta1 = int(rng.integers(0, TWO32))
        self.theta5 = int(rng.integers(0, TWO32))
        self.amp = np.sqrt(10 ** (cn0_db / 10) * 2 * 4.0 / FS)
        self.lfsr_set = 0
        self.masks = (0, 0)
        self.seeds = (1, 1, 1, 1)
        self.code5p = None
        self.code5d = None
        self.bits1 = rng.integers(0, 2, 4096).astype(np.uint8)
        self.bits5 = rng.integers(0, 2, 4096).astype(np.uint8)
        self.slip = None  # (band, tick, carrier step in cycles from that tick on)
        self.rays = []
        self.band_limit = True
        self.fade = None  # (first tick, last tick) without signal on both bands

    def e5_codes(self, rng, masks, lfsr_set):
        self.lfsr_set = lfsr_set
        self.masks = masks
        self.seeds = tuple(int(rng.integers(1, 1 << 14)) for _ in range(4))
        self.code5p = lfsr_code(self.seeds[0], self.seeds[1], *masks)
        self.code5d = lfsr_code(self.seeds[2], self.seeds[3], *masks)

    def position(self, band, tick):
        g = self.g1 + self.r1 * tick
        if band == 1:
            g = 10 * g
        return g

    def state(self, band, tick, code_offset=0):
        """NCO state (period, sec, chip, frac, carrier phase) at a tick."""
        length, nsec = (E1_LEN, E1_SEC) if band == 0 else (E5_LEN, E5_SEC)
        g = self.position(band, tick) + code_offset
        chips, frac = divmod(g, TWO32)
        epoch, chip = divmod(chips, length)
        period, sec = divmod(epoch, nsec)
        f, theta = (self.f1, self.theta1) if band == 0 else (self.f5, self.theta5)
        phase = (theta + f * tick) % TWO32
        return period, sec, chip, frac, phase

    def wave(self, band, t, delay_chips=0.0):
        """Unfiltered signal at ticks t (float), the code delay_chips of this band late."""
        length, nsec = (E1_LEN, E1_SEC) if band == 0 else (E5_LEN, E5_SEC)
        g = (float(self.g1) + float(self.r1) * t) / TWO32
        if band == 1:
            g = 10.0 * g
        g = g - delay_chips
        whole = np.floor(g)
        frac = g - whole
        chips = whole.astype(np.int64)
        epoch = chips // length
        chip = chips % length
        sec = epoch % nsec
        if band == 0:
            boc = np.where(frac < 0.5, 1.0, -1.0)
            pilot = (1 - 2.0 * self.e1c[chip]) * (1 - 2.0 * self.sec1[sec]) * boc
            data = (1 - 2.0 * self.e1b[chip]) * (1 - 2.0 * self.bits1[epoch % 4096]) * boc
            f, theta = self.f1, self.theta1
        else:
            pilot = (1 - 2.0 * self.code5p[chip]) * (1 - 2.0 * self.sec5p[sec])
            data = ((1 - 2.0 * self.code5d[chip]) * (1 - 2.0 * self.sec5d[epoch % 20])
                    * (1 - 2.0 * self.bits5[(epoch // 20) % 4096]))
            f, theta = self.f5, self.theta5
        phase = np.mod(float(theta) + float(f) * t, float(TWO32)) / TWO32
        if self.slip is not None and self.slip[0] == band:
            phase = phase + np.where(t >= self.slip[1], self.slip[2], 0.0)
        return np.exp(2j * np.pi * phase) * (pilot + 1j * data)

    def with_rays(self, band, t):
        x = self.wave(band, t)
        for ray in self.rays:
            delay = ray.delay * (1.0 if band == 0 else 10.0)
            x = x + ray.factor(band, t) * self.wave(band, t, delay)
        return x

    def samples(self, band, first, count):
        if not self.band_limit:
            x = self.with_rays(band, np.arange(first, first + count, dtype=np.float64))
        else:
            h = band_filter(band)
            x = np.empty(count, dtype=np.complex128)
            for start in range(0, count, FILTER_BLOCK):
                n = min(FILTER_BLOCK, count - start)
                span = n * OVERSAMPLE + 2 * FILTER_HALF
                t = first + start + (np.arange(span) - FILTER_HALF) / OVERSAMPLE
                wide = self.with_rays(band, t)
                size = 1 << int(np.ceil(np.log2(span + len(h))))
                y = np.fft.ifft(np.fft.fft(wide, size) * np.fft.fft(h, size))
                x[start:start + n] = y[2 * FILTER_HALF:2 * FILTER_HALF + n * OVERSAMPLE:OVERSAMPLE]
        amp = np.full(count, self.amp)
        if self.fade is not None:
            n = np.arange(first, first + count)
            amp = np.where((n >= self.fade[0]) & (n < self.fade[1]), 0.0, amp)
        return amp * x

    def memory(self, setup, e5_slot=None):
        words_c = pack_words(self.e1c)
        words_b = pack_words(self.e1b)
        for w in range(128):
            setup.add("mem", (self.slot << 8) | (0 << 7) | w, words_b[w])
            setup.add("mem", (self.slot << 8) | (1 << 7) | w, words_c[w])
        if e5_slot is None:
            for w, value in enumerate(pack_words(self.sec1)):
                setup.add("mem", 0x2000 | (self.slot << 3) | w, value)
        else:
            for w, value in enumerate(pack_words(self.sec5p)):
                setup.add("mem", 0x2000 | (e5_slot << 3) | w, value)
            for w, value in enumerate(pack_words(self.sec5d)):
                setup.add("mem", 0x2000 | (e5_slot << 3) | 4 | w, value)


def write_band(path, sats, band, ticks, sigma, rng, chunk=1 << 20, low=-7, pulses=None):
    """With pulses, a second file (name ending in _pulse) gets the same samples plus the pulses."""
    paths = [path] + ([path.replace(".bin", "_pulse.bin")] if pulses else [])
    files = [open(name, "wb") for name in paths]
    for first in range(0, ticks, chunk):
        count = min(chunk, ticks - first)
        x = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        for sat in sats:
            x = x + sat.samples(band, first, count)
        for k, f in enumerate(files):
            y = x + pulses.samples(first, count) if k else x
            i = np.clip(np.floor(y.real + 0.5), low, 7).astype(np.int64)
            q = np.clip(np.floor(y.imag + 0.5), low, 7).astype(np.int64)
            f.write((((i & 15) << 4) | (q & 15)).astype(np.uint8).tobytes())
    for f in files:
        f.close()


# Tap offsets in sixty-fourths of a chip, negative toward early: the standard set (VE, E, L, VL)
# and the multipath set (E, NE, NL, L) of each band
STANDARD_TAPS = ((-32, -16, 16, 32), (-64, -32, 32, 64))
MULTIPATH_TAPS = ((-6, -3, 3, 6), (-32, -16, 16, 32))
DLL_STANDARD, DLL_NARROW, DLL_DOUBLE_DELTA = 0, 1, 2

# Multipath flow: the ray (delay in E1 chips, amplitude, phase in cycles, fading in Hz), the
# windows in track before the multipath set and the E1 double-delta gain word. The word scales
# the ratio to the standard discriminator's 2 units per chip on E1, which kg_loop's table
# assumes: 4096 * 2 over the ratio's slope at zero on the band-limited function.
MP_RAY = (0.2, 0.5, 0.0, 0.0)
MP_ENTRY_WINDOWS = 4
MP_GAIN_E1_DD = 2194

# Code epochs by which the secondary index of the sync_snap start is ahead of the signal
SYNC_SNAP_EPOCHS = 8

# wrap_still: per channel the chip of the first start (code rate zero), and the code slot, chip
# and code rate (chips per tick) of the second start. Channel 2 changes code slot between the two
# starts, channel 5 starts again inside the code, and both starts of channel 7 lie more than two
# code lengths out.
WRAP_CASES = ((1, 4496, 1, 4403, 0.42), (2, 4496, 2, 4700, 0.47), (5, 4496, 1, 1234, 0.44),
              (6, 4092, 1, 5091, 0.49), (7, 12000, 1, 9000, 0.36))
WRAP_FIRST_ISSUE = 3000
WRAP_APPLY = 8600
WRAP_APPLY_STEP = 200
WRAP_SNAP_OFFSET = 64
WRAP_CN0 = 53.0


def pack_offsets(offsets):
    word = 0
    for k, o in enumerate(offsets):
        word |= (o & 0xFF) << (8 * k)
    return word


def chan_cfg(setup, chan, band, slot, lfsr_set=0, seeds=(0, 0, 0, 0), partner=0,
             offset=0, ti_target=0, sync_errors=3, coast=0, dll_mode=DLL_STANDARD,
             mp_taps=None, mp_entry=0, dll_gain=0):
    word0 = band | (slot << 8) | (lfsr_set << 16) | (partner << 24)
    word1 = seeds[0] | (seeds[1] << 16)
    word2 = seeds[2] | (seeds[3] << 16)
    word4 = E1_SEC if band == 0 else E5_SEC | (20 << 8)
    word3 = pack_offsets(STANDARD_TAPS[band])
    word4 |= (offset & 0xFFFF) << 16
    word5 = ti_target | (coast << 8) | (sync_errors << 24)
    word6 = pack_offsets(MULTIPATH_TAPS[band] if mp_taps is None else mp_taps)
    word7 = dll_mode | (mp_entry << 8) | ((dll_gain & 0xFFFF) << 16)
    for w, value in enumerate((word0, word1, word2, word3, word4, word5, word6, word7)):
        setup.add("cfg", chan * 8 + w, value)


def start_state(setup, chan, sat, band, tick, period_base, cycles, delta=0, code_offset=0):
    """Start at tick with the satellite's state of tick + delta, the code
    moved on by code_offset (2^-32 chip)."""
    period, sec, chip, frac, phase = sat.state(band, tick + delta, code_offset)
    rate_c = sat.r1 if band == 0 else sat.r5
    rate_f = sat.f1 if band == 0 else sat.f5
    fields = (cycles, phase, rate_f, frac, rate_c, chip | (sec << 16), period + period_base)
    for k, value in enumerate(fields):
        setup.add("start", chan * 8 + k, value)
    setup.add("start_tick", chan, tick)
    setup.add("delta", chan, delta)


def build(scenario, seed, ms=0.0):
    """Set-up lines and satellites of a scenario, drawn before any noise."""
    rng = np.random.default_rng(seed)
    setup = Setup()
    sats = []
    cw_name = scenario if scenario.startswith("cw_") else None
    if cw_name:
        scenario = "smoke"

    if scenario in ("smoke", "shipped", "rings", "burst"):
        # E5a satellite on code slot 3; channel 5 starts on it at a known state
        masks = maximal_masks(rng, 2)
        sat = Satellite(rng, slot=3, doppler_hz=1834.0,
                        start_chip_e1=float(rng.uniform(0, 102300)), cn0_db=50.0)
        sat.e5_codes(rng, tuple(masks), lfsr_set=3)
        sats.append(sat)
        sat.memory(setup, e5_slot=3)
        # A second code slot, loaded and read back only
        other = Satellite(rng, slot=17, doppler_hz=0.0, start_chip_e1=0.0, cn0_db=0.0)
        other.memory(setup)
        setup.add("mem", 0x2100 + 3, masks[0] | (masks[1] << 16))
        setup.add("mem", 0x2100 + 6, 0x2A01 | (0x3005 << 16))
        chan = 5
        chan_cfg(setup, chan, 1, 3, lfsr_set=3, seeds=sat.seeds, ti_target=0)
        start_tick = 48_000
        start_state(setup, chan, sat, 1, start_tick, period_base=0, cycles=-3 & 0xFFFFFFFF)
        setup.add("chan", 0, chan)
        default_ms = {"smoke": 38.0, "shipped": 3.5, "rings": 34.0, "burst": 5.0}[scenario]
        if scenario in ("rings", "burst"):
            # Seven more E5a channels on the same code for prompt traffic. For
            # the ring tests their epochs are staggered by 0.125 ms; in the
            # burst test all eight dump in the same tick.
            for extra in (0, 1, 2, 3, 4, 6, 7):
                delta = 3000 * (extra + 1) if scenario == "rings" else 0
                chan_cfg(setup, extra, 1, 3, lfsr_set=3, seeds=sat.seeds)
                start_state(setup, extra, sat, 1, start_tick, period_base=0, cycles=0,
                            delta=delta)
    elif scenario in ("latency", "latency_small", "corner_small", "pps_offset"):
        # Every channel of the configuration on one E5a signal with the same
        # start state, so all of them dump in the same tick every millisecond
        masks = maximal_masks(rng, 2)
        sat = Satellite(rng, slot=3, doppler_hz=0.0 if scenario == "corner_small" else 1834.0,
                        start_chip_e1=float(rng.uniform(0, 102300)), cn0_db=50.0)
        sat.e5_codes(rng, tuple(masks), lfsr_set=3)
        sats.append(sat)
        sat.memory(setup, e5_slot=3)
        setup.add("mem", 0x2100 + 3, masks[0] | (masks[1] << 16))
        start_tick = 36_000
        channels = 64 if scenario == "latency" else 8
        setup.add("channels", 0, channels)
        for chan in range(channels):
            chan_cfg(setup, chan, 1, 3, lfsr_set=3, seeds=sat.seeds, sync_errors=10)
            start_state(setup, chan, sat, 1, start_tick, period_base=0, cycles=0)
        # Snapshot on the apply tick of the fourth dump after the start
        period = E5_LEN * TWO32
        first_end = sat.position(1, start_tick) // period + 1
        dumps = [-(-((first_end + k) * period - sat.position(1, 0)) // sat.r5) for k in range(4)]
        setup.add("snap_tick", 0, dumps[3] + 2048)
        default_ms = 7.0
        if scenario == "pps_offset":
            # The PPS and GRID_EN sweep of the measurement test, about 0.3 ms a case
            default_ms = 44.0
        if scenario == "corner_small":
            # At zero Doppler the loop noise takes the carrier rate through
            # zero. Every channel is started again on the truth at the first
            # sample of an epoch, so the load meets the epoch crossing.
            period, sec, chip, frac, phase = sat.state(1, dumps[1])
            fields = (0, phase, sat.f5, frac, sat.r5, chip | (sec << 16), period)
            for k, value in enumerate(fields):
                setup.add("restart", k, value)
            setup.add("restart_tick", 0, dumps[1])
            default_ms = 20.0
    elif scenario in ("e2e", "e2e_short", "slip", "side_peak"):
        masks = maximal_masks(rng, 2)
        cn0 = {"e2e_short": 45.0, "side_peak": 40.0}.get(scenario, 48.0)
        sat = Satellite(rng, slot=9, doppler_hz=-2210.0,
                        start_chip_e1=float(rng.uniform(0, 102300)), cn0_db=cn0)
        sat.e5_codes(rng, tuple(masks), lfsr_set=2)
        sats.append(sat)
        sat.memory(setup)
        # E5a secondary codes live in code slot 10
        sat.memory(setup, e5_slot=10)
        setup.add("mem", 0x2100 + 2, masks[0] | (masks[1] << 16))
        target = {"slip": 7, "e2e_short": 1, "side_peak": 1}.get(scenario, 2)
        if scenario == "e2e_short":
            # Coast limits of 50 ms, ten sign errors for the 100-chip E5a match
            chan_cfg(setup, 2, 0, 9, ti_target=target, coast=5)
            for chan in (6, 7):
                chan_cfg(setup, chan, 1, 10, lfsr_set=2, seeds=sat.seeds, partner=2,
                         ti_target=target, sync_errors=10, coast=5)
            setup.add("pullin_ticks", 0, 100 * 24_000)
        else:
            chan_cfg(setup, 2, 0, 9, ti_target=target)
            for chan in (6, 7):
                chan_cfg(setup, chan, 1, 10, lfsr_set=2, seeds=sat.seeds, partner=2,
                         ti_target=target)
        if scenario == "e2e":
            # Both E5a channels reach track about 100 ms after their handovers.
            # At the 10 ms target a record waits for the window that covers
            # it and the one after, so 25 ms after that release none valid.
            setup.add("records_ticks", 0, 60 * 24_000)
        # Channel 6 is idle until its handover, channel 7 is started first
        setup.add("e1_chan", 0, 2)
        setup.add("e5_chan", 0, 6)
        setup.add("e5_active_chan", 0, 7)
        # Ticks at which the E1 secondary code wraps from index 24 to 0
        period = E1_LEN * E1_SEC * TWO32
        for k in range(1, 8):
            setup.add("sec_wrap", k - 1, -(-(((sat.g1 // period) + k) * period - sat.g1) // sat.r1))
        # Aided job centre: half-chip code phase at ticks that are multiples of 96,000
        _, _, chip, frac, _ = sat.state(0, 0)
        half = int(round(2 * (chip + frac / TWO32))) % 8184
        setup.add("acq_half", 0, half)
        setup.add("acq_rate", 0, sat.f1 & 0xFFFFFFFF)
        default_ms = {"e2e": 420.0, "e2e_short": 400.0, "side_peak": 200.0}.get(scenario)
        if scenario == "slip":
            # The E1 channel starts on the truth and syncs after 25 epochs,
            # near 108 ms. T_I then climbs two windows a step (4, 4, 12, 20,
            # 40, 60 and 80 ms), so the 100 ms windows start near 550 ms. The
            # carrier steps by 0.35 cycle in the middle of an epoch near
            # 575 ms, and the records it covers are released once the
            # window after the slipped one has closed, within 200 ms. The
            # slip is counted when its window closes, and the first snapshot
            # after that is released two windows later, so the run goes on
            # for 330 ms after the step.
            start_state(setup, 2, sat, 0, 48_000, period_base=0, cycles=0)
            near = 575 * 24_000
            since_epoch = (sat.position(0, near) % (E1_LEN * TWO32)) // sat.r1
            slip_tick = near - since_epoch + 48_000
            sat.slip = (0, slip_tick, 0.35)
            setup.add("slip_tick", 0, slip_tick)
            default_ms = slip_tick / 24_000 + 330.0
        if scenario == "side_peak":
            # Channels 2 and 3 start on the truth but with the code half a
            # chip ahead and behind, so their prompts sit on the two side
            # peaks of BOC(1,1). They sync near 108 ms, so the run goes on to
            # 200 ms for valid records after the slew to be released.
            chan_cfg(setup, 3, 0, 9, ti_target=target)
            for index, (chan, offset) in enumerate(((2, 1 << 31), (3, -(1 << 31)))):
                start_state(setup, chan, sat, 0, 48_000, period_base=0, cycles=0,
                            code_offset=offset)
                setup.add("side_chan", index, chan)
                setup.add("code_offset", chan, offset)
    elif scenario == "acq_cold":
        # E1 satellite at 40 dB-Hz near +4 kHz, its half-chip code phase at
        # tick 0 drawn inside the four cold batches of 32 lanes from c0
        batches, lanes = 4, 32
        first_cell = int(rng.integers(0, 8184))
        half = (first_cell + float(rng.uniform(0.0, batches * lanes))) % 8184
        period = int(rng.integers(0, E1_SEC))
        sat = Satellite(rng, slot=9, doppler_hz=4100.0,
                        start_chip_e1=period * E1_LEN + half / 2, cn0_db=40.0)
        sat.e5_codes(rng, tuple(maximal_masks(rng, 2)), lfsr_set=2)
        sats.append(sat)
        sat.memory(setup)
        chan_cfg(setup, 2, 0, 9)
        setup.add("e1_chan", 0, 2)
        setup.add("acq_c0", 0, first_cell)
        setup.add("acq_batches", 0, batches)
        setup.add("truth_g1", 0, sat.g1)
        setup.add("truth_r1", 0, sat.r1)
        setup.add("truth_f1", 0, sat.f1 & 0xFFFFFFFF)
        default_ms = 165.0
    elif scenario == "acq_cold_full":
        # E1 satellite at 40 dB-Hz and +4 kHz (on slot 14 of the 1 ms
        # dwells) for a cold search of the whole code at 256 lanes, 8 rounds
        # of 1 ms and a threshold of 4 times the map mean (about 1.4 % chance
        # of a false alarm over the search). Its cell is drawn inside the
        # last batch, and its code is placed on that cell, quarter chips
        # aligned with the decimated samples, at the middle of the last
        # search dwell (31.5 dwells after the submission, near tick 48,000)
        lanes, batches, rounds = 256, 32, 8
        first_cell = int(rng.integers(0, 8184))
        half = (first_cell + int(rng.integers(7950, 8176))) % 8184
        doppler = 4000.0
        dwell_ticks = (rounds * 4092 + 2 * lanes + 160) * 24_000 / 4092
        middle = 48_000 + 31.5 * dwell_ticks
        r1 = int(round((E1_NOMINAL * (1 + doppler / 1575.42e6)) * TWO32))
        drift = middle * (4 * r1 - 732_291_924) / TWO32
        period = int(rng.integers(0, E1_SEC))
        sat = Satellite(rng, slot=9, doppler_hz=doppler,
                        start_chip_e1=period * E1_LEN + (2 * half - drift) / 4, cn0_db=40.0)
        sat.e5_codes(rng, tuple(maximal_masks(rng, 2)), lfsr_set=2)
        sats.append(sat)
        sat.memory(setup)
        chan_cfg(setup, 2, 0, 9)
        setup.add("e1_chan", 0, 2)
        setup.add("acq_c0", 0, first_cell)
        setup.add("acq_batches", 0, 0)
        setup.add("acq_rounds", 0, rounds)
        setup.add("acq_mult", 0, 4 * 256)
        setup.add("truth_half", 0, half)
        setup.add("truth_g1", 0, sat.g1)
        setup.add("truth_r1", 0, sat.r1)
        setup.add("truth_f1", 0, sat.f1 & 0xFFFFFFFF)
        default_ms = (middle + 4 * dwell_ticks) / 24_000 + 10.0
    elif scenario in ("acq_queue", "acq_refuse"):
        # Noise only. E1 channel 2 and E5a channel 6 (partner 2) have codes
        # but no signal, so a started channel stays in pull-in
        masks = maximal_masks(rng, 2)
        sat = Satellite(rng, slot=9, doppler_hz=0.0,
                        start_chip_e1=float(rng.uniform(0, 102300)), cn0_db=0.0)
        sat.e5_codes(rng, tuple(masks), lfsr_set=2)
        sat.memory(setup)
        sat.memory(setup, e5_slot=10)
        setup.add("mem", 0x2100 + 2, masks[0] | (masks[1] << 16))
        chan_cfg(setup, 2, 0, 9)
        chan_cfg(setup, 6, 1, 10, lfsr_set=2, seeds=sat.seeds, partner=2)
        start_state(setup, 2, sat, 0, 48_000, period_base=0, cycles=0)
        start_state(setup, 6, sat, 1, 48_000, period_base=0, cycles=0)
        setup.add("e1_chan", 0, 2)
        setup.add("e5_chan", 0, 6)
        default_ms = {"acq_queue": 155.0, "acq_refuse": 24.0}[scenario]
    elif scenario == "reg_reserved":
        # Noise only, with an E1 code in slot 9 for one short aided search
        sat = Satellite(rng, slot=9, doppler_hz=0.0, start_chip_e1=0.0, cn0_db=0.0)
        sat.memory(setup)
        default_ms = 4.0
    elif scenario in ("dme", "dme_long"):
        # One satellite at 40 dB-Hz on both bands, an E1 and an E5a channel
        # started on the truth, DME-like pulse pairs in the _pulse files
        masks = maximal_masks(rng, 2)
        sat = Satellite(rng, slot=9, doppler_hz=-1210.0,
                        start_chip_e1=float(rng.uniform(0, 102300)), cn0_db=40.0)
        sat.e5_codes(rng, tuple(masks), lfsr_set=2)
        sats.append(sat)
        sat.memory(setup)
        sat.memory(setup, e5_slot=10)
        setup.add("mem", 0x2100 + 2, masks[0] | (masks[1] << 16))
        chan_cfg(setup, 2, 0, 9)
        chan_cfg(setup, 6, 1, 10, lfsr_set=2, seeds=sat.seeds)
        start_state(setup, 2, sat, 0, 48_000, period_base=0, cycles=0)
        start_state(setup, 6, sat, 1, 48_000, period_base=0, cycles=0)
        setup.add("chan", 0, 2)
        setup.add("chan", 1, 6)
        setup.add("runs", 0, 1 if scenario == "dme" else 3)
        default_ms = {"dme": 8.0, "dme_long": 100.0}[scenario]
    elif scenario == "sync_snap":
        # One E1 channel on the truth except its secondary index, eight code
        # epochs ahead, so that its secondary sync orders a slew of 32,736
        # chips. It syncs near 108 ms, and the test then needs the epoch 10 ms
        # after the sync and two 4 ms windows for its release.
        masks = maximal_masks(rng, 2)
        sat = Satellite(rng, slot=9, doppler_hz=-2210.0,
                        start_chip_e1=float(rng.uniform(0, 102300)), cn0_db=48.0)
        sat.e5_codes(rng, tuple(masks), lfsr_set=2)
        sats.append(sat)
        sat.memory(setup)
        chan_cfg(setup, 2, 0, 9, ti_target=0)
        offset = SYNC_SNAP_EPOCHS * E1_LEN * TWO32
        start_state(setup, 2, sat, 0, 48_000, period_base=0, cycles=0, code_offset=offset)
        setup.add("e1_chan", 0, 2)
        setup.add("code_offset", 2, offset)
        default_ms = 150.0
    elif scenario == "wrap_still":
        # E1 codes in slots 1 and 2. Every channel is started on slot 1 beyond the code at code
        # rate zero, so its run never carries and never dumps, and then started again 3,550 to
        # 4,200 ticks later. One satellite per channel sits exactly on its second run from the
        # run's first carry on (from its apply tick for the start inside the code). The second
        # runs go at about ten times the E1 chip rate to keep the test short, which the band
        # limit would mostly remove, so these signals skip it.
        codes = {slot: Satellite(rng, slot=slot, doppler_hz=0.0, start_chip_e1=0.0,
                                 cn0_db=WRAP_CN0) for slot in (1, 2)}
        for code in codes.values():
            code.memory(setup)
        setup.add("first_issue", 0, WRAP_FIRST_ISSUE)
        for k, (chan, chip1, slot2, chip2, rate2) in enumerate(WRAP_CASES):
            setup.add("chan", k, chan)
            chan_cfg(setup, chan, 0, 1)
            if slot2 != 1:
                setup.add("new_cfg0", chan, slot2 << 8)

            # First start: any carrier, code rate zero
            rate_f = int(round(float(rng.uniform(-3000.0, 3000.0)) / FS * TWO32))
            fields = (int(rng.integers(-50, 50)), int(rng.integers(0, TWO32)), rate_f,
                      int(rng.integers(0, TWO32)), 0, chip1 | (int(rng.integers(0, E1_SEC)) << 16),
                      int(rng.integers(1, 1000)))
            for j, value in enumerate(fields):
                setup.add("start", chan * 8 + j, value)

            # Second start and the satellite on it
            apply = WRAP_APPLY + WRAP_APPLY_STEP * k
            rate_f = int(round(float(rng.uniform(-3000.0, 3000.0)) / FS * TWO32))
            rate_c = int(rate2 * TWO32) + int(rng.integers(0, 1 << 20))
            frac, phase = int(rng.integers(0, TWO32)), int(rng.integers(0, TWO32))
            sec, period = int(rng.integers(0, E1_SEC)), int(rng.integers(1, 1000))
            fields = (int(rng.integers(-50, 50)), phase, rate_f, frac, rate_c, chip2 | (sec << 16),
                      period)
            for j, value in enumerate(fields):
                setup.add("restart", chan * 8 + j, value)
            setup.add("apply2", chan, apply)
            sat = copy.copy(codes[slot2])
            sat.rays, sat.fade, sat.band_limit = [], None, False
            position = ((period * E1_SEC + sec) * E1_LEN + min(chip2, E1_LEN - 1)) * TWO32 + frac
            sat.r1 = rate_c
            sat.g1 = position - rate_c * apply
            sat.f1 = rate_f
            sat.theta1 = (phase - rate_f * apply) % TWO32
            sats.append(sat)

        # Snapshots: one with every first run at rest, one before and one at each second apply,
        # one after the last first carry, three during the second runs, and a last one that
        # releases the others. Each comes from a PPS alignment at the smallest offset, because
        # an alignment before the previous epoch's request would replace that epoch.
        last = WRAP_APPLY + WRAP_APPLY_STEP * (len(WRAP_CASES) - 1)
        snaps = [6500, WRAP_APPLY - 100]
        snaps += [WRAP_APPLY + WRAP_APPLY_STEP * k for k in range(len(WRAP_CASES))]
        snaps += [last + 70, 15_000, 25_000, 35_000, 41_000]
        for k, tick in enumerate(snaps):
            setup.add("snap", k, tick)
        setup.add("snap_offset", 0, WRAP_SNAP_OFFSET)
        default_ms = 42_000 / 24_000
    elif scenario == "ho_snoop":
        # Seven E1 channels start on the truth and sync by about 104 ms, so each
        # can be the source of one handover whose host command ends its run.
        # Channel 7 is the E5a target of every handover.
        masks = maximal_masks(rng, 2)
        sat = Satellite(rng, slot=9, doppler_hz=-2210.0,
                        start_chip_e1=float(rng.uniform(0, 102300)), cn0_db=45.0)
        sat.e5_codes(rng, tuple(masks), lfsr_set=2)
        sats.append(sat)
        sat.memory(setup)
        sat.memory(setup, e5_slot=10)
        setup.add("mem", 0x2100 + 2, masks[0] | (masks[1] << 16))
        for chan in range(7):
            chan_cfg(setup, chan, 0, 9)
            start_state(setup, chan, sat, 0, 48_000, period_base=0, cycles=0)
        chan_cfg(setup, 7, 1, 10, lfsr_set=2, seeds=sat.seeds, partner=7)
        default_ms = 140.0
    elif scenario == "mp_flow":
        # One E1 satellite at 45 dB-Hz with a ray at half amplitude 0.2 chip late, in phase.
        # E1 channel 2 starts on the truth in double-delta mode and enters the multipath set in
        # track. E5a channel 6 is handed over from it in the standard mode.
        masks = maximal_masks(rng, 2)
        sat = Satellite(rng, slot=9, doppler_hz=-2210.0,
                        start_chip_e1=float(rng.uniform(0, 102300)), cn0_db=45.0)
        sat.e5_codes(rng, tuple(masks), lfsr_set=2)
        sat.rays.append(Ray(MP_RAY[0], MP_RAY[1], MP_RAY[2], MP_RAY[3]))
        sats.append(sat)
        sat.memory(setup)
        sat.memory(setup, e5_slot=10)
        setup.add("mem", 0x2100 + 2, masks[0] | (masks[1] << 16))
        chan_cfg(setup, 2, 0, 9, ti_target=3, coast=5, dll_mode=DLL_DOUBLE_DELTA,
                 mp_entry=MP_ENTRY_WINDOWS, dll_gain=MP_GAIN_E1_DD)
        chan_cfg(setup, 6, 1, 10, lfsr_set=2, seeds=sat.seeds, partner=2, ti_target=3,
                 sync_errors=10, coast=5)
        start_state(setup, 2, sat, 0, 48_000, period_base=0, cycles=0)
        setup.add("e1_chan", 0, 2)
        setup.add("e5_chan", 0, 6)
        default_ms = 650.0
    elif scenario == "code_commit":
        # Satellite A on code slot 9 fades out from 160 to 260 ms, long enough for E1 channel 2
        # to coast and drop to reacquisition. Satellite B on code slot 7 sits elsewhere in code
        # and Doppler, so a search with slot 7 at A's phase finds nothing.
        masks = maximal_masks(rng, 2)
        sat = Satellite(rng, slot=9, doppler_hz=-1210.0,
                        start_chip_e1=float(rng.uniform(0, 102300)), cn0_db=45.0)
        sat.e5_codes(rng, tuple(masks), lfsr_set=2)
        other = Satellite(rng, slot=7, doppler_hz=1530.0,
                          start_chip_e1=float(rng.uniform(0, 102300)), cn0_db=45.0)
        other.e5_codes(rng, tuple(masks), lfsr_set=2)
        sats += [sat, other]
        sat.memory(setup)
        other.memory(setup)
        sat.fade = (160 * 24_000, 260 * 24_000)
        chan_cfg(setup, 2, 0, 9, ti_target=1, coast=2)
        start_state(setup, 2, sat, 0, 48_000, period_base=0, cycles=0)
        setup.add("e1_chan", 0, 2)
        setup.add("new_slot", 0, 7)
        setup.add("fade", 0, sat.fade[0])
        setup.add("fade", 1, sat.fade[1])
        default_ms = 560.0
    else:
        raise SystemExit(f"unknown scenario {scenario}")

    if cw_name:
        default_ms = cw_tones.setup(setup, cw_name)
    ticks = int((ms if ms else default_ms) * 24_000)
    setup.add("ticks", 0, ticks)
    return setup, sats, ticks, rng


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ms", type=float, default=0.0)
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    setup, sats, ticks, rng = build(args.scenario, args.seed, args.ms)
    dme = args.scenario.startswith("dme")
    for band, name in ((0, "e1.bin"), (1, "e5a.bin")):
        if band == 1 and args.scenario.startswith("cw_"):
            cw_tones.write_band(os.path.join(args.outdir, name), sats, ticks, rng, args.scenario)
            continue
        extra = ()
        if args.scenario == "dme" and band == 1:
            # One pair centred on the E5a channel's third dump, so a blanking
            # burst straddles it
            period = E5_LEN * TWO32
            boundary = (sats[0].position(1, 48_000) // period + 3) * period
            extra = (-(-(boundary - sats[0].position(1, 0)) // sats[0].r5) / FS,)
        pulses = interference.DmePairs(args.seed, band, ticks, extra) if dme else None
        # The E1 sync and wrap scenarios leave E5a as noise alone
        band_sats = [] if args.scenario in ("sync_snap", "wrap_still") and band == 1 else sats
        write_band(os.path.join(args.outdir, name), band_sats, band, ticks, 2.0, rng,
                   low=-8 if dme else -7, pulses=pulses)
    setup.write(os.path.join(args.outdir, "setup.txt"))
    print(f"top_gen: {args.scenario}, {ticks} ticks, {len(setup.lines)} set-up lines")


if __name__ == "__main__":
    main()
