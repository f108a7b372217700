#!/usr/bin/env python3
"""Record audit: decode the DMA'd rings of a top-level run and check them against the truth."""
import argparse
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import top_gen  # noqa: E402

FS = 24_000_000
TWO32 = 1 << 32
EPOCH_TICKS = 240_000
LENGTH = (4092, 10230)
TI_MS = ((4, 4, 12, 20, 40, 60, 80, 100), (1, 4, 10, 20, 40, 60, 80, 100))
STATES = ("idle", "pull-in", "sec-sync", "track", "coast", "reacq")
TRACK = 3

FLAG_VALID, FLAG_LOCK, FLAG_SYNC, FLAG_COAST = 1, 2, 4, 8
FLAG_SAT, FLAG_E5A, FLAG_SLIP, FLAG_UNRESOLVED = 16, 32, 64, 128

# Limits on a valid record
#
# Carrier phase: the 60-degree ATAN2 threshold that requirement 2 names as a
# phase error on a valid epoch. Doppler: a rate error that turns the phase by
# that same 60 degrees within one T_I. Code: six sigma of the thermal jitter
# of a coherent early-late DLL (the reference thesis, section 3.6.3, at
# unlimited bandwidth), with the early-late spacing and code bandwidth of
# requirement 1 and the generator's C/N0. Six sigma leaves a correct design
# about one chance in 10^8 per record. We use the BPSK form for E1 as well,
# which is looser than the BOC(1,1) figure. C/N0: the 1 dB of requirement 4,
# with the generator's C/N0 standing in for the clean run.
CARRIER_LIMIT = 1.0 / 6.0
CN0_LIMIT_DB = 1.0
SIGMAS = 6.0
SPACING = (0.5, 1.0)


def code_limit(band, cn0_db, ti_ms):
    cn0 = 10 ** (cn0_db / 10)
    b_l = 10.0 / 3.0 if ti_ms == 60 else 5.0
    spacing = SPACING[band]
    var = b_l * (1 - 0.5 * b_l * ti_ms * 1e-3) * spacing / (2 * cn0)
    return SIGMAS * math.sqrt(var)


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def wrap(value, period):
    value %= period
    return value - period if value >= period / 2 else value


def read_words(path, per_record):
    records = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != per_record:
                raise SystemExit(f"{path}:{number}: {len(fields)} words, expected {per_record}")
            records.append([int(x, 16) for x in fields])
    return records


def decode_meas(words):
    w0 = words[0]
    rec = {
        "flags": w0 & 0xFF,
        "gen": w0 >> 8 & 0xFF,
        "chan": w0 >> 16 & 0xFF,
        "kind": w0 >> 24 & 0xFF,
        "seq": w0 >> 32,
        "time_tick": words[1],
        "code_phase": words[2],
        "carr_phase": words[3],
        "code_rate": words[4] & 0xFFFFFFFF,
        "carr_rate": signed(words[4] >> 32, 32),
        "epoch": words[5] & 0xFFFF,
        "ti_step": words[5] >> 16 & 0xFF,
        "state": words[5] >> 24 & 0xFF,
        "slip_count": words[5] >> 32 & 0xFFFF,
        "cn0": words[5] >> 48,
        "pps_stamp": words[6],
        "reserved": words[7] & 0x00FFFFFFFFFFFFFF,
        "tap_set": words[7] >> 56,
    }
    code = rec["code_phase"]
    rec["period"] = code >> 48
    rec["sec"] = code >> 40 & 0x7F
    rec["chip"] = code >> 24 & 0x3FFF
    rec["frac"] = code & 0xFFFFFF
    rec["code_pad"] = (code >> 47 & 1, code >> 38 & 3)
    return rec


def decode_prompt(words):
    w0 = words[0]
    return {
        "sec_chip": w0 & 0xFF,
        "gen": w0 >> 8 & 0xFF,
        "chan": w0 >> 16 & 0xFF,
        "kind": w0 >> 24 & 0xFF,
        "seq": w0 >> 32,
        "pilot_i": words[1] & 0xFFFFFFFF,
        "tick": words[1] >> 32,
        "data_i": words[2] & 0xFFFFFFFF,
        "pilot_q": words[2] >> 32,
        "reserved": words[3] & 0xFFFFFFFF,
        "data_q": words[3] >> 32,
    }


def sign_extended24(value):
    top = value >> 23
    return top in (0, (1 << 9) - 1)


class Audit:
    def __init__(self, scenario, seed, directory):
        setup, sats, ticks, _ = top_gen.build(scenario, seed)
        self.sat = sats[0]
        self.ticks = ticks
        self.cfg = {}
        self.keys = {}
        for line in setup.lines:
            key, index, value = line.split()
            self.keys.setdefault(key, {})[int(index, 16)] = int(value, 16)
        for index, value in self.keys.get("cfg", {}).items():
            self.cfg.setdefault(index // 8, [0] * 8)[index % 8] = value
        self.slip = self.sat.slip
        self.directory = directory
        self.errors = []
        self.checks = 0
        self.lines = []

    def check(self, ok, case):
        self.checks += 1
        if not ok:
            self.errors.append(case)

    def say(self, text):
        self.lines.append(text)

    def band(self, chan):
        return self.cfg[chan][0] & 1 if chan in self.cfg else None

    def sec_length(self, chan):
        return self.cfg[chan][4] & 0xFF

    def truth(self, band, tick):
        """Truth code position (2^-32 chip), carrier phase (2^-32 cycle) and rates at a tick."""
        g = self.sat.position(band, tick)
        f, theta = (self.sat.f1, self.sat.theta1) if band == 0 else (self.sat.f5, self.sat.theta5)
        r = self.sat.r1 if band == 0 else self.sat.r5
        phase = theta + f * tick
        if self.slip is not None and self.slip[0] == band and tick >= self.slip[1]:
            phase += int(round(self.slip[2] * TWO32))
        return g, phase, f, r

    # Measurement ring

    def meas(self, records):
        epochs = []
        header = None
        left = 0
        last_seq = None
        for index, words in enumerate(records):
            rec = decode_meas(words)
            rec["index"] = index
            tag = f"meas record {index} (seq {rec['seq']})"
            if last_seq is not None:
                self.check(rec["seq"] == (last_seq + 1) % TWO32,
                           f"{tag}: seq expected {(last_seq + 1) % TWO32}, observed {rec['seq']}")
            last_seq = rec["seq"]
            self.check(rec["reserved"] == 0, f"{tag}: reserved expected 0, observed {rec['reserved']:x}")
            if rec["kind"] == 0:
                self.check(left == 0, f"{tag}: header expected after {left} more channel records")
                self.header(rec, header, tag)
                header = rec
                left = rec["chan"]
                epochs.append((rec, []))
            elif rec["kind"] == 1:
                if header is None or left == 0:
                    self.check(False, f"{tag}: channel record outside an epoch's announced count")
                    continue
                left -= 1
                self.channel_fields(rec, header, epochs[-1][1], tag)
                epochs[-1][1].append(rec)
            else:
                self.check(False, f"{tag}: kind expected 0 or 1, observed {rec['kind']}")
        if epochs and left:
            self.say(f"last epoch cut short by the end of the run, {left} records missing")
        return epochs

    def header(self, rec, previous, tag):
        zero = ("code_phase", "carr_phase", "code_rate", "carr_rate", "ti_step", "state",
                "slip_count", "cn0")
        for name in zero:
            self.check(rec[name] == 0, f"{tag}: header {name} expected 0, observed {rec[name]}")
        self.check(rec["flags"] & 0xF8 == 0, f"{tag}: header flags 7:3 expected 0, observed {rec['flags']:#x}")
        seen = rec["flags"] >> 2 & 1
        if not seen:
            self.check(rec["pps_stamp"] == 0 and rec["flags"] & 3 == 0,
                       f"{tag}: no PPS seen, stamp and phase expected 0, observed {rec['pps_stamp']}")
        else:
            self.check(rec["pps_stamp"] < rec["time_tick"],
                       f"{tag}: PPS stamp expected before the snapshot, observed {rec['pps_stamp']}")
        if previous is not None:
            step = 1 + rec["gen"]
            self.check(rec["epoch"] == (previous["epoch"] + step) & 0xFFFF,
                       f"{tag}: epoch expected {(previous['epoch'] + step) & 0xFFFF} "
                       f"({rec['gen']} dropped), observed {rec['epoch']}")
            self.check(rec["time_tick"] == previous["time_tick"] + step * EPOCH_TICKS,
                       f"{tag}: time_tick expected {previous['time_tick'] + step * EPOCH_TICKS}, "
                       f"observed {rec['time_tick']}")
            self.check(rec["gen"] == 0, f"{tag}: dropped epochs expected 0, observed {rec['gen']}")

    def channel_fields(self, rec, header, earlier, tag):
        for name in ("time_tick", "epoch", "pps_stamp"):
            self.check(rec[name] == header[name],
                       f"{tag}: {name} expected the header's {header[name]}, observed {rec[name]}")
        band = self.band(rec["chan"])
        self.check(band is not None, f"{tag}: channel {rec['chan']} is not configured")
        if band is not None:
            self.check(bool(rec["flags"] & FLAG_E5A) == bool(band),
                       f"{tag}: band flag expected {band}, observed {rec['flags'] >> 5 & 1}")
            sec_len = self.sec_length(rec["chan"])
            self.check(rec["chip"] < LENGTH[band],
                       f"{tag}: chip expected below {LENGTH[band]}, observed {rec['chip']}")
            self.check(sec_len == 0 or rec["sec"] < sec_len,
                       f"{tag}: secondary index expected below {sec_len}, observed {rec['sec']}")
        self.check(rec["code_pad"] == (0, 0),
                       f"{tag}: code_phase bits 47 and 39:38 expected 0, observed {rec['code_pad']}")
        self.check(rec["state"] < len(STATES), f"{tag}: state expected 0 to 5, observed {rec['state']}")
        self.check(rec["ti_step"] < 8, f"{tag}: T_I step expected 0 to 7, observed {rec['ti_step']}")
        if earlier:
            self.check(rec["chan"] > earlier[-1]["chan"],
                       f"{tag}: channels expected in ascending order, observed {rec['chan']} "
                       f"after {earlier[-1]['chan']}")

    def validity(self, epochs):
        """Rules of the kg_meas validity section that the records themselves show."""
        by_chan = {}
        for k, (header, recs) in enumerate(epochs):
            present = {rec["chan"]: rec for rec in recs}
            for chan, history in by_chan.items():
                if chan not in present and history and history[-1][0] == k - 1:
                    self.note_gone(history[-1][1], "no record in the next epoch")
            for rec in recs:
                history = by_chan.setdefault(rec["chan"], [])
                previous = history[-1][1] if history and history[-1][0] == k - 1 else None
                self.flag_rules(rec, previous)
                history.append((k, rec))
        return by_chan

    def note_gone(self, rec, why):
        band = self.band(rec["chan"])
        ti = TI_MS[band][rec["ti_step"]] if band is not None else 0
        if ti >= 10:
            self.check(not rec["flags"] & FLAG_VALID,
                       f"meas record {rec['index']} chan {rec['chan']}: valid expected 0 "
                       f"({why}, T_I {ti} ms leaves its windows open), observed 1")

    def flag_rules(self, rec, previous):
        tag = f"meas record {rec['index']} chan {rec['chan']} epoch {rec['epoch']}"
        flags = rec["flags"]
        if flags & FLAG_VALID:
            need = {
                "state track": rec["state"] == TRACK,
                "phase lock": flags & FLAG_LOCK,
                "secondary sync": flags & FLAG_SYNC,
                "no coast": not flags & FLAG_COAST,
                "no saturation": not flags & FLAG_SAT,
                "no possible slip": not flags & FLAG_SLIP,
                "resolved": not flags & FLAG_UNRESOLVED,
            }
            for name, ok in need.items():
                self.check(ok, f"{tag}: valid needs {name}, observed flags {flags:#04x} "
                           f"state {rec['state']}")
        if previous is None:
            return
        if previous["gen"] != rec["gen"]:
            self.note_gone(previous, "generation changed at the next snapshot")
            return
        after_coast = previous["flags"] & FLAG_COAST and not flags & FLAG_COAST
        self.check(bool(after_coast) == bool(flags & FLAG_SLIP),
                   f"{tag}: possible-slip flag expected {int(bool(after_coast))} "
                   f"(coast flag {previous['flags'] >> 3 & 1} then {flags >> 3 & 1}), "
                   f"observed {flags >> 6 & 1}")
        if rec["slip_count"] != previous["slip_count"]:
            self.check(not (flags & FLAG_VALID and previous["flags"] & FLAG_VALID),
                       f"{tag}: slip count {previous['slip_count']} to {rec['slip_count']}, "
                       f"expected at least one of the two records invalid, observed both valid")

    def truth_slip(self, epochs):
        """Records whose windows cover the generator's phase step must be invalid."""
        if self.slip is None:
            return
        band, tick, _ = self.slip
        covered = []
        for k in range(1, len(epochs)):
            previous_tick = epochs[k - 1][0]["time_tick"]
            for rec in epochs[k][1]:
                if self.band(rec["chan"]) != band:
                    continue
                ti = TI_MS[band][rec["ti_step"]] * 24_000
                if previous_tick < tick <= rec["time_tick"] + ti:
                    covered.append(rec)
                    self.check(not rec["flags"] & FLAG_VALID,
                               f"meas record {rec['index']} chan {rec['chan']} epoch {rec['epoch']}: "
                               f"valid expected 0 (its windows cover the phase step at tick {tick}), "
                               f"observed 1")
        self.say(f"phase step at tick {tick}: {len(covered)} covered records, "
                 f"{sum(1 for r in covered if r['flags'] & FLAG_VALID)} flagged valid")

        # A step of more than twice jump_phase (45 degrees) moves the phase error of
        # consecutive windows by more than 45 degrees at least once, so the slip
        # count must rise. The window holding the step ends within one T_I of it
        # and its verdict within an epoch of that, so every later snapshot shows it.
        if abs(self.slip[2]) < 0.25:
            return
        for chan in sorted({r["chan"] for _, recs in epochs for r in recs}):
            if self.band(chan) != band:
                continue
            recs = [r for _, group in epochs for r in group if r["chan"] == chan]
            before = [r for r in recs if r["time_tick"] < tick]
            if not before:
                continue
            ti = TI_MS[band][before[-1]["ti_step"]] * 24_000
            settled = tick + ti + EPOCH_TICKS
            after = [r for r in recs if r["time_tick"] >= settled and r["gen"] == before[-1]["gen"]]
            count = before[-1]["slip_count"]
            if not after:
                self.check(False, f"chan {chan}: slip count after the phase step at tick {tick} not "
                           f"observable, last released record at tick {recs[-1]['time_tick']} and the "
                           f"step's verdict due by tick {settled}")
                continue
            self.check(after[0]["slip_count"] > count,
                       f"meas record {after[0]['index']} chan {chan}: slip count expected above "
                       f"{count} after the phase step at tick {tick}, observed {after[0]['slip_count']}")

    def accuracy(self, by_chan):
        for chan, history in sorted(by_chan.items()):
            band = self.band(chan)
            if band is None:
                continue
            cn0_truth = self.cn0_truth(band)
            sec_len = self.sec_length(chan)
            period_chips = LENGTH[band] * max(sec_len, 1)
            worst = {"code": 0.0, "carrier": 0.0, "doppler": 0.0, "cn0": 0.0, "advance": 0.0,
                     "code_rate": 0.0}
            valid = 0
            last = None
            for _, rec in history:
                if not rec["flags"] & FLAG_VALID:
                    continue
                valid += 1
                tag = f"meas record {rec['index']} chan {chan} epoch {rec['epoch']}"
                tick = rec["time_tick"]
                g, phase, f, r = self.truth(band, tick)
                ti = TI_MS[band][rec["ti_step"]]

                position = ((rec["period"] * max(sec_len, 1) + rec["sec"]) * LENGTH[band]
                            + rec["chip"]) * TWO32 + (rec["frac"] << 8)
                code_error = wrap(position - g, period_chips * TWO32) / TWO32
                limit = code_limit(band, cn0_truth, ti)
                self.check(abs(code_error) <= limit,
                           f"{tag}: code phase expected within {limit:.4f} chip of the truth, "
                           f"observed {code_error:+.4f} chip")

                carr = rec["carr_phase"]
                carrier_error = wrap(carr - phase, TWO32) / TWO32
                self.check(abs(carrier_error) <= CARRIER_LIMIT,
                           f"{tag}: carrier phase expected within 60 degrees of the truth, "
                           f"observed {carrier_error * 360:+.1f} degrees")

                doppler_error = (rec["carr_rate"] - f) * FS / TWO32
                doppler_limit = CARRIER_LIMIT / (ti * 1e-3)
                self.check(abs(doppler_error) <= doppler_limit,
                           f"{tag}: Doppler expected within {doppler_limit:.2f} Hz of the truth, "
                           f"observed {doppler_error:+.3f} Hz")

                cn0 = rec["cn0"] / 256
                self.check(abs(cn0 - cn0_truth) <= CN0_LIMIT_DB,
                           f"{tag}: C/N0 expected within 1 dB of {cn0_truth:.2f} dB-Hz, "
                           f"observed {cn0:.2f} dB-Hz")

                if last is not None and last["gen"] == rec["gen"] \
                        and last["slip_count"] == rec["slip_count"]:
                    _, last_phase, _, _ = self.truth(band, last["time_tick"])
                    advance = signed((carr - last["carr_phase"]) & (TWO32 * TWO32 - 1), 64)
                    advance_error = (advance - (phase - last_phase)) / TWO32
                    self.check(abs(advance_error) <= CARRIER_LIMIT,
                               f"{tag}: accumulated carrier since record {last['index']} expected "
                               f"within 60 degrees of the truth's, observed {advance_error:+.3f} cycles")
                    worst["advance"] = max(worst["advance"], abs(advance_error))

                    # The period count takes part here, so a jump of whole secondary
                    # periods shows although the phase check above works modulo one
                    last_g, _, _, _ = self.truth(band, last["time_tick"])
                    code_advance = wrap(position - last["position"], (1 << 16) * period_chips * TWO32)
                    code_advance_error = (code_advance - (g - last_g)) / TWO32
                    self.check(abs(code_advance_error) <= 2 * limit,
                               f"{tag}: code advance since record {last['index']} expected within "
                               f"{2 * limit:.4f} chip of the truth's, observed {code_advance_error:+.4f} chip")
                rec["position"] = position
                last = rec
                worst["code"] = max(worst["code"], abs(code_error))
                worst["carrier"] = max(worst["carrier"], abs(carrier_error))
                worst["doppler"] = max(worst["doppler"], abs(doppler_error))
                worst["cn0"] = max(worst["cn0"], abs(cn0 - cn0_truth))

                # No requirement bounds the code rate, so it is reported only
                worst["code_rate"] = max(worst["code_rate"], abs(rec["code_rate"] - r) * FS / TWO32)
            name = f"chan {chan} ({'E5a' if band else 'E1'}): {len(history)} records, {valid} valid"
            if not valid:
                self.say(name)
                continue
            self.say(f"{name}; "
                     f"worst code {worst['code']:.4f} chip, carrier {worst['carrier'] * 360:.1f} deg, "
                     f"advance {worst['advance']:.3f} cycles, Doppler {worst['doppler']:.3f} Hz, "
                     f"C/N0 {worst['cn0']:.2f} dB, code rate {worst['code_rate']:.4f} chip/s (not checked)")

    def cn0_truth(self, band):
        return top_gen.in_band_cn0(self.sat, band)

    # Prompt ring

    def prompts(self, records, by_chan):
        last_seq = None
        per_chan = {}
        for index, words in enumerate(records):
            rec = decode_prompt(words)
            tag = f"prompt record {index} (seq {rec['seq']}) chan {rec['chan']}"
            if last_seq is not None:
                self.check(rec["seq"] == (last_seq + 1) % TWO32,
                           f"{tag}: seq expected {(last_seq + 1) % TWO32}, observed {rec['seq']}")
            last_seq = rec["seq"]
            self.check(rec["kind"] == 2, f"{tag}: kind expected 2, observed {rec['kind']}")
            self.check(rec["reserved"] == 0, f"{tag}: reserved expected 0, observed {rec['reserved']:x}")
            self.check(rec["sec_chip"] in (0, 1), f"{tag}: sec_chip expected 0 or 1, observed {rec['sec_chip']}")
            for name in ("pilot_i", "pilot_q", "data_i", "data_q"):
                self.check(sign_extended24(rec[name]),
                           f"{tag}: {name} expected sign-extended from 24 bits, observed {rec[name]:08x}")
            rec["index"] = index
            per_chan.setdefault(rec["chan"], []).append(rec)
        for chan, recs in sorted(per_chan.items()):
            self.prompt_truth(chan, recs, by_chan.get(chan, []))

    def prompt_truth(self, chan, recs, history):
        """Dumps inside a run of valid records fall on the truth's epoch ends."""
        band = self.band(chan)
        if band is None:
            self.check(False, f"prompt records of unconfigured channel {chan}")
            return
        spans = []
        for (_, a), (_, b) in zip(history, history[1:]):
            if a["flags"] & b["flags"] & FLAG_VALID and a["gen"] == b["gen"]:
                spans.append((a["time_tick"], b["time_tick"], a["gen"], a["ti_step"]))
        period = LENGTH[band] * TWO32
        r = self.sat.r1 if band == 0 else self.sat.r5
        scale = 10 if band else 1
        g1 = self.sat.g1 * scale
        nsec = self.sec_length(chan)
        sec_code = self.sat.sec1 if band == 0 else self.sat.sec5p
        checked = worst = 0
        # Consecutive dumps of one run are a code period apart, give or take the
        # one chip that a slew may move the code
        nominal = period / r
        slack = TWO32 / r + 2
        for a, b in zip(recs, recs[1:]):
            if a["gen"] != b["gen"]:
                continue
            spacing = (b["tick"] - a["tick"]) % TWO32
            self.check(abs(spacing - nominal) <= slack,
                       f"prompt record {b['index']} chan {chan}: dump tick expected "
                       f"{nominal:.0f} +- {slack:.0f} ticks after {a['tick']}, observed {spacing}")
        for rec in recs:
            tick = rec["tick"]
            span = [s for s in spans if s[0] <= tick <= s[1]]
            if not span:
                continue
            tag = f"prompt record {rec['index']} chan {chan} tick {tick}"
            self.check(rec["gen"] == span[0][2],
                       f"{tag}: gen expected {span[0][2]} as the measurement records, observed {rec['gen']}")
            epoch = (g1 + r * tick + period // 2) // period
            end = -(-(epoch * period - g1) // r)
            offset = tick - end
            limit = code_limit(band, self.cn0_truth(band), TI_MS[band][span[0][3]]) * TWO32 / r + 1
            self.check(abs(offset) <= limit,
                       f"{tag}: dump expected within {limit:.1f} ticks of the truth's epoch end "
                       f"{end}, observed {offset:+d}")
            finished = epoch - 1
            if nsec:
                chip = int(sec_code[finished % nsec])
                self.check(rec["sec_chip"] == chip,
                           f"{tag}: sec_chip expected {chip} (truth epoch {finished}), observed {rec['sec_chip']}")
                pilot = signed(rec["pilot_i"], 32)
                self.check((pilot >= 0) == (chip == 0),
                           f"{tag}: pilot_i sign expected {'+' if chip == 0 else '-'} for "
                           f"secondary chip {chip} on a phase-locked carrier, observed {pilot}")
            worst = max(worst, abs(offset))
            checked += 1
        self.say(f"chan {chan}: {len(recs)} prompt records, {checked} inside valid spans, "
                 f"worst dump offset {worst} ticks")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario")
    parser.add_argument("directory")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    audit = Audit(args.scenario, args.seed, args.directory)
    for name in ("meas.txt", "prompt.txt"):
        if not os.path.exists(os.path.join(args.directory, name)):
            print(f"ERROR {name} missing in {args.directory}")
            print(f"FAIL record_audit {args.scenario}")
            sys.exit(1)
    meas = read_words(os.path.join(args.directory, "meas.txt"), 8)
    prompt = read_words(os.path.join(args.directory, "prompt.txt"), 4)
    epochs = audit.meas(meas)
    by_chan = audit.validity(epochs)
    audit.truth_slip(epochs)
    audit.accuracy(by_chan)
    audit.prompts(prompt, by_chan)
    audit.check(len(epochs) > 0, "no epoch header in the measurement ring")
    for line in audit.lines:
        print(line)
    for case in audit.errors:
        print(f"ERROR {case}")
    print(f"record_audit {args.scenario}: {len(epochs)} epochs, {audit.checks} checks, "
          f"{len(audit.errors)} disagreements")
    print(f"{'PASS' if not audit.errors else 'FAIL'} record_audit {args.scenario}")
    sys.exit(1 if audit.errors else 0)


if __name__ == "__main__":
    main()
