#!/usr/bin/env python3
"""Code floor shifts and code limits of kg_lock's verdict, by band and window SNR level."""
import numpy as np

SAMPLES = 40000
SHIFT_MAX = 7
LIMIT_FROM = 0.0625
LIMIT_TO = 0.3


def boc_shape(offset):
    offset = np.abs(offset)
    return np.where(offset <= 0.5, 1 - 3 * offset, np.where(offset <= 1, offset - 1, 0.0))


def bpsk_shape(offset):
    offset = np.abs(offset)
    return np.where(offset <= 1, 1 - offset, 0.0)


def readings(rng, band, offset, snr_db):
    """Discriminator outputs of kg_disc for a code offset in chips, prompt SNR C/N0 T_I."""
    sigma = np.sqrt(0.5 / 10 ** (snr_db / 10))

    def tap(delay, shape):
        noise = rng.standard_normal(SAMPLES) + 1j * rng.standard_normal(SAMPLES)
        return np.abs(shape(offset - delay) + sigma * noise)

    if band == "e1":
        ve, e, l, vl = [tap(delay, boc_shape) for delay in (-0.5, -0.25, 0.25, 0.5)]
        return 0.75 * ((ve + e) - (l + vl)) / (ve + e + l + vl)
    e, l = [tap(delay, bpsk_shape) for delay in (-0.5, 0.5)]
    return 0.5 * (e - l) / (e + l)


def main():
    rng = np.random.default_rng(1)
    print("band level snr_db least_reading sd_at_zero floor_shift limit_chip limit_2^-20")
    for band in ("e1", "e5a"):
        for level in range(16):
            snr = 2 * level - 4
            least = min(abs(np.mean(readings(rng, band, offset, snr)))
                        for offset in np.arange(LIMIT_FROM, LIMIT_TO + 1e-9, 0.0125))
            sd = np.std(readings(rng, band, 0.0, snr))
            needed = (4 * sd / least) ** 2
            shift = min(SHIFT_MAX, max(0, int(np.ceil(np.log2(max(needed, 1.0)))) - 1))
            limit = max(least, 4 * sd / np.sqrt(2 ** (shift + 1)))
            print(f"{band:4s} {level:5d} {snr:6d} {least:13.4f} {sd:10.4f} {shift:11d} {limit:10.4f} "
                  f"{int(round(limit * 2 ** 20)):11d}")


if __name__ == "__main__":
    main()
