"""CW interference for the top-level notch tests: tone cases, E5a samples with
the tones and an emulated AGC level, and the C/N0 comparison with the clean run."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import kg_notch  # noqa: E402

FS = 24_000_000
NOISE_SIGMA = 2.0
NOISE_POWER = 2 * NOISE_SIGMA ** 2
TONE_LEVEL = 6.5
QUANT_POWER = 2 / 12
CN0_LIMIT_DB = 1.0
SETTLE_MS = 15.0

# Tone cases: (frequency in Hz, drift in Hz/s) per tone, J/N in dB over the
# full 24 MHz band, notch set-up (radius shift, step shift)
CASES = {
    "clean": ([], 0.0, None),
    "off": ([(2_718_300.0, 0.0)], 40.0, None),
    "one": ([(2_718_300.0, 0.0)], 40.0, (4, 6)),
    "centre": ([(618_000.0, 0.0)], 40.0, (4, 6)),
    "drift": ([(4_142_100.0, 10_000.0)], 40.0, (4, 6)),
    "two": ([(2_718_300.0, 0.0), (-3_316_600.0, 0.0)], 40.0, (5, 6)),
}
START_OFFSET_HZ = -150_000.0
CONVERGED_MIN_DB = 18.0
DEFAULT_MS = 60.0


def case(scenario):
    """Scenario names are cw_<case> or cw_j<J/N in dB>."""
    name = scenario[3:]
    if name.startswith("j"):
        tones, _, notch = CASES["one"]
        return tones, float(name[1:]), notch
    return CASES[name]


def scale_of(tones, jn_db):
    """Emulated AGC: the tones' summed amplitude, with the noise, is TONE_LEVEL steps
    RMS, so one tone is at TONE_LEVEL and two tones of equal power never clip."""
    if not tones:
        return 1.0, 0.0
    tone_power = NOISE_POWER * 10 ** (jn_db / 10)
    return TONE_LEVEL / np.sqrt(len(tones) ** 2 * tone_power + NOISE_POWER), np.sqrt(tone_power)


def output_gain(tones, jn_db):
    """Gain shift the host would pick: the residue after the notches (scaled noise
    plus the ADC's quantization noise) brought near the clean run's level."""
    scale, _ = scale_of(tones, jn_db)
    residue = NOISE_POWER * scale ** 2 + QUANT_POWER
    return int(max(0, min(7, round(np.log2(np.sqrt(NOISE_POWER / residue))))))


def notch_words(scenario):
    """Front-end words 4 to 7 of the E5a band."""
    tones, jn_db, notch = case(scenario)
    words = [kg_notch.control_word(enable=0), 0, kg_notch.control_word(enable=0), 0]
    if notch is None:
        return words
    radius, step = notch
    gain = output_gain(tones, jn_db)
    for k, (freq, _) in enumerate(tones[:2]):
        last = k == len(tones[:2]) - 1
        words[2 * k] = kg_notch.control_word(radius_shift=radius, step_shift=step, window_log2=12,
                                             depth=5, out_shift=gain if last else 0)
        words[2 * k + 1] = kg_notch.frequency_word(freq + START_OFFSET_HZ)
    return words


def setup(setup_lines, scenario):
    for k, word in enumerate(notch_words(scenario)):
        setup_lines.add("notch", 4 + k, word)
    return DEFAULT_MS


def write_band(path, sats, ticks, rng, scenario, chunk=1 << 20):
    """E5a codes: noise and satellites as in the clean run, plus the tones, the
    composite scaled by the emulated AGC."""
    tones, jn_db, _ = case(scenario)
    scale, tone_amp = scale_of(tones, jn_db)
    with open(path, "wb") as handle:
        for first in range(0, ticks, chunk):
            count = min(chunk, ticks - first)
            n = np.arange(first, first + count)
            x = NOISE_SIGMA * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
            for sat in sats:
                x = x + sat.samples(1, first, count)
            for k, (freq, drift) in enumerate(tones):
                t = n / FS
                x = x + tone_amp * np.exp(2j * np.pi * (freq * t + 0.5 * drift * t * t + 0.1 * k))
            x = x * scale
            i = np.clip(np.floor(x.real + 0.5), -7, 7).astype(np.int64)
            q = np.clip(np.floor(x.imag + 0.5), -7, 7).astype(np.int64)
            handle.write((((i & 15) << 4) | (q & 15)).astype(np.uint8).tobytes())


def read_notch(path):
    """Lines of the testbench: tick, then per notch frequency, status, powers."""
    rows = []
    with open(path) as handle:
        for line in handle:
            rows.append([int(v, 16) for v in line.split()])
    return rows


def mean_cn0(meas, chan, after_tick):
    values = [m["cn0"] for m in meas if m["kind"] == 1 and m["chan"] == chan
              and m["time"] >= after_tick]
    return (float(np.mean(values)) if values else float("nan")), len(values)


def check(args, chk, meas, kv):
    """Notch frequencies against the tones, and the C/N0 summary of the run."""
    tones, jn_db, notch = case(args.scenario)
    chan = kv[("chan", 0)]
    # A short run has one epoch, near its end
    settle = int(SETTLE_MS * FS / 1000) if kv[("ticks", 0)] > 2 * SETTLE_MS * FS / 1000 else 0
    cn0, count = mean_cn0(meas, chan, settle)
    chk.check(count >= 1, f"{count} measurement records after tick {settle}")
    rows = read_notch(os.path.join(args.dir, "notch.txt"))
    chk.check(len(rows) > 0, "no notch window reads")
    if notch is not None and rows:
        last = rows[-1]
        for k, (freq, drift) in enumerate(tones[:2]):
            tick = last[0]
            want = freq + drift * tick / FS
            got = kg_notch.frequency_hz(last[1 + 4 * k])
            print(f"notch {k + 1}: {got / 1e3:.2f} kHz at tick {tick}, tone {want / 1e3:.2f} kHz")
            chk.check(abs(got - want) < 10e3, f"notch {k + 1} at {got:.0f} Hz, tone {want:.0f} Hz")
            # The first of two notches still passes the second tone, and the
            # depth of 15 dB cannot be reached with the noise less than 18 dB
            # under the tone
            if k == len(tones[:2]) - 1 and jn_db >= CONVERGED_MIN_DB:
                chk.check(last[2 + 4 * k] & 1, f"notch {k + 1} not converged")
            settled = [r for r in rows if abs(kg_notch.frequency_hz(r[1 + 4 * k])
                                              - freq - drift * r[0] / FS) < 10e3]
            if settled:
                print(f"notch {k + 1}: within 10 kHz of its tone from tick {settled[0][0]}")
    with open(os.path.join(args.dir, "cn0.txt"), "w") as handle:
        handle.write(f"{cn0:.3f} {count}\n")
    print(f"cw {args.scenario}: J/N {jn_db:.1f} dB, mean C/N0 {cn0:.2f} dB-Hz over {count} "
          f"records")


def compare(clean_dir, tone_dir):
    """Acceptance: C/N0 after convergence within CN0_LIMIT_DB of the clean run."""
    with open(os.path.join(clean_dir, "cn0.txt")) as handle:
        clean, clean_count = (float(v) for v in handle.read().split())
    with open(os.path.join(tone_dir, "cn0.txt")) as handle:
        tone, tone_count = (float(v) for v in handle.read().split())
    loss = clean - tone
    name = os.path.basename(os.path.normpath(tone_dir))
    print(f"cw_compare {name}: clean {clean:.2f} dB-Hz ({clean_count:.0f} records), with tone "
          f"{tone:.2f} dB-Hz ({tone_count:.0f} records), loss {loss:.2f} dB "
          f"(limit {CN0_LIMIT_DB:.1f} dB)")
    if not np.isfinite(loss) or loss > CN0_LIMIT_DB or min(clean_count, tone_count) < 1:
        print(f"FAIL cw_compare {name}")
        return 1
    print(f"PASS cw_compare {name}")
    return 0


if __name__ == "__main__":
    if len(sys.argv) == 4 and sys.argv[1] == "compare":
        sys.exit(compare(sys.argv[2], sys.argv[3]))
    sys.exit("usage: cw_tones.py compare CLEAN_DIR TONE_DIR")
