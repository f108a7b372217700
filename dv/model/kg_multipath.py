#!/usr/bin/env python3
"""Float model of the code discriminators on the band-limited correlation
function: slopes and gain words, thermal code jitter, and the multipath
error envelope of every DLL mode under one reflected ray."""
import argparse
import math
import sys

import numpy as np

# Front ends (two-sided bandwidth) and codes
CHIP_HZ = {"e1": 1.023e6, "e5a": 10.23e6}
BAND_HZ = {"e1": 16.0e6, "e5a": 20.0e6}

# Correlation table, the same grid as the C++ signal model's
TABLE_SPAN = 2.5  # chips either side
TABLE_STEP = 1.0 / 512.0
FREQ_POINTS = 16384

# Tap sets in sixty-fourths of a chip (negative is early), per mode
TAPS = {
    ("e1", "standard"): {"ve": -32, "e": -16, "p": 0, "l": 16, "vl": 32},
    ("e1", "narrow"): {"ve": -32, "e": -16, "ne": -3, "p": 0, "nl": 3, "l": 16, "vl": 32},
    ("e1", "double_delta"): {"ve": -32, "e": -6, "ne": -3, "p": 0, "nl": 3, "l": 6, "vl": 32},
    ("e5a", "standard"): {"ve": -64, "e": -32, "p": 0, "l": 32, "vl": 64},
    ("e5a", "narrow"): {"ve": -64, "e": -32, "ne": -8, "p": 0, "nl": 8, "l": 32, "vl": 64},
    ("e5a", "double_delta"): {"ve": -64, "e": -32, "ne": -16, "p": 0, "nl": 16, "l": 32, "vl": 64},
}

# kg_disc's scale of the standard ratios (code_err = gain * D)
STANDARD_GAIN = {"e1": 0.75, "e5a": 0.5}

# Envelope sweep
RAY_AMPLITUDE = 0.5
DELAYS = [round(0.05 * k, 2) for k in range(31)]


def psd(band, u):
    """Normalized PSD against frequency in chip rates (unit area)."""
    u = np.asarray(u, dtype=float)
    out = np.ones_like(u)
    nz = u != 0.0
    x = math.pi * u[nz]
    if band == "e1":
        # Sine-phased BOC(1,1): tan(x/2) sin(x) / x = 2 sin^2(x/2) / x
        out[nz] = (2.0 * np.sin(x / 2.0) ** 2 / x) ** 2
        out[~nz] = 0.0
    else:
        out[nz] = (np.sin(x) / x) ** 2
    return out


def correlation_table(band):
    """Band-limited autocorrelation on the table grid: the PSD times the
    ideal band-pass response, transformed back by Simpson's rule. Returns
    the delays, the function normalized to 1 at zero and its value at zero
    (the share of the signal power in the band)."""
    edge = BAND_HZ[band] / 2.0 / CHIP_HZ[band]
    u = np.linspace(-edge, edge, FREQ_POINTS + 1)
    weights = np.ones_like(u)
    weights[1:-1:2] = 4.0
    weights[2:-1:2] = 2.0
    weights *= (u[1] - u[0]) / 3.0
    g = psd(band, u) * weights
    taus = np.arange(-TABLE_SPAN, TABLE_SPAN + TABLE_STEP / 2, TABLE_STEP)
    values = np.cos(2.0 * math.pi * np.outer(taus, u)) @ g
    peak = values[len(taus) // 2]
    return taus, values / peak, peak


class Correlation:
    def __init__(self, band):
        self.band = band
        self.taus, self.values, self.peak = correlation_table(band)

    @property
    def loss_db(self):
        return -10.0 * math.log10(self.peak)

    def __call__(self, x):
        return np.interp(x, self.taus, self.values, left=0.0, right=0.0)

    def slope(self, x, h=1e-4):
        return (self(x + h) - self(x - h)) / (2.0 * h)


def tap_values(corr, taps, err, delay=None, amp=0.0, phase=0.0):
    """Complex correlator output of every tap at code error err (truth
    minus replica, chips), with one ray delay chips later."""
    ray = amp * complex(math.cos(phase), math.sin(phase))
    out = {}
    for name, offset in taps.items():
        x = err + offset / 64.0
        value = complex(corr(x))
        if delay is not None and amp != 0.0:
            value += ray * corr(x - delay)
        out[name] = value
    return out


def ratio(band, mode, tap):
    """Normalized discriminator of the mode on tap magnitudes."""
    m = {name: abs(value) for name, value in tap.items()}
    if mode == "standard":
        if band == "e1":
            num = (m["ve"] + m["e"]) - (m["l"] + m["vl"])
            den = m["ve"] + m["e"] + m["l"] + m["vl"]
        else:
            num = m["e"] - m["l"]
            den = m["e"] + m["l"]
    elif mode == "narrow":
        num = m["ne"] - m["nl"]
        den = m["ne"] + m["nl"]
    else:
        num = (m["ne"] - m["nl"]) - 0.5 * (m["e"] - m["l"])
        den = m["p"]
    return num / den if den != 0.0 else 0.0


def disc_slope(corr, band, mode, h=1e-4):
    taps = TAPS[(band, mode)]
    up = ratio(band, mode, tap_values(corr, taps, h))
    down = ratio(band, mode, tap_values(corr, taps, -h))
    return (up - down) / (2.0 * h)


# Units of code_err per chip that kg_loop's coefficients assume on each band
# (the standard discriminator's slope on the ideal correlation)
LOOP_SCALE = {"e1": 2.0, "e5a": 1.0}


def gain_word(band, slope):
    """Unsigned 4.12 word that gives the ratio the band's loop scale."""
    return int(round(4096.0 * LOOP_SCALE[band] / slope))


def steady_error(corr, band, mode, delay, amp, phase, start=0.0):
    """Code error where the DLL settles from start under the ray: the mode's
    discriminator moves the error toward its first zero in the direction of
    its sign (D > 0 advances the replica, so the error falls)."""
    taps = TAPS[(band, mode)]

    def d(e):
        return ratio(band, mode, tap_values(corr, taps, e, delay, amp, phase))

    step = 1.0 / 1024.0
    direction = -1.0 if d(start) > 0.0 else 1.0
    a = start
    for _ in range(2048):
        b = a + direction * step
        if (d(b) > 0.0) != (d(a) > 0.0):
            for _ in range(50):
                mid = 0.5 * (a + b)
                if (d(mid) > 0.0) == (d(a) > 0.0):
                    a = mid
                else:
                    b = mid
            return 0.5 * (a + b)
        a = b
    return float("nan")


def settled_error(corr, band, mode, delay, amp, phase, steps=20):
    """Steady state when the ray grows slowly from zero in track: the zero
    is followed from the direct path as the amplitude rises."""
    e = 0.0
    for k in range(1, steps + 1):
        e = steady_error(corr, band, mode, delay, amp * k / steps, phase, e)
        if math.isnan(e):
            break
    return e


def envelope(corr, band, mode, phase):
    return [settled_error(corr, band, mode, delay, RAY_AMPLITUDE, phase) for delay in DELAYS]


def weights(band, mode):
    """Numerator weights of the linearized discriminator and the
    denominator taps, both on tap names."""
    if mode == "standard":
        if band == "e1":
            return {"ve": 1.0, "e": 1.0, "l": -1.0, "vl": -1.0}
        return {"e": 1.0, "l": -1.0}
    if mode == "narrow":
        return {"ne": 1.0, "nl": -1.0}
    return {"ne": 1.0, "nl": -1.0, "e": -0.5, "l": 0.5}


def jitter_factor(corr, band, mode):
    """K in sigma^2 = B_N (1 - B_N T_I / 2) K / (C/N0), chips^2 Hz: the
    noise of the linearized numerator over its squared slope, with the tap
    noise correlated as the band-limited function says."""
    taps = TAPS[(band, mode)]
    w = weights(band, mode)
    sign = {name: (1.0 if corr(taps[name] / 64.0) >= 0.0 else -1.0) for name in w}
    num = 0.0
    for a in w:
        for b in w:
            num += w[a] * w[b] * sign[a] * sign[b] * float(corr((taps[a] - taps[b]) / 64.0))
    den = sum(w[a] * sign[a] * float(corr.slope(taps[a] / 64.0)) for a in w)
    return num / den**2


def code_jitter(corr, band, mode, cn0_dbhz, ti_s, bn_hz):
    """Thermal code jitter in chips at the band's C/N0 before band limiting."""
    cn0 = 10.0 ** ((cn0_dbhz - corr.loss_db) / 10.0)
    return math.sqrt(bn_hz * (1.0 - 0.5 * bn_hz * ti_s) * jitter_factor(corr, band, mode) / cn0)


def code_bn(ti_s):
    return 10.0 / 3.0 if round(ti_s * 1e3) == 60 else 5.0


def print_slopes(out):
    out.write("band mode taps slope_per_chip gain_word_4.12 word_for_slope_1 jitter_K loss_db\n")
    for band in ("e1", "e5a"):
        corr = Correlation(band)
        for mode in ("standard", "narrow", "double_delta"):
            s = disc_slope(corr, band, mode)
            taps = " ".join(f"{k}={v}" for k, v in TAPS[(band, mode)].items())
            k = jitter_factor(corr, band, mode)
            word = gain_word(band, s) if mode != "standard" else -1
            out.write(f"{band} {mode} [{taps}] {s:.4f} {word} {4096.0 / s:.1f} {k:.5f} {corr.loss_db:.3f}\n")


def print_envelopes(out):
    out.write("band mode phase " + " ".join(f"{d:.2f}" for d in DELAYS) + "\n")
    for band in ("e1", "e5a"):
        corr = Correlation(band)
        for mode in ("standard", "narrow", "double_delta"):
            for phase_name, phase in (("in", 0.0), ("anti", math.pi)):
                e = envelope(corr, band, mode, phase)
                out.write(f"{band} {mode} {phase_name} " + " ".join(f"{v:+.4f}" for v in e) + "\n")


def write_cases(path):
    """Expected values for the dump-level tests: the envelope points, the
    gain words and the jitter factor of each mode."""
    lines = ["# Generated by dv/model/kg_multipath.py --cases; do not edit",
             "# envelope band mode phase(0 in, 1 anti) delay_chip error_chip",
             "# gain band mode word_4.12 slope_per_chip",
             "# jitter band mode K_chip2_hz loss_db",
             "# table band delay_chip value (the C++ model's table must agree)"]
    for band in ("e1", "e5a"):
        corr = Correlation(band)
        for k in range(-48, 49):
            x = k / 32.0 + 1.0 / 1024.0
            lines.append(f"table {band} {x:.9f} {float(corr(x)):.9f}")
        for mode in ("standard", "narrow", "double_delta"):
            s = disc_slope(corr, band, mode)
            word = gain_word(band, s) if mode != "standard" else 0
            lines.append(f"gain {band} {mode} {word} {s:.6f}")
            lines.append(f"jitter {band} {mode} {jitter_factor(corr, band, mode):.6f} {corr.loss_db:.6f}")
            for phase_index, phase in enumerate((0.0, math.pi)):
                for delay, e in zip(DELAYS, envelope(corr, band, mode, phase)):
                    lines.append(f"envelope {band} {mode} {phase_index} {delay:.2f} {e:.6f}")
    text = "\n".join(lines) + "\n"
    if path == "-":
        sys.stdout.write(text)
        return 0
    with open(path, "w") as f:
        f.write(text)
    return 0


def check_cases(path):
    import io
    expected = io.StringIO()
    saved = sys.stdout
    sys.stdout = expected
    try:
        write_cases("-")
    finally:
        sys.stdout = saved
    with open(path) as f:
        same = f.read() == expected.getvalue()
    print(f"{path}: {'matches' if same else 'DIFFERS from'} the model")
    return 0 if same else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--slopes", action="store_true")
    parser.add_argument("--envelopes", action="store_true")
    parser.add_argument("--jitter", action="store_true")
    parser.add_argument("--table", choices=("e1", "e5a"))
    parser.add_argument("--cases")
    parser.add_argument("--check")
    args = parser.parse_args()
    if args.cases:
        return write_cases(args.cases)
    if args.check:
        return check_cases(args.check)
    if args.slopes:
        print_slopes(sys.stdout)
    if args.envelopes:
        print_envelopes(sys.stdout)
    if args.jitter:
        print("band mode cn0 ti_ms bn_hz sigma_chip")
        for band in ("e1",):
            corr = Correlation(band)
            for mode in ("narrow", "double_delta"):
                for ti_ms in (4, 20):
                    for cn0 in (30, 35, 40, 45):
                        bn = code_bn(ti_ms / 1e3)
                        sigma = code_jitter(corr, band, mode, cn0, ti_ms / 1e3, bn)
                        print(f"{band} {mode} {cn0} {ti_ms} {bn:.2f} {sigma:.5f}")
    if args.table:
        corr = Correlation(args.table)
        for tau in np.arange(-1.5, 1.5001, 1.0 / 64.0):
            print(f"{tau:+.5f} {float(corr(tau)):+.6f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
