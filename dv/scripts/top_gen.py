#!/usr/bin/env python3
"""Sample streams and set-up files for the top-level tests."""
import argparse
import os

import numpy as np

import cw_tones

FS = 24_000_000
E1_LEN, E5_LEN = 4092, 10230
E1_SEC, E5_SEC = 25, 100
TWO32 = 1 << 32
E1_NOMINAL = 1.023e6 / FS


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

    def state(self, band, tick):
        """NCO state (period, sec, chip, frac, carrier phase) at a tick."""
        length, nsec = (E1_LEN, E1_SEC) if band == 0 else (E5_LEN, E5_SEC)
        g = self.position(band, tick)
        chips, frac = divmod(g, TWO32)
        epoch, chip = divmod(chips, length)
        period, sec = divmod(epoch, nsec)
        f, theta = (self.f1, self.theta1) if band == 0 else (self.f5, self.theta5)
        phase = (theta + f * tick) % TWO32
        return period, sec, chip, frac, phase

    def samples(self, band, first, count):
        n = np.arange(first, first + count, dtype=np.int64)
        length, nsec = (E1_LEN, E1_SEC) if band == 0 else (E5_LEN, E5_SEC)
        g = np.int64(self.g1) + np.int64(self.r1) * n
        if band == 1:
            g = g * 10
        chips = g >> 32
        frac = g & (TWO32 - 1)
        epoch = chips // length
        chip = chips % length
        sec = epoch % nsec
        if band == 0:
            boc = np.where(frac < (1 << 31), 1.0, -1.0)
            pilot = (1 - 2.0 * self.e1c[chip]) * (1 - 2.0 * self.sec1[sec]) * boc
            data = (1 - 2.0 * self.e1b[chip]) * (1 - 2.0 * self.bits1[epoch % 4096]) * boc
            f, theta = self.f1, self.theta1
        else:
            pilot = (1 - 2.0 * self.code5p[chip]) * (1 - 2.0 * self.sec5p[sec])
            data = ((1 - 2.0 * self.code5d[chip]) * (1 - 2.0 * self.sec5d[epoch % 20])
                    * (1 - 2.0 * self.bits5[(epoch // 20) % 4096]))
            f, theta = self.f5, self.theta5
        phase = ((np.int64(theta) + np.int64(f) * n) % TWO32) / TWO32
        amp = np.full(count, self.amp)
        if self.slip is not None and self.slip[0] == band:
            phase = phase + np.where(n >= self.slip[1], self.slip[2], 0.0)
        carrier = np.exp(2j * np.pi * phase)
        return amp * carrier * (pilot + 1j * data)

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


def write_band(path, sats, band, ticks, sigma, rng, chunk=1 << 20):
    with open(path, "wb") as f:
        for first in range(0, ticks, chunk):
            count = min(chunk, ticks - first)
            x = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
            for sat in sats:
                x = x + sat.samples(band, first, count)
            i = np.clip(np.floor(x.real + 0.5), -7, 7).astype(np.int64)
            q = np.clip(np.floor(x.imag + 0.5), -7, 7).astype(np.int64)
            f.write((((i & 15) << 4) | (q & 15)).astype(np.uint8).tobytes())


def chan_cfg(setup, chan, band, slot, lfsr_set=0, seeds=(0, 0, 0, 0), partner=0,
             offset=0, ti_target=0, sync_errors=3, coast=0):
    word0 = band | (slot << 8) | (lfsr_set << 16) | (partner << 24)
    word1 = seeds[0] | (seeds[1] << 16)
    word2 = seeds[2] | (seeds[3] << 16)
    if band == 0:
        offs = (8, 4, -4, -8)
        word4 = E1_SEC
    else:
        offs = (16, 8, -8, -16)
        word4 = E5_SEC | (20 << 8)
    word3 = 0
    for k, o in enumerate(offs):
        word3 |= (o & 0x3F) << (8 * k)
    word4 |= (offset & 0xFFFF) << 16
    word5 = ti_target | (coast << 8) | (sync_errors << 24)
    for w, value in enumerate((word0, word1, word2, word3, word4, word5)):
        setup.add("cfg", chan * 8 + w, value)


def start_state(setup, chan, sat, band, tick, period_base, cycles, delta=0):
    """Start at tick with the satellite's state of tick + delta."""
    period, sec, chip, frac, phase = sat.state(band, tick + delta)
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
    elif scenario in ("e2e", "slip"):
        masks = maximal_masks(rng, 2)
        sat = Satellite(rng, slot=9, doppler_hz=-2210.0,
                        start_chip_e1=float(rng.uniform(0, 102300)), cn0_db=48.0)
        sat.e5_codes(rng, tuple(masks), lfsr_set=2)
        sats.append(sat)
        sat.memory(setup)
        # E5a secondary codes live in code slot 10
        sat.memory(setup, e5_slot=10)
        setup.add("mem", 0x2100 + 2, masks[0] | (masks[1] << 16))
        target = 3 if scenario == "slip" else 2
        chan_cfg(setup, 2, 0, 9, ti_target=target)
        chan_cfg(setup, 6, 1, 10, lfsr_set=2, seeds=sat.seeds, partner=2, ti_target=target)
        setup.add("e1_chan", 0, 2)
        setup.add("e5_chan", 0, 6)
        # Aided job centre: half-chip code phase at ticks that are multiples of 96,000
        _, _, chip, frac, _ = sat.state(0, 0)
        half = int(round(2 * (chip + frac / TWO32))) % 8184
        setup.add("acq_half", 0, half)
        setup.add("acq_rate", 0, sat.f1 & 0xFFFFFFFF)
        default_ms = {"e2e": 160.0, "slip": 215.0}[scenario]
        if scenario == "slip":
            # The E1 channel starts on the truth, and its carrier steps by
            # 0.35 cycle once it runs at T_I = 20 ms
            start_state(setup, 2, sat, 0, 48_000, period_base=0, cycles=0)
            slip_tick = 150 * 24_000 + 7_000
            sat.slip = (0, slip_tick, 0.35)
            setup.add("slip_tick", 0, slip_tick)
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
    write_band(os.path.join(args.outdir, "e1.bin"), sats, 0, ticks, 2.0, rng)
    if args.scenario.startswith("cw_"):
        cw_tones.write_band(os.path.join(args.outdir, "e5a.bin"), sats, ticks, rng, args.scenario)
    else:
        write_band(os.path.join(args.outdir, "e5a.bin"), sats, 1, ticks, 2.0, rng)
    setup.write(os.path.join(args.outdir, "setup.txt"))
    print(f"top_gen: {args.scenario}, {ticks} ticks, {len(setup.lines)} set-up lines")


if __name__ == "__main__":
    main()
