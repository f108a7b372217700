"""CW interference for the top-level notch tests: tone cases, E5a samples with
the tones at an emulated AGC level or as analog samples for the testbench's
ADC under the design's AGC, and the C/N0 comparison with the clean run."""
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

# AGC runs: the design's AGC on E5a (control word bit 1) with window 2^11,
# the target in 2^-12 and a dead band of a fifth of it either side. The
# testbench's ADC takes analog samples in 2^-16 step at gain word 32, and
# each gain step is 0.75 dB.
AGC_TARGET = 205
AGC_CONTROL = 1 << 1
AGC_WINDOW_LOG2 = 11
ANALOG_ONE = 1 << 16
ANALOG_LEVEL = 0.25
GAIN_REF = 32
GAIN_STEP_DB = 1.0
FULL_SCALE = 6.5


def options(scenario):
    """Scenario names are cw_<case>, then _agc for the AGC in the loop and
    _t<target> for another AGC target, for example cw_one_agc_t410."""
    parts = scenario[3:].split("_")
    loop = "agc" in parts[1:]
    target = AGC_TARGET
    for part in parts[1:]:
        if part.startswith("t") and part[1:].isdigit():
            target = int(part[1:])
    return parts[0], loop, target


def case(scenario):
    """Cases are named or j<J/N in dB> for the one-tone case at that level."""
    name = options(scenario)[0]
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


def agc_word(target):
    tolerance = max(1, round(target / 5))
    return AGC_WINDOW_LOG2 | (target << 8) | (tolerance << 24)


def composite(rng, tones, jn_db, count, first=0):
    """Noise of NOISE_SIGMA per component plus the tones, before any gain."""
    _, tone_amp = scale_of(tones, jn_db)
    n = np.arange(first, first + count)
    x = NOISE_SIGMA * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    for k, (freq, drift) in enumerate(tones):
        t = n / FS
        x = x + tone_amp * np.exp(2j * np.pi * (freq * t + 0.5 * drift * t * t + 0.1 * k))
    return x


def agc_scale(tones, jn_db, target):
    """Amplitude scale at which the AGC's count meets its target: the fraction of
    components quantized to +7 (the ADC never gives -8) equals target/4096. The
    AGC itself lands within its dead band of this."""
    x = composite(np.random.default_rng(0), tones, jn_db, 1 << 16)
    parts = np.concatenate((x.real, x.imag))
    level = np.quantile(parts, 1.0 - target / 4096)
    return FULL_SCALE / level


def output_gain(tones, jn_db, scale=None):
    """Gain shift the host would pick: the residue after the notches (scaled noise
    plus the ADC's quantization noise) brought near the clean run's level."""
    if scale is None:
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
    _, loop, target = options(scenario)
    gain = output_gain(tones, jn_db, agc_scale(tones, jn_db, target) if loop else None)
    for k, (freq, _) in enumerate(tones[:2]):
        last = k == len(tones[:2]) - 1
        words[2 * k] = kg_notch.control_word(radius_shift=radius, step_shift=step, window_log2=12,
                                             depth=5, out_shift=gain if last else 0)
        words[2 * k + 1] = kg_notch.frequency_word(freq + START_OFFSET_HZ)
    return words


def setup(setup_lines, scenario):
    for k, word in enumerate(notch_words(scenario)):
        setup_lines.add("notch", 4 + k, word)
    _, loop, target = options(scenario)
    if loop:
        setup_lines.add("agc", 0, 1)
        setup_lines.add("agc", 1, AGC_CONTROL)
        setup_lines.add("agc", 2, agc_word(target))
    return DEFAULT_MS


def write_analog(path, sats, ticks, rng, scenario, chunk=1 << 20):
    """E5a analog samples for the AGC runs: noise, satellites and tones at
    ANALOG_LEVEL, I and Q as big-endian 32-bit words in 2^-16 step."""
    tones, jn_db, _ = case(scenario)
    with open(path, "wb") as handle:
        for first in range(0, ticks, chunk):
            count = min(chunk, ticks - first)
            x = composite(rng, tones, jn_db, count, first)
            for sat in sats:
                x = x + sat.samples(1, first, count)
            words = np.empty(2 * count, dtype=">i4")
            words[0::2] = np.round(x.real * ANALOG_LEVEL * ANALOG_ONE)
            words[1::2] = np.round(x.imag * ANALOG_LEVEL * ANALOG_ONE)
            handle.write(words.tobytes())


def write_band(path, sats, ticks, rng, scenario, chunk=1 << 20):
    """E5a codes: noise and satellites as in the clean run, plus the tones, the
    composite scaled by the emulated AGC."""
    if options(scenario)[1]:
        write_analog(os.path.join(os.path.dirname(path), "e5a.analog"), sats, ticks, rng, scenario)
        return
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
    _, loop, target = options(args.scenario)
    if loop and rows:
        want = GAIN_REF + 20 / GAIN_STEP_DB * np.log10(agc_scale(tones, jn_db, target)
                                                        / ANALOG_LEVEL)
        gains = [r[9] for r in rows if len(r) > 9]
        chk.check(len(gains) == len(rows), "gain word missing from the notch window reads")
        if gains:
            print(f"agc: target {target}/4096, gain word {gains[-1]} at tick {rows[-1][0]} "
                  f"(expected near {want:.1f}), trace {gains}")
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
