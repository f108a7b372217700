#!/usr/bin/env python3
"""False slip rate of the kg_lock phase test against window SNR (Monte Carlo).

For each window SNR (C/N0 times T_I) the ATAN2 phase of a prompt in white
noise is turned into a unit phasor, averaged as kg_lock does with shifts 0 to
6, and counted beyond 60 degrees. With --turn it counts instead the false
slips of the turn test on the short phasor, whose shift is two less than the
averaged phasor's, at least 0 and at most 3. No loop is modelled.
"""
import argparse

import numpy as np


def ewma(values, shift):
    alpha = 2.0 ** -shift
    out = np.empty_like(values)
    acc = 1.0 + 0.0j
    for index, value in enumerate(values):
        acc += (value - acc) * alpha
        out[index] = acc
    return out


def long_shift(snr_db):
    return sum(1 for knee in range(6) if snr_db < 12 - 3 * knee)


def turn_slips(unit, shift):
    """Sector steps (1/16 turn) of the short phasor summed as kg_lock does,
    half-turn steps taken as none, one slip at 270 degrees, then back by a
    full turn."""
    average = ewma(unit, shift)
    sector = (np.floor(np.angle(average) / (np.pi / 8)).astype(int)) % 16
    turn = sector[0] - 16 if sector[0] >= 8 else sector[0]
    slips = 0
    for value in sector[1:]:
        step = (value - turn) % 16
        step = 0 if step == 8 else (step - 16 if step > 8 else step)
        turn += step
        if abs(turn) >= 12:
            slips += 1
            turn -= 16 if turn > 0 else -16
    return slips


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--windows", type=int, default=100_000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--turn", action="store_true", help="false slips of the turn test")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    if args.turn:
        print("snr_db shift false_slips windows")
        for snr_db in range(-4, 14, 2):
            rho = 10.0 ** (snr_db / 10.0)
            noise = (rng.standard_normal(args.windows) + 1j * rng.standard_normal(args.windows)) / np.sqrt(2.0)
            unit = np.exp(1j * np.angle(np.sqrt(rho) + noise))
            shift = min(max(long_shift(snr_db) - 2, 0), 3)
            print(f"{snr_db:6d} {shift:5d} {turn_slips(unit, shift):11d} {args.windows}")
        return
    print("snr_db " + " ".join(f"s={shift}" for shift in range(7)))
    for snr_db in range(-4, 14, 2):
        rho = 10.0 ** (snr_db / 10.0)
        noise = (rng.standard_normal(args.windows) + 1j * rng.standard_normal(args.windows)) / np.sqrt(2.0)
        unit = np.exp(1j * np.angle(np.sqrt(rho) + noise))
        rates = []
        for shift in range(7):
            average = ewma(unit, shift)[1000:]
            out = (average.real < 0) | (3.0 * average.real ** 2 < average.imag ** 2)
            rates.append(out.mean())
        print(f"{snr_db:6d} " + " ".join(f"{rate:.1e}" for rate in rates))


if __name__ == "__main__":
    main()
