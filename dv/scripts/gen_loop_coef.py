#!/usr/bin/env python3
"""Generates rtl/trk/kg_loop_coef_pkg.sv, the reset contents of the kg_loop
coefficient table, from the loop-bandwidth schedule of the reference thesis,
and rtl/trk/kg_lock_table_pkg.sv, the constant tables of kg_lock (log2 and
cos 2phi tables, 10 log10(1/T_I) and the C/N0 at which the thesis's
thermal-jitter expression reaches the ATAN2 limit at each T_I step).

Every entry is designed on the exact discrete model of the loop (averaging
discriminator, rate-only NCO, update applied 2,048 ticks after the dump) and
the script fails if any closed-loop pole of any entry lies on or outside the
unit circle. Run it from the repository root; --check compares the committed
file instead of writing it.
"""
import math
import sys

import numpy as np

TICK_HZ = 24.0e6
APPLY_DELAY_TICKS = 2048
DELAY_S = APPLY_DELAY_TICKS / TICK_HZ
NCO_PER_HZ = 2.0**32 / TICK_HZ
FRAC = 2.0**32
PHASE_LSB = 2.0**-16  # cycles
CODE_LSB = 2.0**-14  # chips
COEF_MAX = 2**32 - 1

BANDS = ("E1", "E5a")
EPOCH_S = {"E1": 4e-3, "E5a": 1e-3}
EPOCHS = {
    "E1": (1, 1, 3, 5, 10, 15, 20, 25),
    "E5a": (1, 4, 10, 20, 40, 60, 80, 100),
}
CHIP_HZ = {"E1": 1.023e6, "E5a": 10.23e6}
CARRIER_HZ = {"E1": 1575.42e6, "E5a": 1176.45e6}
AID_FRAC_BITS = 40

FLL_BN_HZ = 4.0

# Coefficient slots of one entry, in table order
SLOTS = ("pll2_k1", "pll2_k2", "pll3_k1", "pll3_k2", "pll3_k3", "fll_kf",
         "dll1_k1", "dll2_k1", "dll2_k2")
SLOTS_PER_ENTRY = 16

# Continuous prototypes: noise bandwidth over w0 and the root shape
PROTO = {
    1: (0.25, ()),
    2: (0.53, (1.414,)),
    3: (0.7845, (1.1, 2.4)),
}


# Early and late taps in chips and the gain kg_disc applies to its normalized
# early-minus-late ratio, per band
CODE_TAPS = {"E1": (0.5, 0.25), "E5a": (0.5,)}
CODE_DISC_GAIN = {"E1": 0.75, "E5a": 0.5}


def correlation(band, x):
    x = abs(x)
    if band == "E1":
        return 1.0 - 3.0 * x if x <= 0.5 else (x - 1.0 if x <= 1.0 else 0.0)
    return 1.0 - x if x < 1.0 else 0.0


def code_slope(band, step=1e-4):
    """Slope of kg_disc's code error against the true code error at lock,
    for the ideal correlation of the band: 2.0 for the E1 VEMLE, 1.0 for the
    E5a EMLE. The DLL gains are divided by it, so the loop has its designed
    bandwidth where it works."""
    def disc(e):
        early = sum(abs(correlation(band, e - d)) for d in CODE_TAPS[band])
        late = sum(abs(correlation(band, e + d)) for d in CODE_TAPS[band])
        return CODE_DISC_GAIN[band] * (early - late) / (early + late)
    return (disc(step) - disc(-step)) / (2.0 * step)


def carrier_bn(ti_s):
    ms = round(ti_s * 1e3)
    if ms <= 40:
        return 10.0
    return {60: 8.0, 80: 6.0, 100: 5.0}[ms]


def code_bn(ti_s):
    return 10.0 / 3.0 if round(ti_s * 1e3) == 60 else 5.0


def proto_gains(order, w0, ti):
    """Hz per cycle (or per chip) for the proportional and each integrator."""
    if order == 1:
        return (w0, 0.0, 0.0)
    if order == 2:
        (a2,) = PROTO[2][1]
        return (a2 * w0, w0 * w0 * ti, 0.0)
    a3, b3 = PROTO[3][1]
    return (b3 * w0, a3 * w0 * w0 * ti, w0**3 * ti * ti)


def step_matrix(gains, ti, kf=0.0, epoch=None):
    """One-update transition of the noiseless closed loop.

    State: NCO phase at the window end, the rate applied before the update,
    the two integrators, the window's phase error and frequency error.
    """
    k1, k2, k3 = gains
    half = (epoch if epoch is not None else ti) / 2.0
    d = DELAY_S

    def step(s):
        phi, r_old, x1, x2, e, f = s
        x2n = x2 + k3 * e
        x1n = x1 + k2 * e + x2n + kf * f
        r = x1n + k1 * e

        # NCO phase over the next window, rate r_old until d, then r
        def phase_at(t):
            if t <= d:
                return phi + r_old * t
            return phi + r_old * d + r * (t - d)

        def mean(a, b):
            grid = sorted({a, b} | ({d} if a < d < b else set()))
            total = 0.0
            for lo, hi in zip(grid[:-1], grid[1:]):
                total += 0.5 * (phase_at(lo) + phase_at(hi)) * (hi - lo)
            return total / (b - a)

        e_next = -mean(0.0, ti)
        f_next = -(mean(ti - half, ti) - mean(ti - 2 * half, ti - half)) / half
        return np.array([phase_at(ti), r, x1n, x2n, e_next, f_next])

    size = 6
    m = np.zeros((size, size))
    for col in range(size):
        unit = np.zeros(size)
        unit[col] = 1.0
        m[:, col] = step(unit)
    return m


def kept_states(gains, kf=0.0):
    # Integrators with zero gain are constants outside the loop, so their
    # states are left out of the pole set and the noise sum.
    keep = [0, 1, 4, 5]
    if gains[1] or gains[2] or kf:
        keep.append(2)
    if gains[2]:
        keep.append(3)
    return sorted(keep)


def noise_bandwidth(gains, ti):
    """Discrete noise bandwidth sum(h^2)/(2T) from discriminator noise to the
    phase the discriminator sees, by the discrete Lyapunov equation."""
    keep = kept_states(gains)
    a = step_matrix(gains, ti)[np.ix_(keep, keep)]
    start = np.zeros(len(keep))
    start[keep.index(4)] = 1.0
    x1 = a @ start
    n = len(keep)
    q = np.outer(x1, x1)
    p = np.linalg.solve(np.eye(n * n) - np.kron(a, a), q.reshape(-1)).reshape(n, n)
    e = keep.index(4)
    return p[e, e] / (2.0 * ti)


def spectral_radius(gains, ti, kf=0.0, epoch=None):
    keep = kept_states(gains, kf)
    m = step_matrix(gains, ti, kf, epoch)[np.ix_(keep, keep)]
    return max(abs(np.linalg.eigvals(m)))


def design(order, bn, ti):
    """Scale w0 so the discrete noise bandwidth equals bn (1 - bn T / 2)."""
    target = bn * (1.0 - 0.5 * bn * ti)
    ratio = PROTO[order][0]
    lo, hi = 0.05 * bn / ratio, 2.0 * bn / ratio
    for _ in range(80):
        mid = 0.5 * (lo + hi)
        g = proto_gains(order, mid, ti)
        if spectral_radius(g, ti) >= 1.0 or noise_bandwidth(g, ti) > target:
            hi = mid
        else:
            lo = mid
    g = proto_gains(order, lo, ti)
    return g, noise_bandwidth(g, ti), target


def to_word(value, name):
    word = int(round(value))
    if not 0 <= word <= COEF_MAX:
        raise SystemExit(f"gen_loop_coef: {name} = {value} does not fit 32 bits")
    return word


def build_table():
    """Returns (words, entries): 256 words and a per-entry dict of floats."""
    words = [0] * (2 * 8 * SLOTS_PER_ENTRY)
    entries = {}
    for band_index, band in enumerate(BANDS):
        epoch = EPOCH_S[band]
        for step, n in enumerate(EPOCHS[band]):
            ti = n * epoch
            cbn, dbn = carrier_bn(ti), code_bn(ti)
            pll2, pll2_bn, pll_target = design(2, cbn, ti)
            pll3, pll3_bn, _ = design(3, cbn, ti)
            dll1, dll1_bn, dll_target = design(1, dbn, ti)
            dll2, dll2_bn, _ = design(2, dbn, ti)
            kf = 4.0 * FLL_BN_HZ * ti if n == 1 else 0.0

            # Stability of every configuration the entry can run
            checks = [("pll2", pll2, 0.0), ("pll3", pll3, 0.0), ("dll1", dll1, 0.0),
                      ("dll2", dll2, 0.0)]
            if kf:
                checks += [("pll2+fll", pll2, kf), ("pll3+fll", pll3, kf)]
            radius = {}
            for name, g, k in checks:
                rho = spectral_radius(g, ti, k, epoch)
                if not rho < 1.0:
                    raise SystemExit(
                        f"gen_loop_coef: {band} step {step} {name} unstable, |z| = {rho:.4f}")
                radius[name] = rho

            # DLL gains per chip of kg_disc's code error
            slope = code_slope(band)
            phase_scale = NCO_PER_HZ * PHASE_LSB * FRAC
            code_scale = NCO_PER_HZ * CODE_LSB * FRAC
            fll_scale = PHASE_LSB / (epoch / 2.0) * NCO_PER_HZ * FRAC
            floats = {
                "pll2_k1": pll2[0], "pll2_k2": pll2[1],
                "pll3_k1": pll3[0], "pll3_k2": pll3[1], "pll3_k3": pll3[2],
                "fll_kf": kf,
                "dll1_k1": dll1[0] / slope, "dll2_k1": dll2[0] / slope, "dll2_k2": dll2[1] / slope,
            }
            scale = {"fll_kf": fll_scale}
            for slot, name in enumerate(SLOTS):
                s = scale.get(name, code_scale if name.startswith("dll") else phase_scale)
                words[(band_index * 8 + step) * SLOTS_PER_ENTRY + slot] = to_word(
                    floats[name] * s, f"{band} step {step} {name}")
            entries[(band, step)] = {
                "ti": ti, "carrier_bn": cbn, "code_bn": dbn, "gains": floats,
                "pll_target": pll_target, "pll2_bn": pll2_bn, "pll3_bn": pll3_bn,
                "dll_target": dll_target, "dll1_bn": dll1_bn, "dll2_bn": dll2_bn,
                "radius": radius,
            }
    return words, entries


def constants():
    out = {}
    for band in BANDS:
        out[f"nominal_{band}"] = int(round(CHIP_HZ[band] / TICK_HZ * 2**64))
        out[f"aid_{band}"] = int(round(CHIP_HZ[band] / CARRIER_HZ[band] * 2**AID_FRAC_BITS))
    return out


def render(words, entries):
    c = constants()
    lines = [
        "// Generated by dv/scripts/gen_loop_coef.py from the loop-bandwidth schedule.",
        "// Do not edit: change the script and run it again.",
        "package kg_loop_coef_pkg;",
        "",
        "  localparam int unsigned LoopCoefSlots = 16;",
        f"  localparam int unsigned LoopAidFracW = {AID_FRAC_BITS};",
        "",
        "  // Nominal chip rates, 2^-64 chip per tick",
        f"  localparam logic [63:0] LoopNominalE1 = 64'd{c['nominal_E1']};",
        f"  localparam logic [63:0] LoopNominalE5a = 64'd{c['nominal_E5a']};",
        "",
        "  // Carrier aiding ratios, chip per carrier cycle in 2^-40",
        f"  localparam logic [33:0] LoopAidE1 = 34'd{c['aid_E1']};",
        f"  localparam logic [33:0] LoopAidE5a = 34'd{c['aid_E5a']};",
        "",
        "  function automatic logic [31:0] kg_loop_coef_reset(input logic [7:0] index);",
        "    unique case (index)",
    ]
    for index, word in enumerate(words):
        if word:
            lines.append(f"      8'd{index}: kg_loop_coef_reset = 32'd{word};")
    lines += [
        "      default: kg_loop_coef_reset = 32'd0;",
        "    endcase",
        "  endfunction",
        "",
        "endpackage",
        "",
    ]
    return "\n".join(lines)


JITTER_LIMIT_DEG = 20.0  # 3 sigma inside the 60-degree ATAN2 threshold

# Fade test: one window in a million may start a false coast, a fade is 25 dB
# deep, and a level is 2 dB of window SNR, designed at its lower edge. A
# single-window threshold goes no higher than a window of the fade, from the
# top of the level, needs to count as faded with probability 0.99.
FADE_FALSE_PER_WINDOW = 1e-6
FADE_DEPTH_DB = 25.0
FADE_SEEN = 0.99
FADE_LEVELS = 16
FADE_MAX_SHIFT = 6
FADE_MAX_RUN = 15
FADE_NONE = 0x7FFF  # no threshold of its own, the lock threshold applies

# Coast exit: on noise alone, one coasting window in a million may end the
# coast, and the exit is designed for a signal back at the level's lower edge
EXIT_FALSE_PER_WINDOW = 1e-6
EXIT_MAX_RUN = 15
COAST_MAX_DWELL = 255


def level_low_db(level):
    """Lower edge of a level in window SNR (dB): level 1 starts at -2 dB."""
    return 2.0 * level - 4.0


def _lgamma(x):
    return np.vectorize(math.lgamma)(x)


def ncx_cdf(lam, t):
    """P(|sqrt(lam) + z|^2 < t) for complex Gaussian z of unit power, over an
    array t: a Poisson mixture of gamma distributions of integer shape."""
    t = np.maximum(np.asarray(t, dtype=float), 1e-300)
    top = int(lam + 12.0 * math.sqrt(lam + 1.0) + 30)
    j = np.arange(top, dtype=float)
    log_fact = _lgamma(j + 1.0)
    weight = np.exp(-lam + j * math.log(lam) - log_fact) if lam > 0 else (j == 0).astype(float)
    terms = np.exp(j[None, :] * np.log(t)[:, None] - t[:, None] - log_fact[None, :])
    return np.clip((weight[None, :] * (1.0 - np.cumsum(terms, axis=1))).sum(axis=1), 0.0, 1.0)


def gamma_cdf(shape, scale, x):
    """Wilson-Hilferty form of the gamma distribution function."""
    z = (np.cbrt(np.maximum(x, 0.0) / (shape * scale)) - (1.0 - 1.0 / (9.0 * shape))) \
        / math.sqrt(1.0 / (9.0 * shape))
    return 0.5 * np.vectorize(math.erfc)(-z / math.sqrt(2.0))


def fade_cdf(lam, shift, tau):
    """P(prompt average < tau * noise average), in units of the noise power.
    The prompt average over windows of SNR lam at this shift is the window's
    own power (shift 0, exact) or a gamma with the mean and variance of the
    exponential average; the noise average (shift + 3, at most 7) is a gamma
    with mean 1."""
    tau = np.asarray(tau, dtype=float)
    noise_alpha = 2.0 ** -min(shift + 3, 7)
    shape_n = (2.0 - noise_alpha) / noise_alpha
    sigma_n = 1.0 / math.sqrt(shape_n)
    n = np.linspace(max(1e-3, 1.0 - 8.0 * sigma_n), 1.0 + 10.0 * sigma_n, 81)
    pdf = np.exp((shape_n - 1.0) * np.log(n * shape_n) - n * shape_n - math.lgamma(shape_n)
                 + math.log(shape_n))
    x = (tau[:, None] * n[None, :]).reshape(-1)
    if shift == 0:
        inner = ncx_cdf(lam, x)
    else:
        alpha = 2.0 ** -shift
        mean = 1.0 + lam
        var = (1.0 + 2.0 * lam) * alpha / (2.0 - alpha)
        inner = gamma_cdf(mean * mean / var, var / mean, x)
    inner = inner.reshape(len(tau), len(n))
    return np.trapezoid(inner * pdf[None, :], n, axis=1)


def fade_design(level):
    """(shift, run, threshold SNR in dB or None, false rate, mean windows to
    detect) of one level. Shift 0 judges each window's own power and coasts
    after `run` faded windows in a row; a longer shift judges the average and
    coasts on the first faded window."""
    lam = 10.0 ** (level_low_db(level) / 10.0)
    lam_top = 10.0 ** ((level_low_db(level) + 4.0) / 10.0)
    lam_fade = lam * 10.0 ** (-FADE_DEPTH_DB / 10.0)
    grid = np.linspace(1.0, 1.0 + lam, 241)[1:]
    fine = 1.0 + np.logspace(-3.0, 3.0, 1201)
    seen = fade_cdf(lam_top * 10.0 ** (-FADE_DEPTH_DB / 10.0), 0, fine)
    tau_cap = fine[np.nonzero(seen >= FADE_SEEN)[0][0]]
    best = None
    for shift in range(FADE_MAX_SHIFT + 1):
        held = fade_cdf(lam, shift, grid)
        for run in (range(1, FADE_MAX_RUN + 1) if shift == 0 else (1,)):
            allowed = np.nonzero(held <= FADE_FALSE_PER_WINDOW ** (1.0 / run))[0]
            if len(allowed) == 0:
                continue
            index = allowed[-1]
            tau = grid[index]
            false_rate = held[index] ** run
            if shift == 0:
                if tau_cap < tau:
                    tau = tau_cap
                    false_rate = fade_cdf(lam, 0, np.array([tau]))[0] ** run
                q = fade_cdf(lam_fade, 0, np.array([tau]))[0]
                delay = (1.0 - q**run) / ((1.0 - q) * q**run) if q < 1.0 else float(run)
            else:
                alpha = 2.0 ** -shift
                if tau - 1.0 - lam_fade <= 0.0:
                    continue
                # the average starts from the top of the level's range
                delay = 1.0 + math.log((tau - 1.0 - lam_fade) / (lam_top - lam_fade)) / math.log(1.0 - alpha)
            if best is None or delay < best[4] - 1e-9:
                best = (shift, run, 10.0 * math.log10(tau - 1.0), false_rate, delay)
    if best is None or best[4] > 2.0 ** FADE_MAX_SHIFT * 4:
        return (FADE_MAX_SHIFT, 2, None, None, None)
    return best


def fade_table():
    return [fade_design(level) for level in range(FADE_LEVELS)]


def noise_cdf(shift, var_n, tau):
    """P(prompt average < tau * noise average) on noise alone, with the prompt
    average a gamma of mean 1 and the variance of the exponential average at
    this shift (exact at shift 0), and the noise average a gamma of mean 1 and
    variance var_n."""
    tau = np.asarray(tau, dtype=float)
    shape_n = 1.0 / var_n
    sigma_n = math.sqrt(var_n)
    n = np.linspace(max(1e-3, 1.0 - 8.0 * sigma_n), 1.0 + 10.0 * sigma_n, 121)
    pdf = np.exp((shape_n - 1.0) * np.log(n * shape_n) - n * shape_n - math.lgamma(shape_n)
                 + math.log(shape_n))
    x = (tau[:, None] * n[None, :]).reshape(-1)
    if shift == 0:
        inner = ncx_cdf(0.0, x)
    else:
        alpha = 2.0 ** -shift
        var_p = alpha / (2.0 - alpha)
        inner = gamma_cdf(1.0 / var_p, var_p, x)
    inner = inner.reshape(len(tau), len(n))
    return np.trapezoid(inner * pdf[None, :], n, axis=1)


def average_var(shift):
    alpha = 2.0 ** -shift
    return alpha / (2.0 - alpha)


def exit_design(level, shift):
    """(run, threshold SNR in dB, false rate, mean windows to leave) of the
    coast exit at the level where a coast began. With shift 0 the coast ends
    after `run` windows in a row at or above the threshold, and on noise alone
    the run has the false rate. With a longer shift it ends on the first
    window whose average reaches the threshold, and the false rate bounds the
    chance of any one window doing so. The noise average is taken at its
    track shift, which the coast's longer one only improves on. The time to
    leave is for a signal back at the level's lower edge after a long fade
    (None when its average stays below the threshold)."""
    lam = 10.0 ** (level_low_db(level) / 10.0)
    grid = 1.0 + np.logspace(-3.0, 3.0, 1201)
    noise = 1.0 - fade_cdf(0.0, shift, grid)
    signal = 1.0 - fade_cdf(lam, 0, grid) if shift == 0 else None
    best = None
    for run in (range(1, EXIT_MAX_RUN + 1) if shift == 0 else (1,)):
        allowed = np.nonzero(noise**run <= EXIT_FALSE_PER_WINDOW)[0]
        if len(allowed) == 0:
            continue
        index = allowed[0]
        tau = grid[index]
        if shift == 0:
            q = signal[index]
            if q >= 1.0:
                delay = float(run)
            else:
                delay = (1.0 - q**run) / ((1.0 - q) * q**run) if q > 0.0 else None
        elif tau - 1.0 < lam:
            # the average climbs from the noise toward the signal
            delay = 1.0 + math.log(1.0 - (tau - 1.0) / lam) / math.log(1.0 - 2.0 ** -shift)
        else:
            delay = None
        key = float("inf") if delay is None else delay
        if best is None or key < best[4] - 1e-9:
            best = (run, 10.0 * math.log10(tau - 1.0), noise[index] ** run, delay, key)
    return best[:4]


def coast_dwell(level, shift, run):
    """Windows a coast spends at a level before it steps down (0: never)."""
    if level == 0:
        return 0
    return run if shift == 0 else min(2 ** (shift + 1), COAST_MAX_DWELL)


def descent_design(level, fades, exits, dwells):
    """(threshold SNR in dB, false rate, noise average variance) of the exit
    at a level that a coast stepped down to. The prompt average restarts at
    the noise average when the shift changes, so its spread stays within that
    of the settled average. The noise average keeps the shift of each level
    on the way down, and its variance is taken as the worst over the levels
    the coast can have begun at, from the variance of that level's noise
    shift through the dwells of the steps down to this level."""
    shift = fades[level][0]
    if shift == 0:
        return exits[level][1], exits[level][2], None
    var_n = 0.0
    for start in range(level + 1, FADE_LEVELS):
        var = average_var(min(fades[start][0] + 3, 7))
        for step in range(start, level, -1):
            alpha_n = 2.0 ** -min(fades[step][0] + 3, 7)
            for _ in range(dwells[step]):
                var = (1.0 - alpha_n) ** 2 * var + alpha_n * alpha_n
        var_n = max(var_n, var)
    grid = 1.0 + np.logspace(-3.0, 3.0, 1201)
    noise = 1.0 - noise_cdf(shift, var_n, grid)
    index = np.nonzero(noise <= EXIT_FALSE_PER_WINDOW)[0][0]
    return 10.0 * math.log10(grid[index] - 1.0), noise[index], var_n


def check_exits(fades, exits):
    """A run of exit windows carries over when a coast steps down between
    levels of shift 0, so the threshold must not rise on the way down."""
    for level in range(1, FADE_LEVELS):
        if fades[level][0] == 0 and fades[level - 1][0] == 0 and exits[level - 1][1] > exits[level][1] + 1e-9:
            raise SystemExit(f"gen_loop_coef: exit threshold of level {level - 1} above that of level {level}")


def exit_table(fades):
    """Per level: (run, entry threshold dB, entry false rate, windows to leave,
    dwell, restart on the step down, descent threshold dB, descent false rate)."""
    exits = [exit_design(level, fade[0]) for level, fade in enumerate(fades)]
    check_exits(fades, exits)
    dwells = [coast_dwell(level, fades[level][0], exits[level][0]) for level in range(FADE_LEVELS)]
    table = []
    for level in range(FADE_LEVELS):
        restart = level > 0 and fades[level - 1][0] != fades[level][0]
        snr_desc, false_desc, _ = descent_design(level, fades, exits, dwells)
        table.append(exits[level] + (dwells[level], restart, snr_desc, false_desc))
    return table


def jitter_cn0_db(band, step):
    """C/N0 at which the dot-product jitter expression (thesis section 3.6.2)
    equals the limit at this step's T_I and carrier bandwidth."""
    ti = EPOCHS[band][step] * EPOCH_S[band]
    bn = carrier_bn(ti)
    b = bn * (1.0 - 0.5 * bn * ti)
    lim = np.radians(JITTER_LIMIT_DEG) ** 2
    cn0 = (b + np.sqrt(b * b + 2.0 * lim * b / ti)) / (2.0 * lim)
    return 10.0 * np.log10(cn0)


def render_lock(fades, exits):
    lines = [
        "// Generated by dv/scripts/gen_loop_coef.py. Do not edit: change the script",
        "// and run it again.",
        "package kg_lock_table_pkg;",
        "",
        "  // log2(1 + (i + 0.5) / 64) in 2^-10",
        "  function automatic logic [9:0] kg_lock_log2_frac(input logic [5:0] index);",
        "    unique case (index)",
    ]
    for i in range(64):
        v = int(round(1024 * np.log2(1 + (i + 0.5) / 64)))
        lines.append(f"      6'd{i}: kg_lock_log2_frac = 10'd{v};")
    lines += ["      default: kg_lock_log2_frac = 10'd0;", "    endcase", "  endfunction", "",
              "  // cos(2 pi (i + 0.5) / 64) in 2^-14, indexed by the top six bits of 2 phi",
              "  function automatic logic signed [15:0] kg_lock_cos(input logic [5:0] index);",
              "    unique case (index)"]
    for i in range(64):
        v = int(round(16384 * np.cos(2 * np.pi * (i + 0.5) / 64)))
        sign = "-" if v < 0 else ""
        lines.append(f"      6'd{i}: kg_lock_cos = {sign}16'sd{abs(v)};")
    lines += ["      default: kg_lock_cos = 16'sd0;", "    endcase", "  endfunction", "",
              "  // 10 log10(1 / T_I) in 2^-8 dB, by band and T_I step",
              "  function automatic logic [15:0] kg_lock_ti_db(input logic band, input logic [2:0] step);",
              "    unique case ({",
              "      band, step",
              "    })"]
    for bi, band in enumerate(BANDS):
        for step, n in enumerate(EPOCHS[band]):
            v = int(round(-10 * np.log10(n * EPOCH_S[band]) * 256))
            lines.append(f"      4'd{bi * 8 + step}: kg_lock_ti_db = 16'd{v};")
    lines += ["      default: kg_lock_ti_db = 16'd0;", "    endcase", "  endfunction", "",
              f"  // C/N0 in 2^-8 dB-Hz at which the thermal jitter reaches {JITTER_LIMIT_DEG:.0f} degrees",
              "  function automatic logic [15:0] kg_lock_step_cn0(input logic band, input logic [2:0] step);",
              "    unique case ({",
              "      band, step",
              "    })"]
    for bi, band in enumerate(BANDS):
        for step in range(8):
            v = int(round(jitter_cn0_db(band, step) * 256))
            lines.append(f"      4'd{bi * 8 + step}: kg_lock_step_cn0 = 16'd{v};")
    lines += ["      default: kg_lock_step_cn0 = 16'd0;", "    endcase", "  endfunction", "",
              "  // Fade test by window SNR level: averaging shift, faded windows in a row",
              "  // and threshold SNR in 2^-8 dB (7FFF: the lock threshold alone)",
              "  function automatic logic [22:0] kg_lock_fade(input logic [3:0] level);",
              "    unique case (level)"]
    for level, (shift, run, snr_db, _, _) in enumerate(fades):
        code = FADE_NONE if snr_db is None else int(round(snr_db * 256)) & 0xFFFF
        lines.append(f"      4'd{level}: kg_lock_fade = {{3'd{shift}, 4'd{run}, 16'h{code:04X}}};")
    lines += ["      default: kg_lock_fade = '0;", "    endcase", "  endfunction", "",
              "  // Coast exit by window SNR level: windows at the level before a coast",
              "  // steps down (0: never), a prompt average restart on that step, windows",
              "  // in a row at or above the threshold, and the threshold SNR in 2^-8 dB",
              "  // at the level where the coast began and at one it stepped down to",
              "  function automatic logic [44:0] kg_lock_exit(input logic [3:0] level);",
              "    unique case (level)"]
    for level, (run, snr_db, _, _, dwell, restart, snr_desc, _) in enumerate(exits):
        code = int(round(snr_db * 256)) & 0xFFFF
        code_desc = int(round(snr_desc * 256)) & 0xFFFF
        lines.append(f"      4'd{level}: kg_lock_exit = {{8'd{dwell}, 1'b{int(restart)}, 4'd{run}, "
                     f"16'h{code:04X}, 16'h{code_desc:04X}}};")
    lines += ["      default: kg_lock_exit = '0;", "    endcase", "  endfunction", "",
              "endpackage", ""]
    return "\n".join(lines)


def summary(entries):
    rows = []
    for (band, step), e in sorted(entries.items()):
        rows.append(
            f"{band:4s} {step} T_I={e['ti']*1e3:5.0f} ms  carrier B_N={e['carrier_bn']:5.2f} "
            f"(pll2 {e['pll2_bn']:.3f} pll3 {e['pll3_bn']:.3f} target {e['pll_target']:.3f})  "
            f"code B_N={e['code_bn']:4.2f} (dll1 {e['dll1_bn']:.3f} dll2 {e['dll2_bn']:.3f})  "
            f"max|z|={max(e['radius'].values()):.4f}")
    return "\n".join(rows)


def fade_summary(fades):
    rows = []
    for level, (shift, run, snr_db, false_rate, delay) in enumerate(fades):
        if snr_db is None:
            rows.append(f"fade level {level:2d} SNR >= {level_low_db(level):5.1f} dB: no threshold meets "
                        f"the false rate, lock threshold, shift {shift}, {run} windows")
        else:
            rows.append(f"fade level {level:2d} SNR >= {level_low_db(level):5.1f} dB: shift {shift}, "
                        f"{run:2d} in a row, threshold {snr_db:6.2f} dB, false {false_rate:.1e} "
                        f"per window, {delay:5.1f} windows to see a fade")
    return "\n".join(rows)


def exit_summary(exits):
    rows = []
    for level, (run, snr_db, false_rate, delay, dwell, restart, snr_desc, false_desc) in enumerate(exits):
        wait = "never at the lower edge" if delay is None else f"{delay:5.1f} windows to leave"
        rows.append(f"exit level {level:2d} SNR >= {level_low_db(level):5.1f} dB: {run:2d} in a row, "
                    f"threshold {snr_db:6.2f} dB, false {false_rate:.1e} per window, {wait}; "
                    f"stepped down to: {snr_desc:6.2f} dB, false {false_desc:.1e}; "
                    f"steps down after {dwell:3d}{', restarting the average' if restart else ''}")
    return "\n".join(rows)


def main(argv):
    words, entries = build_table()
    fades = fade_table()
    exits = exit_table(fades)
    outputs = {
        "rtl/trk/kg_loop_coef_pkg.sv": render(words, entries),
        "rtl/trk/kg_lock_table_pkg.sv": render_lock(fades, exits),
    }
    if "--summary" in argv:
        print(summary(entries))
        print(fade_summary(fades))
        print(exit_summary(exits))
    for path, text in outputs.items():
        if "--check" in argv:
            with open(path) as f:
                if f.read() != text:
                    raise SystemExit(f"gen_loop_coef: {path} differs from the generator output")
        else:
            with open(path, "w") as f:
                f.write(text)
    if "--check" in argv:
        print("gen_loop_coef: tables match, every entry stable")


if __name__ == "__main__":
    main(sys.argv[1:])
