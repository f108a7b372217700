#!/usr/bin/env python3
"""Window-level model of kg_lock's level walk and fade test in track: the
false coast rate per window of a steady signal, for the level rules given."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_loop_coef  # noqa: E402


def walk(snr_db, rise_run, run_from, table, lock_snr_db, channels, windows, seed):
    """Coasts per window and the share of windows spent above the signal's
    own level, for channels started at that level. Below run_from the level
    moves one step per four windows toward the fourth window's level, and
    from run_from up a rise needs rise_run windows in a row above it (0: the
    first rule everywhere)."""
    rng = np.random.default_rng(seed)
    shift = np.array([entry[0] for entry in table])
    run = np.array([entry[1] for entry in table])
    threshold = np.array([lock_snr_db if entry[2] is None else entry[2] for entry in table])
    own = min(15, max(0, int(np.floor(snr_db / 2.0)) + 2))
    amplitude = np.sqrt(10.0 ** (snr_db / 10.0))
    level = np.full(channels, own)
    prompt = np.full(channels, 1.0 + amplitude**2)
    noise = np.ones(channels)
    count = np.zeros(channels, dtype=int)
    faded_run = np.zeros(channels, dtype=int)
    coasts = 0
    above = 0
    for _ in range(windows):
        s = shift[level]
        s_noise = np.minimum(s + 3, 7)
        signal = amplitude + (rng.normal(size=channels) + 1j * rng.normal(size=channels)) / np.sqrt(2.0)
        alone = (rng.normal(size=channels) + 1j * rng.normal(size=channels)) / np.sqrt(2.0)
        prompt += (np.abs(signal) ** 2 - prompt) / 2.0**s
        noise += (np.abs(alone) ** 2 - noise) / 2.0**s_noise
        estimate = 10.0 * np.log10(np.maximum(prompt - noise, 1e-12) / noise)
        faded = estimate < threshold[level]
        faded_run = np.where(faded, faded_run + 1, 0)
        coast = faded_run >= run[level]
        coasts += int(coast.sum())
        faded_run[coast] = 0
        target = np.clip(np.floor(estimate / 2.0).astype(int) + 2, 0, 15)
        periodic = level < run_from if rise_run else np.ones(channels, dtype=bool)
        rising = target > level
        count = np.where(periodic, count + 1,
                         np.where(rising, np.maximum(count, 0) + 1, np.minimum(count, 0) - 1))
        fourth = np.where(periodic, count >= 4, count <= -4)
        up = np.where(periodic, fourth & rising, count >= max(rise_run, 1))
        down = fourth & (target < level) & ~faded
        count[up | fourth] = 0
        level = level + up.astype(int) - down.astype(int)
        above += int((level > own).sum())
    return coasts / (channels * windows), above / (channels * windows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rise", type=int, nargs="+", default=[0, 4],
                        help="windows in a row above the level before it rises (0: one move per four windows)")
    parser.add_argument("--run-from", type=int, default=5,
                        help="lowest level whose rise needs a run")
    parser.add_argument("--snr", type=float, nargs="+", default=[1, 3, 5, 7, 9, 11, 13])
    parser.add_argument("--lock-snr", type=float, default=-4.0,
                        help="cn0_lock as a window SNR in dB (-4 at 4 ms)")
    parser.add_argument("--channels", type=int, default=2000)
    parser.add_argument("--windows", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    table = gen_loop_coef.fade_table()
    print("rise snr_db coasts_per_window above_own_level")
    for rise in args.rise:
        for snr in args.snr:
            rate, above = walk(snr, rise, args.run_from, table, args.lock_snr, args.channels, args.windows, args.seed)
            print(f"{rise:4d} {snr:6.1f} {rate:17.2e} {above:15.3f}", flush=True)


if __name__ == "__main__":
    main()
