#!/usr/bin/env python3
"""Self-checks of the engine model alone: a second implementation, correlation peaks, invariants."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

import kg_frontend  # noqa: E402
import kg_invariants  # noqa: E402
from engine_cases import CASES, Builder, E1_RATE, E5_RATE, HZ  # noqa: E402
from kg_codes import noise_cycle  # noqa: E402
from kg_types import (BAND_E1, BAND_E5A, CMD_LOAD, CMD_RATE, CMD_SLEW, CMD_START, CMD_STOP,  # noqa: E402
                      CMD_TAPSET, DUMP_MAX, carr_cos, carr_sin, code_length)


class ScalarEngine:
    """One tick at a time, written from the datapath rules without vector tricks."""

    def __init__(self, sc):
        self.sc = sc
        self.dumps = []
        self.snaps = {}
        self.noise = [noise_cycle(chan) for chan in range(sc.num_chan)]

    def run(self, arrivals):
        sc = self.sc
        chans = {}
        cfg_at = {}
        for tick, chan, cfg in sc.cfg_writes:
            cfg_at.setdefault(tick, []).append((chan, cfg))
        cfgs = {}
        pending = {c: {} for c in range(sc.num_chan)}
        by_tick = {}
        for index, (_, _, cmd) in enumerate(sc.commands):
            by_tick.setdefault(arrivals[index], []).append(cmd)
        snap_ticks = {s[1] for s in sc.snaps}
        gens = [0] * sc.num_chan
        for tick in range(sc.num_ticks):
            for chan, cfg in cfg_at.get(tick, []):
                cfgs[chan] = cfg
            for cmd in by_tick.get(tick, []):
                kind = {CMD_RATE: "rate", CMD_SLEW: "slew", CMD_LOAD: "load", CMD_START: "load",
                        CMD_STOP: "stop", CMD_TAPSET: "tapset"}[cmd["op"]]
                if cmd["op"] in (CMD_RATE, CMD_SLEW, CMD_LOAD, CMD_TAPSET) and (
                        cmd["chan"] not in chans or cmd["gen"] != gens[cmd["chan"]]):
                    continue
                at = cmd["apply_tick"] if cmd["apply_tick"] >= tick else tick
                pending[cmd["chan"]][kind] = (cmd, at)
            for chan in range(sc.num_chan):
                state = chans.get(chan)
                # A set change waits for the first sample of an epoch at or after its tick
                change = pending[chan].get("tapset")
                if state is not None and change and state["epoch_start"] and tick >= change[1]:
                    del pending[chan]["tapset"]
                    state["set"] = change[0]["tap_set"]
                    state["offsets"] = self.offsets(cfgs[chan], state["set"])
                due = {k: v[0] for k, v in pending[chan].items() if v[1] == tick and k != "tapset"}
                for k in due:
                    del pending[chan][k]
                if "stop" in due:
                    pending[chan].clear()
                    chans.pop(chan, None)
                    continue
                if "load" in due and (due["load"]["op"] == CMD_START or
                                      (state is not None and due["load"]["gen"] == gens[chan])):
                    gens[chan] = (gens[chan] + 1) & 255
                    nco = due["load"]["nco"]
                    pending[chan].pop("tapset", None)
                    state = {"carr": ((nco["carr_cycles"] & 0xFFFFFFFF) << 32) | nco["carr_phase"],
                             "carr_rate": nco["carr_rate"], "chip": nco["code_chip"],
                             "frac": nco["code_frac"], "code_rate": nco["code_rate"],
                             "sec": nco["code_sec"], "period": nco["code_period"],
                             "acc": [0] * 20, "sat": 0, "blank": 0, "first": 1, "noise": 0,
                             "code": dict(due["load"]["code"]), "set": 0,
                             "offsets": self.offsets(cfgs[chan], 0), "epoch_start": False}
                    chans[chan] = state
                    continue
                if state is None:
                    continue
                cfg = state["code"]
                length = code_length(cfg["band"])
                if "slew" in due and due["slew"]["gen"] == gens[chan]:
                    cmd = due["slew"]
                    state["carr"] = (state["carr"] + cmd["carr_slew"]) % (1 << 64)
                    total = state["chip"] * 2**32 + state["frac"] + cmd["code_slew"]
                    if total < 0:
                        total += length * 2**32
                        self.sec_move(state, cfg, -1)
                    elif total >= length * 2**32:
                        total -= length * 2**32
                        self.sec_move(state, cfg, 1)
                    state["chip"], state["frac"] = divmod(total, 2**32)
                    if cfg["sec_len_pilot"]:
                        state["sec"] = (state["sec"] + cmd["sec_slew"]) % cfg["sec_len_pilot"]
                if "rate" in due and due["rate"]["gen"] == gens[chan]:
                    state["carr_rate"] = due["rate"]["carr_rate"]
                    state["code_rate"] = due["rate"]["code_rate"]
            for chan, state in chans.items():
                if tick in snap_ticks:
                    self.snaps.setdefault(tick, {})[chan] = (state["carr"], state["chip"],
                                                             state["frac"], state["sec"],
                                                             state["set"])
                self.correlate(chan, state, state["code"], tick, gens[chan])

    @staticmethod
    def offsets(cfg, tap_set):
        if tap_set:
            return [cfg["off_ve"], cfg["mp_off_e"], cfg["mp_off_l"], cfg["off_vl"],
                    cfg["mp_off_ne"], cfg["mp_off_nl"]]
        return [cfg["off_ve"], cfg["off_e"], cfg["off_l"], cfg["off_vl"], cfg["mp_off_ne"],
                cfg["mp_off_nl"]]

    def sec_move(self, state, cfg, step):
        length = cfg["sec_len_pilot"]
        if not length:
            state["period"] += step
            return
        state["sec"] += step
        if state["sec"] >= length:
            state["sec"] = 0
            state["period"] += 1
        elif state["sec"] < 0:
            state["sec"] = length - 1
            state["period"] -= 1

    def correlate(self, chan, state, cfg, tick, gen):
        sc = self.sc
        band = cfg["band"]
        length = code_length(band)
        pilot, data = sc.memory.chan_codes(cfg)
        key = "e1" if band == BAND_E1 else "e5a"
        blank = int(sc.samples[key + "_blank"][tick])
        i = 0 if blank else int(sc.samples[key + "_i"][tick])
        q = 0 if blank else int(sc.samples[key + "_q"][tick])
        index = (state["carr"] >> 27) & 31
        c, s = carr_cos(index), carr_sin(index)
        mixed = (i * c + q * s, q * c - i * s)
        position = state["chip"] * 2**32 + state["frac"]

        def chip_value(offset, bits):
            # Sixty-fourths of a chip, negative early, clamped at one chip
            offset = min(64, max(-64, offset))
            tap = position - offset * 2**26
            value = 1 - 2 * int(bits[(tap // 2**32) % length])
            if band == BAND_E1 and tap % 2**32 >= 2**31:
                value = -value
            return value

        ve, e, late, vl, ne, nl = state["offsets"]
        taps = [chip_value(ve, pilot), chip_value(e, pilot), chip_value(0, pilot),
                chip_value(late, pilot), chip_value(vl, pilot), chip_value(0, data)]
        noise = self.noise[chan]
        taps.append(taps[2] * (1 - 2 * int(noise[state["noise"] % len(noise)])))
        taps += [chip_value(ne, pilot), chip_value(nl, pilot)]
        state["noise"] += 1
        products = []
        for value in taps:
            products += [value * mixed[0], value * mixed[1]]
        products += [products[4], products[5]] if state["chip"] < length // 2 else [0, 0]
        state["epoch_start"] = False
        for index, value in enumerate(products):
            total = state["acc"][index] + value
            if abs(total) > DUMP_MAX:
                total = DUMP_MAX if total > 0 else -DUMP_MAX
                state["sat"] = 1
            state["acc"][index] = total
        state["blank"] += blank

        state["carr"] = (state["carr"] + state["carr_rate"]) % (1 << 64)
        state["frac"] += state["code_rate"]
        if state["frac"] >= 2**32:
            state["frac"] -= 2**32
            state["chip"] += 1
            if state["chip"] >= length:
                state["chip"] = 0
                sec_len = cfg["sec_len_pilot"]
                sec_chip = sc.memory.sec_bit(cfg["code_slot"], False, state["sec"]) if sec_len else 0
                self.dumps.append({"chan": chan, "gen": gen, "first": state["first"],
                                   "tick": tick + 1, "sec_index": state["sec"],
                                   "sec_chip": sec_chip, "blank_count": state["blank"],
                                   "sat": state["sat"], "tap_set": state["set"],
                                   "acc": list(state["acc"])})
                state.update(acc=[0] * 20, sat=0, blank=0, first=0, epoch_start=True)
                self.sec_move(state, cfg, 1)


def fast_case(seed):
    """Short epochs so that the scalar engine can run several of them."""
    b = Builder("model_scalar", seed, 40000)
    rng = b.rng
    setups = [(BAND_E1, 0.6), (BAND_E5A, 0.9), (BAND_E1, 0.45), (BAND_E5A, 0.7)]
    for chan, (band, speed) in enumerate(setups):
        b.channel(chan, band, chan, off_ve=-64, off_vl=64, off_e=-20, off_l=12, mp_off_e=-40,
                  mp_off_ne=-7, mp_off_nl=9, mp_off_l=33)
        chip = int(rng.integers(0, code_length(band)))
        rate = int(speed * 2**32)
        b.start(3000 + chan, chan, chip, int(rng.integers(0, 1 << 32)), rate,
                rng.uniform(-3000, 3000) * HZ, carr=int(rng.integers(0, 1 << 63)), sec=3)
        b.signal(chan, chip, 0, rate, 0, 60.0)
        for k in range(6):
            issue = 4000 + 5000 * k + 17 * chan
            b.rate(issue, chan, issue + 2048, rng.uniform(-3000, 3000) * HZ,
                   int((speed + rng.uniform(-0.05, 0.05)) * 2**32))
            b.slew(issue + 100, chan, issue + 2048 + (k % 2), int(rng.integers(-(1 << 31), 1 << 31)),
                   int(rng.integers(-(1 << 31), 1 << 31)), int(rng.integers(-3, 4)))
    b.sc.stop(20000, 2, apply_tick=25000)
    b.start(21000, 2, 100, 0, int(0.5 * 2**32), 100 * HZ, apply_tick=26000)
    b.load(30000, 3, 33000, dict(carr_cycles=-1, carr_phase=5, carr_rate=int(50 * HZ),
                                 code_period=1, code_sec=99, code_chip=10229, code_frac=1 << 31,
                                 code_rate=int(0.8 * 2**32)))
    # Set changes: one re-latched after an offset commit, one ended by a stop, one that a
    # load clears while it waits
    b.tap_set(6000, 0, 1, 9000)
    b.commit(15000, 0, mp_off_ne=-2, mp_off_nl=2)
    b.tap_set(15500, 0, 1, 16000)
    b.tap_set(23000, 0, 0, 30000)
    b.tap_set(10000, 1, 1, 12000)
    b.tap_set(7000, 2, 1, 14000, gen=1)
    b.tap_set(31000, 3, 1, 33500, gen=(b.gens[3] - 1) & 0xFF)
    # A chip index beyond the code and a secondary index beyond the length
    b.start(32000, 0, 9000, 3 << 30, int(0.05 * 2**32), 0, sec=60, apply_tick=34000)
    b.load(33000, 1, 35000, dict(carr_cycles=2, carr_phase=9, carr_rate=int(-80 * HZ),
                                 code_period=4, code_sec=127, code_chip=16383, code_frac=0,
                                 code_rate=int(0.9 * 2**32)))
    for tick in (5000, 18000, 27000, 39000):
        b.sc.snapshot(tick - 100, tick)
    sc = b.samples()
    blank = np.zeros(sc.num_ticks, dtype=np.int64)
    blank[7000:9000] = 1
    sc.samples["e1_blank"] = blank
    return sc


def check_scalar():
    sc = fast_case(5)
    arrivals = [tick for tick, _, _ in sc.commands]
    model = sc.run_model(arrivals)
    reference = ScalarEngine(sc)
    reference.run(arrivals)
    errors = []
    if len(model.dumps) != len(reference.dumps):
        errors.append("model has %d dumps, scalar engine %d" % (len(model.dumps), len(reference.dumps)))
    want = sorted(reference.dumps, key=lambda d: (d["tick"], d["chan"]))
    got = sorted(model.dumps, key=lambda d: (d["abs_tick"], d["chan"]))
    for ref, dump in zip(want, got):
        acc = []
        for tap in dump["taps"]:
            acc += [tap["i"], tap["q"]]
        acc += [dump["half_prompt"]["i"], dump["half_prompt"]["q"]]
        fields = {"chan": dump["chan"], "gen": dump["gen"], "first": dump["first"],
                  "tick": dump["abs_tick"], "sec_index": dump["sec_index"],
                  "sec_chip": dump["sec_chip"], "blank_count": dump["blank_count"],
                  "sat": dump["sat"], "tap_set": dump["tap_set"], "acc": acc}
        for key, value in ref.items():
            if fields[key] != value:
                errors.append("dump chan %d tick %d: %s model %s scalar %s"
                              % (ref["chan"], ref["tick"], key, fields[key], value))
    for group in model.snapshots:
        for rec in group:
            if not rec["active"]:
                continue
            tick = rec["tick"]
            nco = rec["nco"]
            carr = ((nco["carr_cycles"] & 0xFFFFFFFF) << 32) | nco["carr_phase"]
            mine = (carr, nco["code_chip"], nco["code_frac"], nco["code_sec"], rec["tap_set"])
            if reference.snaps.get(tick, {}).get(rec["chan"]) != mine:
                errors.append("snapshot chan %d tick %d differs from the scalar engine" % (rec["chan"], tick))
    return errors, "scalar engine: %d dumps compared" % len(want)


def check_peaks():
    """The prompt peaks at the true code phase, and the side taps fall off around it."""
    errors = []
    b = Builder("model_peak", 9, 250000)
    seeds = dict(lfsr_set=2, seed_pilot_a=0x1234, seed_pilot_b=0x0F0F, seed_data_a=0x2A2A,
                 seed_data_b=0x1357)
    offsets = [-1.0, -0.5, -0.25, 0.0, 0.25, 0.5, 1.0]
    for band in (BAND_E1, BAND_E5A):
        b.signals = {BAND_E1: [], BAND_E5A: []}
        b.sc.commands = []
        chip = 1234
        rate = E1_RATE if band == BAND_E1 else E5_RATE
        doppler = 1700 * HZ
        for chan, offset in enumerate(offsets):
            b.channel(chan, band, 0, **seeds)
            start = chip + offset
            whole = int(np.floor(start)) % code_length(band)
            frac = int((start - np.floor(start)) * 2**32)
            b.start(3000, chan, whole, frac, rate, doppler)
        b.channel(7, band, 0, **seeds)
        b.start(3000, 7, chip, 0, rate, doppler)
        b.signal(7, chip, 0, rate, doppler, 55.0)
        sc = b.samples()
        model = sc.run_model([t for t, _, _ in sc.commands])
        power = {}
        for dump in model.dumps:
            if dump["first"]:
                continue
            prompt = dump["taps"][2]
            power.setdefault(dump["chan"], []).append(prompt["i"] ** 2 + prompt["q"] ** 2)
        if len(power) < len(offsets):
            errors.append("band %d: only %d channels dumped" % (band, len(power)))
            continue
        mean = [np.mean(power[c]) for c in range(len(offsets))]
        best = int(np.argmax(mean))
        if offsets[best] != 0.0:
            errors.append("band %d: prompt power peaks at offset %s, not 0" % (band, offsets[best]))
        if band == BAND_E5A:
            ratio = mean[offsets.index(0.5)] / mean[offsets.index(0.0)]
            if not 0.15 < ratio < 0.35:
                errors.append("E5a power at half a chip is %.2f of the peak, expected near 0.25" % ratio)
        else:
            # BOC(1,1): amplitude 1 - 3|tau| inside half a chip
            quarter = mean[offsets.index(0.25)] / mean[offsets.index(0.0)]
            half = mean[offsets.index(-0.5)] / mean[offsets.index(0.0)]
            if not 0.03 < quarter < 0.12 or not 0.15 < half < 0.35:
                errors.append("E1 power at a quarter and half chip is %.3f and %.3f of the peak, "
                              "expected near 0.0625 and 0.25" % (quarter, half))
        noise = [d["taps"][6] for d in model.dumps if d["chan"] == 3 and not d["first"]]
        noise_power = np.mean([n["i"] ** 2 + n["q"] ** 2 for n in noise])
        if noise_power > 0.05 * mean[3]:
            errors.append("band %d: noise correlator holds %.3f of the prompt power" % (band, noise_power / mean[3]))
    return errors, "peaks: E1 and E5a prompt maxima at the true code phase"


def check_invariants():
    errors = []
    for name, build in sorted(CASES.items()):
        sc = build(1)
        model = sc.run_model([t for t, _, _ in sc.commands])
        errors += ["%s: %s" % (name, p) for p in kg_invariants.check(model, model.cfg, sc.num_ticks)]
        if not model.dumps:
            errors.append("%s: the model produced no dumps" % name)
    return errors, "invariants: %d engine cases" % len(CASES)


def check_frontend():
    """DC removal settles on the input's DC, blanked samples stay zero, the range stays within 7."""
    errors = []
    rng = np.random.default_rng(3)
    count = 40000
    for dc in (-1.7, 0.0, 3.1):
        codes = np.clip(np.floor(rng.normal(dc, 2.0, count)), -8, 7).astype(np.int64)
        blank = (rng.random(count) < 0.01).astype(np.int64)
        out_i, out_q = kg_frontend.front_end(codes, codes, blank, 9)
        settled = out_i[count // 2:][blank[count // 2:] == 0]
        if abs(settled.mean()) > 0.6:
            errors.append("DC %.1f: output mean %.2f after settling" % (dc, settled.mean()))
        if np.any(out_i[blank == 1] != 0) or np.abs(out_i).max() > 7:
            errors.append("DC %.1f: blanked sample not zero or output beyond 7" % dc)
    strobes = np.zeros(4 * 100, dtype=np.int64)
    strobes[1::4] = 1
    strobes[4 * 10 + 1] = 0
    strobes[4 * 20 + 3] = 1
    samples = np.arange(len(strobes))
    _, _, blank, missing, extra = kg_frontend.capture(strobes, samples, samples, 0)
    if (missing, extra) != (1, 1) or blank[10] != 1:
        errors.append("capture window: %d missing and %d extra, expected one of each" % (missing, extra))
    return errors, "front end: DC removal, blanking and capture windows"


def check_band_limit():
    """The top-level generator's band-limited signal against the float model's correlation
    function, and the ray added on its delay."""
    import kg_multipath
    import top_gen
    errors = []
    rng = np.random.default_rng(11)
    sat = top_gen.Satellite(rng, slot=9, doppler_hz=300.0, start_chip_e1=100.3, cn0_db=45.0)
    sat.e5_codes(rng, tuple(top_gen.maximal_masks(rng, 2)), lfsr_set=2)
    sat.amp = 1.0
    count = 200_000
    ticks = np.arange(1000, 1000 + count, dtype=np.float64)
    readings = []
    for band, name, tolerance in ((0, "e1", 0.004), (1, "e5a", 0.006)):
        corr = kg_multipath.Correlation(name)
        filtered = sat.samples(band, 1000, count)
        for offset in (-0.1, -0.05, 0.0, 0.05, 0.1):
            # The signal carries pilot and data in quadrature, so the replica of both reads 2 R
            value = np.real(np.vdot(sat.wave(band, ticks, offset), filtered)) / count / 2.0
            model = float(corr(offset)) * corr.peak
            readings.append("%s %+.2f: %.3f (model %.3f)" % (name, offset, value, model))
            if abs(value - model) > tolerance:
                errors.append("%s correlation at %+.2f chip %.4f, model %.4f" % (name, offset,
                                                                                 value, model))
    sat.rays.append(top_gen.Ray(0.2, 0.5, 0.0, 0.0))
    corr = kg_multipath.Correlation("e1")
    filtered = sat.samples(0, 1000, count)
    for offset in (0.0, 0.2):
        value = np.real(np.vdot(sat.wave(0, ticks, offset), filtered)) / count / 2.0
        model = (float(corr(offset)) + 0.5 * float(corr(offset - 0.2))) * corr.peak
        if abs(value - model) > 0.004:
            errors.append("e1 with the ray at %+.1f chip %.4f, model %.4f" % (offset, value, model))
    return errors, "band limit: " + ", ".join(readings)


def main():
    which = sys.argv[1] if len(sys.argv) > 1 else "all"
    checks = {"scalar": check_scalar, "peaks": check_peaks, "invariants": check_invariants,
              "frontend": check_frontend, "band": check_band_limit}
    failed = False
    for name, function in checks.items():
        # The band-limit check belongs to the top-level generator and runs on its own
        if which != name and (which != "all" or name == "band"):
            continue
        errors, note = function()
        print(note)
        for error in errors[:12]:
            print("FAIL", error)
        failed |= bool(errors)
    print("model_selfcheck: %s" % ("FAIL" if failed else "PASS"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
