#!/usr/bin/env python3
"""kg_fe_decim against the model's decimator: writes full-rate samples and code-rate words, then
compares the testbench's decimated sums."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

import acq_model as am  # noqa: E402

TICKS = 400_000
SEED = 61
# Carrier rates of the jobs: nominal, the cold search's edges, far Dopplers and both ends of the word
CARRIER_HZ = (0.0, 5000.0, -5000.0, 45000.0, -45000.0, 2345.0)
CARRIER_WORDS = (-(1 << 31), (1 << 31) - 1)


def plan():
    rng = np.random.default_rng(SEED)
    samples_i = rng.integers(-7, 8, TICKS)
    samples_q = rng.integers(-7, 8, TICKS)
    # Full-scale runs, so the sums reach their bounds
    for start in rng.integers(0, TICKS - 64, 40):
        value = 7 if rng.random() < 0.5 else -7
        samples_i[start:start + 64] = value
        samples_q[start:start + 64] = -value
    carriers = [int(round(f / am.TICK_RATE * 2.0**32)) for f in CARRIER_HZ] + list(CARRIER_WORDS)
    changes = np.sort(rng.choice(np.arange(1, TICKS), 60, replace=False))
    schedule = [(int(tick), am.job_code_rate(am.NOMINAL_CODE_RATE, carriers[int(rng.integers(len(carriers)))]))
                for tick in changes]
    return samples_i, samples_q, [(0, am.NOMINAL_CODE_RATE)] + schedule


def hex_digits(values, digits):
    """Lower-case hex text of unsigned values below 16^digits, one row of ASCII codes per value."""
    shifts = 4 * np.arange(digits - 1, -1, -1, dtype=np.int64)
    nibbles = (np.asarray(values, dtype=np.int64)[:, None] >> shifts) & 0xF
    return np.frombuffer(b"0123456789abcdef", dtype=np.uint8)[nibbles]


def gen(folder):
    samples_i, samples_q, schedule = plan()
    rates = np.zeros(TICKS, dtype=np.int64)
    for tick, rate in schedule:
        rates[tick:] = rate
    os.makedirs(folder, exist_ok=True)
    # One line per sample, the I/Q byte in three hex digits and the code-rate word in eight
    rows = np.empty((TICKS, 13), dtype=np.uint8)
    rows[:, 0:3] = hex_digits(((samples_i & 15) << 4) | (samples_q & 15), 3)
    rows[:, 3] = ord(" ")
    rows[:, 4:12] = hex_digits(rates, 8)
    rows[:, 12] = ord("\n")
    with open(os.path.join(folder, "samples.hex"), "wb") as out:
        out.write(rows.tobytes())


def check(folder):
    samples_i, samples_q, schedule = plan()
    close, sum_i, sum_q = am.decimate(samples_i, samples_q, schedule)
    failures = []
    lines = [line.split() for line in open(os.path.join(folder, "tb.log"))]
    outputs = np.array([[int(word) for word in line[1:4]] for line in lines if line and line[0] == "OUT"],
                       dtype=np.int64).reshape(-1, 3)
    ends = [line for line in lines if line and line[0] == "END"]
    failures += [" ".join(line) for line in lines if line and line[0] == "ERR"]
    if not ends:
        failures.append("testbench log has no END line")
    elif int(ends[0][1]) != TICKS:
        failures.append(f"testbench sent {ends[0][1]} of {TICKS} samples")
    if len(outputs) != len(close):
        failures.append(f"{len(outputs)} decimated sums, model {len(close)}")
    count = min(len(outputs), len(close))
    wrong = np.nonzero((outputs[:count, 0] != close[:count]) | (outputs[:count, 1] != sum_i[:count])
                       | (outputs[:count, 2] != sum_q[:count]))[0]
    if len(wrong):
        first = int(wrong[0])
        failures.append(f"{len(wrong)} sums differ, first number {first}: closed by sample {outputs[first, 0]} as "
                        f"({outputs[first, 1]}, {outputs[first, 2]}), model {close[first]} "
                        f"({sum_i[first]}, {sum_q[first]})")
    widths = np.diff(np.concatenate(([-1], close)))
    print(f"acq_decim: {TICKS} samples, {len(schedule)} code-rate words, {count} sums compared, "
          f"{widths.min()} to {widths.max()} samples per sum, largest sum {int(np.abs(sum_i).max())}")
    for text in failures:
        print(f"FAIL {text}")
    if failures:
        return 1
    print("PASS acq_decim")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3 or sys.argv[1] not in ("gen", "check"):
        sys.exit("usage: acq_decim.py gen|check FOLDER")
    if sys.argv[1] == "gen":
        gen(sys.argv[2])
    else:
        sys.exit(check(sys.argv[2]))
