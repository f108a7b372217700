"""Engine test cases, each rebuilt identically from its seed by the generator and the checker."""

import math

import numpy as np

from kg_codes import find_maximal_masks
from kg_scenario import Scenario
from kg_signal import Signal, blank_bursts, make_samples
from kg_types import (ApplyDelay, BAND_E1, BAND_E5A, CMD_LOAD, CMD_RATE, CMD_SLEW, SRC_LOAD,
                      SRC_LOCK, SRC_LOOP, TAP_SET_MULTIPATH, TAP_SET_STANDARD, code_length, code_of,
                      default_cfg)

E1_RATE = round(1.023e6 / 24e6 * 2**32)
E5_RATE = round(10.23e6 / 24e6 * 2**32)
HZ = 2**32 / 24e6


def nominal_rate(band):
    return E1_RATE if band == BAND_E1 else E5_RATE


class Builder:
    """Common set-up: random codes in every used code slot, LFSR tap sets, secondary codes."""

    def __init__(self, name, seed, num_ticks, tick_base=0):
        self.rng = np.random.default_rng(seed)
        self.sc = Scenario(name, num_ticks, tick_base=tick_base)
        self.gens = [0] * 8
        masks = find_maximal_masks(self.rng, 16)
        for index in range(8):
            self.sc.load_taps(0, index, masks[2 * index], masks[2 * index + 1])
        for slot in range(4):
            pilot = self.rng.integers(0, 2, 4092)
            data = self.rng.integers(0, 2, 4092)
            self.sc.load_e1(0, slot, True, pilot)
            self.sc.load_e1(0, slot, False, data)
            self.sc.load_sec(0, slot, False, self.rng.integers(0, 2, 100))
            self.sc.load_sec(0, slot, True, self.rng.integers(0, 2, 100))
        self.cfgs = [None] * 8
        self.signals = {BAND_E1: [], BAND_E5A: []}

    def channel(self, chan, band, code_slot, **fields):
        cfg = default_cfg(band, code_slot)
        if band == BAND_E5A:
            cfg["lfsr_set"] = int(self.rng.integers(0, 8))
            for key in ("seed_pilot_a", "seed_pilot_b", "seed_data_a", "seed_data_b"):
                cfg[key] = int(self.rng.integers(1, 1 << 14))
        cfg["partner"] = chan
        cfg.update(fields)
        self.cfgs[chan] = cfg
        self.sc.configure(0, chan, cfg)
        return cfg

    def commit(self, tick, chan, **fields):
        """A host commit of changed fields. Offsets reach a running slot only at a set change and
        code fields only at its next start or load."""
        cfg = dict(self.cfgs[chan])
        cfg.update(fields)
        self.cfgs[chan] = cfg
        self.sc.configure(tick, chan, cfg)
        return cfg

    def codes_of(self, chan):
        cfg = self.cfgs[chan]
        return self.sc.memory.chan_codes(cfg)

    def start(self, tick, chan, chip, frac=0, code_rate=None, carr_rate=0, carr=0, sec=0,
              period=0, apply_tick=None, code=None, waits=False):
        cfg = self.cfgs[chan]
        nco = {
            "carr_cycles": (carr >> 32) - ((1 << 32) if (carr >> 63) & 1 else 0),
            "carr_phase": carr & 0xFFFFFFFF,
            "carr_rate": int(carr_rate),
            "code_period": period,
            "code_sec": sec,
            "code_chip": chip,
            "code_frac": frac,
            "code_rate": int(code_rate if code_rate is not None else nominal_rate(cfg["band"])),
        }
        self.gens[chan] = (self.gens[chan] + 1) & 0xFF
        self.last_apply = tick + ApplyDelay if apply_tick is None else apply_tick
        cmd = self.sc.start(tick, chan, nco, code_of(cfg) if code is None else code,
                            None if apply_tick is None else self.sc.stamp(apply_tick))
        if waits:
            self.sc.prep_waits.append(cmd)
        return nco

    def stop(self, tick, chan, apply_tick=None):
        """Stop of an active channel, which retires its generation."""
        self.gens[chan] = (self.gens[chan] + 1) & 0xFF
        if apply_tick is None:
            return self.sc.stop(tick, chan)
        return self.sc.stop(tick, chan, apply_tick=apply_tick)

    def rate(self, tick, chan, apply_tick, carr_rate, code_rate, gen=None, port="loop"):
        return self.sc.command(tick, port, {
            "op": CMD_RATE, "src": SRC_LOOP, "chan": chan,
            "gen": self.gens[chan] if gen is None else gen,
            "apply_tick": self.sc.stamp(apply_tick), "carr_rate": int(carr_rate),
            "code_rate": int(code_rate)})

    def slew(self, tick, chan, apply_tick, carr_slew=0, code_slew=0, sec_slew=0, gen=None):
        return self.sc.command(tick, "lock", {
            "op": CMD_SLEW, "src": SRC_LOCK, "chan": chan,
            "gen": self.gens[chan] if gen is None else gen,
            "apply_tick": self.sc.stamp(apply_tick), "carr_slew": int(carr_slew),
            "code_slew": int(code_slew), "sec_slew": int(sec_slew)})

    def load(self, tick, chan, apply_tick, nco, port="acq", gen=None, counts=True, code=None,
             waits=False):
        if counts:
            self.gens[chan] = (self.gens[chan] + 1) & 0xFF
        cmd = self.sc.command(tick, port, {
            "op": CMD_LOAD, "src": SRC_LOAD, "chan": chan,
            "gen": (self.gens[chan] - 1) & 0xFF if gen is None else gen,
            "apply_tick": self.sc.stamp(apply_tick), "nco": dict(nco),
            "code": code_of(self.cfgs[chan]) if code is None else dict(code)})
        if waits:
            self.sc.prep_waits.append(cmd)
        return cmd

    def expect_run(self, tick, chan):
        """The run of the start or load just issued at tick must begin, so the first dump of its
        generation must be delivered."""
        self.sc.expected_runs.append((tick, chan, self.gens[chan]))

    def tap_set(self, tick, chan, tap_set, apply_tick, gen=None):
        return self.sc.tap_set(tick, chan, self.gens[chan] if gen is None else gen, tap_set,
                               self.sc.stamp(apply_tick))

    def signal(self, chan, chip, frac, code_rate, carr_rate, cn0):
        """A satellite aligned with the channel's last start at its apply tick."""
        cfg = self.cfgs[chan]
        pilot, data = self.codes_of(chan)
        back = self.last_apply * code_rate / 2**32
        self.signals[cfg["band"]].append(Signal(cfg["band"], pilot, data,
                                                chip + frac / 2**32 - back, code_rate, carr_rate,
                                                cn0, -self.last_apply * carr_rate / 2**32, 0.7))

    def samples(self, **kwargs):
        self.sc.samples = make_samples(self.rng, self.sc.num_ticks, self.signals[BAND_E1],
                                       self.signals[BAND_E5A], **kwargs)
        return self.sc


def epoch_end(chip, frac, code_rate, start_tick, band):
    """Tick of the first dump of a channel started at start_tick with the given state."""
    remaining = (code_length(band) << 32) - ((chip << 32) | frac)
    return start_tick + math.ceil(remaining / code_rate)


def case_random(seed):
    b = Builder("engine_random", seed, 260000, tick_base=(1 << 32) - 120000)
    rng = b.rng
    b.sc.backpressure(0, 60)
    bands = [BAND_E1, BAND_E1, BAND_E1, BAND_E5A, BAND_E1, BAND_E5A, BAND_E5A, BAND_E1]
    for chan, band in enumerate(bands):
        b.channel(chan, band, int(rng.integers(0, 4)))
        length = code_length(band)
        chip = int(rng.integers(0, length))
        frac = int(rng.integers(0, 1 << 32))
        code_rate = int(nominal_rate(band) * (1 + rng.uniform(-0.004, 0.004)))
        doppler = rng.uniform(300, 3000) * rng.choice([-1, 1])
        start_tick = 3000 + 37 * chan
        apply = start_tick + ApplyDelay
        b.start(start_tick, chan, chip, frac, code_rate, doppler * HZ, carr=int(rng.integers(0, 1 << 63)))
        b.signal(chan, chip, frac, code_rate, doppler * HZ, 48.0)
        # Doppler through zero in steps, with code-rate updates
        steps = 12
        for step in range(steps):
            issue = apply + 4000 + step * 18000 + int(rng.integers(0, 3000))
            if issue + ApplyDelay >= b.sc.num_ticks - 3000:
                break
            carr = -doppler * (2 * (step + 1) / steps - 1) * HZ
            b.rate(issue, chan, issue + ApplyDelay, carr,
                   code_rate + int(rng.integers(-20000, 20000)))
        for _ in range(4):
            issue = apply + int(rng.integers(1000, b.sc.num_ticks - apply - 4000))
            b.slew(issue, chan, issue + ApplyDelay, rng.integers(-(1 << 31), 1 << 31),
                   rng.integers(-(1 << 31), 1 << 31), 0)
    for snap in range(8):
        tick = 3000 + snap * 31000 + int(rng.integers(0, 1000))
        b.sc.snapshot(tick - 500, b.sc.stamp(tick))
    for _ in range(10):
        tick = int(rng.integers(3000, b.sc.num_ticks - 2000))
        b.sc.probe(tick - 300, int(rng.integers(0, 8)), b.sc.stamp(tick))
    return b.samples()


def case_taps_wrap(seed):
    b = Builder("engine_taps_wrap", seed, 200000)
    rng = b.rng
    b.sc.backpressure(0, 70)
    # Taps one chip either side, half and quarter chip late
    offsets = dict(off_ve=-64, off_e=16, off_l=32, off_vl=64)
    setups = [
        (BAND_E1, 31, 0.05), (BAND_E1, 4091, 0.043), (BAND_E1, 4060, 0.21), (BAND_E1, 95, 0.5),
        (BAND_E1, 4089, 0.7), (BAND_E5A, 10228, 0.43), (BAND_E5A, 10200, 0.9),
        (BAND_E1, 0, 0.33),
    ]
    for chan, (band, chip, speed) in enumerate(setups):
        b.channel(chan, band, chan % 4, **offsets)
        code_rate = int(speed * 2**32)
        # Start a little before the chosen chip so that the boundary is crossed after the start
        start_tick = 3000 + 11 * chan
        apply = start_tick + ApplyDelay
        frac = int(rng.integers(0, 1 << 32))
        doppler = rng.uniform(-2000, 2000) * HZ
        b.start(start_tick, chan, chip, frac, code_rate, doppler)
        b.signal(chan, chip, frac, code_rate, doppler, 50.0)
        # A slew back over the word boundary and the epoch wrap
        for _ in range(3):
            issue = apply + int(rng.integers(2000, b.sc.num_ticks - apply - 4000))
            b.slew(issue, chan, issue + ApplyDelay, 0, -int(rng.integers(1, 1 << 31)))
    for snap in range(5):
        tick = 5000 + snap * 38000
        b.sc.snapshot(tick - 200, tick)
    return b.samples()


def case_cmd_epoch(seed):
    """Commands whose apply tick is the first sample of an epoch or the last sample of one."""
    b = Builder("engine_cmd_epoch", seed, 150000)
    rng = b.rng
    b.sc.backpressure(0, 80)
    kinds = ["rate_first", "rate_last", "slew_first", "slew_last", "load_first", "rate_slew",
             "slew_back_wrap", "slew_fwd_wrap"]
    plan = []
    for chan, kind in enumerate(kinds):
        band = BAND_E5A if chan % 2 else BAND_E1
        b.channel(chan, band, chan % 4)
        length = code_length(band)
        code_rate = nominal_rate(band) + int(rng.integers(-50000, 50000))
        chip = length - int(rng.integers(200, 400))
        frac = int(rng.integers(0, 1 << 32))
        start_tick = 3000 + 3 * chan
        doppler = rng.uniform(-1500, 1500) * HZ
        b.start(start_tick, chan, chip, frac, code_rate, doppler)
        b.signal(chan, chip, frac, code_rate, doppler, 50.0)
        first_dump = epoch_end(chip, frac, code_rate, b.last_apply, band)
        plan.append((chan, kind, length, code_rate, doppler, first_dump))
    sc = b.samples()

    for chan, kind, length, code_rate, doppler, first_dump in plan:
        at = first_dump if kind.endswith("first") else first_dump - 1
        issue = at - ApplyDelay - int(rng.integers(100, 1500))
        new_rate = code_rate + int(rng.integers(-30000, 30000))
        if kind in ("rate_first", "rate_last"):
            b.rate(issue, chan, at, doppler + 200 * HZ, new_rate)
        if kind in ("slew_first", "slew_last"):
            b.slew(issue, chan, at, int(rng.integers(-(1 << 31), 1 << 31)),
                   int(rng.integers(-(1 << 31), 1 << 31)), 3)
        if kind == "rate_slew":
            b.rate(issue, chan, first_dump, doppler - 300 * HZ, new_rate)
            b.slew(issue + 7, chan, first_dump, 1 << 30, -(1 << 31), 1)
        if kind == "load_first":
            # A load and a rate in the tick of the epoch start: the load wins
            b.rate(issue, chan, first_dump, doppler + 900 * HZ, new_rate)
            nco = dict(carr_cycles=5, carr_phase=123456789, carr_rate=int(doppler),
                       code_period=2, code_sec=7, code_chip=length - 50, code_frac=1 << 31,
                       code_rate=code_rate)
            b.load(issue + 3, chan, first_dump, nco)
        if kind == "slew_back_wrap":
            # Just after the epoch start, back over the wrap: no dump of its own
            b.slew(issue, chan, first_dump + 1, 0, -(1 << 31))
        if kind == "slew_fwd_wrap":
            # On the last sample of the epoch, forward over the wrap
            b.slew(issue, chan, first_dump - 1, 0, (1 << 31) - 1)

    # A rate update on the first and on the last sample of a later epoch of every channel
    model = sc.run_model()
    for chan, kind, length, code_rate, doppler, first_dump in plan:
        ticks = [d["abs_tick"] for d in model.dumps if d["chan"] == chan]
        later = [t for t in ticks if t > first_dump + ApplyDelay + 2000]
        if len(later) < 2:
            continue
        gen = [d["gen"] for d in model.dumps if d["chan"] == chan][-1]
        b.rate(later[0] - ApplyDelay - 900, chan, later[0] - (chan % 2), doppler, code_rate,
               gen=gen)
        b.slew(later[1] - ApplyDelay - 300, chan, later[1], 1 << 29, 1 << 20,
               int(rng.choice([-63, -40, 40, 63])), gen=gen)
    for chan in range(8):
        sc.probe(20000 + 1000 * chan, chan, 30000 + 2000 * chan)
    return sc


def case_all_dump(seed):
    """Every channel dumps in the same tick, every epoch, under backpressure."""
    b = Builder("engine_all_dump", seed, 130000)
    rng = b.rng
    b.sc.backpressure(0, 30)
    chip = 10000
    frac = int(rng.integers(0, 1 << 32))
    apply = 6000
    for chan in range(8):
        b.channel(chan, BAND_E5A, chan % 4)
        doppler = rng.uniform(-3000, 3000) * HZ
        b.start(3000 + chan, chan, chip, frac, E5_RATE, doppler, apply_tick=apply)
        b.signal(chan, chip, frac, E5_RATE, doppler, 45.0)
    for snap in range(4):
        tick = 10000 + snap * 24000
        b.sc.snapshot(tick - 100, tick)
    return b.samples()


def case_blank(seed):
    b = Builder("engine_blank", seed, 245000)
    rng = b.rng
    b.sc.backpressure(0, 80)
    bands = [BAND_E1, BAND_E5A, BAND_E1, BAND_E5A, BAND_E1, BAND_E5A, BAND_E1, BAND_E5A]
    for chan, band in enumerate(bands):
        b.channel(chan, band, chan % 4)
        length = code_length(band)
        chip = int(rng.integers(0, length))
        frac = int(rng.integers(0, 1 << 32))
        doppler = rng.uniform(-2000, 2000) * HZ
        code_rate = nominal_rate(band)
        if chan == 7:
            # Nearly frozen code on a strong constant input: the sums must clamp
            code_rate = 1000
        b.start(3000 + chan, chan, chip, frac, code_rate, 0 if chan == 7 else doppler)
        b.signal(chan, chip, frac, code_rate, doppler, 45.0)
        if chan == 7:
            b.rate(213000, chan, 216000, 0, E5_RATE)
    sc = b.samples()
    e1_blank = blank_bursts(rng, sc.num_ticks, 15, 2000)
    e5_blank = blank_bursts(rng, sc.num_ticks, 15, 2000)
    # A burst straddling the E5a dumps of channel 1 and a long one over an E1 dump
    e5_blank[26000:29000] = 1
    e1_blank[95000:99000] = 1
    sc.samples["e1_blank"] = e1_blank
    sc.samples["e5a_blank"] = e5_blank
    # Full-scale constant input on E5a for the clamp
    sc.samples["e5a_i"][4000:215000] = 7
    sc.samples["e5a_q"][4000:215000] = 7
    for snap in range(4):
        tick = 20000 + snap * 45000
        b.sc.snapshot(tick - 100, tick)
    return sc


def case_restart(seed):
    """Stop and restart with a dump held in the slot, stale updates, acquisition loads."""
    b = Builder("engine_restart", seed, 150000)
    rng = b.rng
    b.sc.backpressure(0, 100)
    # Channels 4 to 7 end their epochs a few ticks before 0 to 3, so that with the collector
    # held they fill its queue and the later dumps wait in their holding registers.
    for chan in range(8):
        b.channel(chan, BAND_E5A, chan % 4)
        chip = 5000 + (5 if chan >= 4 else 0)
        frac = int(rng.integers(0, 1 << 32))
        doppler = 3000 * HZ
        b.start(3000 + chan, chan, chip, frac, E5_RATE, doppler)
        b.signal(chan, chip, frac, E5_RATE, doppler, 45.0)
    sc = b.samples()
    model = sc.run_model()
    ends = {c: [d["abs_tick"] for d in model.dumps if d["chan"] == c and d["abs_tick"] > 30000][0]
            for c in range(4)}
    hold = min(ends.values()) - 30
    release = max(ends.values()) + 700
    b.sc.backpressure(hold, 0)
    b.sc.backpressure(release, 100)
    old_gens = list(b.gens)
    for chan in range(4):
        # Stop while the channel's last dump is still held, then restart at -2 kHz
        stop_tick = ends[chan] + 40 + 13 * chan
        b.stop(stop_tick - ApplyDelay, chan, apply_tick=stop_tick)
        chip = int(rng.integers(0, 10230))
        b.start(stop_tick + 400 - ApplyDelay, chan, chip, 0, E5_RATE, -2000 * HZ,
                apply_tick=stop_tick + 400)
        # An update meant for the previous run arrives after the restart
        b.rate(stop_tick + 500, chan, stop_tick + 600 + ApplyDelay, 1000 * HZ, E5_RATE,
               gen=old_gens[chan])
    # Restart without a stop on channel 4 (a start on an active slot)
    b.start(50000, 4, 123, 0, E5_RATE, 500 * HZ)
    # Acquisition load with the current generation (applies) and a stale one (dropped)
    nco = dict(carr_cycles=-3, carr_phase=1 << 30, carr_rate=int(-700 * HZ), code_period=0,
               code_sec=0, code_chip=5000, code_frac=0, code_rate=E5_RATE)
    b.load(60000, 5, 60000 + ApplyDelay, nco)
    b.load(60000, 6, 60000 + ApplyDelay, nco, gen=(b.gens[6] + 5) & 0xFF, counts=False)
    b.load(70000, 7, 70000 + ApplyDelay, nco, port="handover")
    # A stop and a rate in one tick: the stop wins
    b.rate(90000, 6, 95000, 100 * HZ, E5_RATE)
    b.stop(90010, 6, apply_tick=95000)
    for snap in range(4):
        tick = 30000 + snap * 25000
        b.sc.snapshot(tick - 100, tick)
    b.sc.probe(100000, 3, 90000)  # a tick already passed
    # A load made for the run that the stop ended, a rate to a channel beyond the configuration
    # and an unknown operation: each is dropped with one stale-drop event
    b.load(100000, 6, 100000 + ApplyDelay, nco, port="handover", gen=(b.gens[6] - 1) & 0xFF,
           counts=False)
    b.rate(101000, 12, 101000 + ApplyDelay, 0, E5_RATE, gen=0)
    b.sc.command(102000, "host", {"op": 6, "src": 3, "chan": 1,
                                  "apply_tick": b.sc.stamp(102000 + ApplyDelay)})
    return sc


def case_reset(seed):
    """Reset in the middle of traffic, then a start presented in the first cycle after it."""
    b = Builder("engine_reset", seed, 110000)
    b.sc.reset_rules = True
    rng = b.rng
    b.sc.backpressure(0, 50)
    for chan in range(8):
        band = BAND_E5A if chan % 2 else BAND_E1
        b.channel(chan, band, chan % 4)
        length = code_length(band)
        chip = int(rng.integers(0, length))
        frac = int(rng.integers(0, 1 << 32))
        doppler = rng.uniform(-2000, 2000) * HZ
        b.start(3000 + chan, chan, chip, frac, nominal_rate(band), doppler)
        b.signal(chan, chip, frac, nominal_rate(band), doppler, 45.0)
    reset_tick = 50001
    b.rate(reset_tick - 5, 1, reset_tick + 1000, 0, E5_RATE)
    b.sc.snapshot(reset_tick - 20, reset_tick - 1)
    b.sc.reset(reset_tick, 17)
    # Issued while in reset, so they are presented from the first cycle after it
    b.gens = [0] * 8
    for index in range(8):
        b.sc.load_taps(reset_tick + 1, index, b.sc.memory.taps_a[index], b.sc.memory.taps_b[index])
    # E5a starts wait for the tap table, which the reset cleared
    for chan in range(8):
        band = b.cfgs[chan]["band"]
        chip = int(rng.integers(0, code_length(band)))
        issue = reset_tick + 1 if band == BAND_E1 else reset_tick + 100
        b.start(issue, chan, chip, 0, nominal_rate(band), 100 * HZ * chan)
    for snap in range(3):
        tick = 60000 + snap * 15000
        b.sc.snapshot(tick - 100, tick)
    return b.samples()


def case_host_burst(seed):
    """A host start issued in the tick that seven channels dump together, under backpressure:
    no late error and the start applies at its tick."""
    b = Builder("engine_host_burst", seed, 100000)
    rng = b.rng
    b.sc.backpressure(0, 25)
    chip = 9000
    apply = 6000
    for chan in range(7):
        b.channel(chan, BAND_E5A, chan % 4)
        doppler = rng.uniform(-3000, 3000) * HZ
        b.start(3000 + chan, chan, chip, 0, E5_RATE, doppler, apply_tick=apply)
        b.signal(chan, chip, 0, E5_RATE, doppler, 45.0)
    b.channel(7, BAND_E1, 1)
    burst = epoch_end(chip, 0, E5_RATE, apply, BAND_E5A) + 24000
    # Default apply tick (write tick + 2048) and an explicit one
    b.start(burst, 7, 77, 0, E1_RATE, 1234 * HZ)
    b.sc.snapshot(burst + 10, burst + ApplyDelay)
    b.stop(burst + 24000, 7, apply_tick=burst + 24000 + 3000)
    b.start(burst + 24000, 7, 3000, 0, E1_RATE, -800 * HZ, apply_tick=burst + 24000 + 3001)
    b.sc.snapshot(burst + 24000 + 10, burst + 24000 + 3001)
    for chan in range(7):
        b.rate(burst + 5, chan, burst + ApplyDelay, -100 * HZ * chan, E5_RATE + 1000 * chan)
    return b.samples()


def case_hold_valid(seed):
    """Every channel started alone, with sample_valid held for all four cycles of each tick.
    Each slot of each engine must run."""
    b = Builder("engine_hold_valid", seed, 60000)
    b.sc.sample_phase = -1
    b.sc.backpressure(0, 100)
    for chan in range(8):
        b.channel(chan, BAND_E5A, chan % 4)
        b.start(3000 + 3000 * chan, chan, 100 * chan, 0, E5_RATE, 100 * HZ * chan)
    b.sc.snapshot(29000, 30000)
    return b.samples()


def case_resume_midtick(seed):
    """sample_valid held for whole ticks and resumed in the middle of a tick after each reset,
    which the engine accepts in whatever phase a sample appears."""
    b = Builder("engine_resume_midtick", seed, 60000)
    b.sc.sample_phase = -1
    b.sc.resume_midtick = True
    b.sc.backpressure(0, 100)
    for chan in range(8):
        band = BAND_E5A if chan % 2 else BAND_E1
        b.channel(chan, band, chan % 4)
        b.start(3000 + chan, chan, 500 * chan, 0, nominal_rate(band), 200 * HZ * chan)
    b.sc.reset(20001, 6)
    b.gens = [0] * 8
    for index in range(8):
        b.sc.load_taps(20003, index, b.sc.memory.taps_a[index], b.sc.memory.taps_b[index])
    for chan in range(1, 8, 2):
        b.start(20100 + chan, chan, 77, 0, E5_RATE, -300 * HZ)
    b.sc.snapshot(40000, 41000)
    return b.samples()


def case_late(seed):
    """Commands that reach their slot after their apply tick: each applies at the next sample and
    counts one late-command event. Some are issued a few ticks late, some on the apply tick."""
    b = Builder("engine_late", seed, 80000)
    rng = b.rng
    b.sc.backpressure(0, 100)
    for chan in range(8):
        band = BAND_E5A if chan % 2 else BAND_E1
        b.channel(chan, band, chan % 4)
        chip = int(rng.integers(0, code_length(band)))
        doppler = rng.uniform(-2000, 2000) * HZ
        b.start(3000 + chan, chan, chip, 0, nominal_rate(band), doppler)
        b.signal(chan, chip, 0, nominal_rate(band), doppler, 45.0)
    for chan in range(8):
        base = 10000 + 4000 * chan
        rate = nominal_rate(b.cfgs[chan]["band"])
        b.rate(base, chan, base - 40, 300 * HZ, rate + 5000)
        b.slew(base + 500, chan, base + 500 - 1, 1 << 31, 1 << 28, 0)
        b.rate(base + 1000, chan, base + 1000, -300 * HZ, rate)
        b.rate(base + 1500, chan, base + 1500 - (1 << 20), 100 * HZ, rate - 7000)
    b.stop(60000, 5, apply_tick=59990)
    for snap in range(4):
        tick = 20000 + snap * 12000
        b.sc.snapshot(tick - 100, tick)
    return b.samples()


def case_fast_code(seed):
    """E1 channels at code rates up to 0.95 chip per tick, which the interface allows."""
    b = Builder("engine_fast_code", seed, 60000)
    rng = b.rng
    b.sc.backpressure(0, 100)
    offsets = dict(off_ve=-64, off_e=-16, off_l=16, off_vl=64)
    for chan, speed in enumerate([0.5, 0.74, 0.76, 0.8, 0.85, 0.9, 0.95, 0.6]):
        b.channel(chan, BAND_E1, chan % 4, **offsets)
        chip = int(rng.integers(0, 4092))
        rate = int(speed * 2**32)
        b.start(3000 + chan, chan, chip, 0, rate, 500 * HZ)
        b.signal(chan, chip, 0, rate, 500 * HZ, 50.0)
    return b.samples()


def case_cmd_mix(seed):
    """A random stream of every command kind on every channel: rates, slews, both in one tick,
    loads, a load meeting a rate, stop and restart, a stop meeting a rate, a pending command
    replaced by a newer one, and stale generations. The builder follows the generations by the
    meeting rules, so that the commands meant to apply carry the right one."""
    b = Builder("engine_cmd_mix", seed, 160000)
    rng = b.rng
    b.sc.backpressure(0, 50)
    end = b.sc.num_ticks - ApplyDelay - 4000
    for chan in range(8):
        band = BAND_E1 if chan in (0, 3, 5) else BAND_E5A
        b.channel(chan, band, int(rng.integers(0, 4)))
        length = code_length(band)
        # Fast code rates keep the epochs short, so that most stretches between loads dump.
        # A code slew (at most a quarter chip here) plus the rate must stay within one chip.
        rate = int(rng.uniform(0.3, 0.7) * 2**32)
        chip = int(rng.integers(0, length))
        doppler = rng.uniform(-3000, 3000) * HZ
        b.start(3000 + chan, chan, chip, int(rng.integers(0, 1 << 32)), rate, doppler)
        b.signal(chan, chip, 0, rate, doppler, 45.0)
        tick = 6000 + int(rng.integers(0, 500))
        while tick < end:
            apply = tick + ApplyDelay
            new_rate = rate + int(rng.integers(-4000000, 4000000))
            new_doppler = rng.uniform(-3000, 3000) * HZ
            action = rng.choice(["rate", "slew", "both", "load", "load_rate", "restart",
                                 "stop_rate", "replace", "stale"],
                                p=[0.4, 0.15, 0.1, 0.05, 0.04, 0.04, 0.04, 0.12, 0.06])
            step = int(rng.integers(300, 4000))
            if action in ("rate", "both"):
                b.rate(tick, chan, apply, new_doppler, new_rate)
            if action in ("slew", "both"):
                b.slew(tick + 3, chan, apply, int(rng.integers(-(1 << 31), 1 << 31)),
                       int(rng.integers(-(1 << 30), 1 << 30)), int(rng.integers(-30, 31)))
            if action in ("load", "load_rate"):
                if action == "load_rate":
                    b.rate(tick, chan, apply, new_doppler, new_rate)
                nco = dict(carr_cycles=int(rng.integers(-100, 100)),
                           carr_phase=int(rng.integers(0, 1 << 32)), carr_rate=int(new_doppler),
                           code_period=int(rng.integers(0, 5)),
                           code_sec=int(rng.integers(0, b.cfgs[chan]["sec_len_pilot"])),
                           code_chip=int(rng.integers(0, length)),
                           code_frac=int(rng.integers(0, 1 << 32)), code_rate=new_rate)
                b.load(tick + 5, chan, apply, nco, port=str(rng.choice(["acq", "handover"])))
                # Commands of the new generation only after the load has applied
                step = max(step, ApplyDelay + 100)
            if action in ("restart", "stop_rate"):
                # A stop clears every pending command, so the start follows once it has applied.
                # With stop_rate a rate meets the stop in its tick and is discarded.
                if action == "stop_rate":
                    b.rate(tick, chan, apply, new_doppler, new_rate)
                b.stop(tick + 2, chan, apply_tick=b.sc.stamp(apply))
                restart = apply + int(rng.integers(1, 600))
                b.start(restart, chan, int(rng.integers(0, length)), 0, new_rate, new_doppler)
                step = max(step, restart + ApplyDelay + 100 - tick)
            if action == "replace":
                # The later command lands first in time order and replaces the pending one
                b.rate(tick, chan, apply + 900, new_doppler + 500 * HZ, new_rate)
                b.rate(tick + 200, chan, apply + 400, new_doppler, new_rate)
                step = max(step, 1000)
            if action == "stale":
                b.rate(tick, chan, apply, new_doppler, new_rate, gen=(b.gens[chan] - 1) & 0xFF)
            tick += step
    for snap in range(10):
        tick = 8000 + snap * 15000 + int(rng.integers(0, 3000))
        b.sc.snapshot(tick - 300, b.sc.stamp(tick))
    for _ in range(12):
        tick = int(rng.integers(8000, b.sc.num_ticks - 2000))
        b.sc.probe(tick - 200, int(rng.integers(0, 8)), b.sc.stamp(tick))
    return b.samples()


def case_doppler_zero(seed):
    """Carrier rates stepped through zero by rate commands: from either side, onto exactly zero,
    and across it by one rate unit."""
    b = Builder("engine_doppler_zero", seed, 90000)
    rng = b.rng
    b.sc.backpressure(0, 40)
    for chan in range(8):
        band = BAND_E1 if chan % 2 == 0 else BAND_E5A
        b.channel(chan, band, chan % 4)
        length = code_length(band)
        # Fast code, so that every few rate steps end an epoch
        rate = int(rng.uniform(0.5, 0.9) * 2**32)
        chip = int(rng.integers(0, length))
        sign = 1 if chan < 4 else -1
        doppler = sign * rng.uniform(300, 900) * HZ
        b.start(3000 + chan, chan, chip, int(rng.integers(0, 1 << 32)), rate, doppler)
        b.signal(chan, chip, 0, rate, doppler, 45.0)
        steps = np.linspace(doppler, -doppler, 12)
        if chan % 4 == 1:
            steps = np.concatenate([steps[:6], [0.0, -sign, sign, 0.0], steps[6:]])
        if chan % 4 == 3:
            steps = np.concatenate([steps[:6], [sign, -sign], steps[6:]])
        tick = 7000 + 37 * chan
        for value in steps:
            b.rate(tick, chan, tick + ApplyDelay, int(round(value)), rate)
            tick += int(rng.integers(3000, 5000))
    for snap in range(3):
        tick = 20000 + snap * 25000
        b.sc.snapshot(tick - 300, b.sc.stamp(tick))
    return b.samples()


def case_cmd_meet(seed):
    """Commands of several kinds due on the same sample of one slot: a load and a slew, a stop
    and a load, a stop and a slew, a load with a rate and a slew, and all four kinds."""
    b = Builder("engine_cmd_meet", seed, 60000)
    rng = b.rng
    b.sc.backpressure(0, 30)
    meetings = [("load", "slew"), ("load", "slew"), ("stop", "load"), ("stop", "load"),
                ("stop", "slew"), ("stop", "slew"), ("load", "rate", "slew"),
                ("stop", "load", "rate", "slew")]
    for chan, kinds in enumerate(meetings):
        band = BAND_E1 if chan % 2 == 0 else BAND_E5A
        b.channel(chan, band, chan % 4)
        length = code_length(band)
        rate = int(rng.uniform(0.3, 0.7) * 2**32)
        chip = int(rng.integers(0, length))
        doppler = rng.uniform(-3000, 3000) * HZ
        b.start(3000 + chan, chan, chip, int(rng.integers(0, 1 << 32)), rate, doppler)
        b.signal(chan, chip, 0, rate, doppler, 45.0)
        # Rate and slew carry the generation before the load, so they are issued first
        tick = 12000 + 700 * chan
        apply = tick + ApplyDelay
        new_rate = rate + int(rng.integers(-4000000, 4000000))
        new_doppler = rng.uniform(-3000, 3000) * HZ
        if "rate" in kinds:
            b.rate(tick, chan, apply, new_doppler, new_rate)
        if "slew" in kinds:
            b.slew(tick + 3, chan, apply, int(rng.integers(-(1 << 31), 1 << 31)),
                   int(rng.integers(-(1 << 30), 1 << 30)), int(rng.integers(-30, 31)))
        if "load" in kinds:
            nco = dict(carr_cycles=int(rng.integers(-100, 100)),
                       carr_phase=int(rng.integers(0, 1 << 32)), carr_rate=int(new_doppler),
                       code_period=int(rng.integers(0, 5)),
                       code_sec=int(rng.integers(0, b.cfgs[chan]["sec_len_pilot"])),
                       code_chip=int(rng.integers(0, length)),
                       code_frac=int(rng.integers(0, 1 << 32)), code_rate=new_rate)
            b.load(tick + 5, chan, apply, nco)
        if "stop" in kinds:
            b.stop(tick + 7, chan, apply_tick=b.sc.stamp(apply))
    for snap in range(3):
        tick = 10000 + snap * 15000
        b.sc.snapshot(tick - 300, b.sc.stamp(tick))
    return b.samples()


def dump_ticks(model, chan):
    return [d["abs_tick"] for d in model.dumps if d["chan"] == chan]


def nco_state(rng, band, code_rate, carr_rate, chip=None):
    length = code_length(band)
    return dict(carr_cycles=int(rng.integers(-100, 100)), carr_phase=int(rng.integers(0, 1 << 32)),
                carr_rate=int(carr_rate), code_period=int(rng.integers(0, 5)), code_sec=0,
                code_chip=int(rng.integers(0, length)) if chip is None else chip,
                code_frac=int(rng.integers(0, 1 << 32)), code_rate=int(code_rate))


def case_tap_limit(seed):
    """Taps at the one-chip limit in both sets, near code word boundaries and the epoch wrap, with
    set changes and slews back over both. Channel 7 has offsets beyond the limit."""
    b = Builder("engine_tap_limit", seed, 200000)
    rng = b.rng
    b.sc.backpressure(0, 70)
    limit = dict(off_ve=-64, off_e=-64, off_l=64, off_vl=64, mp_off_e=64, mp_off_ne=-64,
                 mp_off_nl=64, mp_off_l=-64)
    beyond = dict(off_ve=-128, off_e=-65, off_l=65, off_vl=127, mp_off_e=-100, mp_off_ne=-65,
                  mp_off_nl=100, mp_off_l=127)
    setups = [
        (BAND_E1, 31, 0.1), (BAND_E1, 4091, 0.09), (BAND_E1, 4063, 0.21), (BAND_E1, 95, 0.5),
        (BAND_E5A, 10229, 0.43), (BAND_E5A, 10198, 0.9), (BAND_E1, 0, 0.33), (BAND_E5A, 1, 0.6),
    ]
    for chan, (band, chip, speed) in enumerate(setups):
        b.channel(chan, band, chan % 4, **(beyond if chan == 7 else limit))
        code_rate = int(speed * 2**32)
        start_tick = 3000 + 11 * chan
        frac = int(rng.integers(0, 1 << 32))
        doppler = rng.uniform(-2000, 2000) * HZ
        b.start(start_tick, chan, chip, frac, code_rate, doppler)
        b.signal(chan, chip, frac, code_rate, doppler, 50.0)
    sc = b.samples()
    model = sc.run_model()
    for chan in range(8):
        ticks = dump_ticks(model, chan)
        # Multipath set from the second epoch boundary, standard again from the fourth
        if len(ticks) >= 2:
            b.tap_set(ticks[0] + 100, chan, TAP_SET_MULTIPATH, max(ticks[1] - 2000, ticks[0] + 300))
        if len(ticks) >= 4:
            b.tap_set(ticks[2] + 500, chan, TAP_SET_STANDARD, ticks[3] - 1000)
        # Slews back over a word boundary and the epoch wrap, in either set
        apply = b.last_apply
        for _ in range(3):
            issue = apply + int(rng.integers(2000, sc.num_ticks - apply - 4000))
            if any(abs(issue + ApplyDelay - t) < 4 for t in ticks):
                continue
            b.slew(issue, chan, issue + ApplyDelay, 0, -int(rng.integers(1, 1 << 31)))
    for snap in range(5):
        tick = 5000 + snap * 38000
        sc.snapshot(tick - 200, tick)
    return sc


def case_nine_taps(seed):
    """All nine taps at distinct offsets in both sets, with a set change every few epochs."""
    b = Builder("engine_nine_taps", seed, 150000)
    rng = b.rng
    b.sc.backpressure(0, 60)
    for chan in range(8):
        band = BAND_E1 if chan % 2 == 0 else BAND_E5A
        offsets = sorted(rng.choice(np.arange(-60, 61), 10, replace=False))
        offsets = [int(o) for o in offsets if o != 0][:9]
        # Standard VE, E, NE, NL, L, VL and multipath E, L, all different and none at the prompt
        ve, e, mp_e, ne, nl, mp_l, late, vl = (offsets[0], offsets[1], offsets[2], offsets[3],
                                               offsets[5], offsets[6], offsets[7], offsets[8])
        b.channel(chan, band, chan % 4, off_ve=ve, off_e=e, off_l=late, off_vl=vl, mp_off_e=mp_e,
                  mp_off_ne=ne, mp_off_nl=nl, mp_off_l=mp_l)
        rate = int(rng.uniform(0.5, 0.9) * 2**32)
        chip = int(rng.integers(0, code_length(band)))
        doppler = rng.uniform(-2000, 2000) * HZ
        b.start(3000 + chan, chan, chip, int(rng.integers(0, 1 << 32)), rate, doppler)
        b.signal(chan, chip, 0, rate, doppler, 55.0)
    sc = b.samples()
    model = sc.run_model()
    for chan in range(8):
        ticks = dump_ticks(model, chan)
        tap_set = TAP_SET_MULTIPATH
        for index in range(1, len(ticks) - 1, 2):
            b.tap_set(ticks[index - 1] + 200, chan, tap_set, ticks[index] - int(rng.integers(1, 600)))
            tap_set ^= 1
    for snap in range(4):
        tick = 20000 + snap * 31000
        sc.snapshot(tick - 300, tick)

    # The seven pilot taps must read seven different sums, or a tap wired to the wrong offset
    # could pass unseen
    model = sc.run_model()
    pilot = (0, 1, 2, 3, 4, 7, 8)
    distinct = sum(1 for d in model.dumps if not d["first"]
                   and len({d["taps"][t]["i"] for t in pilot}) == len(pilot))
    later = sum(1 for d in model.dumps if not d["first"])
    if later == 0 or distinct < 0.9 * later:
        raise RuntimeError("engine_nine_taps: only %d of %d dumps have seven distinct pilot sums"
                           % (distinct, later))
    if not any(d["tap_set"] for d in model.dumps):
        raise RuntimeError("engine_nine_taps: no dump in the multipath set")
    return sc


def case_tapset_slew(seed):
    """Set changes meeting slews and rates: a slew on the first and on the last sample of the
    epoch that a set change starts, a slew back over the wrap just after it, a forward slew over
    the wrap before the apply tick (no boundary of its own), and a rate at the boundary."""
    b = Builder("engine_tapset_slew", seed, 150000)
    rng = b.rng
    b.sc.backpressure(0, 80)
    kinds = ["slew_first", "slew_last", "slew_back_wrap", "slew_fwd_wrap", "rate_first",
             "rate_slew_first", "slew_back_wrap_apply", "slew_first"]
    plan = []
    for chan, kind in enumerate(kinds):
        band = BAND_E5A if chan % 2 else BAND_E1
        b.channel(chan, band, chan % 4)
        code_rate = int(rng.uniform(0.4, 0.8) * 2**32)
        if kind.startswith("slew_back_wrap"):
            # Slow enough that half a chip back from the second sample crosses the wrap
            code_rate = int(0.2 * 2**32)
        chip = int(rng.integers(0, code_length(band)))
        frac = int(rng.integers(0, 1 << 32))
        doppler = rng.uniform(-1500, 1500) * HZ
        b.start(3000 + 3 * chan, chan, chip, frac, code_rate, doppler)
        b.signal(chan, chip, frac, code_rate, doppler, 50.0)
        plan.append((chan, kind, code_rate, doppler))
    sc = b.samples()
    model = sc.run_model()
    for chan, kind, code_rate, doppler in plan:
        ticks = dump_ticks(model, chan)
        boundary = ticks[1]
        issue = ticks[0] + 300
        if kind == "slew_back_wrap_apply":
            # Set change due just after the boundary and a slew back over the wrap at that
            # tick: the wrap that follows is the change's boundary
            b.tap_set(issue, chan, TAP_SET_MULTIPATH, boundary + 1)
            b.slew(issue + 5, chan, boundary + 1, 0, -(1 << 31))
            continue
        b.tap_set(issue, chan, TAP_SET_MULTIPATH, boundary - int(rng.integers(1, 800)))
        if kind == "slew_first":
            b.slew(issue + 5, chan, boundary, int(rng.integers(-(1 << 31), 1 << 31)),
                   int(rng.integers(-(1 << 30), 1 << 30)), 3)
        if kind == "slew_last":
            b.slew(issue + 5, chan, boundary - 1, int(rng.integers(-(1 << 31), 1 << 31)),
                   int(rng.integers(-(1 << 30), 1 << 30)), -2)
        if kind == "slew_back_wrap":
            b.slew(issue + 5, chan, boundary + 1, 0, -(1 << 31))
        if kind == "slew_fwd_wrap":
            # The slew crosses the wrap on the last sample before the boundary, so the epoch
            # runs on and the set changes at the next natural epoch end
            b.slew(issue + 5, chan, boundary - 1, 0, (1 << 31) - 1)
        if kind == "rate_first":
            b.rate(issue + 5, chan, boundary, doppler + 300 * HZ, code_rate + 20000)
        if kind == "rate_slew_first":
            b.rate(issue + 5, chan, boundary, doppler - 300 * HZ, code_rate - 20000)
            b.slew(issue + 9, chan, boundary, 1 << 30, 1 << 29, 1)
        # Back to the standard set two epochs on
        if len(ticks) >= 5:
            b.tap_set(ticks[3] + 300, chan, TAP_SET_STANDARD, ticks[4] - 300)
    for chan in range(8):
        sc.probe(20000 + 1000 * chan, chan, 30000 + 2000 * chan)
    return sc


def case_tapset_meet(seed):
    """Set changes meeting loads and stops on one slot: a pending change cleared by a load, a load
    on the boundary sample, a load and a stop and restart in the multipath set, a stop with a
    change pending and a stop on the boundary sample. Also a late change, a replaced one, and
    stale ones (old generation, inactive slot)."""
    b = Builder("engine_tapset_meet", seed, 130000)
    rng = b.rng
    b.sc.backpressure(0, 60)
    rates = []
    for chan in range(8):
        band = BAND_E1 if chan in (0, 2, 4, 6) else BAND_E5A
        b.channel(chan, band, chan % 4)
        code_rate = int(rng.uniform(0.5, 0.9) * 2**32)
        chip = int(rng.integers(0, code_length(band)))
        doppler = rng.uniform(-2000, 2000) * HZ
        b.start(3000 + chan, chan, chip, int(rng.integers(0, 1 << 32)), code_rate, doppler)
        b.signal(chan, chip, 0, code_rate, doppler, 50.0)
        rates.append((band, code_rate, doppler))
    sc = b.samples()
    model = sc.run_model()
    ticks = {chan: dump_ticks(model, chan) for chan in range(8)}

    # 0: pending change cleared by a load that applies before its boundary
    t = ticks[0]
    b.tap_set(t[0] + 200, 0, TAP_SET_MULTIPATH, t[2] - 500)
    b.load(t[0] + 400, 0, t[1] + 700, nco_state(rng, BAND_E1, rates[0][1], rates[0][2]))

    # 1: load on the boundary sample of a due change: the load wins
    t = ticks[1]
    b.tap_set(t[0] + 200, 1, TAP_SET_MULTIPATH, t[1] - 300)
    b.load(t[0] + 400, 1, t[1], nco_state(rng, BAND_E5A, rates[1][1], rates[1][2]))

    # 2: in the multipath set, then an acquisition load and a change of the new generation
    t = ticks[2]
    b.tap_set(t[0] + 200, 2, TAP_SET_MULTIPATH, t[1] - 300)
    b.load(t[1] + 400, 2, t[2] + 900, nco_state(rng, BAND_E1, rates[2][1], rates[2][2]),
           port="handover")
    b.tap_set(t[2] + 900 + 100, 2, TAP_SET_MULTIPATH, t[2] + 4000)

    # 3: in the multipath set, stopped and restarted by the host
    t = ticks[3]
    b.tap_set(t[0] + 200, 3, TAP_SET_MULTIPATH, t[1] - 300)
    # A stop clears every pending command, so the restart is issued once it has applied
    b.stop(t[1] + 400, 3, apply_tick=t[2] + 500)
    b.start(t[2] + 600, 3, 77, 0, rates[3][1], rates[3][2])

    # 4: a stop while a change waits, then a restart: the change never applies
    t = ticks[4]
    b.tap_set(t[0] + 200, 4, TAP_SET_MULTIPATH, t[2] - 300)
    b.stop(t[0] + 300, 4, apply_tick=t[1] + 500)
    b.start(t[1] + 600, 4, 1000, 0, rates[4][1], rates[4][2])

    # 5: a stop on the boundary sample of a due change, and a change to the stopped slot
    t = ticks[5]
    b.tap_set(t[0] + 200, 5, TAP_SET_MULTIPATH, t[1] - 300)
    old_gen = b.gens[5]
    b.stop(t[0] + 300, 5, apply_tick=t[1])
    b.tap_set(t[1] + 300, 5, TAP_SET_MULTIPATH, t[1] + 2000, gen=old_gen)
    b.start(t[1] + 1000, 5, 500, 0, rates[5][1], rates[5][2])

    # 6: a late change applies at the next boundary, a second one replaces a pending one
    t = ticks[6]
    b.tap_set(t[0] + 500, 6, TAP_SET_MULTIPATH, t[0] + 100)
    b.tap_set(t[1] + 200, 6, TAP_SET_STANDARD, t[2] - 300)
    b.tap_set(t[1] + 400, 6, TAP_SET_STANDARD, t[3] - 300)

    # 7: a change of the previous generation after a load is dropped
    t = ticks[7]
    old_gen = b.gens[7]
    b.load(t[0] + 200, 7, t[0] + 2500, nco_state(rng, BAND_E5A, rates[7][1], rates[7][2]))
    b.tap_set(t[0] + 3000, 7, TAP_SET_MULTIPATH, t[0] + 5000, gen=old_gen)
    for snap in range(4):
        tick = 15000 + snap * 28000
        sc.snapshot(tick - 300, tick)
    for chan in range(8):
        sc.probe(ticks[chan][1] - 500, chan, ticks[chan][1])
    return sc


def case_code_commit(seed):
    """Commits that change the code of running channels: an E1 code slot and an E5a LFSR set and
    seeds, and new offsets without a set change. The dumps keep the old code and offsets until
    the next load, which installs the code it carries."""
    b = Builder("engine_code_commit", seed, 160000)
    rng = b.rng
    b.sc.backpressure(0, 80)
    satellites = {}
    for chan in range(8):
        band = BAND_E1 if chan < 4 else BAND_E5A
        b.channel(chan, band, chan % 4)
        chip = int(rng.integers(0, code_length(band)))
        frac = int(rng.integers(0, 1 << 32))
        # Fast code for short epochs
        code_rate = int(rng.uniform(0.4, 0.6) * 2**32)
        doppler = rng.uniform(-2000, 2000) * HZ
        b.start(3000 + chan, chan, chip, frac, code_rate, doppler)
        if chan in (0, 4):
            b.signal(chan, chip, frac, code_rate, doppler, 52.0)
        satellites[chan] = (chip, frac, code_rate, doppler)

    # The new codes of channels 0 and 4, and a satellite on each, found by the later load
    load_tick = 90000
    new_e1 = dict(code_slot=(b.cfgs[0]["code_slot"] + 2) % 4)
    new_e5 = dict(lfsr_set=(b.cfgs[4]["lfsr_set"] + 3) % 8,
                  seed_pilot_a=int(rng.integers(1, 1 << 14)), seed_pilot_b=int(rng.integers(1, 1 << 14)),
                  seed_data_a=int(rng.integers(1, 1 << 14)), seed_data_b=int(rng.integers(1, 1 << 14)))
    loads = {}
    for chan, fields in ((0, new_e1), (4, new_e5)):
        cfg = b.commit(30000 + chan, chan, **fields)
        band = cfg["band"]
        chip = int(rng.integers(0, code_length(band)))
        code_rate = int(rng.uniform(0.4, 0.6) * 2**32)
        doppler = rng.uniform(-2000, 2000) * HZ
        pilot, data = b.sc.memory.chan_codes(cfg)
        apply = load_tick + ApplyDelay
        b.signals[band].append(Signal(band, pilot, data, chip - apply * code_rate / 2**32,
                                      code_rate, doppler, 52.0, -apply * doppler / 2**32, 0.7))
        nco = dict(carr_cycles=0, carr_phase=0, carr_rate=int(doppler), code_period=0,
                   code_sec=0, code_chip=chip, code_frac=0, code_rate=code_rate)
        loads[chan] = (nco, apply)
    # New offsets committed on 1 and 5 without a set change, and a set change on 2 after a commit
    b.commit(40001, 1, off_e=-20, off_l=20)
    b.commit(40005, 5, off_e=-40, off_l=40, mp_off_ne=-9, mp_off_nl=9)
    b.commit(40002, 2, mp_off_e=-10, mp_off_ne=-5, mp_off_nl=5, mp_off_l=10)
    sc = b.samples()
    model = sc.run_model()
    t = dump_ticks(model, 2)
    later = [x for x in t if x > 41000]
    b.tap_set(later[0] + 300, 2, TAP_SET_MULTIPATH, later[1] - 300)
    b.load(load_tick, 0, loads[0][1], loads[0][0])
    b.load(load_tick + 7, 4, loads[4][1], loads[4][0], port="handover")
    # A host restart of channel 1 takes its new offsets
    b.start(load_tick + 20, 1, 200, 0, int(0.5 * 2**32), 0)
    for snap in range(6):
        tick = 20000 + snap * 25000
        sc.snapshot(tick - 300, tick)

    # Each run must correlate with its own satellite, or the test would not tell the codes apart
    model = sc.run_model()
    for chan in (0, 4):
        def ratio(dumps):
            prompt = np.mean([d["taps"][2]["i"] ** 2 + d["taps"][2]["q"] ** 2 for d in dumps])
            noise = np.mean([d["taps"][6]["i"] ** 2 + d["taps"][6]["q"] ** 2 for d in dumps])
            return prompt / max(noise, 1.0)
        before = [d for d in model.dumps if d["chan"] == chan and 32000 < d["abs_tick"] < load_tick
                  and not d["first"]]
        after = [d for d in model.dumps if d["chan"] == chan and d["abs_tick"] > loads[chan][1]
                 and not d["first"]]
        if not before or not after or ratio(before) < 10 or ratio(after) < 10:
            raise RuntimeError("engine_code_commit: channel %d does not correlate with its code "
                               "before and after the load" % chan)
    return sc


def stretch_frac(samples, code_rate):
    """Code fraction from which the next carry comes in the advance of the given sample (0 for
    the first), so a start at a chip beyond the code reads it for samples + 1 samples."""
    return (1 << 32) - (samples + 1) * code_rate + code_rate // 2


def case_chip_beyond(seed):
    """Starts and loads at a chip index at or above the code length: each reads chip K mod L,
    with its neighbours through the modulo, until the next carry ends the epoch. A rate
    command then speeds the code up so that later epochs are short."""
    b = Builder("engine_chip_beyond", seed, 150000)
    rng = b.rng
    b.sc.backpressure(0, 70)
    # (band, chip, samples before the carry, start or load)
    setups = [
        (BAND_E5A, 10806, 2, "start"), (BAND_E5A, 16383, 60, "start"),
        (BAND_E1, 4092, 40, "start"), (BAND_E5A, 10230, 1, "start"),
        (BAND_E1, 16383, 90, "start"), (BAND_E1, 12276, 25, "start"),
        (BAND_E5A, 15345, 70, "acq"), (BAND_E1, 8183, 50, "handover"),
    ]
    stretches = []
    for chan, (band, chip, samples, how) in enumerate(setups):
        b.channel(chan, band, chan % 4)
        fast = int(rng.uniform(0.5, 0.8) * 2**32)
        slow = int(rng.uniform(0.6, 0.9) * 2**32 / (samples + 1))
        doppler = rng.uniform(-2000, 2000) * HZ
        issue = 3000 + 5 * chan
        apply = issue + ApplyDelay
        frac = stretch_frac(samples, slow)
        if how == "start":
            b.start(issue, chan, chip, frac, slow, doppler)
        else:
            # An idle channel of generation 0 taken by a load
            b.load(issue, chan, apply, dict(carr_cycles=3, carr_phase=int(rng.integers(0, 1 << 32)),
                                            carr_rate=int(doppler), code_period=0, code_sec=0,
                                            code_chip=chip, code_frac=frac, code_rate=slow),
                   port=how)
        b.last_apply = apply
        b.signal(chan, chip % code_length(band), frac, slow, doppler, 50.0)
        stretches.append((apply, apply + samples + 1))
        b.rate(apply + samples + 200, chan, apply + samples + 200 + ApplyDelay, doppler, fast)

        # A restart at another chip beyond the code, by a start or a load over the running channel
        length = code_length(band)
        again = 60000 + 9000 * (chan % 4) + 700 * chan
        chip = int(rng.integers(length, 1 << 14))
        samples = int(rng.integers(0, 80))
        slow = int(rng.uniform(0.6, 0.9) * 2**32 / (samples + 1))
        frac = stretch_frac(samples, slow)
        if chan % 2:
            b.load(again, chan, again + ApplyDelay,
                   dict(carr_cycles=-7, carr_phase=int(rng.integers(0, 1 << 32)), carr_rate=int(doppler),
                        code_period=1, code_sec=3, code_chip=chip, code_frac=frac, code_rate=slow),
                   port="acq")
        else:
            b.start(again, chan, chip, frac, slow, doppler, sec=5, period=2)
        stretches.append((again + ApplyDelay, again + ApplyDelay + samples + 1))
        b.rate(again + ApplyDelay + samples + 200, chan, again + 2 * ApplyDelay + samples + 200,
               doppler, fast)
    sc = b.samples()

    # The state shown by a probe or snapshot while a chip beyond the code is held is not yet
    # settled by the specification, so none is taken there
    def clear(tick):
        return all(not (first - 2 <= tick <= last + 2) for first, last in stretches)

    for tick in (20000, 45000, 80000, 110000, 140000):
        while not clear(tick):
            tick += 7
        sc.snapshot(tick - 300, tick)
    for chan in range(8):
        tick = 30000 + 3000 * chan
        while not clear(tick):
            tick += 7
        sc.probe(tick - 200, chan, tick)
    return sc


def case_sec_beyond(seed):
    """Starts and loads at a secondary index at or above the pilot secondary length: the first
    dump carries that index and its chip, then the index returns to 0 with the period count
    incremented and counts on."""
    b = Builder("engine_sec_beyond", seed, 120000)
    rng = b.rng
    b.sc.backpressure(0, 70)
    # (band, secondary length, index, start or load)
    setups = [
        (BAND_E1, 25, 52, "start"), (BAND_E1, 25, 65, "start"), (BAND_E1, 25, 25, "start"),
        (BAND_E5A, 100, 127, "start"), (BAND_E1, 4, 11, "acq"), (BAND_E5A, 7, 20, "start"),
        (BAND_E1, 25, 100, "handover"), (BAND_E5A, 3, 8, "start"),
    ]
    for chan, (band, sec_len, sec, how) in enumerate(setups):
        b.channel(chan, band, chan % 4, sec_len_pilot=sec_len)
        length = code_length(band)
        rate = int(rng.uniform(0.6, 0.9) * 2**32)
        chip = int(rng.integers(0, length))
        frac = int(rng.integers(0, 1 << 32))
        doppler = rng.uniform(-2000, 2000) * HZ
        issue = 3000 + 5 * chan
        if how == "start":
            b.start(issue, chan, chip, frac, rate, doppler, sec=sec, period=9)
        else:
            b.load(issue, chan, issue + ApplyDelay,
                   dict(carr_cycles=0, carr_phase=0, carr_rate=int(doppler), code_period=9,
                        code_sec=sec, code_chip=chip, code_frac=frac, code_rate=rate), port=how)
        b.last_apply = issue + ApplyDelay
        b.signal(chan, chip, frac, rate, doppler, 50.0)
        # A probe during the first epoch shows the loaded index
        first = epoch_end(chip, frac, rate, issue + ApplyDelay, band)
        b.sc.probe(issue + 100, chan, (issue + ApplyDelay + first) // 2)

        # A load over the running channel at another index beyond the length
        again = 50000 + 3000 * chan
        sec = int(rng.integers(sec_len, 128))
        chip = int(rng.integers(0, length))
        b.load(again, chan, again + ApplyDelay,
               dict(carr_cycles=0, carr_phase=0, carr_rate=int(doppler), code_period=0xFFFF,
                    code_sec=sec, code_chip=chip, code_frac=0, code_rate=rate), port="acq")
    for snap in range(4):
        tick = 20000 + snap * 25000
        b.sc.snapshot(tick - 300, tick)
    return b.samples()


def case_late_prep(seed):
    """Starts and loads whose apply tick lies just under 2^31 ticks in the past when they land,
    and that wait for their preparation: each applies once prepared and counts one late-command
    event. Also a tap-set command landing as late, which takes the next epoch boundary, late
    rates and slews, and an on-time load whose preparation outlasts its apply tick. The
    stamps wrap through zero during the run."""
    b = Builder("engine_late_prep", seed, 110000, tick_base=(1 << 32) - 40000)
    rng = b.rng
    b.sc.backpressure(0, 70)
    past = (1 << 31) + 40
    bands = [BAND_E1, BAND_E5A, BAND_E1, BAND_E5A, BAND_E1, BAND_E5A, BAND_E5A, BAND_E5A]
    rates = []
    for chan, band in enumerate(bands):
        b.channel(chan, band, chan % 4)
        rates.append(int(rng.uniform(0.5, 0.8) * 2**32))
    # Running channels: 2 and 4 (E1), 5 and 6 (E5a)
    for chan in (2, 4, 5, 6):
        chip = int(rng.integers(0, code_length(bands[chan])))
        doppler = rng.uniform(-2000, 2000) * HZ
        b.start(3000 + chan, chan, chip, 0, rates[chan], doppler)
        b.signal(chan, chip, 0, rates[chan], doppler, 50.0)

    def nco(chan, chip):
        return dict(carr_cycles=int(rng.integers(-100, 100)), carr_phase=int(rng.integers(0, 1 << 32)),
                    carr_rate=int(rng.uniform(-2000, 2000) * HZ), code_period=3, code_sec=1,
                    code_chip=chip, code_frac=int(rng.integers(0, 1 << 32)), code_rate=rates[chan])

    # Host start of an idle E5a channel, the case of the specification's 89 s limit
    b.start(20000, 1, int(rng.integers(9000, 10201)), int(rng.integers(0, 1 << 32)), rates[1],
            300 * HZ, apply_tick=20000 + past, waits=True)
    # Acquisition load of an idle E5a channel of generation 0
    b.load(22000, 3, 22000 + past, nco(3, int(rng.integers(9000, 10201))), waits=True)
    # Handover load over a running E5a channel and a host start of an idle one in the same
    # engine, so that one seek waits behind the other
    b.load(24000, 5, 24000 + past, nco(5, int(rng.integers(9000, 10201))), port="handover",
           waits=True)
    b.start(24000, 7, int(rng.integers(9000, 10201)), 0, rates[7], -500 * HZ,
            apply_tick=24000 + past, waits=True)
    # Host start of an idle E1 channel, late by a few ticks less than 2^31
    b.start(26000, 0, int(rng.integers(0, 4092)), 0, rates[0], 700 * HZ,
            apply_tick=26000 + (1 << 31) + 4, waits=True)
    # Tap set on a running E1 channel, late by the same margin, many ticks before the boundary
    b.tap_set(28000, 2, TAP_SET_MULTIPATH, 28000 + past)
    # Rate and slew on a running E1 channel, late by the same margin
    b.rate(30000, 4, 30000 + past, 900 * HZ, rates[4] + 30000)
    b.slew(30500, 4, 30500 + past, 1 << 30, 1 << 29, 2)
    # An on-time load whose E5a seek outlasts its apply tick
    b.load(32000, 6, 32020, nco(6, int(rng.integers(9000, 10201))), waits=True)
    # The same on the restarted channels, later in the run and past the stamp wrap
    b.start(60000, 1, int(rng.integers(10000, 10230)), 0, rates[1], 0, apply_tick=60000 + past,
            waits=True)
    b.load(62000, 7, 62000 + past, nco(7, int(rng.integers(9000, 10201))), port="acq", waits=True)
    for snap in range(4):
        tick = 15000 + snap * 25000
        b.sc.snapshot(tick - 300, b.sc.stamp(tick))
    return b.samples()


def case_edge_random(seed):
    """Random starts and loads on every channel at chips anywhere in the 14-bit field and
    secondary indices anywhere in the 7-bit field, with random secondary lengths."""
    b = Builder("engine_edge_random", seed, 200000)
    rng = b.rng
    b.sc.backpressure(0, 60)
    busy = []
    for chan in range(8):
        band = BAND_E1 if rng.random() < 0.5 else BAND_E5A
        b.channel(chan, band, int(rng.integers(0, 4)), sec_len_pilot=int(rng.integers(1, 128)))
        sec_len = b.cfgs[chan]["sec_len_pilot"]
        tick = 3000 + 3 * chan
        first = True
        while tick < b.sc.num_ticks - 3 * ApplyDelay:
            rate = int(rng.uniform(0.4, 0.9) * 2**32)
            chip = int(rng.integers(0, 1 << 14))
            sec = int(rng.integers(0, 128)) if rng.random() < 0.6 else int(rng.integers(0, sec_len))
            frac = int(rng.integers(0, 1 << 32))
            doppler = rng.uniform(-3000, 3000) * HZ
            apply = tick + ApplyDelay
            if first or rng.random() < 0.5:
                b.start(tick, chan, chip, frac, rate, doppler, sec=sec,
                        period=int(rng.integers(0, 1 << 16)))
            else:
                b.load(tick, chan, apply,
                       dict(carr_cycles=int(rng.integers(-100, 100)),
                            carr_phase=int(rng.integers(0, 1 << 32)), carr_rate=int(doppler),
                            code_period=int(rng.integers(0, 1 << 16)), code_sec=sec,
                            code_chip=chip, code_frac=frac, code_rate=rate),
                       port=str(rng.choice(["acq", "handover"])))
            if first:
                b.last_apply = apply
                b.signal(chan, chip % code_length(band), frac, rate, doppler, 48.0)
            first = False
            busy.append((apply, apply + 3))
            tick = apply + int(rng.integers(4000, 40000))
    sc = b.samples()

    def clear(tick):
        return all(not (first - 2 <= tick <= last + 2) for first, last in busy)

    for number in range(6):
        tick = 10000 + number * 31000 + int(rng.integers(0, 1000))
        while not clear(tick):
            tick += 7
        sc.snapshot(tick - 300, tick)
    return sc


def case_wrap_hold(seed):
    """E1 loads beyond the code over a running position that is still beyond the code, within
    one chip of its start. The new preparation must not wait for that position's wrap, nor
    disturb its window. A load due three ticks after it lands applies once prepared, within the
    preparation bound and counted late, which may be before the running position's wrap. A
    load due after the wrap applies on time, so the running position crosses its wrap with the
    new preparation already made. Also the same code slot, and a pending load cleared by a stop
    and followed by a start beyond the code."""
    b = Builder("engine_wrap_hold", seed, 60000)
    rng = b.rng
    b.sc.backpressure(0, 70)
    stretches = []
    # (channel, code slot of the second load relative to the first, how the second load goes)
    setups = [(0, 1, "late"), (1, 2, "on_time"), (4, 3, "stop"), (5, 0, "late")]
    for chan, slot_step, how in setups:
        b.channel(chan, BAND_E1, chan % 4)
        length = code_length(BAND_E1)
        samples = int(rng.integers(24, 33))
        slow = int(rng.uniform(0.7, 0.9) * 2**32 / (samples + 1))
        fast = int(rng.uniform(0.5, 0.8) * 2**32)
        doppler = rng.uniform(-2000, 2000) * HZ
        chip = int(rng.integers(length, 1 << 14))
        frac = stretch_frac(samples, slow)
        issue = 3000 + 11 * chan
        apply = issue + ApplyDelay
        b.start(issue, chan, chip, frac, slow, doppler)
        b.signal(chan, chip % length, frac, slow, doppler, 50.0)
        stretches.append((apply, apply + samples + 1))

        # Second command beyond the code, landing a few ticks into the first stretch
        code = code_of(b.cfgs[chan])
        code["code_slot"] = (code["code_slot"] + slot_step) % 4
        chip = int(rng.integers(length, 1 << 14))
        second = int(rng.integers(0, 40))
        frac = stretch_frac(second, fast)
        nco = dict(carr_cycles=int(rng.integers(-50, 50)), carr_phase=int(rng.integers(0, 1 << 32)),
                   carr_rate=int(doppler), code_period=4, code_sec=7, code_chip=chip, code_frac=frac,
                   code_rate=fast)
        if how == "stop":
            # The stop clears the pending load, and a start beyond the code of another code
            # slot follows at once
            b.load(apply + 1, chan, apply + 400, nco, code=code, gen=b.gens[chan], counts=False)
            b.stop(apply + 2, chan, apply + 8)
            b.start(apply + 12, chan, chip, frac, fast, doppler, sec=7, period=4,
                    apply_tick=apply + 16, code=code, waits=True)
            b.expect_run(apply + 12, chan)
            stretches.append((apply + 16, apply + 16 + 120))
        elif how == "late":
            b.load(apply + 1, chan, apply + 4, nco, code=code, waits=True)
            b.expect_run(apply + 1, chan)
            stretches.append((apply, apply + samples + 120))
        else:
            late = apply + samples + 150
            b.load(apply + 1, chan, late, nco, code=code)
            b.expect_run(apply + 1, chan)
            stretches.append((late, late + second + 1))
        b.rate(apply + 2000, chan, apply + 2000 + ApplyDelay, doppler, fast)

    # Two E1 channels that just run, for code RAM traffic
    for chan in (2, 6):
        b.channel(chan, BAND_E1, chan % 4)
        chip = int(rng.integers(0, 4092))
        rate = int(rng.uniform(0.5, 0.8) * 2**32)
        doppler = rng.uniform(-2000, 2000) * HZ
        b.start(3000 + 11 * chan, chan, chip, 0, rate, doppler)
        b.signal(chan, chip, 0, rate, doppler, 50.0)
    sc = b.samples()

    def clear(tick):
        return all(not (first - 2 <= tick <= last + 2) for first, last in stretches)

    for tick in (4000, 20000, 40000, 55000):
        while not clear(tick):
            tick += 7
        sc.snapshot(tick - 300, tick)
    return sc


def case_wrap_still(seed):
    """E1 channels held beyond the code at a code rate of zero, or at one so small that the carry
    lies far beyond the run, then started or loaded again beyond the code thousands of ticks
    later. The second preparation has nothing to wait for, so an on-time command applies at its
    tick and a late one within the preparation bound. Channel 6 repeats the sequence with the
    second chip inside the code."""
    b = Builder("engine_wrap_still", seed, 42000)
    rng = b.rng
    b.sc.backpressure(0, 70)
    length = code_length(BAND_E1)
    # (channel, first code rate, second command, code slot step, on time or late)
    setups = [(0, "zero", "start", 0, "on_time"), (1, "zero", "start", 1, "on_time"),
              (2, "zero", "acq", 2, "on_time"), (3, "tiny", "handover", 0, "on_time"),
              (4, "zero", "start", 3, "late"), (5, "tiny", "start", 1, "on_time"),
              (6, "zero", "inside", 1, "on_time"), (7, "tiny", "acq", 0, "late")]
    first_chips = {0: length, 1: (1 << 14) - 1}
    stretches = []
    for chan, first_rate, how, slot_step, timing in setups:
        b.channel(chan, BAND_E1, chan % 4)
        doppler = rng.uniform(-2000, 2000) * HZ

        # First run, beyond the code for the whole of its life
        chip = first_chips.get(chan, int(rng.integers(length, 1 << 14)))
        slow = 0 if first_rate == "zero" else int(rng.integers(1, 1000))
        issue = 3000 + 11 * chan
        b.start(issue, chan, chip, int(rng.integers(0, 1 << 31)), slow, doppler)
        first_apply = b.last_apply

        # Second command, with its apply tick 30 ticks gone when it lands if late
        issue = 9000 + 600 * chan
        apply = issue + ApplyDelay if timing == "on_time" else issue - 30
        code = code_of(b.cfgs[chan])
        code["code_slot"] = (code["code_slot"] + slot_step) % 4
        fast = int(rng.uniform(0.35, 0.49) * 2**32)
        samples = int(rng.integers(0, 4))
        if how == "inside":
            chip = int(rng.integers(0, length))
            frac = int(rng.integers(0, 1 << 32))
        else:
            chip = int(rng.integers(length, 1 << 14))
            frac = stretch_frac(samples, fast)
        sec = int(rng.integers(0, b.cfgs[chan]["sec_len_pilot"]))
        late = timing == "late"
        if how in ("start", "inside"):
            b.start(issue, chan, chip, frac, fast, doppler, sec=sec, period=2, apply_tick=apply,
                    code=code, waits=late)
        else:
            nco = dict(carr_cycles=int(rng.integers(-50, 50)),
                       carr_phase=int(rng.integers(0, 1 << 32)), carr_rate=int(doppler),
                       code_period=2, code_sec=sec, code_chip=chip, code_frac=frac,
                       code_rate=fast)
            b.load(issue, chan, apply, nco, port=how, code=code, waits=late)
            b.last_apply = apply
        b.expect_run(issue, chan)
        b.signal(chan, chip if how == "inside" else length - 1, frac, fast, doppler, 50.0)

        # A late command applies within 75 ticks of landing, so 120 covers it
        held_until = (issue + 120 if late else apply) + samples + 1
        stretches.append((first_apply, held_until))
    sc = b.samples()

    # Snapshots and probes of a held chip beyond the code are not settled yet
    def clear(tick):
        return all(not (first - 2 <= tick <= last + 2) for first, last in stretches)

    for tick in (4000, 20000, 30000, 38000):
        while not clear(tick):
            tick += 7
        sc.snapshot(tick - 300, tick)
    for chan in range(8):
        tick = 21000 + 1700 * chan
        while not clear(tick):
            tick += 7
        sc.probe(tick - 200, chan, tick)
    return sc


CASES = {
    "engine_cmd_meet": case_cmd_meet,
    "engine_doppler_zero": case_doppler_zero,
    "engine_cmd_mix": case_cmd_mix,
    "engine_fast_code": case_fast_code,
    "engine_late": case_late,
    "engine_hold_valid": case_hold_valid,
    "engine_resume_midtick": case_resume_midtick,
    "engine_random": case_random,
    "engine_taps_wrap": case_taps_wrap,
    "engine_cmd_epoch": case_cmd_epoch,
    "engine_all_dump": case_all_dump,
    "engine_blank": case_blank,
    "engine_restart": case_restart,
    "engine_reset": case_reset,
    "engine_host_burst": case_host_burst,
    "engine_tap_limit": case_tap_limit,
    "engine_nine_taps": case_nine_taps,
    "engine_tapset_slew": case_tapset_slew,
    "engine_tapset_meet": case_tapset_meet,
    "engine_code_commit": case_code_commit,
    "engine_chip_beyond": case_chip_beyond,
    "engine_sec_beyond": case_sec_beyond,
    "engine_late_prep": case_late_prep,
    "engine_edge_random": case_edge_random,
    "engine_wrap_hold": case_wrap_hold,
    "engine_wrap_still": case_wrap_still,
}
