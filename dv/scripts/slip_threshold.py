#!/usr/bin/env python3
"""False slip rate of the kg_lock phase test against window SNR (Monte Carlo).

For each window SNR (C/N0 times T_I) the ATAN2 phase of a prompt in white
noise is turned into a unit phasor, averaged as kg_lock does with shifts 0 to
6, and counted beyond 60 degrees. No loop is modelled.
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--windows", type=int, default=100_000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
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
