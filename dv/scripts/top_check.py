#!/usr/bin/env python3
"""Checks the records that a top-level test read from host memory against
the truth of the sample generator."""
import argparse
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import top_gen  # noqa: E402
import record_audit  # noqa: E402
import interference  # noqa: E402
import cw_tones  # noqa: E402

TWO32 = 1 << 32
TWO64 = 1 << 64


def s32(x):
    x &= 0xFFFFFFFF
    return x - TWO32 if x >> 31 else x


def s64(x):
    x &= TWO64 - 1
    return x - TWO64 if x >> 63 else x


def read_records(path):
    records = []
    if not os.path.exists(path):
        return records
    with open(path) as f:
        for line in f:
            words = [int(w, 16) for w in line.split()]
            if words:
                records.append(words)
    return records


def meas_fields(words):
    w0, time_tick, code_phase, carr_phase, rates, misc = words[:6]
    return {
        "flags": w0 & 0xFF, "gen": (w0 >> 8) & 0xFF, "chan": (w0 >> 16) & 0xFF,
        "kind": (w0 >> 24) & 0xFF, "seq": w0 >> 32, "time": time_tick,
        "period": code_phase >> 48, "sec": (code_phase >> 40) & 0x7F,
        "chip": (code_phase >> 24) & 0x3FFF, "frac24": code_phase & 0xFFFFFF,
        "carr": s64(carr_phase), "code_rate": rates & 0xFFFFFFFF, "carr_rate": s32(rates >> 32),
        "epoch": misc & 0xFFFF, "ti_step": (misc >> 16) & 0xFF, "state": (misc >> 24) & 0xFF,
        "slips": (misc >> 32) & 0xFFFF, "cn0": (misc >> 48) / 256.0, "pps": words[6],
        "tap_set": (words[7] >> 56) & 0xFF if len(words) > 7 else 0,
    }


def prompt_fields(words):
    w0, w1, w2, w3 = words[:4]
    return {
        "sec_chip": w0 & 0xFF, "gen": (w0 >> 8) & 0xFF, "chan": (w0 >> 16) & 0xFF,
        "kind": (w0 >> 24) & 0xFF, "seq": w0 >> 32, "pilot_i": s32(w1), "tick": w1 >> 32,
        "data_i": s32(w2), "pilot_q": s32(w2 >> 32), "data_q": s32(w3 >> 32),
    }


class Checker:
    def __init__(self, name):
        self.name = name
        self.errors = 0
        self.checks = 0

    def check(self, ok, text):
        self.checks += 1
        if not ok:
            self.errors += 1
            if self.errors <= 30:
                print(f"ERROR {text}")

    def done(self):
        print(f"top_check {self.name}: {self.checks} checks, {self.errors} errors")
        print(("PASS" if self.errors == 0 else "FAIL") + f" top_check {self.name}")
        return 0 if self.errors == 0 else 1


def load_setup(path):
    kv = {}
    with open(path) as f:
        for line in f:
            parts = line.split()
            if len(parts) == 3:
                kv[(parts[0], int(parts[1], 16))] = int(parts[2], 16)
    return kv


def dump_ticks(sat, band, first_tick, last_tick):
    """Ticks n + 1 at which an epoch ended after sample n, with the index of
    the epoch that ended."""
    length = top_gen.E1_LEN if band == 0 else top_gen.E5_LEN
    period = length * TWO32
    out = []
    g_first = sat.position(band, first_tick)
    epoch = g_first // period + 1
    rate = sat.r1 if band == 0 else sat.r5
    while True:
        # first tick t with G(t) >= epoch * period
        base = sat.position(band, 0)
        t = -(-(epoch * period - base) // rate)
        if t > last_tick:
            break
        if t > first_tick:
            out.append((t, epoch - 1))
        epoch += 1
    return out


def check_prompts(chk, prompts, sat, band, chan, gen, start_tick, last_tick, strict_power):
    mine = [p for p in prompts if p["chan"] == chan and p["gen"] == gen]
    expect = dump_ticks(sat, band, start_tick, last_tick)
    nsec = top_gen.E1_SEC if band == 0 else top_gen.E5_SEC
    sec = sat.sec1 if band == 0 else sat.sec5p
    chk.check(len(mine) > 0, f"no prompt records of channel {chan}")
    if not mine:
        return
    ticks = [t for t, _ in expect]
    chk.check(mine[0]["tick"] == ticks[0] & 0xFFFFFFFF,
              f"first prompt tick {mine[0]['tick']}, expected {ticks[0]}")
    epoch_len = 24_000 if band == 1 else 96_000
    for k, p in enumerate(mine):
        if k >= len(expect):
            chk.check(False, f"prompt {k}: beyond the generated samples")
            break
        t, ended = expect[k]
        chk.check(p["kind"] == 2, f"prompt {k}: kind {p['kind']}")
        chk.check(p["tick"] == t & 0xFFFFFFFF, f"prompt {k}: tick {p['tick']}, expected {t}")
        true_chip = int(sec[ended % nsec])
        chk.check(p["sec_chip"] == true_chip,
                  f"prompt {k}: secondary chip {p['sec_chip']}, expected {true_chip}")
        if strict_power:
            span = epoch_len if k > 0 else t - start_tick
            expected = 6.0 * sat.amp * span
            sign = 1 - 2 * true_chip
            chk.check(p["pilot_i"] * sign > 0.5 * expected and abs(p["pilot_q"]) < 0.3 * expected,
                      f"prompt {k}: pilot ({p['pilot_i']}, {p['pilot_q']}), expected about "
                      f"{sign * expected:.0f} on I")
    print(f"prompts of channel {chan}: {len(mine)} records, ticks and secondary chips checked")


def check_meas_exact(chk, meas, sat, band, chan, gen, kv):
    start_tick = kv[("start_tick", chan)]
    cycles0 = s32(kv[("start", chan * 8 + 0)])
    phase0 = kv[("start", chan * 8 + 1)]
    rate_f = s32(kv[("start", chan * 8 + 2)])
    rate_c = kv[("start", chan * 8 + 4)]
    period_base = kv[("start", chan * 8 + 6)] - sat.state(band, start_tick)[0]
    recs = [m for m in meas if m["kind"] == 1 and m["chan"] == chan]
    chk.check(len(recs) >= 1, f"no measurement records of channel {chan}")
    previous = None
    for m in recs:
        t = m["time"]
        period, sec, chip, frac, _ = sat.state(band, t)
        chk.check(m["gen"] == gen, f"meas t={t}: gen {m['gen']}")
        chk.check(bool(m["flags"] & 0x20) == (band == 1), f"meas t={t}: band flag {m['flags']:#x}")
        got = (m["period"], m["sec"], m["chip"], m["frac24"])
        want = ((period + period_base) & 0xFFFF, sec, chip, frac >> 8)
        chk.check(got == want, f"meas t={t}: code phase {got}, truth {want}")
        carr = s64((cycles0 << 32) + phase0 + rate_f * (t - start_tick))
        chk.check(m["carr"] == carr, f"meas t={t}: carrier phase {m['carr']}, truth {carr} "
                                     f"(difference {(m['carr'] - carr) / TWO32:.4f} cycles)")
        chk.check(m["carr_rate"] == rate_f and m["code_rate"] == rate_c,
                  f"meas t={t}: rates {m['carr_rate']}, {m['code_rate']}")
        if previous is not None:
            advance = m["carr"] - previous["carr"]
            chk.check(advance == previous["carr_rate"] * (t - previous["time"]),
                      f"meas t={t}: carrier advanced {advance}, rates sum to "
                      f"{previous['carr_rate'] * (t - previous['time'])}")
        chk.check(m["state"] in (1, 2), f"meas t={t}: state {m['state']}")
        previous = m
        print(f"meas t={t}: state {m['state']} cn0 {m['cn0']:.2f} dB-Hz flags {m['flags']:#04x}")
    return recs


def smoke(args, chk):
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    _, sats, ticks, _ = top_gen.build(args.scenario, args.seed)
    sat = sats[0]
    chan = kv[("chan", 0)]
    meas = [meas_fields(w) for w in read_records(os.path.join(args.dir, "meas.txt"))]
    prompts = [prompt_fields(w) for w in read_records(os.path.join(args.dir, "prompt.txt"))]
    start = kv[("start_tick", chan)]
    last = max(p["tick"] for p in prompts) if prompts else start
    check_prompts(chk, prompts, sat, 1, chan, 1, start, last, strict_power=True)
    if args.scenario == "smoke":
        recs = check_meas_exact(chk, meas, sat, 1, chan, 1, kv)
        headers = [m for m in meas if m["kind"] == 0]
        for a, b in zip(headers, headers[1:]):
            chk.check(b["time"] - a["time"] == 240_000, f"epoch spacing {b['time'] - a['time']}")
        for m in recs:
            chk.check(40.0 < m["cn0"] < 55.0, f"meas t={m['time']}: C/N0 {m['cn0']:.2f}")


def rings(args, chk):
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    _, sats, _, _ = top_gen.build(args.scenario, args.seed)
    sat = sats[0]
    truth = {}
    for chan in range(8):
        delta = kv[("delta", chan)]
        truth[chan] = {(t - delta) & 0xFFFFFFFF: ended
                       for t, ended in dump_ticks(sat, 1, delta, 2_000_000)}
    for name in ("prompt_pre.txt", "prompt.txt"):
        path = os.path.join(args.dir, name)
        if not os.path.exists(path):
            continue
        prompts = [prompt_fields(w) for w in read_records(path)]
        chk.check(len(prompts) > 0, f"{name}: no records")
        for k, p in enumerate(prompts):
            chk.check(p["kind"] == 2 and p["chan"] < 8 and p["gen"] == 1,
                      f"{name} {k}: kind {p['kind']} chan {p['chan']} gen {p['gen']}")
            ended = truth.get(p["chan"] & 7, {}).get(p["tick"])
            chk.check(ended is not None, f"{name} {k}: tick {p['tick']} is no epoch end of "
                                         f"channel {p['chan']}")
            if ended is None:
                continue
            true_chip = int(sat.sec5p[ended % top_gen.E5_SEC])
            chk.check(p["sec_chip"] == true_chip, f"{name} {k}: secondary chip {p['sec_chip']}")
            if kv[("delta", p["chan"] & 7)] == 0:
                chk.check(p["pilot_i"] * (1 - 2 * true_chip) > 0,
                          f"{name} {k}: pilot I {p['pilot_i']} against secondary chip {true_chip}")
        print(f"{name}: {len(prompts)} records, each on an epoch end of its channel")


def wrap(x, period):
    x = x % period
    return x - period if x > period / 2 else x


# Bounds on a valid record of the end-to-end runs, from the requirements and
# shared with the record audit: carrier phase within the 60-degree ATAN2
# threshold of requirement 2, Doppler within the 3 Hz initial error that
# requirement 1's loops must remove and never beyond a rate that turns the
# phase by those 60 degrees within one T_I, and code phase within six sigma
# of the early-late DLL's thermal jitter (record_audit.code_limit)
CARRIER_BOUND = record_audit.CARRIER_LIMIT
DOPPLER_HZ = 3.0
FLAG_VALID, FLAG_LOCK, FLAG_SYNC, FLAG_COAST = 0x01, 0x02, 0x04, 0x08
FLAG_SAT, FLAG_SLIP, FLAG_UNRESOLVED = 0x10, 0x40, 0x80
TRACK = 3


def doppler_bound_hz(band, ti_step):
    return min(DOPPLER_HZ, CARRIER_BOUND / (record_audit.TI_MS[band][ti_step] * 1e-3))


def generator_cn0(sat, band=0):
    return top_gen.in_band_cn0(sat, band)


def check_valid_truth(chk, name, recs, prompts, sat, band, code_extra=None):
    """Every valid record against the truth, and the prompts between valid records. code_extra
    gives a record's allowance beyond the code bound in chips (a multipath envelope).

    Returns the number of valid records."""
    length, nsec = (top_gen.E1_LEN, top_gen.E1_SEC) if band == 0 else (top_gen.E5_LEN,
                                                                        top_gen.E5_SEC)
    freq, theta = (sat.f1, sat.theta1) if band == 0 else (sat.f5, sat.theta5)
    rate = sat.r1 if band == 0 else sat.r5
    cn0 = generator_cn0(sat, band)
    valid = [m for m in recs if m["flags"] & FLAG_VALID]
    worst = {"code": 0.0, "code_share": 0.0, "carrier": 0.0, "doppler": 0.0}
    cycles = {}
    for m in valid:
        tag = f"{name} gen {m['gen']} t={m['time']}"
        flags = m["flags"]
        chk.check(m["state"] == TRACK and flags & (FLAG_LOCK | FLAG_SYNC) == FLAG_LOCK | FLAG_SYNC
                  and not flags & (FLAG_COAST | FLAG_SAT | FLAG_SLIP | FLAG_UNRESOLVED),
                  f"{tag}: valid record in state {m['state']} with flags {flags:#04x}")

        # Code phase with its secondary index, modulo the secondary period
        code_bound = record_audit.code_limit(band, cn0, record_audit.TI_MS[band][m["ti_step"]])
        if code_extra is not None:
            code_bound += code_extra(m)
        chips = ((m["period"] * nsec + m["sec"]) * length + m["chip"]) + m["frac24"] / (1 << 24)
        code = wrap(chips - sat.position(band, m["time"]) / TWO32, length * nsec)
        chk.check(abs(code) <= code_bound, f"{tag}: code phase {code:+.4f} chips from the truth, "
                                           f"bound {code_bound:.4f}")

        # Accumulated carrier phase: whole cycles fixed for a run while its slip
        # count holds, the fraction within 60 degrees of the truth
        offset = (m["carr"] - theta - freq * m["time"]) / TWO32
        key = (m["gen"], m["slips"])
        cycles.setdefault(key, round(offset))
        carrier = offset - cycles[key]
        chk.check(abs(carrier) <= CARRIER_BOUND,
                  f"{tag}: accumulated carrier {carrier * 360:+.1f} degrees from the truth "
                  f"(whole cycles {cycles[key]}, kept from the run's first valid record)")

        doppler = (m["carr_rate"] - s32(freq)) * top_gen.FS / TWO32
        bound_hz = doppler_bound_hz(band, m["ti_step"])
        chk.check(abs(doppler) <= bound_hz, f"{tag}: Doppler {doppler:+.3f} Hz from the truth, "
                                            f"bound {bound_hz:.2f} Hz")
        worst["code"] = max(worst["code"], abs(code))
        worst["code_share"] = max(worst["code_share"], abs(code) / code_bound)
        worst["carrier"] = max(worst["carrier"], abs(carrier))
        worst["doppler"] = max(worst["doppler"], abs(doppler))

    # A valid record vouches for every window that ends after the previous
    # snapshot (the kg_meas validity rule), so the dumps from the previous
    # record of the run up to a valid one must lie on the truth's epoch end
    # within the code bound and carry the secondary chip of the epoch that ended
    spans = [(a["time"], b["time"], b["gen"], b["ti_step"], b) for a, b in zip(recs, recs[1:])
             if b["flags"] & FLAG_VALID and a["gen"] == b["gen"]
             and b["time"] - a["time"] == record_audit.EPOCH_TICKS]
    sec = sat.sec1 if band == 0 else sat.sec5p
    period = length * TWO32
    g0 = sat.position(band, 0)
    checked = 0
    for p in prompts:
        span = [s for s in spans if s[0] < p["tick"] <= s[1] and s[2] == p["gen"]]
        if not span:
            continue
        epoch = (g0 + rate * p["tick"] + period // 2) // period
        end = -(-(epoch * period - g0) // rate)
        allowance = record_audit.code_limit(band, cn0, record_audit.TI_MS[band][span[0][3]])
        if code_extra is not None:
            allowance += code_extra(span[0][4])
        slack = allowance * TWO32 / rate + 1
        tag = f"{name} prompt gen {p['gen']} tick {p['tick']}"
        chk.check(abs(p["tick"] - end) <= slack, f"{tag}: {p['tick'] - end:+d} ticks from the "
                                                 f"truth's epoch end, bound {slack:.1f}")
        true_chip = int(sec[(epoch - 1) % nsec])
        chk.check(p["sec_chip"] == true_chip, f"{tag}: secondary chip {p['sec_chip']}, truth "
                                              f"{true_chip}")
        checked += 1
    print(f"{name}: {len(valid)} valid records, worst code {worst['code']:.4f} chips "
          f"({worst['code_share']:.2f} of its bound), carrier {worst['carrier'] * 360:.1f} "
          f"degrees, Doppler {worst['doppler']:.3f} Hz from the truth; {checked} prompts up to "
          f"valid records on the truth's epoch ends and secondary chips")
    return len(valid)


def e2e(args, chk):
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    _, sats, _, _ = top_gen.build(args.scenario, args.seed)
    sat = sats[0]
    meas = [meas_fields(w) for w in read_records(os.path.join(args.dir, "meas.txt"))]
    prompts = [prompt_fields(w) for w in read_records(os.path.join(args.dir, "prompt.txt"))]
    # The loads start the idle E1 channel and the idle E5a channel at generation 1, and the
    # active E5a channel, started once before, at generation 2
    runs = ((0, kv[("e1_chan", 0)], 1), (1, kv[("e5_chan", 0)], 1),
            (1, kv[("e5_active_chan", 0)], 2))
    for band, chan, gen in runs:
        length, nsec = (top_gen.E1_LEN, top_gen.E1_SEC) if band == 0 else (top_gen.E5_LEN,
                                                                            top_gen.E5_SEC)
        period = length * nsec
        rate = sat.r1 if band == 0 else sat.r5
        freq = sat.f1 if band == 0 else sat.f5
        name = f"E1 channel {chan}" if band == 0 else f"E5a channel {chan}"
        recs = [m for m in meas if m["kind"] == 1 and m["chan"] == chan and m["gen"] == gen]
        locked = [m for m in recs if m["flags"] & 0x02]
        synced = [m for m in locked if m["flags"] & 0x04 and m["state"] == 3]
        valid = [m for m in recs if m["flags"] & 0x01]
        print(f"{name} channel {chan}: {len(recs)} records after the load, {len(locked)} in "
              f"phase lock, {len(synced)} synced in track, {len(valid)} valid")
        chk.check(len(locked) > 0, f"{name}: no record in phase lock")
        worst_code = 0.0
        for m in locked:
            chips = (((m["period"] * nsec + m["sec"]) * length + m["chip"]) + m["frac24"] / (1 << 24))
            true = sat.position(band, m["time"]) / TWO32
            err = wrap(chips - true, period if m in synced else length)
            worst_code = max(worst_code, abs(err))
            chk.check(abs(err) < 0.15, f"{name} t={m['time']}: code phase {err:+.3f} chips from truth"
                      f"{' (secondary index included)' if m in synced else ''}")
        worst_carr = 0.0
        for a, b in zip(locked, locked[1:]):
            advance = (b["carr"] - a["carr"]) / TWO32
            true = freq * (b["time"] - a["time"]) / TWO32
            err = wrap(advance - true, 1.0e12)
            # Secondary sync on the complement slews the carrier by half a cycle
            if not a["flags"] & 0x04 and b["flags"] & 0x04:
                err = wrap(err, 0.5)
            worst_carr = max(worst_carr, abs(err))
            chk.check(abs(err) < 0.1, f"{name} t={b['time']}: carrier advanced {advance:.4f} cycles,"
                      f" truth {true:.4f}")
        # Every valid record of the channel, whatever its run, must hold the
        # truth, and the run after the load must give some
        every = [m for m in meas if m["kind"] == 1 and m["chan"] == chan]
        check_valid_truth(chk, name, every, [p for p in prompts if p["chan"] == chan], sat, band)
        chk.check(len(valid) > 0, f"{name}: no valid record after the load")
        print(f"{name}: worst code error {worst_code:.3f} chips, worst carrier advance error "
              f"{worst_carr:.4f} cycles")
        mine = [p for p in prompts if p["chan"] == chan and p["gen"] == gen]
        chk.check(len(mine) > 0, f"{name}: no prompt records after the load")
        if mine:
            truth = dump_ticks(sat, band, mine[0]["tick"] - 50_000, mine[-1]["tick"] + 50_000)
            # Dump ticks are whole ticks, so a code error of e chips moves one by up to
            # e / rate rounded up: 0.3 chip is 7 ticks on E1 but less than one on E5a
            slack = 0.3 * TWO32 / rate + 1
            wrong_chip = 0
            for p in mine:
                near = [e for t, e in truth if abs(t - p["tick"]) <= slack]
                chk.check(len(near) == 1, f"{name} prompt at tick {p['tick']}: no epoch end within "
                                          f"{slack:.1f} ticks")
                # A handover load carries the secondary index, so every E5a dump from the
                # first wipes the chip of the epoch that ended
                if band == 1 and len(near) == 1 and p["sec_chip"] != sat.sec5p[near[0] % nsec]:
                    wrong_chip += 1
            chk.check(wrong_chip == 0, f"{name}: {wrong_chip} prompt records with a secondary chip "
                                       f"other than the truth's")
            print(f"{name}: {len(mine)} prompt records on the truth's epoch ends"
                  f"{', secondary chips equal to the truth' if band == 1 else ''}")


def slip(args, chk):
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    slip_tick = kv[("slip_tick", 0)]
    chan = kv[("e1_chan", 0)]
    meas = [meas_fields(w) for w in read_records(os.path.join(args.dir, "meas.txt"))]
    recs = [m for m in meas if m["kind"] == 1 and m["chan"] == chan and m["gen"] == 1]
    for m in recs:
        print(f"t={m['time']} state {m['state']} T_I step {m['ti_step']} flags {m['flags']:#04x} "
              f"slips {m['slips']} C/N0 {m['cn0']:.1f}")
    # A snapshot is covered by every window that ends after the previous
    # snapshot, up to the first one ending at or after it, and by the window
    # after that. With 100 ms windows this takes in every snapshot of the
    # 100 ms before the slip and the first snapshot after it.
    window = 100 * 24_000
    epoch = 240_000
    covered = [m for m in recs if slip_tick - window < m["time"] <= slip_tick + epoch]
    before = [m for m in recs if m["time"] <= slip_tick - 2 * window and m["flags"] & 1]
    at_100 = [m for m in recs if m["time"] < slip_tick and m["ti_step"] == 7]
    chk.check(len(at_100) > 0, "the channel never ran at T_I = 100 ms before the slip")
    chk.check(len(before) >= 2, f"only {len(before)} valid records up to 200 ms before the slip")
    chk.check(len(covered) >= 10, f"only {len(covered)} records in the 100 ms before the slip "
                                  f"and the 10 ms after it")
    for m in covered:
        chk.check(not m["flags"] & 1, f"t={m['time']}: valid record {m['time'] - slip_tick} ticks "
                                      f"from the slip")
    # A record carries the slip count of its snapshot, and the slip is
    # counted when its window closes, at most one window after the step. So
    # the records of the snapshots in between still show the old count, and
    # every record from a window after the step on must show the new one.
    slips_before = max([m["slips"] for m in recs if m["time"] < slip_tick] + [0])
    after = [m for m in recs if m["time"] > slip_tick]
    counted = [m for m in recs if m["time"] > slip_tick + window]
    chk.check(len(counted) > 0, f"no record more than {window} ticks after the step")
    for m in counted:
        chk.check(m["slips"] > slips_before, f"t={m['time']}: slip count {m['slips']} "
                                             f"{m['time'] - slip_tick} ticks after the step")
    for m in after:
        chk.check(m["slips"] >= slips_before, f"t={m['time']}: slip count {m['slips']} "
                                              f"falls below {slips_before}")
    print(f"slip at tick {slip_tick}: {len(covered)} covered records, all checked invalid, "
          f"slip count {slips_before} before, {max([m['slips'] for m in after] + [0])} at the end")


def side_peak(args, chk):
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    _, sats, _, _ = top_gen.build(args.scenario, args.seed)
    sat = sats[0]
    meas = [meas_fields(w) for w in read_records(os.path.join(args.dir, "meas.txt"))]
    prompts = [prompt_fields(w) for w in read_records(os.path.join(args.dir, "prompt.txt"))]
    length = top_gen.E1_LEN
    period = length * top_gen.E1_SEC
    for index in range(2):
        chan = kv[("side_chan", index)]
        offset = s64(kv[("code_offset", chan)]) / TWO32
        start = kv[("start_tick", chan)]
        mine = [p for p in prompts if p["chan"] == chan]
        chk.check(len(mine) > 0 and all(p["gen"] == 1 for p in mine),
                  f"channel {chan}: no prompts, or prompts of another run")

        # The loop moves the code by well under a tenth of a chip in 10 ms, so
        # a half-chip slew shows as a step between two records
        recs = [m for m in meas if m["kind"] == 1 and m["chan"] == chan]
        errors = []
        for m in recs:
            chips = ((m["period"] * top_gen.E1_SEC + m["sec"]) * length + m["chip"]
                     + m["frac24"] / (1 << 24))
            errors.append(wrap(chips - sat.position(0, m["time"]) / TWO32, period))
            chk.check(m["gen"] == 1 and m["state"] not in (0, 5),
                      f"channel {chan} t={m['time']}: generation {m['gen']} state {m['state']}")
            print(f"channel {chan} t={m['time']}: state {m['state']} flags {m['flags']:#04x} "
                  f"code {errors[-1]:+.4f} chips")
        steps = [k for k in range(1, len(recs)) if abs(errors[k] - errors[k - 1]) > 0.3]
        chk.check(len(steps) == 1, f"channel {chan}: {len(steps)} half-chip steps in the records")
        if len(recs) < 2 or len(steps) != 1:
            continue
        k = steps[0]
        chk.check(abs(errors[k] - errors[k - 1] + offset) < 0.1,
                  f"channel {chan}: step of {errors[k] - errors[k - 1]:+.3f} chips, started "
                  f"{offset:+.1f} off")
        chk.check(recs[k]["time"] - start <= 2 * top_gen.FS,
                  f"channel {chan}: slew after {(recs[k]['time'] - start) / top_gen.FS:.3f} s")

        # Invalid before the slew; on the main lobe of BOC(1,1) (within 1/3
        # chip) after it, and within the code bound of a valid record at the end
        for m, err in zip(recs[:k], errors[:k]):
            chk.check(not m["flags"] & 1, f"channel {chan} t={m['time']}: valid record before "
                                          f"the slew")
        for m, err in zip(recs[k:], errors[k:]):
            chk.check(abs(err) < 1.0 / 3.0, f"channel {chan} t={m['time']}: {err:+.3f} chips "
                                            f"from the truth after the slew")
        end_bound = record_audit.code_limit(0, generator_cn0(sat),
                                            record_audit.TI_MS[0][recs[-1]["ti_step"]])
        chk.check(abs(errors[-1]) <= end_bound, f"channel {chan}: last record {errors[-1]:+.3f} "
                                                f"chips from the truth, bound {end_bound:.4f}")

        # Once on the main peak the channel syncs and tracks, so records after
        # the slew must turn valid, and every valid one must hold the truth
        later_valid = sum(1 for m in recs[k:] if m["flags"] & FLAG_VALID)
        chk.check(later_valid > 0, f"channel {chan}: no valid record after the slew")
        check_valid_truth(chk, f"channel {chan}", recs, mine, sat, 0)
        print(f"channel {chan} started {offset:+.1f} chip: slew between ticks {recs[k - 1]['time']} "
              f"and {recs[k]['time']} ({(recs[k]['time'] - start) / top_gen.FS * 1e3:.0f} ms after "
              f"the start at most), code error {errors[k - 1]:+.3f} before and {errors[k]:+.3f} "
              f"after it, {errors[-1]:+.3f} at the end, "
              f"{sum(1 for m in recs[k:] if m['flags'] & 1)} of {len(recs) - k} later records valid")


# A slew applies this many ticks after the end of the window that orders it (kg_lock section,
# Verdicts and flags)
SLEW_DELAY_TICKS = 2048


def sync_snap(args, chk):
    """Records of snapshots between the window that orders the sync slew and the slew's apply
    tick carry the old secondary index, so every one of them must be invalid, and records after
    the apply tick must carry the signal's secondary index."""
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    _, sats, _, _ = top_gen.build(args.scenario, args.seed)
    sat = sats[0]
    chan = kv[("e1_chan", 0)]
    marks = {}
    with open(os.path.join(args.dir, "marks.txt")) as f:
        for line in f:
            key, value = line.split()
            marks.setdefault(key, []).append(int(value))
    sync_tick = marks["sync"][0]
    aligned = marks["aligned"]
    meas = [meas_fields(w) for w in read_records(os.path.join(args.dir, "meas.txt"))]
    prompts = [prompt_fields(w) for w in read_records(os.path.join(args.dir, "prompt.txt"))]
    recs = [m for m in meas if m["kind"] == 1 and m["chan"] == chan and m["gen"] == 1]
    mine = [p for p in prompts if p["chan"] == chan and p["gen"] == 1]
    length, nsec = top_gen.E1_LEN, top_gen.E1_SEC

    # The ordering window ends at the channel's last dump before the sync event
    before = [p["tick"] for p in mine if p["tick"] <= sync_tick & 0xFFFFFFFF]
    chk.check(len(before) > 0, "no dump of the channel before the sync event")
    if not before:
        return
    window_end = (sync_tick & ~0xFFFFFFFF) | before[-1]
    apply_tick = window_end + SLEW_DELAY_TICKS
    print(f"sync event at tick {sync_tick}, ordering window ended at {window_end}, slew applies "
          f"at {apply_tick}; aligned snapshots at "
          + ", ".join(f"{t} (+{t - sync_tick})" for t in aligned))
    chk.check(all(window_end < t < apply_tick for t in aligned),
              "the aligned snapshots do not all lie between the ordering window and the apply tick")

    def code_error(m):
        chips = ((m["period"] * nsec + m["sec"]) * length + m["chip"]) + m["frac24"] / (1 << 24)
        return wrap(chips - sat.position(0, m["time"]) / TWO32, length * nsec)

    for m in recs:
        err = code_error(m)
        print(f"t={m['time']} (+{m['time'] - sync_tick}) state {m['state']} flags {m['flags']:#04x}"
              f" code {err:+.3f} chips ({err / length:+.2f} code epochs)")

    # The three aligned records: present, and invalid
    for t in aligned:
        hit = [m for m in recs if m["time"] == t]
        chk.check(len(hit) == 1, f"{len(hit)} records of the aligned snapshot at {t}")
        for m in hit:
            chk.check(not m["flags"] & FLAG_VALID,
                      f"t={t} (+{t - sync_tick}, {apply_tick - t} ticks before the slew applies): "
                      f"valid record (flags {m['flags']:#04x}) with the code "
                      f"{code_error(m) / length:+.2f} code epochs from the signal")

    # No valid record off the signal's secondary index, and after the apply tick every synced
    # record on it
    for m in recs:
        err = code_error(m)
        if abs(err) >= 0.5:
            chk.check(not m["flags"] & FLAG_VALID,
                      f"t={m['time']}: valid record {err:+.1f} chips from the signal")
    after = [m for m in recs if m["time"] > apply_tick and m["flags"] & FLAG_SYNC]
    chk.check(len(after) > 0, "no synced record after the slew applies")
    for m in after:
        err = code_error(m)
        chk.check(abs(err) < 0.5, f"t={m['time']}: synced record after the slew {err:+.1f} chips "
                                  f"from the signal")
    check_valid_truth(chk, f"channel {chan}", recs, mine, sat, 0)


def latency(args, chk):
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    _, sats, _, _ = top_gen.build(args.scenario, args.seed)
    sat = sats[0]
    meas = [meas_fields(w) for w in read_records(os.path.join(args.dir, "meas.txt"))]
    prompts = [prompt_fields(w) for w in read_records(os.path.join(args.dir, "prompt.txt"))]
    start = kv[("start_tick", 0)]
    chans = kv[("channels", 0)]
    # Dumps in the last 0.2 ms of the run may still be on their way
    last = kv[("ticks", 0)] - 4_800
    expect = [t & 0xFFFFFFFF for t, _ in dump_ticks(sat, 1, start, last)]
    by_tick = {}
    for chan in range(chans):
        mine = [p for p in prompts if p["chan"] == chan and p["tick"] <= last]
        ticks = [p["tick"] for p in mine]
        chk.check(ticks == expect, f"channel {chan}: prompt ticks {ticks[:8]}, expected "
                                   f"{expect[:8]}")
        for p in mine:
            by_tick.setdefault(p["tick"], []).append(p)

    # Every channel sees the same samples from the same state, so any update
    # applied at another tick would show in the prompts that follow it
    for tick, group in sorted(by_tick.items()):
        values = {(p["pilot_i"], p["pilot_q"], p["data_i"], p["data_q"]) for p in group}
        chk.check(len(group) == chans and len(values) == 1,
                  f"dump tick {tick}: {len(group)} prompts, {len(values)} distinct values")
    print(f"prompts: {len(prompts)} records, {len(expect)} dump ticks, all {chans} channels at "
          f"each")

    headers = [m for m in meas if m["kind"] == 0]
    recs = [m for m in meas if m["kind"] == 1]
    chk.check(len(headers) >= 1, "no measurement epoch")
    loaded = s32(kv[("start", 2)])
    for h in headers:
        group = [m for m in recs if m["time"] == h["time"]]
        chk.check(sorted(m["chan"] for m in group) == list(range(chans)),
                  f"epoch at tick {h['time']}: records of {len(group)} channels")
        states = {(m["period"], m["sec"], m["chip"], m["frac24"], m["carr"], m["code_rate"],
                   m["carr_rate"]) for m in group}
        chk.check(len(states) == 1, f"epoch at tick {h['time']}: {len(states)} distinct NCO states")
        chk.check(all(m["carr_rate"] != loaded for m in group),
                  f"epoch at tick {h['time']}: carrier rate still the loaded one")
        since = [t for t in expect if t <= h["time"] & 0xFFFFFFFF]
        # The scenario places the snapshot a few ticks after an apply tick
        # (dump + 2,048), where an update applied late would split the states
        if args.scenario != "corner_small":
            chk.check(bool(since) and 2048 < h["time"] - since[-1] <= 2048 + 100,
                      f"epoch at tick {h['time']}: "
                      f"{h['time'] - since[-1] if since else -1} ticks after the last dump, "
                      f"not just after its apply tick")
        print(f"epoch at tick {h['time']}: {len(group)} channel records with one NCO state, "
              f"{h['time'] - since[-1] if since else -1} ticks after the last dump, Doppler "
              f"{group[0]['carr_rate'] * top_gen.FS / TWO32:.2f} Hz (truth "
              f"{sat.f5 * top_gen.FS / TWO32:.2f} Hz)")


def acq_cold(args, chk):
    """Cold result against the truth: the code phase within one half chip plus
    the code Doppler over the job that the replica did not follow (the job's
    centre is 0 Hz), and the Doppler within one verification slot spacing."""
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    path = os.path.join(args.dir, "acq_result.txt")
    if not os.path.exists(path):
        chk.check(False, "no acq_result.txt")
        return
    with open(path) as f:
        fields = f.read().split()
    submit = int(fields[0])
    result = [int(w, 16) for w in fields[1:7]]
    g1, r1 = kv[("truth_g1", 0)], kv[("truth_r1", 0)]
    f1 = s32(kv[("truth_f1", 0)])
    nominal = top_gen.E1_NOMINAL * TWO32
    chips = ((g1 + r1 * submit) % (top_gen.E1_LEN * TWO32)) / TWO32
    half_true = (2 * chips - (submit % 96_000) * 8184 / 96_000) % 8184
    half = result[1] & 0x3FFF
    drift = 2 * (r1 - nominal) / TWO32 * ((result[5] - submit) % TWO32)
    error = (half - half_true + 4092) % 8184 - 4092
    bound = 1.0 + abs(drift)
    print(f"acq_cold: result half chip {half}, truth {half_true:.3f} at tick {submit}, "
          f"error {error:+.3f}, bound {bound:.3f} (code Doppler drift {drift:+.3f})")
    chk.check(abs(error) <= bound, f"code phase {half} is {error:+.3f} half chips from the "
                                   f"truth {half_true:.3f}, bound {bound:.3f}")
    rate_error = s32(result[2] - f1)
    step_verify = 119_305 >> 2
    print(f"acq_cold: result rate {s32(result[2])}, truth {f1}, error {rate_error} "
          f"({rate_error / TWO32 * 24e6:+.1f} Hz), bound {step_verify}")
    chk.check(abs(rate_error) <= step_verify, f"Doppler error {rate_error}, bound {step_verify}")
    chk.check(result[0] & 3 == 3, f"result word 0 {result[0]:08x}: not detected and verified")


def acq_cold_full(args, chk):
    """The whole-code cold search: the acq_cold checks, the result's cell against the cell the
    satellite was placed on in the last batch, and the dwells and time it took."""
    acq_cold(args, chk)
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    path = os.path.join(args.dir, "acq_result.txt")
    if not os.path.exists(path):
        return
    with open(path) as f:
        fields = f.read().split()
    if len(fields) < 8:
        chk.check(False, "acq_result.txt has no dwell count")
        return
    submit, tick, dwells = int(fields[0]), int(fields[6], 16), int(fields[7])
    half = int(fields[2], 16) & 0x3FFF
    truth = kv[("truth_half", 0)]
    c0 = kv[("acq_c0", 0)]
    batch = ((half - c0) % 8184) // 256
    elapsed = ((tick - submit) % TWO32) / 24_000
    print(f"acq_cold_full: cell {half} in batch {batch}, placed on {truth}; {dwells} dwells, "
          f"{elapsed:.1f} ms from the submission to the verified result")
    chk.check(abs((half - truth + 4092) % 8184 - 4092) <= 1, f"cell {half}, satellite placed on {truth}")
    chk.check(batch == 31, f"cell {half} is in batch {batch}, not the last")
    chk.check(dwells >= 34, f"{dwells} dwells, fewer than 32 search and 2 verification dwells")


def acq_queue(args, chk, reacq):
    """Results in queue order: host jobs 1 to 9, then the E1 channel's
    reacquisition job {01, channel}, and nothing from the E5a channel."""
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    path = os.path.join(args.dir, "acq_results.txt")
    if not os.path.exists(path):
        chk.check(False, "no acq_results.txt")
        return
    with open(path) as f:
        results = [[int(w, 16) for w in line.split()] for line in f if line.strip()]
    ids = [r[0] >> 24 for r in results]
    expected = list(range(1, 10))
    e1 = kv[("e1_chan", 0)]
    if reacq:
        expected.append(0x40 | e1)
    print(f"acq_queue: result ids {[hex(i) for i in ids]}")
    chk.check(ids == expected, f"result ids {ids}, expected {expected}")
    for r in results:
        if r[0] >> 24 == (0x40 | e1):
            chk.check((r[0] >> 8) & 0x3F == e1 and (r[0] >> 16) & 0xFF == 1,
                      f"reacquisition result {r[0]:08x}: channel or generation")
            chk.check(r[0] & 3 == 0, f"reacquisition result {r[0]:08x} detected on noise")


def multipath_envelope(sat, band, mode):
    """Settled code error (chips, truth minus replica) of a DLL mode under the satellite's ray,
    from the float model on the band-limited correlation function. With a fading ray it is the
    largest over the ray's phase."""
    import kg_multipath
    if not sat.rays:
        return 0.0
    ray = sat.rays[0]
    name = "e1" if band == 0 else "e5a"
    corr = kg_multipath.Correlation(name)
    delay = ray.delay * (1.0 if band == 0 else 10.0)
    scale = 1.0 if band == 0 else 115.0 / 154.0
    phases = ([2 * math.pi * k / 16 for k in range(16)] if ray.fading
              else [2 * math.pi * scale * ray.phase])
    errors = [kg_multipath.settled_error(corr, name, mode, delay, ray.amplitude, phase)
              for phase in phases]
    return max(abs(e) for e in errors)


def mp_flow(args, chk):
    """E1 in double-delta under a ray: the multipath set in the records, every valid record
    within the code bound plus the envelope of the set it was taken with, and the E5a channel
    handed over from it valid against the truth."""
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    _, sats, _, _ = top_gen.build(args.scenario, args.seed)
    sat = sats[0]
    meas = [meas_fields(w) for w in read_records(os.path.join(args.dir, "meas.txt"))]
    prompts = [prompt_fields(w) for w in read_records(os.path.join(args.dir, "prompt.txt"))]
    e1, e5 = kv[("e1_chan", 0)], kv[("e5_chan", 0)]
    envelope = {(0, "standard"): multipath_envelope(sat, 0, "standard"),
                (0, "double_delta"): multipath_envelope(sat, 0, "double_delta"),
                (1, "standard"): multipath_envelope(sat, 1, "standard")}
    print("envelopes under the ray (chips): " + ", ".join(
        f"{'E1' if b == 0 else 'E5a'} {mode} {value:.4f}" for (b, mode), value in envelope.items()))

    recs = [m for m in meas if m["kind"] == 1 and m["chan"] == e1]
    multipath = [m for m in recs if m["tap_set"] & 1]
    chk.check(len(multipath) > 0, f"E1 channel {e1}: no record in the multipath set")
    if multipath:
        first = recs.index(multipath[0])
        later = recs[first:]
        back = [m for m in later if not m["tap_set"] & 1 and m["gen"] == multipath[0]["gen"]]
        chk.check(not back, f"E1 channel {e1}: {len(back)} records back in the standard set after "
                            f"t={multipath[0]['time']} without a coast, pull-in or reload")
        for m in multipath:
            chk.check(m["state"] == TRACK, f"E1 t={m['time']}: multipath set in state {m['state']}")
    valid_mp = [m for m in multipath if m["flags"] & FLAG_VALID]
    chk.check(len(valid_mp) >= 5, f"E1 channel {e1}: {len(valid_mp)} valid records in the "
                                  f"multipath set, expected at least 5")

    def e1_extra(m):
        return envelope[(0, "double_delta" if m["tap_set"] & 1 else "standard")]

    check_valid_truth(chk, f"E1 channel {e1}", recs, [p for p in prompts if p["chan"] == e1],
                      sat, 0, code_extra=e1_extra)
    for tap_set, label in ((0, "standard"), (1, "multipath")):
        chosen = [m for m in recs if m["flags"] & FLAG_VALID and (m["tap_set"] & 1) == tap_set]
        if chosen:
            codes = [wrap(((m["period"] * top_gen.E1_SEC + m["sec"]) * top_gen.E1_LEN + m["chip"]
                           + m["frac24"] / (1 << 24)) - sat.position(0, m["time"]) / TWO32,
                          top_gen.E1_LEN * top_gen.E1_SEC) for m in chosen]
            print(f"E1 {label} set: {len(chosen)} valid records, mean code error "
                  f"{sum(codes) / len(codes):+.4f} chips (truth minus replica envelope "
                  f"{envelope[(0, 'double_delta' if tap_set else 'standard')]:.4f})")

    recs5 = [m for m in meas if m["kind"] == 1 and m["chan"] == e5]
    chk.check(any(m["gen"] == 1 for m in recs5), f"E5a channel {e5}: no record after the handover")
    valid5 = check_valid_truth(chk, f"E5a channel {e5}", recs5,
                               [p for p in prompts if p["chan"] == e5], sat, 1,
                               code_extra=lambda m: envelope[(1, "standard")])
    chk.check(valid5 > 0, f"E5a channel {e5}: no valid record after the handover")
    chk.check(all(not m["tap_set"] & 1 for m in recs5),
              f"E5a channel {e5} in standard mode shows the multipath set")


def acq_half_truth(sat, tick):
    """Half-chip code phase of the acquisition's search grid, as acq_cold defines it."""
    chips = ((sat.g1 + sat.r1 * tick) % (top_gen.E1_LEN * TWO32)) / TWO32
    return (2 * chips - (tick % 96_000) * 8184 / 96_000) % 8184


def code_commit(args, chk):
    """The channel's reacquisition job, queued before the commit of a new code slot, searched
    and loaded the old slot's satellite A: its result on A's code phase and Doppler, and the
    records of the loaded run valid against A."""
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    _, sats, _, _ = top_gen.build(args.scenario, args.seed)
    sat, other = sats
    e1 = kv[("e1_chan", 0)]
    path = os.path.join(args.dir, "acq_results.txt")
    if not os.path.exists(path):
        chk.check(False, "no acq_results.txt")
        return
    with open(path) as f:
        results = [[int(w, 16) for w in line.split()] for line in f if line.strip()]
    ids = [r[0] >> 24 for r in results]
    print(f"code_commit: result ids {[hex(i) for i in ids]}")
    chk.check(ids == [1, 2, 0x40 | e1], f"result ids {ids}, expected [1, 2, {0x40 | e1}]")
    mine = [r for r in results if r[0] >> 24 == (0x40 | e1)]
    if mine:
        r = mine[0]
        chk.check(r[0] & 3 == 3, f"reacquisition result {r[0]:08x}: not detected and verified")
        chk.check((r[0] >> 8) & 0x3F == e1 and (r[0] >> 16) & 0xFF == 1,
                  f"reacquisition result {r[0]:08x}: channel or generation")
        tick = r[5]
        half = r[1] & 0x3FFF
        error = (half - acq_half_truth(sat, tick) + 4092) % 8184 - 4092
        wrong = (half - acq_half_truth(other, tick) + 4092) % 8184 - 4092
        rate_error = s32(r[2] - sat.f1)
        print(f"code_commit: reacquisition result half chip {half}, {error:+.2f} from satellite A "
              f"(slot {sat.slot}) and {wrong:+.2f} from B (slot {other.slot}), rate error "
              f"{rate_error} ({rate_error * top_gen.FS / TWO32:+.1f} Hz)")
        chk.check(abs(error) <= 2, f"reacquisition code phase {error:+.2f} half chips from A")
        chk.check(abs(rate_error) <= 7_500, f"reacquisition Doppler {rate_error} units from A")
    meas = [meas_fields(w) for w in read_records(os.path.join(args.dir, "meas.txt"))]
    prompts = [prompt_fields(w) for w in read_records(os.path.join(args.dir, "prompt.txt"))]
    recs = [m for m in meas if m["kind"] == 1 and m["chan"] == e1]
    loaded = [m for m in recs if m["gen"] == 2]
    chk.check(len(loaded) > 0, f"channel {e1}: no record of the run the load started")
    valid = check_valid_truth(chk, f"channel {e1}", recs, [p for p in prompts if p["chan"] == e1],
                              sat, 0)
    later = [m for m in loaded if m["flags"] & FLAG_VALID]
    chk.check(len(later) > 0, f"channel {e1}: no valid record after the load, {valid} in all")


def wrap_nco(fields, apply, tick):
    """NCO state of a run at sample tick (after the apply tick's commands): period, secondary
    index, chip, fraction and carrier phase. A chip at or beyond the last one ends the epoch at
    the first carry, and the chip index then starts again from 0."""
    cycles, phase, rate_f, frac, rate_c, pos, period = fields
    length, nsec = top_gen.E1_LEN, top_gen.E1_SEC
    n = tick - apply
    carr = s64((s32(cycles) << 32) + phase + s32(rate_f) * n)
    chip0, sec0 = pos & 0x3FFF, (pos >> 16) & 0x7F
    carries, fraction = divmod(frac + rate_c * n, TWO32)
    if chip0 >= length - 1:
        ends, chip = (0, chip0) if carries == 0 else (1 + (carries - 1) // length,
                                                      (carries - 1) % length)
    else:
        ends, chip = divmod(chip0 + carries, length)
    period = (period + (sec0 + ends) // nsec) & 0xFFFF
    return period, (sec0 + ends) % nsec, chip, fraction, carr


def wrap_dumps(fields, apply, last_tick):
    """Dump ticks of a run up to last_tick, each with the secondary index of the epoch that
    ended."""
    _, _, _, frac, rate_c, pos, _ = fields
    length, nsec = top_gen.E1_LEN, top_gen.E1_SEC
    chip0, sec0 = pos & 0x3FFF, (pos >> 16) & 0x7F
    out = []
    if rate_c == 0:
        return out
    k = 1
    while True:
        carries = 1 + (k - 1) * length if chip0 >= length - 1 else k * length - chip0
        tick = apply - (-(carries * TWO32 - frac) // rate_c)
        if tick > last_tick:
            return out
        out.append((tick, (sec0 + k - 1) % nsec))
        k += 1


def wrap_still(args, chk):
    """Every snapshot against the NCO state of the run the truth puts there, and the prompts
    of every second run against its dump ticks, secondary chips and satellite."""
    kv = load_setup(os.path.join(args.dir, "setup.txt"))
    _, sats, _, _ = top_gen.build(args.scenario, args.seed)
    path = os.path.join(args.dir, "applies.txt")
    if not os.path.exists(path):
        chk.check(False, "no applies.txt")
        return
    applies, served = {}, None
    with open(path) as f:
        for line in f:
            words = line.split()
            if words[:1] == ["apply"]:
                applies[(int(words[1]), int(words[2]))] = int(words[3])
            elif words[:1] == ["served"]:
                served = int(words[1])
    chans = [kv[("chan", k)] for k in range(len(sats))]
    snaps = [kv[("snap", k)] for k in range(len([key for key in kv if key[0] == "snap"]))]
    chk.check(served is not None, "applies.txt gives no last served tick")
    runs = {}
    for chan in chans:
        for run, key in ((1, "start"), (2, "restart")):
            fields = tuple(kv[(key, chan * 8 + j)] & 0xFFFFFFFF for j in range(7))
            present = (chan, run) in applies
            chk.check(present, f"channel {chan}: no apply tick of start {run}")
            if present:
                runs[(chan, run)] = (fields, applies[(chan, run)])
        chk.check(applies.get((chan, 2)) == kv[("apply2", chan)],
                  f"channel {chan}: second start applied at {applies.get((chan, 2))}, planned "
                  f"{kv[('apply2', chan)]}")
    if len(runs) != 2 * len(chans) or served is None:
        return

    def run_at(chan, tick):
        """Run of a channel at a sample tick, or None while it is idle."""
        if tick >= runs[(chan, 2)][1]:
            return 2
        return 1 if tick >= runs[(chan, 1)][1] else None

    # Snapshots: one header per released snapshot, with the records of the channels the truth
    # has active, each equal to its run's state in every bit
    meas = [meas_fields(w) for w in read_records(os.path.join(args.dir, "meas.txt"))]
    headers = [m for m in meas if m["kind"] == 0]
    chk.check([h["time"] for h in headers] == snaps[:-1],
              f"snapshots at {[h['time'] for h in headers]}, planned {snaps[:-1]}")
    compared = 0
    for h in headers:
        t = h["time"]
        group = {m["chan"]: m for m in meas if m["kind"] == 1 and m["time"] == t}
        want = sorted(c for c in chans if run_at(c, t) is not None)
        chk.check(sorted(group) == want and h["chan"] == len(want),
                  f"snapshot {t}: records of channels {sorted(group)} (header {h['chan']}), "
                  f"active {want}")
        for chan, m in sorted(group.items()):
            run = run_at(chan, t)
            if run is None:
                continue
            fields, apply = runs[(chan, run)]
            period, sec, chip, frac, carr = wrap_nco(fields, apply, t)
            tag = f"snapshot {t} channel {chan}"
            chk.check(m["gen"] == run, f"{tag}: generation {m['gen']}, truth {run} (start {run} "
                                       f"applied at {apply})")
            chk.check(not m["flags"] & 0x20, f"{tag}: E5a band flag")
            got = (m["period"], m["sec"], m["chip"], m["frac24"])
            truth = (period, sec, chip, frac >> 8)
            chk.check(got == truth, f"{tag}: code phase {got}, truth {truth}")
            chk.check(m["carr"] == carr, f"{tag}: carrier phase {m['carr']}, truth {carr}")
            chk.check(m["carr_rate"] == s32(fields[2]) and m["code_rate"] == fields[4],
                      f"{tag}: rates {m['carr_rate']}, {m['code_rate']}, truth {s32(fields[2])}, "
                      f"{fields[4]}")
            compared += 1
            print(f"{tag}: generation {m['gen']}, chip {m['chip']}, secondary {m['sec']}, "
                  f"period {m['period']}")

    # Prompts: none from a first run, and every dump of a second run up to the last served tick
    # less a margin for the ring, on the truth's tick and secondary chip, with the satellite's
    # pilot on I for every epoch that is not a start's few samples before the wrap
    prompts = [prompt_fields(w) for w in read_records(os.path.join(args.dir, "prompt.txt"))]
    chk.check(all(p["chan"] in chans and p["gen"] == 2 and p["kind"] == 2 for p in prompts),
              "prompt records of other channels, generations or kinds: " + str(sorted(
                  {(p["chan"], p["gen"], p["kind"]) for p in prompts
                   if p["chan"] not in chans or p["gen"] != 2 or p["kind"] != 2})))
    for chan, sat in zip(chans, sats):
        fields, apply = runs[(chan, 2)]
        mine = [p for p in prompts if p["chan"] == chan and p["gen"] == 2]
        expect = wrap_dumps(fields, apply, served)
        due = [e for e in expect if e[0] <= served - 200]
        chk.check(len(due) <= len(mine) <= len(expect),
                  f"channel {chan}: {len(mine)} prompts, truth {len(due)} to {len(expect)}")
        previous = apply
        for k, p in enumerate(mine[:len(expect)]):
            t, index = expect[k]
            tag = f"channel {chan} prompt {k}"
            chk.check(p["tick"] == t, f"{tag}: tick {p['tick']}, truth {t}")
            chip = int(sat.sec1[index])
            chk.check(p["sec_chip"] == chip, f"{tag}: secondary chip {p['sec_chip']} of index "
                                             f"{index}, truth {chip}")
            span = t - previous
            if span >= 1000:
                expected = 6.0 * sat.amp * span
                sign = 1 - 2 * chip
                on_signal = p["pilot_i"] * sign > 0.5 * expected
                chk.check(on_signal and abs(p["pilot_q"]) < 0.3 * expected,
                          f"{tag}: pilot ({p['pilot_i']}, {p['pilot_q']}), expected about "
                          f"{sign * expected:.0f} on I")
            print(f"{tag}: tick {p['tick']} ({t - apply} after the apply tick {apply}), pilot "
                  f"({p['pilot_i']}, {p['pilot_q']}), secondary chip {p['sec_chip']}")
            previous = t
    chk.check(compared > 0, "no snapshot record compared")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("dir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    chk = Checker(args.scenario)
    if args.scenario in ("smoke", "shipped"):
        smoke(args, chk)
    elif args.scenario in ("rings", "burst"):
        rings(args, chk)
    elif args.scenario in ("e2e", "e2e_short"):
        e2e(args, chk)
    elif args.scenario == "side_peak":
        side_peak(args, chk)
    elif args.scenario in ("latency", "latency_small", "corner_small"):
        latency(args, chk)
    elif args.scenario == "slip":
        slip(args, chk)
    elif args.scenario == "sync_snap":
        sync_snap(args, chk)
    elif args.scenario == "acq_cold":
        acq_cold(args, chk)
    elif args.scenario == "acq_cold_full":
        acq_cold_full(args, chk)
    elif args.scenario in ("acq_queue", "acq_refuse"):
        acq_queue(args, chk, args.scenario == "acq_queue")
    elif args.scenario == "mp_flow":
        mp_flow(args, chk)
    elif args.scenario == "code_commit":
        code_commit(args, chk)
    elif args.scenario == "wrap_still":
        wrap_still(args, chk)
    elif args.scenario.startswith("dme"):
        interference.check_dme(args.dir, load_setup(os.path.join(args.dir, "setup.txt")), chk,
                               args.seed)
    elif args.scenario.startswith("cw_"):
        kv = load_setup(os.path.join(args.dir, "setup.txt"))
        meas = [meas_fields(w) for w in read_records(os.path.join(args.dir, "meas.txt"))]
        cw_tones.check(args, chk, meas, kv)
    else:
        chk.check(False, f"no checker for {args.scenario}")
    return chk.done()


if __name__ == "__main__":
    sys.exit(main())
