#!/usr/bin/env python3
"""Checks the blanking runs of the front-end testbench against the Python front-end model."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import kg_frontend  # noqa: E402

PERIOD = 1000


class Segment:
    def __init__(self, params):
        self.params = params
        self.captures = []
        self.released = []
        self.counters = []


def parse(path):
    """Segments per band, split where the tick count restarts after a reset."""
    segments = {0: [], 1: []}
    params = {}
    with open(path) as f:
        for number, line in enumerate(f, 1):
            fields = line.split()
            if not fields:
                continue
            kind, values = fields[0], [int(v) for v in fields[1:]]
            band = values[0]
            if kind == "P":
                params[band] = values[1:]
            elif kind == "C":
                if values[1] == 0:
                    segments[band].append(Segment(params[band]))
                segments[band][-1].captures.append(values[1:])
            elif kind == "R":
                segments[band][-1].released.append(values[1:])
            elif kind == "N":
                segments[band][-1].counters.append((len(segments[band][-1].released), values[1:]))
            else:
                raise SystemExit(f"{path}:{number}: unparsed line")
    return segments


def blanking_of(params):
    ctrl, word, hold = params
    return kg_frontend.Blanking(enable=bool(word & 1), window=((word >> 8) & 15) + 1,
                                min_count=(word >> 16) & 31, pre=(word >> 24) & 15,
                                hold=hold), ctrl


def runs(flags, index):
    """Blanked runs as (first, last) strobe indices."""
    out = []
    start = None
    for k, flag in enumerate(flags):
        if flag and start is None:
            start = k
        if not flag and start is not None:
            out.append((index[start], index[k - 1]))
            start = None
    if start is not None:
        out.append((index[start], index[len(flags) - 1]))
    return out


def directed(band, blanking, stage, index, codes_i, codes_q, errors):
    """Full pattern periods against runs worked out by hand from the pattern."""
    checked = 0
    positions = index % PERIOD
    period_starts = np.nonzero(positions == 0)[0]
    for first in period_starts:
        last = first + PERIOD - 1
        if last >= len(stage) or np.any(index[first:last + 1] != index[first] + np.arange(PERIOD)):
            continue
        base = index[first]
        got = runs(stage[first:last + 1], index[first:last + 1] - base)
        pulse = [r for r in got if 400 <= r[0] <= 600]
        others = [r for r in got if r not in pulse]
        sat = np.nonzero((np.abs(codes_i[first + 400:first + 600] + 0.5) >= 7.5)
                         | (np.abs(codes_q[first + 400:first + 600] + 0.5) >= 7.5))[0] + 400
        if band == 0:
            # pair at 300 and 303 triggers at 303; pairs at 700/702, 716/718 and
            # 740/742 trigger at 702, 703, 718, 719, 742 and 743, and the
            # restarted hold and the pre samples join them into one run
            want = [(303 - 6, 303 + 20), (702 - 6, 743 + 20)]
        else:
            # nothing outside the pulse reaches three in eight
            want = []
        if others != want:
            errors.append(f"band {band} period at {base}: runs {others}, expected {want}")
        if len(pulse) != 1 or len(sat) == 0:
            errors.append(f"band {band} period at {base}: pulse runs {pulse}")
        elif pulse[0][0] > sat[0] - 1 or pulse[0][1] < sat[-1]:
            errors.append(f"band {band} period at {base}: pulse run {pulse[0]} does not cover "
                          f"the full-scale codes {sat[0]} to {sat[-1]} and the sample before")
        checked += 1
    return checked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    args = parser.parse_args()
    segments = parse(args.log)
    errors = []
    compared = 0
    periods = 0
    after_reset = 0
    for band in (0, 1):
        for number, seg in enumerate(segments[band]):
            blanking, ctrl = blanking_of(seg.params)
            cap = np.array(seg.captures, dtype=np.int64)
            ticks, index, codes_i, codes_q, missing = cap.T
            if np.any(ticks != np.arange(len(ticks))):
                errors.append(f"band {band} segment {number}: capture ticks not consecutive")
                continue
            stage, _, _ = blanking.run(codes_i, codes_q, missing)
            out_i, out_q = kg_frontend.front_end(codes_i, codes_q, missing, (ctrl >> 8) & 15,
                                                 bool(ctrl & 1), blanking)
            flags = missing.astype(bool) | stage
            for k, (tick, i, q, blank) in enumerate(seg.released):
                if tick != k or (i, q, blank) != (out_i[k], out_q[k], int(flags[k])):
                    errors.append(f"band {band} segment {number} sample {k}: tick {tick} "
                                  f"({i}, {q}, {blank}), model ({out_i[k]}, {out_q[k]}, "
                                  f"{int(flags[k])})")
                compared += 1
            for released, (samples, pulses) in seg.counters:
                s = stage[:released]
                want_pulses = int(np.sum(s & ~np.concatenate(([False], s[:-1]))))
                if (samples, pulses) != (int(np.sum(s)), want_pulses):
                    errors.append(f"band {band} segment {number}: counters {samples}/{pulses}, "
                                  f"model {int(np.sum(s))}/{want_pulses}")
            if not seg.released:
                errors.append(f"band {band} segment {number}: nothing released")
            # The pattern runs until the strobes stop for the counter reads
            gaps = np.nonzero(missing.astype(bool) | (index < 0))[0]
            clean = min(len(seg.released), gaps[0] if len(gaps) else len(missing))
            if blanking.min_count > 1 and clean > PERIOD and seg.params[0] & 1 == 0:
                periods += directed(band, blanking, stage[:clean], index[:clean], codes_i,
                                    codes_q, errors)
                # Reset in the held part of the E1 run at 696 to 763, after
                # the pair at 716 and 718: the hold is gone, and only the pair
                # at 740 and 742 blanks, from 736
                if band == 0 and number > 0 and 719 < index[0] % PERIOD < 736:
                    base = index[0] - index[0] % PERIOD
                    got = runs(stage[:clean], index[:clean] - base)
                    first = [r for r in got if r[0] < PERIOD]
                    after_reset += 1
                    if first != [(742 - 6, 743 + 20)]:
                        errors.append(f"after the reset in mid-pulse: runs {first}, expected "
                                      f"[(736, 763)]")
    for text in errors[:30]:
        print(f"ERROR {text}")
    print(f"fe_blank_check: {compared} released samples compared, {periods} pattern periods and "
          f"{after_reset} reset runs checked by hand, {len(errors)} errors")
    if compared == 0 or periods == 0 or after_reset == 0:
        print("ERROR fe_blank_check: a part of the check had nothing to check")
        errors.append("empty")
    print("PASS fe_blank_check" if not errors else "FAIL fe_blank_check")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
