#!/usr/bin/env python3
"""Monte Carlo of the ATAN2 carrier discriminator, alone and with the prompt
loss of a code error, for the PLL jitter sweep.

Without an argument it prints the phase noise of arg(A + n) at
A^2 / 2 sigma^2 = T_I C/N0 against the coherent 1 / (2 T_I C/N0). Given the
log of the jitter sweep it also prints, for every point, the discriminator
noise expected from ATAN2 with the prompt scaled by the correlation at the
point's measured rms code error, beside the measured ratio. With --dll it
prints the slope and noise of kg_disc's normalized code discriminator against
the window SNR, and the code jitter they give at the DLL's designed bandwidth.
"""
import sys

import numpy as np

SAMPLES = 2_000_000
LOSS_DB = {"e1": 0.5, "e5a": 1.0}


def correlation(band, x):
    x = np.abs(x)
    if band == "e1":
        return np.where(x <= 0.5, 1.0 - 3.0 * x, np.where(x <= 1.0, x - 1.0, 0.0))
    return np.where(x < 1.0, 1.0 - x, 0.0)


def sigma_ratio(rng, cn0_dbhz, ti_s, loss_db, band=None, code_rms=0.0):
    """Standard deviation of the discriminator phase over the coherent one."""
    snr = ti_s * 10.0 ** ((cn0_dbhz - loss_db) / 10.0)
    amplitude = np.sqrt(2.0 * snr)
    if band is not None and code_rms > 0.0:
        amplitude = amplitude * correlation(band, code_rms * rng.standard_normal(SAMPLES))
    z = amplitude + rng.standard_normal(SAMPLES) + 1j * rng.standard_normal(SAMPLES)
    return float(np.sqrt(np.var(np.angle(z)) * 2.0 * snr))


def atan2_table(rng):
    print("ATAN2 alone: phase sigma over the coherent expression's")
    print("band  ti_ms " + " ".join(f"{c:6.1f}" for c in (25.0, 27.5, 30.0, 32.5, 35.0, 37.5, 40.0)))
    for band, times in (("e1", (4, 12, 20, 40, 60, 80, 100)), ("e5a", (1, 4, 10, 20, 40, 60, 80, 100))):
        for ms in times:
            row = [sigma_ratio(rng, cn0, ms * 1e-3, LOSS_DB[band])
                   for cn0 in (25.0, 27.5, 30.0, 32.5, 35.0, 37.5, 40.0)]
            print(f"{band:4s} {ms:6d} " + " ".join(f"{r:6.3f}" for r in row))


def sweep_budget(rng, path):
    print("Sweep points: measured ratio, ATAN2 alone, ATAN2 with the prompt at the measured code error")
    print("band   cn0 ti_ms code_rms_chip measured atan2 atan2_prompt")
    with open(path) as log:
        for line in log:
            fields = line.split()
            if len(fields) < 18 or fields[0] != "TRK" or fields[1] not in LOSS_DB:
                continue
            band, cn0, ms = fields[1], float(fields[2]), int(fields[3])
            measured, code_rms = float(fields[10]), float(fields[15])
            alone = sigma_ratio(rng, cn0, ms * 1e-3, LOSS_DB[band])
            prompt = sigma_ratio(rng, cn0, ms * 1e-3, LOSS_DB[band], band, code_rms)
            print(f"{band:4s} {cn0:5.1f} {ms:5d} {code_rms:13.4f} {measured:8.3f} {alone:5.3f} {prompt:12.3f}")


# Code taps in chips either side of the prompt, discriminator gain, design
# slope and the DLL's discrete noise bandwidth at 20 and 80 ms (the table's)
DLL = {"e1": ((0.5, 0.25), 0.75, 2.0), "e5a": ((0.5,), 0.5, 1.0)}
DLL_BN = {20: 4.75, 80: 4.0}


def code_disc(rng, band, snr, offset, noise):
    taps, gain, _ = DLL[band]
    early = sum(np.abs(np.sqrt(2.0 * snr) * correlation(band, offset + d) + noise[f"e{d}"]) for d in taps)
    late = sum(np.abs(np.sqrt(2.0 * snr) * correlation(band, offset - d) + noise[f"l{d}"]) for d in taps)
    return gain * (early - late) / (early + late)


def dll_table(rng):
    print("Code discriminator: slope (design 2.0 on E1, 1.0 on E5a), noise in chips at the design")
    print("slope, and the loop's rms code error with the slope it really has")
    print("band   cn0 ti_ms slope noise_chip code_rms_chip")
    count = SAMPLES // 4
    for band in ("e1", "e5a"):
        taps, _, design = DLL[band]
        names = [f"e{d}" for d in taps] + [f"l{d}" for d in taps]
        offsets = np.array([-d for d in taps] + [d for d in taps])
        cov = correlation(band, offsets[:, None] - offsets[None, :])
        chol = np.linalg.cholesky(cov + 1e-9 * np.eye(len(offsets)))
        for ms in (20, 80):
            for cn0 in (25.0, 30.0, 40.0):
                snr = ms * 1e-3 * 10.0 ** ((cn0 - LOSS_DB[band]) / 10.0)
                white = chol @ (rng.standard_normal((len(offsets), count))
                                + 1j * rng.standard_normal((len(offsets), count)))
                noise = dict(zip(names, white))
                step = 0.02
                slope = (np.mean(code_disc(rng, band, snr, step, noise))
                         - np.mean(code_disc(rng, band, snr, -step, noise))) / (2.0 * step)
                spread = np.std(code_disc(rng, band, snr, 0.0, noise)) / design
                # first-order loop: its gain scales with the slope, its input
                # noise in chips with the inverse
                rms = spread * np.sqrt(2.0 * ms * 1e-3 * DLL_BN[ms] * design / abs(slope))
                print(f"{band:4s} {cn0:5.1f} {ms:5d} {abs(slope):5.2f} {spread:10.4f} {rms:13.4f}")


def main(argv):
    rng = np.random.default_rng(1)
    if argv and argv[0] == "--dll":
        dll_table(rng)
    elif argv:
        sweep_budget(rng, argv[0])
    else:
        atan2_table(rng)


if __name__ == "__main__":
    main(sys.argv[1:])
