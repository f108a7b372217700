#!/usr/bin/env python3
"""Notch unit test: gen writes the stimulus of tb_fe_notch, check compares its
records with the bit-exact model and measures the convergence time, and fe
compares the notch part of the kg_fe testbench with the front-end model."""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import kg_frontend  # noqa: E402
import kg_notch  # noqa: E402

FS = 24e6
Q8 = 256

# Convergence case: one tone 40 dB over the noise in the 24 MHz band
TONE_HZ = 1.5e6
TONE_AMP = 5.5
START_HZ = 1.3e6
CONV_RADIUS = 4
CONV_STEP = 6
CONV_DEPTH_DB = 30.0
CONV_TOLERANCE = 0.25
TWO_TONE_LIMIT_HZ = 10e3


class Stimulus:
    def __init__(self):
        self.rows = []

    def add(self, x_i, x_q, blank, controls, starts, gap=4, reset=0):
        self.rows.append((reset, gap, int(x_i), int(x_q), int(blank), controls[0], starts[0],
                          controls[1], starts[1]))

    def write(self, path):
        with open(path, "w") as handle:
            for row in self.rows:
                handle.write(" ".join(str(v) for v in row) + "\n")


def adc(x):
    """4-bit codes of the top-level ADC source, then Q8 as the notch sees them."""
    i = np.clip(np.floor(x.real + 0.5), -7, 7).astype(np.int64)
    q = np.clip(np.floor(x.imag + 0.5), -7, 7).astype(np.int64)
    return i * Q8, q * Q8


def tones(rng, count, freqs, amps, jn_db, first=0):
    n = np.arange(first, first + count)
    x = np.zeros(count, dtype=complex)
    for f, a in zip(freqs, amps):
        x += a * np.exp(2j * np.pi * (f / FS * n + rng.uniform()))
    sigma = amps[0] / math.sqrt(2 * 10 ** (jn_db / 10))
    return x + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def gen(outdir, seed):
    rng = np.random.default_rng(seed)
    stim = Stimulus()
    off = kg_notch.control_word(enable=0)

    # Random inputs and controls, resets with samples in flight
    controls, starts = [off, off], [0, 0]
    for n in range(12_000):
        if n % 400 == 0:
            controls = [kg_notch.control_word(
                enable=int(rng.uniform() < 0.8), freeze=int(rng.uniform() < 0.2),
                radius_shift=int(rng.integers(0, 16)), step_shift=int(rng.integers(0, 32)),
                window_log2=int(rng.integers(0, 7)), depth=int(rng.integers(0, 16)),
                out_shift=int(rng.integers(0, 8))) for _ in range(2)]
            starts = [int(rng.integers(0, 1 << 32)) for _ in range(2)]
            kind = int(rng.integers(0, 3))
        if kind == 0:
            x_i, x_q = rng.integers(-32768, 32768, 2)
        elif kind == 1:
            x_i, x_q = rng.integers(-2048, 2048, 2)
        else:
            x = 7 * np.exp(2j * np.pi * 0.0371 * n)
            x_i, x_q = int(x.real * Q8), int(x.imag * Q8)
        gap = 4 if rng.uniform() < 0.8 else int(rng.integers(5, 10))
        reset = int(n in (3_001, 7_777))
        stim.add(x_i, x_q, rng.uniform() < 0.05, controls, starts, gap, reset)

    # One tone: convergence, freeze, restart, reset
    conv_first = len(stim.rows) + 10
    x_i, x_q = adc(tones(rng, 30_000, [TONE_HZ], [TONE_AMP], 40.0))
    run = kg_notch.control_word(radius_shift=CONV_RADIUS, step_shift=CONV_STEP, window_log2=10,
                                depth=6)
    frozen = kg_notch.control_word(freeze=1, radius_shift=CONV_RADIUS, step_shift=CONV_STEP,
                                   window_log2=10, depth=6)
    start = kg_notch.frequency_word(START_HZ)
    for n in range(30_000):
        if n < 10:
            control = off
        elif n < 16_000:
            control = run
        elif n < 20_000:
            control = frozen
        elif n < 20_010:
            control = off
        else:
            control = run
        stim.add(x_i[n], x_q[n], 0, [control, off], [start, 0], reset=int(n == 25_000))

    # Two tones, one per notch, with a few blanked samples
    x_i, x_q = adc(tones(rng, 30_000, [TONE_HZ, -3.1e6], [4.0, 3.0], 40.0))
    starts = [kg_notch.frequency_word(1.4e6), kg_notch.frequency_word(-3.0e6)]
    for n in range(30_000):
        blank = 1000 <= n < 1100
        controls = [off, off] if n < 10 else [run, run]
        stim.add(x_i[n], x_q[n], blank, controls, starts)

    os.makedirs(outdir, exist_ok=True)
    stim.write(os.path.join(outdir, "notch_in.txt"))
    with open(os.path.join(outdir, "notch_case.txt"), "w") as handle:
        handle.write(f"{conv_first} {len(stim.rows) - 30_000}\n")
    print(f"notch_run: {len(stim.rows)} samples")


def model_run(rows):
    """Expected records per notch and sample index, and the lost samples."""
    notches = [kg_notch.Notch(), kg_notch.Notch()]
    expected = [{}, {}]
    events = [0, 0]
    for index, row in enumerate(rows):
        reset, _gap, x_i, x_q, blank, c0, s0, c1, s1 = row
        if reset:
            for k, notch in enumerate(notches):
                events[k] += notch.events
                notch.reset()
        data = (x_i, x_q, blank)
        for k, (control, start) in enumerate(((c0, s0), (c1, s1))):
            notch = notches[k]
            before = (notch.converged, notch.converge_count, notch.loss_count, notch.power_in,
                      notch.power_out)
            out = notch.step(data[0], data[1], data[2], control, start)
            data = (out[0], out[1], data[2])
            expected[k][index] = (out[0], out[1], data[2], notch.frequency) + before
    return expected, [events[k] + notches[k].events for k in range(2)]


def convergence_figure(frequency_words, first):
    """Predicted and measured samples from enable until the notch is within the
    frequency error that gives CONV_DEPTH_DB of depth, and stays there."""
    a = 2.0 ** -CONV_RADIUS
    r = 1 - a
    mu = 2 * math.pi * 2.0 ** -(16 + CONV_STEP)
    power = TONE_AMP ** 2
    target = 10 ** (-CONV_DEPTH_DB / 20)

    def depth(delta):
        e = np.exp(-1j * delta)
        return abs((1 - e) / (1 - r * e))

    def im_h(delta):
        e = np.exp(-1j * delta)
        return ((1 - e) / (1 - r * e)).imag

    delta_end = 1e-6
    while depth(delta_end) < target:
        delta_end *= 1.001
    delta0 = 2 * math.pi * (TONE_HZ - START_HZ) / FS
    grid = np.linspace(delta_end, delta0, 20_001)
    predicted = np.trapezoid(1.0 / (mu * power * im_h(grid)), grid)

    limit_hz = delta_end * FS / (2 * math.pi)
    errors = np.array([abs(kg_notch.frequency_hz(w) - TONE_HZ) for w in frequency_words])
    outside = np.nonzero(errors > limit_hz)[0]
    measured = int(outside[-1]) + 1 if len(outside) else 0
    return predicted, measured, limit_hz


def check(outdir):
    with open(os.path.join(outdir, "notch_in.txt")) as handle:
        rows = [tuple(int(v) for v in line.split()) for line in handle]
    with open(os.path.join(outdir, "notch_case.txt")) as handle:
        conv_first, two_first = (int(v) for v in handle.read().split())
    expected, model_events = model_run(rows)

    seen = [set(), set()]
    two_tone = [[], []]
    lost = [set(), set()]
    resets = set()
    rtl_events = None
    errors = 0
    frequency = {}
    with open(os.path.join(outdir, "notch_out.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "O":
                k, index = int(fields[1]), int(fields[2])
                values = tuple(int(v) for v in fields[3:12])
                got = (values[0], values[1], values[2], values[3] & 0xFFFFFFFF, values[4],
                       values[5], values[6], values[7], values[8])
                want = expected[k][index]
                if got != want:
                    errors += 1
                    if errors <= 10:
                        print(f"ERROR notch {k} sample {index}: got {got}, expected {want}")
                seen[k].add(index)
                if index >= len(rows) - 2_000:
                    two_tone[k].append(kg_notch.frequency_hz(got[3]))
                if k == 0:
                    frequency[index] = got[3]
            elif fields[0] == "L":
                lost[int(fields[1])].add(int(fields[2]))
            elif fields[0] == "R":
                resets.add(int(fields[1]))
            elif fields[0] == "E":
                rtl_events = [int(fields[1]), int(fields[2])]
                if int(fields[3]) != len(rows):
                    print(f"ERROR testbench drove {fields[3]} of {len(rows)} samples")
                    errors += 1
            else:
                print(f"ERROR unparsed line: {line.strip()}")
                errors += 1

    # Every sample answered once unless a reset cut it off
    want_resets = {i for i, row in enumerate(rows) if row[0]}
    if resets != want_resets:
        print(f"ERROR resets at {sorted(resets)}, expected {sorted(want_resets)}")
        errors += 1
    for k in range(2):
        for index in lost[k]:
            if index + 1 not in want_resets and index + 2 not in want_resets:
                print(f"ERROR notch {k} lost sample {index} without a reset after it")
                errors += 1
        missing = set(range(len(rows))) - seen[k] - lost[k] - (lost[0] if k else set())
        if missing:
            print(f"ERROR notch {k}: {len(missing)} samples without output, first {min(missing)}")
            errors += 1
    if rtl_events is None:
        print("ERROR no event summary")
        errors += 1
    elif rtl_events != model_events:
        print(f"ERROR events {rtl_events}, model {model_events}")
        errors += 1

    # Convergence time of the one-tone case against the figure of the specification
    words = [frequency.get(conv_first + n) for n in range(16_000)]
    if any(w is None for w in words):
        print("ERROR convergence case incomplete")
        errors += 1
    else:
        predicted, measured, limit_hz = convergence_figure(words, conv_first)
        ratio = measured / predicted
        print(f"convergence: within {limit_hz:.0f} Hz ({CONV_DEPTH_DB:.0f} dB depth) after "
              f"{measured} samples, predicted {predicted:.0f}, ratio {ratio:.2f}")
        if abs(ratio - 1) > CONV_TOLERANCE:
            print(f"ERROR convergence time outside {CONV_TOLERANCE:.0%} of the figure")
            errors += 1
    # Two tones: each notch on its own tone over the last 2,000 samples
    for k, tone in enumerate((TONE_HZ, -3.1e6)):
        mean_hz = float(np.mean(two_tone[k])) if two_tone[k] else float("nan")
        print(f"two tones: notch {k + 1} at {mean_hz / 1e3:.1f} kHz, tone {tone / 1e3:.1f} kHz")
        if not abs(mean_hz - tone) <= TWO_TONE_LIMIT_HZ:
            print(f"ERROR notch {k + 1} not within {TWO_TONE_LIMIT_HZ:.0f} Hz of its tone")
            errors += 1
    compared = len(seen[0]) + len(seen[1])
    print(f"notch_check: {compared} records against the model, lost {len(lost[0])}/"
          f"{len(lost[1])} at resets, events {rtl_events}, {errors} errors")
    if errors:
        sys.exit(1)
    print("PASS notch_check")


# kg_fe takes sample n into the first notch in tick n + 17 and into the second
# in tick n + 18, so words written in phase 0 of tick m reach samples m - 17 on
FE_NOTCH_TICKS = (17, 18)


def fe_words(changes, count):
    """Per sample, the (control, start) words of each notch."""
    words = []
    for k, delay in enumerate(FE_NOTCH_TICKS):
        per_sample = [None] * count
        for tick, values in sorted(changes):
            for n in range(max(0, tick - delay), count):
                per_sample[n] = (values[2 * k], values[2 * k + 1])
        words.append(per_sample)
    return words


def check_fe(path):
    """Released samples and final notch status of both kg_fe instances against
    DC removal, both notches and requantization of the front-end model."""
    params, captures, released, changes, status = {}, {}, {}, {}, {}
    errors = 0
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            kind, values = fields[0], [int(v) for v in fields[1:]]
            band = values[0]
            if kind == "P":
                params[band] = values[1:]
            elif kind == "C":
                captures.setdefault(band, []).append(values[1:])
            elif kind == "R":
                released.setdefault(band, []).append(values[1:])
            elif kind == "W":
                changes.setdefault(band, []).append((values[1], values[2:]))
            elif kind == "S":
                status[band] = values[1:]
            else:
                print(f"ERROR {path}:{number}: unparsed line")
                errors += 1
    compared = 0
    for band in (0, 1):
        if band not in captures or band not in released or band not in status:
            print(f"ERROR band {band}: no captures, releases or status in the log")
            errors += 1
            continue
        cap = np.array(captures[band], dtype=np.int64)
        ticks, _, codes_i, codes_q, missing = cap.T
        if np.any(ticks != np.arange(len(ticks))):
            print(f"ERROR band {band}: capture ticks not consecutive")
            errors += 1
            continue
        ctrl = params[band][0]
        dc_i = kg_frontend.DcRemoval((ctrl >> 8) & 15, bool(ctrl & 1))
        dc_q = kg_frontend.DcRemoval((ctrl >> 8) & 15, bool(ctrl & 1))
        words = fe_words(changes[band], len(ticks))
        notches = (kg_notch.Notch(), kg_notch.Notch())
        out = []
        for n in range(len(ticks)):
            b = int(missing[n])
            v = (dc_i.wide(int(codes_i[n]), b) << 4, dc_q.wide(int(codes_q[n]), b) << 4)
            for k in range(2):
                v = notches[k].step(v[0], v[1], b, *words[k][n])
            out.append((0, 0, 1) if b else (kg_frontend.requantize(v[0] >> 4),
                                            kg_frontend.requantize(v[1] >> 4), 0))
        for k, (tick, i, q, blank) in enumerate(released[band]):
            if tick != k or (i, q, blank) != out[k]:
                errors += 1
                if errors <= 10:
                    print(f"ERROR band {band} sample {k}: tick {tick} ({i}, {q}, {blank}), "
                          f"model {out[k]}")
            compared += 1
        for k in range(2):
            got = status[band][4 * k:4 * k + 4]
            notch = notches[k]
            want = [notch.frequency, notch.status(), notch.power_in, notch.power_out]
            print(f"band {band} notch {k + 1}: {kg_notch.frequency_hz(got[0]) / 1e3:.1f} kHz, "
                  f"status {got[1]:#x}, power {got[2]} in, {got[3]} out")
            if got != want:
                print(f"ERROR band {band} notch {k + 1}: status {got}, model {want}")
                errors += 1
        # The notches must have changed the samples, or the comparison says little
        plain_i, plain_q = kg_frontend.front_end(codes_i, codes_q, missing, (ctrl >> 8) & 15,
                                                 bool(ctrl & 1))
        changed = sum(1 for n, v in enumerate(out) if v[:2] != (plain_i[n], plain_q[n]))
        print(f"band {band}: {len(released[band])} samples, {len(changes[band])} word changes, "
              f"{int(np.sum(missing))} missing, {changed} changed by the notches")
        if changed < len(out) // 4:
            print(f"ERROR band {band}: the notches changed only {changed} samples")
            errors += 1
    print(f"fe_notch_check: {compared} released samples against the model, {errors} errors")
    if compared == 0:
        print("ERROR fe_notch_check: nothing compared")
        errors += 1
    print("PASS fe_notch_check" if not errors else "FAIL fe_notch_check")
    return 1 if errors else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("gen", "check", "fe"))
    parser.add_argument("outdir", help="output folder, or the testbench log for fe")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.command == "gen":
        gen(args.outdir, args.seed)
    elif args.command == "fe":
        sys.exit(check_fe(args.outdir))
    else:
        check(args.outdir)


if __name__ == "__main__":
    main()
