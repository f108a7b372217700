"""DME-like pulse pairs for the top-level interference tests, and the check of their C/N0."""
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import kg_frontend  # noqa: E402

FS = 24_000_000
PAIR_RATE = 2700.0
PAIR_SPACING = 12e-6
PULSE_WIDTH = 3.5e-6
# Peak amplitude in ADC steps, against a noise sigma of 2 per component, so
# the peaks saturate the 4-bit ADC by far
PEAK = 100.0
# Carrier offset of the pulses from the band centre
OFFSET_HZ = {0: -1.3e6, 1: 0.7e6}


class DmePairs:
    """Pulse pairs at random times, Poisson at PAIR_RATE, each pulse Gaussian with PULSE_WIDTH at
    half amplitude and a random carrier phase. The pulses draw from their own generator, so the
    noise of a run is the same with and without them."""

    def __init__(self, seed, band, ticks, extra=()):
        rng = np.random.default_rng([seed, 1000 + band])
        count = rng.poisson(PAIR_RATE * ticks / FS)
        self.starts = np.sort(rng.uniform(0.0, ticks / FS, count))
        self.phases = rng.uniform(0.0, 2 * math.pi, (count, 2))
        # Pairs placed by the scenario (start times in seconds) join at phase zero
        if len(extra):
            self.starts = np.concatenate([self.starts, np.asarray(extra, dtype=np.float64)])
            self.phases = np.concatenate([self.phases, np.zeros((len(extra), 2))])
            order = np.argsort(self.starts, kind="stable")
            self.starts = self.starts[order]
            self.phases = self.phases[order]
        self.offset = OFFSET_HZ[band]
        self.sigma_t = PULSE_WIDTH / (2.0 * math.sqrt(2.0 * math.log(2.0)))

    def samples(self, first, count):
        t = (first + np.arange(count)) / FS
        x = np.zeros(count, dtype=np.complex128)
        reach = 6.0 * self.sigma_t
        lo = np.searchsorted(self.starts, t[0] - PAIR_SPACING - reach)
        hi = np.searchsorted(self.starts, t[-1] + reach)
        for k in range(lo, hi):
            for p, centre in enumerate((self.starts[k], self.starts[k] + PAIR_SPACING)):
                a = np.searchsorted(t, centre - reach)
                b = np.searchsorted(t, centre + reach)
                if a == b:
                    continue
                u = t[a:b] - centre
                x[a:b] += (PEAK * np.exp(-0.5 * (u / self.sigma_t) ** 2)
                           * np.exp(1j * (2 * math.pi * self.offset * u + self.phases[k, p])))
        return x


def read_cn0(path, chan):
    """C/N0 of a channel's measurement records, in dB-Hz."""
    out = []
    if not os.path.exists(path):
        return out
    with open(path) as f:
        for line in f:
            words = [int(w, 16) for w in line.split()]
            if len(words) >= 6 and (words[0] >> 24) & 0xFF == 1 and (words[0] >> 16) & 0xFF == chan:
                out.append((words[5] >> 48) / 256.0)
    return out


def read_codes(path, count):
    raw = np.fromfile(path, dtype=np.uint8, count=count).astype(np.int64)
    codes_i, codes_q = raw >> 4, raw & 15
    return np.where(codes_i > 7, codes_i - 16, codes_i), np.where(codes_q > 7, codes_q - 16, codes_q)


def model_counts(path, sent, enable):
    """Blanked samples and pulses of the front-end model over the sent samples, with the missing
    samples after the strobes stop, which release every decision."""
    codes_i, codes_q = read_codes(path, sent)
    tail = BLANK_TAIL
    codes_i = np.concatenate((codes_i, np.zeros(tail, dtype=np.int64)))
    codes_q = np.concatenate((codes_q, np.zeros(tail, dtype=np.int64)))
    missing = np.concatenate((np.zeros(sent, dtype=bool), np.ones(tail, dtype=bool)))
    stage = kg_frontend.Blanking(enable=enable, **BLANK)
    _, samples, pulses = stage.run(codes_i, codes_q, missing)
    return samples, pulses


# The blanking words that the testbench writes (DmeBlankWord, DmeHoldWord), and
# the missing samples that follow the last strobe before the counters are read
BLANK = {"window": 4, "min_count": 2, "pre": 12, "hold": 24}
BLANK_TAIL = 200


def model_snr(directory, kv, counts, seed):
    """For information: the signal-to-noise ratio of the samples that the front-end model releases
    from the same codes, against the generator's signal, relative to the clean run. It shows what
    blanking costs before the correlators and kg_lock's estimator."""
    import top_gen
    _, sats, _, _ = top_gen.build(kv_scenario(kv), seed)
    for band, name in ((0, "e1"), (1, "e5a")):
        sent = counts[("clean", band)][2]
        signal = sats[0].samples(band, 0, sent)
        snr = {}
        for run, suffix, enable in (("clean", "", True), ("on", "_pulse", True),
                                    ("off", "_pulse", False)):
            codes_i, codes_q = read_codes(os.path.join(directory, f"{name}{suffix}.bin"), sent)
            missing = np.zeros(sent, dtype=bool)
            stage = kg_frontend.Blanking(enable=enable, **BLANK)
            out_i, out_q = kg_frontend.front_end(codes_i, codes_q, missing, 6, False, stage)
            keep = ~stage.run(codes_i, codes_q, missing)[0]
            y, s = (out_i + 1j * out_q)[keep], signal[keep]
            gain = np.vdot(s, y) / np.vdot(s, s)
            snr[run] = abs(gain) ** 2 * keep.mean() / np.mean(np.abs(y - gain * s) ** 2)
            duty = 1 - keep.mean()
            print(f"{name} {run}: model SNR {10 * math.log10(snr[run] / snr['clean']):+.3f} dB "
                  f"from the clean run, duty-cycle loss {10 * math.log10(1 - duty):+.3f} dB")


def kv_scenario(kv):
    return "dme" if kv[("runs", 0)] == 1 else "dme_long"


def check_dme(directory, kv, chk, seed, limit_db=0.5):
    """Blanking counters against the front-end model on the same ADC codes and, with a clean run,
    the blanked C/N0 against the clean run less the duty-cycle loss, per band."""
    counts = {}
    with open(os.path.join(directory, "blank_counts.txt")) as f:
        for line in f:
            run, band, samples, pulses, sent = line.split()
            counts[(run, int(band))] = (int(samples), int(pulses), int(sent))
    chk.check(("on", 0) in counts and ("on", 1) in counts, "no counters of the blanked run")
    for (run, band), (samples, pulses, sent) in sorted(counts.items()):
        name = ("e1", "e5a")[band]
        path = os.path.join(directory, f"{name}{'' if run == 'clean' else '_pulse'}.bin")
        want = model_counts(path, sent, run != "off")
        print(f"{name} {run}: {samples} blanked samples in {pulses} pulses of {sent} samples, "
              f"model {want[0]} in {want[1]}")
        chk.check((samples, pulses) == want, f"{name} {run}: counters {samples}/{pulses}, model "
                                             f"{want[0]}/{want[1]}")
    if ("clean", 0) not in counts:
        return
    model_snr(directory, kv, counts, seed)
    for band, name in ((0, "E1"), (1, "E5a")):
        chan = kv[("chan", band)]
        runs = {run: read_cn0(os.path.join(directory, f"meas_{run}.txt"), chan)
                for run in ("clean", "on", "off")}
        for run, values in runs.items():
            chk.check(len(values) >= 2, f"{name} {run}: {len(values)} measurement records")
        if any(len(v) < 2 for v in runs.values()):
            continue
        samples, pulses, sent = counts[("on", band)]
        duty = samples / sent
        clean, on, off = (float(np.mean(runs[r])) for r in ("clean", "on", "off"))
        expected = clean + 10 * math.log10(1 - duty)
        print(f"{name}: clean {clean:.2f} dB-Hz, blanking on {on:.2f} (d = {duty:.4f}, expected "
              f"{expected:.2f}, difference {on - expected:+.2f} dB), blanking off {off:.2f} "
              f"({off - clean:+.2f} dB), {len(runs['on'])} records per run")
        chk.check(abs(on - expected) <= limit_db,
                  f"{name}: blanked C/N0 {on:.2f} dB-Hz is {on - expected:+.2f} dB from the clean "
                  f"run less the duty-cycle loss ({expected:.2f})")
