#!/usr/bin/env python3
"""Acquisition test cases: writes a case for tb_acqv and checks its log against the model."""

import argparse
import functools
import math
import os
import sys

# One BLAS thread: the tests run side by side, and threaded small products are far slower here
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

import acq_model as am  # noqa: E402
from kg_codes import bits_to_words  # noqa: E402

NOISE_SIGMA = 2.5
DELAY = 23
CODE_SLOT = 3
SHIFTS = (0, 1, 2, 2)


def hz(value):
    """Doppler in Hz to 2^-32 cycle per tick."""
    return int(round(value / am.TICK_RATE * 2.0**32)) & am.MASK32


def shift_word(shifts):
    return sum((value & 0x3F) << (8 * index) for index, value in enumerate(shifts))


class Case:
    """Script, samples and the plan of every job, shared by gen and check."""

    def __init__(self, name, lanes, seed):
        self.name = name
        self.lanes = lanes
        self.rng = np.random.default_rng(seed)
        self.code = self.rng.integers(0, 2, 4092)
        self.params = [shift_word(SHIFTS), am.NOMINAL_CODE_RATE, 0, DELAY, 0, 0, 0, 0]
        self.script = []
        self.jobs = []
        self.signals = []
        self.samples_needed = 0
        self.param_changes = []
        self.current = list(self.params)
        self.taps = None
        self.schedule = []

    def decimator_at(self, tick, carr_rate):
        """The stream's decimator follows the code rate of this carrier rate from this tick."""
        self.schedule.append((tick, am.job_code_rate(self.params[1], carr_rate)))

    def set_param(self, index, value):
        self.script.append(f"param {index} {value & am.MASK32:x}")
        self.param_changes.append((len(self.jobs), index, value & am.MASK32))
        self.current[index] = value & am.MASK32

    def job(self, wait=True, read_map=True, offer="job", **fields):
        fields.setdefault("code_slot", CODE_SLOT)
        fields.setdefault("id", len(self.jobs) & 0xFF)
        job, word = am.pack_job(**fields)
        self.jobs.append(job)
        if offer != "none":
            self.script.append(f"{offer} {word:x}")
        if wait:
            self.script.append(f"results {len(self.jobs)}")
            if read_map:
                self.script.append("map")
        ms = job["dwell_ms_m1"] + 1
        dwells = 1 + job["verify_n"]
        if job["mode"] == am.COLD:
            dwells += self.cold_dwells(job)
        self.samples_needed += dwells * ((job["rounds_m1"] + 1) * am.SAMPLES_PER_MS * ms
                                         + 2 * self.lanes + 200) + 20 * self.lanes + 400
        # Verification dwells wait for the code epoch of their cells
        self.samples_needed += job["verify_n"] * (am.SAMPLES_PER_MS * ms if ms < 3 else am.QUARTERS)
        return job

    def cold_dwells(self, job):
        batches = self.current[2] & 0xFFFF or -(-am.HALF_CHIPS // self.lanes)
        return batches * (job["dwell_ms_m1"] + 1)

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        ticks = int(self.samples_needed * 5.87) + 20000
        stream = self.stream(ticks)
        np.savez(os.path.join(folder, "stream.npz"), close=stream.close, width=stream.width, i=stream.i,
                 q=stream.q)
        with open(os.path.join(folder, "samples.hex"), "wb") as out:
            out.write(hex_lines(stream.strobe, stream.i, stream.q))
        header = [f"param {index} {value:x}" for index, value in enumerate(self.params)]
        # Other code-RAM readers request in 40 % of their cycles, and cmd_ready is random
        header += ["load 40", "cmdready 40", "until 500"]
        for word_index, word in enumerate(bits_to_words(self.code)):
            header.append(f"code {(CODE_SLOT << 8) | (1 << 7) | word_index:x} {word:x}")
        with open(os.path.join(folder, "script.txt"), "w") as out:
            out.write("\n".join(header + self.script + ["end"]) + "\n")

    def stream(self, ticks):
        close = am.decimator_closes(ticks, self.schedule)
        probe = am.Stream(close, None, None, None)
        place(self.signals, probe, am.decimator_phase(ticks, self.schedule))
        return am.generate_stream(np.random.default_rng(self.rng.integers(1 << 62)), ticks, NOISE_SIGMA,
                                  self.signals, self.code, self.taps, self.schedule)


def hex_digits(values, digits):
    """Lower-case hex text of unsigned values, one row of ASCII codes per value."""
    shifts = 4 * np.arange(digits - 1, -1, -1, dtype=np.int64)
    nibbles = (np.asarray(values, dtype=np.int64)[:, None] >> shifts) & 0xF
    return np.frombuffer(b"0123456789abcdef", dtype=np.uint8)[nibbles]


def hex_lines(ticks, samples_i, samples_q):
    """samples.hex text: strobe tick in eight digits, then I and Q as bytes, one sample a line."""
    ticks = np.asarray(ticks, dtype=np.int64)
    if len(ticks) and (ticks.min() < 0 or ticks.max() >> 32):
        raise ValueError("strobe tick outside eight hex digits")
    rows = np.empty((len(ticks), 15), dtype=np.uint8)
    rows[:, 0:8] = hex_digits(ticks, 8)
    rows[:, 9:11] = hex_digits(np.asarray(samples_i, dtype=np.int64) & 0xFF, 2)
    rows[:, 12:14] = hex_digits(np.asarray(samples_q, dtype=np.int64) & 0xFF, 2)
    rows[:, [8, 11]] = ord(" ")
    rows[:, 14] = ord("\n")
    return rows.tobytes()


def snap_index(stream, tick):
    """Stream index of the sample on which a job offered at this tick takes its time link: the first
    sample strobed a few ticks after the offer."""
    return int(np.searchsorted(stream.strobe, tick + 2))


def place(signals, stream, phase=None):
    """quarter_offset of every signal: on its cell, moved by quarter_shift quarter chips. A signal
    with job_tick is placed for the job offered at that tick, and with phase its code's quarter
    chips line up with the decimated samples at its ref tick."""
    for signal in signals:
        index = snap_index(stream, signal["job_tick"]) if "job_tick" in signal else None
        signal["quarter_offset"] = (am.on_cell_offset(stream, DELAY, signal["half_chip"], index)
                                    + signal.get("quarter_shift", 0)) % am.QUARTERS
        if phase is not None and signal.get("code_doppler"):
            signal["acc_ref"] = int(phase[signal.get("ref", 0)])


# ---------------------------------------------------------------------------
# Log reading
# ---------------------------------------------------------------------------

class Log:
    def __init__(self, path):
        self.lines = [line.split() for line in open(path)]
        self.errors = [" ".join(line) for line in self.lines if line and line[0] == "ERR"]
        self.ended = any(line and line[0] == "END" for line in self.lines)

    def records(self, kind):
        return [line for line in self.lines if line and line[0] == kind]


def job_records(log):
    """Per accepted job, in acceptance order: S0 observations, result, command, map and registers.
    Jobs run one at a time in queue order, so S0 values and results belong to the oldest job
    without a result."""
    jobs = []
    refused = []
    stray = []
    order_errors = []
    map_open = None
    last_done = None
    rate = None
    # Results go to the oldest job without one, so the jobs with a result are always a prefix
    done = 0
    for line in log.lines:
        if not line:
            continue
        kind = line[0]
        oldest = jobs[done] if done < len(jobs) else None
        if kind == "ACC":
            jobs.append({"id": int(line[5]), "source": line[1], "accept_cycle": int(line[2]),
                         "accept_tick": int(line[3]),
                         "accept": int(line[4]), "s0": [], "result": None, "cmd": None, "map": None,
                         "regs": {}})
        elif kind == "REFUSED":
            refused.append({"id": int(line[5]), "cycle": int(line[2])})
        elif kind == "DR":
            rate = int(line[4], 16)
        elif kind == "SNAP" and oldest is not None:
            oldest.setdefault("snap", int(line[3]))
        elif kind == "S0" and oldest is not None:
            oldest["s0"].append((int(line[3]), int(line[4])))
            oldest.setdefault("rate", rate)
        elif kind == "RES":
            result = am.unpack_result(int(line[4], 16))
            if oldest is None:
                order_errors.append(f"result id {result['id']} with no job waiting")
                continue
            target = oldest
            if target["id"] != result["id"]:
                order_errors.append(f"result id {result['id']} while job {target['id']} was first in order")
            target["result"] = result
            done += 1
            target["result_cycle"] = int(line[1])
            target["result_tick"] = int(line[2])
            target["result_samples"] = int(line[3])
            last_done = target
        elif kind == "CMD":
            record = {"word": am.unpack_cmd(int(line[4], 16)), "cycle": int(line[1])}
            # A load follows its own result before the next result can be formed
            if last_done is not None and last_done["cmd"] is None:
                last_done["cmd"] = record
            else:
                stray.append(record)
        elif kind == "MAPBEGIN":
            map_open = {}
            regs = {}
        elif kind == "REG":
            regs[int(line[1], 16)] = int(line[2], 16)
        elif kind == "MAP":
            map_open[int(line[1])] = int(line[2], 16)
        elif kind == "MAPEND":
            if last_done is not None:
                last_done["map"] = np.array([map_open[cell] for cell in sorted(map_open)], dtype=np.int64)
                last_done["regs"] = regs
            map_open = None
    return {"jobs": jobs, "refused": refused, "stray": stray, "order": order_errors}


def dwell_starts(observations, count_of_value):
    """Stream indices of the dwells that started, from the polled S0 values."""
    found = []
    for number, (seen, value) in enumerate(observations):
        index = count_of_value(value, seen - 40)
        later = observations[number + 1][0] if number + 1 < len(observations) else None
        if later is None or later > index:
            found.append(index)
    return found


# ---------------------------------------------------------------------------
# Comparison
# ---------------------------------------------------------------------------

class Checker:
    def __init__(self, case, stream, log):
        self.case = case
        self.stream = stream
        self.log = log
        self.failures = []
        self.notes = []
        self.model = am.AcqModel(case.lanes, case.code, case.params, DELAY, stream)

    def fail(self, text):
        self.failures.append(text)

    def check_jobs(self, verify_load=True):
        records = job_records(self.log)
        self.records = records
        for text in records["order"]:
            self.fail(text)
        # The first sample after reset has count 0
        def count_of(index):
            return index % am.QUARTERS

        def index_of(value, after):
            after = max(after, 0)
            return after + (value - count_of(after)) % am.QUARTERS

        by_id = {job["id"]: job for job in self.case.jobs}
        params = list(self.case.params)
        outcomes = []
        for record in records["jobs"]:
            job = by_id.get(record["id"])
            tag = f"job id {record['id']}"
            if job is None:
                self.fail(f"{tag}: accepted but never submitted")
                continue
            params = list(self.case.params)
            for position, index, value in self.case.param_changes:
                if position <= self.case.jobs.index(job):
                    params[index] = value
            self.model.params = params
            if record["result"] is None:
                self.fail(f"{tag}: no result")
                continue
            rate = am.job_code_rate(params[1], job["carr_rate"])
            if record.get("rate") != rate:
                self.fail(f"{tag}: decimator code rate {record.get('rate')} at the first dwell, model {rate}")
            starts = dwell_starts(record["s0"], index_of)
            if "snap" not in record:
                self.fail(f"{tag}: no time-link sample in the log")
                continue
            try:
                outcome = self.model.run_job(job, record["snap"], count_of, starts)
            except ValueError as error:
                self.fail(f"{tag}: {error} (dwell starts {starts})")
                continue
            outcomes.append((job, record, outcome))
            if outcome["extra_dwells"]:
                self.fail(f"{tag}: engine ran {outcome['extra_dwells']} more dwells than the model")
            self.compare_result(tag, job, record, outcome)
            if record["map"] is not None:
                self.compare_map(tag, record, outcome)
            if verify_load:
                self.compare_load(tag, job, record, outcome, count_of)
        if records["stray"]:
            self.fail(f"{len(records['stray'])} load commands without a verified job")
        return outcomes

    def compare_result(self, tag, job, record, outcome):
        result = record["result"]
        expect = {"id": job["id"], "detected": int(outcome["detected"]), "verified": int(outcome["verified"]),
                  "chan": job["chan"], "gen": job["gen"], "code_half_chip": outcome["code"],
                  "carr_rate": am.s32(outcome["doppler"]), "peak": outcome["peak"],
                  "threshold": outcome["threshold"]}
        # The result is formed up to a cycle before result_valid, so its tick may be one lower
        if (record["result_tick"] - result["tick"]) % (1 << 32) > 1:
            self.fail(f"{tag}: result.tick {result['tick']} against time_now {record['result_tick']} at result_valid")
        for field, value in expect.items():
            if result[field] != value:
                self.fail(f"{tag}: result.{field} is {result[field]}, model {value}")

    def compare_map(self, tag, record, outcome):
        last = outcome["dwells"][-1]
        cells = 16 * self.case.lanes
        if len(record["map"]) < cells:
            self.fail(f"{tag}: map read back {len(record['map'])} cells")
            return
        got = record["map"][:cells]
        diff = np.nonzero(got != last.values)[0]
        if len(diff):
            cell = int(diff[0])
            self.fail(f"{tag}: {len(diff)} map cells differ from the model, first cell {cell}: "
                      f"{int(got[cell])} against {int(last.values[cell])} ({last.kind} dwell)")
        if np.any(record["map"][cells:] != 0):
            self.fail(f"{tag}: cells above 16 L do not read 0")
        regs = record["regs"]
        search = outcome["search"]
        expect = {0x1001: last.mean & am.VALUE_MAX, 0x1002: last.max_value,
                  0x1003: (1 << 15) | last.max_cell, 0x1005: last.start_count, 0x1006: outcome["offset"]}
        for address, value in expect.items():
            if regs.get(address) != value:
                self.fail(f"{tag}: register 0x{address:04x} reads {regs.get(address)}, model {value}")
        if regs.get(0x1000) != last.threshold:
            self.fail(f"{tag}: register 0x1000 reads {regs.get(0x1000)}, threshold of the last dwell {last.threshold}"
                      + (" (the search dwell's)" if regs.get(0x1000) == search.threshold else ""))
        result = record["result"]
        words = {0x1008: result["id"] | (result["detected"] << 8) | (result["verified"] << 9)
                 | (result["chan"] << 16) | (result["gen"] << 24),
                 0x1009: result["code_half_chip"], 0x100A: result["carr_rate"] & am.MASK32,
                 0x100B: result["peak"], 0x100C: result["tick"]}
        for address, value in words.items():
            if regs.get(address) != value:
                self.fail(f"{tag}: register 0x{address:04x} reads {regs.get(address)}, result gives {value}")

    def compare_load(self, tag, job, record, outcome, count_of):
        wanted = job["load"] and outcome["verified"]
        if not wanted:
            if record["cmd"] is not None:
                self.fail(f"{tag}: load command sent for a job that should send none")
            return
        if record["cmd"] is None:
            self.fail(f"{tag}: no load command")
            return
        got = record["cmd"]["word"]
        after = record["result_samples"]
        expect = self.model.load_command(job, outcome, record["result"]["tick"], after, count_of)
        if not same_cmd(got, expect):
            alternatives = []
            for shift in (-1, 1, 2):
                other = self.model.load_command(job, outcome, record["result"]["tick"], after + shift, count_of)
                if same_cmd(got, other):
                    alternatives.append(shift)
            self.fail(f"{tag}: load command differs from the model: {diff_cmd(got, expect)}"
                      + (f" (matches the sample {alternatives} after)" if alternatives else ""))


def check_events(checker, outcomes):
    """job_done with every result, one load_dropped per load job that was not verified."""
    events = checker.log.records("EV")
    done = sum(1 for line in events if line[4][0] == "1")
    dropped = sum(1 for line in events if line[4][2] == "1")
    results = len(checker.log.records("RES"))
    if done != results:
        checker.fail(f"{done} job_done pulses for {results} results")
    expected = sum(1 for job, record, outcome in outcomes if job["load"] and not outcome["verified"])
    if dropped != expected:
        checker.fail(f"{dropped} load_dropped pulses, {expected} expected")


def check_load_position(checker, outcomes, signals):
    """A load of a cell that holds a satellite must put the channel within a quarter chip of the
    satellite's code at the apply tick, at the satellite's Doppler."""
    checked = 0
    for job, record, outcome in outcomes:
        if record["cmd"] is None:
            continue
        nco = record["cmd"]["word"]["nco"]
        apply_tick = record["cmd"]["word"]["apply_tick"]
        for signal in signals:
            if record["result"]["code_half_chip"] != signal["half_chip"]:
                continue
            quarters = signal["quarter_offset"] + (apply_tick * am.DECIM_INC) / 2.0**32
            true_chip = (quarters / 4.0) % 4092
            loaded = nco["code_chip"] + nco["code_frac"] / 2.0**32
            error = (loaded - true_chip + 2046) % 4092 - 2046
            doppler_error = am.s32(nco["carr_rate"] - signal["doppler"])
            checked += 1
            if abs(error) > 0.25 or abs(doppler_error) > (am.STEP[job["dwell_ms_m1"] + 1] >> 2):
                checker.fail(f"job id {job['id']}: load is {error:+.3f} chip and {doppler_error} rate units "
                             "from the satellite at the apply tick")
    return checked


def same_cmd(got, expect):
    return not diff_cmd(got, expect)


def diff_cmd(got, expect):
    out = []
    for field, value in expect.items():
        if field == "nco":
            for sub, subvalue in value.items():
                if got["nco"][sub] != subvalue:
                    out.append(f"nco.{sub} {got['nco'][sub]} vs {subvalue}")
        elif got[field] != value:
            out.append(f"{field} {got[field]} vs {value}")
    return ", ".join(out)


# ---------------------------------------------------------------------------
# Cases
# ---------------------------------------------------------------------------

SIGNAL_CODE = 1000
SIGNAL_HZ = 1500.0


def case_map(lanes):
    """Jobs of every kind on one satellite, each map read back whole."""
    case = Case("map", lanes, 11)
    doppler = hz(SIGNAL_HZ)
    case.signals.append({"half_chip": SIGNAL_CODE, "doppler": doppler, "cn0": 47.0, "phase": 0.3})
    # aided, 2 ms x 2, two of three verification dwells, load
    case.job(mode=am.AIDED, code_half_chip=SIGNAL_CODE, carr_rate=am.s32(doppler), dwell_ms_m1=1, rounds_m1=1,
             verify_m=2, verify_n=3, threshold_mult=6 * 256, load=1, chan=5, gen=17)
    if lanes > 32:
        return case
    # cold, two batches of 1 ms, the satellite on lane L - 6 of batch 1, slot 11
    case.set_param(2, 2)
    case.job(mode=am.COLD, code_half_chip=SIGNAL_CODE - lanes - 5,
             carr_rate=am.s32(doppler - 3 * am.STEP[1]), dwell_ms_m1=0, rounds_m1=0, verify_m=1, verify_n=1,
             threshold_mult=12 * 256)
    # aided away from the satellite
    case.job(mode=am.AIDED, code_half_chip=3000, carr_rate=am.s32(hz(-2200.0)), dwell_ms_m1=0, rounds_m1=0,
             verify_m=1, verify_n=1, threshold_mult=6 * 256, load=1, chan=1, gen=3)
    # 3 ms, M = 0 verifies without a dwell
    case.job(mode=am.AIDED, code_half_chip=SIGNAL_CODE + 2, carr_rate=am.s32(doppler), dwell_ms_m1=2,
             rounds_m1=0, verify_m=0, verify_n=0, threshold_mult=5 * 256, load=1, chan=7, gen=200)
    # 4 ms x 3 with a small shift, so the satellite's cells clamp; N = 0 with M = 1 never verifies
    case.set_param(0, (0 << 24) | (2 << 16) | (1 << 8) | 0)
    case.job(mode=am.AIDED, code_half_chip=SIGNAL_CODE - 3, carr_rate=am.s32(doppler), dwell_ms_m1=3,
             rounds_m1=2, verify_m=1, verify_n=0, threshold_mult=3 * 256, load=1, chan=2, gen=9)
    # cold 2 ms, one batch, two Doppler groups, satellite in group 1 slot 3
    case.set_param(0, shift_word(SHIFTS))
    case.set_param(2, 1 | (3 << 16))
    case.job(mode=am.COLD, code_half_chip=SIGNAL_CODE - 7, carr_rate=am.s32(doppler - 3 * am.STEP[2]),
             dwell_ms_m1=1, rounds_m1=0, verify_m=2, verify_n=2, threshold_mult=12 * 256, load=1, chan=4, gen=1)
    # Centre rates of +45 kHz, and of -45 kHz over two cold batches, far from the nominal code rate
    case.job(mode=am.AIDED, code_half_chip=6000, carr_rate=am.s32(hz(45000.0)), dwell_ms_m1=3, rounds_m1=1,
             verify_m=1, verify_n=0, threshold_mult=6 * 256)
    case.set_param(2, 2)
    case.job(mode=am.COLD, code_half_chip=6000, carr_rate=am.s32(hz(-45000.0)), dwell_ms_m1=0, rounds_m1=7,
             verify_m=1, verify_n=0, threshold_mult=6 * 256)
    # Cold 4 ms x 16 with the satellite in the first Doppler group, 4 kHz below the centre: the
    # replica loses a quarter chip in that dwell, and the verification dwell starts from it
    case.set_param(2, 1)
    case.job(mode=am.COLD, code_half_chip=SIGNAL_CODE - lanes // 2, carr_rate=am.s32(doppler + 24 * am.STEP[4]),
             dwell_ms_m1=3, rounds_m1=15, verify_m=1, verify_n=1, threshold_mult=int(2.2 * 256))
    return case


def case_map_full(lanes):
    """One aided job and its verification dwell at the shipped size."""
    case = Case("map_full", lanes, 12)
    doppler = hz(SIGNAL_HZ)
    case.signals.append({"half_chip": SIGNAL_CODE, "doppler": doppler, "cn0": 45.0, "phase": 0.6})
    case.job(mode=am.AIDED, code_half_chip=SIGNAL_CODE, carr_rate=am.s32(doppler), dwell_ms_m1=0, rounds_m1=0,
             verify_m=1, verify_n=1, threshold_mult=8 * 256, load=1, chan=60, gen=33)
    return case


# False-alarm thresholds as the expected probability per cell. The expected counts on 102,400 cells
# are about 10,240, 3,072 and 1,024, so a 20 % miss is many standard deviations even with the
# correlation between neighbouring cells.
FA_TARGETS = (0.1, 0.03, 0.01)
FA_DWELLS = 200
FA_MULT = int(round(4.6 * 256))


def case_false_alarm(lanes):
    case = Case("false_alarm", lanes, 21)
    rng = np.random.default_rng(22)
    # The jobs' centres are spread over +/-5 kHz, and the stream's decimator runs at the code rate
    # of +5 kHz throughout, the farthest from the nominal rate
    case.decimator_at(0, hz(5000.0))
    for number in range(FA_DWELLS):
        case.job(mode=am.AIDED, id=number & 0xFF, code_half_chip=int(rng.integers(0, am.HALF_CHIPS)),
                 carr_rate=am.s32(hz(float(rng.uniform(-5000.0, 5000.0)))), dwell_ms_m1=0, rounds_m1=0,
                 verify_m=1, verify_n=0, threshold_mult=FA_MULT)
    return case


# Detection: 40 dB-Hz with 1 ms rounds and 30 dB-Hz with 4 ms rounds, one round each (the
# reference thesis, equation A.5), at fixed thresholds of cell false-alarm probability 1e-3 and
# 1e-2. Signal and noise pass the 16 MHz band limit of the E1 front end. Each dwell carries one
# satellite on each of 59 cells, so one dwell gives 59 trials.
DETECT_POINTS = (
    {"cn0": 40.0, "ms": 1, "pfa": 1e-3, "rtl_dwells": 14, "model_dwells": 28},
    {"cn0": 30.0, "ms": 4, "pfa": 1e-2, "rtl_dwells": 6, "model_dwells": 36},
)
DETECT_CODE = 2222
DETECT_HZ = 2345.0
DETECT_MULT = 16 * 256
NOISE_DWELLS = 32

# Slots whose Doppler differs by a multiple of three steps are orthogonal over a round, so the
# slots of one residue modulo 3 share lanes. The three classes sit 1.5 chips apart, beyond the
# BOC(1,1) correlation, and lanes of one class 4.5 chips apart.
TRIAL_LANES = ((0, 9, 18, 27), (3, 12, 21, 30), (6, 15, 24))


def trial_cells():
    return [(lane, slot) for residue, lanes in enumerate(TRIAL_LANES) for slot in range(residue, 16, 3)
            for lane in lanes]


def trial_signals(lanes, centre_code, centre, step, cn0, straddle=False, **extra):
    """One satellite on each trial cell of an aided dwell centred on (centre_code, centre). With
    straddle the code sits half-way between the cell's lane and the next lane, and the Doppler
    half-way to the next slot."""
    signals = []
    for lane, slot in trial_cells():
        signal = {"half_chip": (centre_code + lanes // 2 - lane) % am.HALF_CHIPS,
                  "doppler": (centre + (slot - 8) * step + (step // 2 if straddle else 0)) & am.MASK32,
                  "cn0": cn0, "quarter_shift": -1 if straddle else 0, "cell": 16 * lane + slot}
        signal.update(extra)
        signals.append(signal)
    return signals


def detect_span(point):
    return (am.SAMPLES_PER_MS * point["ms"] + 700) * 6


def case_detect(lanes):
    case = Case("detect", lanes, 31)
    case.taps = am.band_limit_taps()
    doppler = hz(DETECT_HZ)
    # Every job asks for the decimator at the code rate of DETECT_HZ, and each job has its own
    # satellites, with code Doppler, on its cells at its first sample
    case.decimator_at(0, doppler)
    tick = 2000
    for point in DETECT_POINTS:
        span = detect_span(point)
        bounds = [tick + number * span for number in range(point["rtl_dwells"])]
        for start in bounds:
            for signal in trial_signals(lanes, DETECT_CODE, doppler, am.STEP[point["ms"]], point["cn0"],
                                        code_doppler=True):
                signal.update({"phase": float(case.rng.random()), "first": start, "last": start + span,
                               "ref": start, "job_tick": start})
                case.signals.append(signal)
        for start in bounds:
            case.script.append(f"until {start}")
            case.job(mode=am.AIDED, code_half_chip=DETECT_CODE, carr_rate=am.s32(doppler),
                     dwell_ms_m1=point["ms"] - 1, rounds_m1=0, verify_m=1, verify_n=0, threshold_mult=DETECT_MULT)
        tick = bounds[-1] + span + 2000
    case.samples_needed = int(tick / 5.8) + 1000
    return case


# Code Doppler: the longest dwell (16 rounds of 4 ms) at 30 and 40 dB-Hz with the centre at 0 and
# +/-5 kHz, where the satellite's code moves 0.8 quarter chip against the nominal rate over a
# dwell. The RTL runs a +5 kHz and a -5 kHz job with one verification dwell each; the detection
# statistics come from the model.
DOPPLER_CENTRES = (0.0, 5000.0, -5000.0)
DOPPLER_CN0 = (30.0, 40.0)
DOPPLER_PFA = 1e-6
DOPPLER_MODEL_DWELLS = {30.0: 24, 40.0: 6}
DOPPLER_INFO_DWELLS = 8
DOPPLER_CODE = 3333
DOPPLER_MULT = {16: int(2.2 * 256), 2: 4 * 256}
DOPPLER_RTL = (5000.0, -5000.0)


def case_doppler(lanes):
    case = Case("doppler", lanes, 51)
    tick = 2000
    rounds, verify = 16, 1
    for centre_hz in DOPPLER_RTL:
        centre = hz(centre_hz)
        span = (1 + verify) * (rounds * 4 * 4092 * 6 + 6000)
        # The stream's decimator follows the job's centre from the offer, and the satellite is on
        # its cell at the job's first sample
        case.decimator_at(tick, centre)
        case.signals.append({"half_chip": DOPPLER_CODE, "doppler": centre, "cn0": DOPPLER_CN0[0], "phase": 0.3,
                             "code_doppler": True, "ref": tick, "job_tick": tick, "first": tick - 1000,
                             "last": tick + span, "name": f"{centre_hz:+.0f}"})
        case.script.append(f"until {tick}")
        case.job(mode=am.AIDED, code_half_chip=DOPPLER_CODE, carr_rate=am.s32(centre), dwell_ms_m1=3,
                 rounds_m1=rounds - 1, verify_m=verify, verify_n=verify, threshold_mult=DOPPLER_MULT[rounds])
        tick += span + 2000
    case.samples_needed = int(tick / 5.8) + 1000
    return case

# Aided and cold searches, verification, queue and generation, each in its own span of ticks
AIDED_SPANS = {"window": 0, "cold": 340_000, "verify_fail": 560_000, "queue": 620_000, "generation": 960_000}


# A window job and its map read-back take about 25,100 ticks
WINDOW_FIRST_TICK = 1000
WINDOW_GAP_TICKS = 26_000
WINDOW_ACCEPT_TICKS = 4


def window_tick(number):
    return AIDED_SPANS["window"] + WINDOW_FIRST_TICK + number * WINDOW_GAP_TICKS


def case_aided(lanes):
    case = Case("aided", lanes, 41)
    spans = AIDED_SPANS
    ident = iter(range(256))

    # Window: the satellite on every window offset, in zig-zag order
    window_hz = hz(1500.0)
    case.signals.append({"half_chip": 1000, "doppler": window_hz, "cn0": 45.0, "phase": 0.2,
                         "first": 0, "last": spans["cold"] - 10_000, "name": "window"})
    # Each window job is offered on its own tick, so its dwell sees the same samples however long
    # the map read-back of the job before it takes
    for number, offset in enumerate(am.zigzag()):
        case.script.append(f"until {window_tick(number)}")
        case.job(mode=am.AIDED, id=next(ident), code_half_chip=1000 - offset, carr_rate=am.s32(window_hz),
                 dwell_ms_m1=0, rounds_m1=0, verify_m=0, verify_n=0, threshold_mult=16 * 256)

    # Cold search of four batches with the satellite in the last, slot 5
    cold_hz = hz(-2800.0)
    case.signals.append({"half_chip": 5000, "doppler": cold_hz, "cn0": 45.0, "phase": 0.7,
                         "first": spans["cold"], "last": spans["verify_fail"] - 10_000, "name": "cold"})
    case.script.append(f"until {spans['cold']}")
    case.set_param(2, 4)
    case.job(mode=am.COLD, id=next(ident), code_half_chip=5000 - 3 * lanes - 10,
             carr_rate=am.s32(cold_hz + 3 * am.STEP[1]), dwell_ms_m1=0, rounds_m1=0, verify_m=2, verify_n=3,
             threshold_mult=14 * 256, load=1, chan=3, gen=0x41)

    # Verification fails: the satellite stops between the search dwell and the first verification
    # dwell (about 83 samples from acceptance to the dwell, 4,154 in it, 68 to the next)
    fail_hz = hz(3100.0)
    start = spans["verify_fail"]
    case.signals.append({"half_chip": 2500, "doppler": fail_hz, "cn0": 45.0, "phase": 0.4,
                         "first": start - 5000, "last": start + int((83 + 4154 + 34) * 5.865), "name": "fail"})
    case.script.append(f"until {start}")
    case.job(mode=am.AIDED, id=next(ident), code_half_chip=2500, carr_rate=am.s32(fail_hz), dwell_ms_m1=0,
             rounds_m1=0, verify_m=2, verify_n=2, threshold_mult=16 * 256, load=1, chan=6, gen=5)

    # Queue: one running and eight waiting, a ninth refused, then a channel job and a host and a
    # channel job offered together
    case.script.append(f"until {spans['queue']}")
    queue_hz = hz(700.0)
    for _ in range(9):
        case.job(wait=False, mode=am.AIDED, id=next(ident), code_half_chip=300, carr_rate=am.s32(queue_hz),
                 dwell_ms_m1=0, rounds_m1=0, verify_m=1, verify_n=0, threshold_mult=40 * 256)
    case.refused = next(ident)
    _, word = am.pack_job(mode=am.AIDED, id=case.refused, code_slot=3, code_half_chip=300, dwell_ms_m1=0,
                          threshold_mult=40 * 256)
    case.script.append(f"job1 {word:x}")
    case.job(wait=False, offer="chan", mode=am.AIDED, id=next(ident), from_channel=1,
                          code_half_chip=400, carr_rate=am.s32(queue_hz), dwell_ms_m1=0, rounds_m1=0,
                          verify_m=1, verify_n=0, threshold_mult=40 * 256, chan=1, gen=9)
    host_both = case.job(wait=False, offer="none", mode=am.AIDED, id=next(ident), code_half_chip=500,
                         carr_rate=am.s32(queue_hz), dwell_ms_m1=0, rounds_m1=0, verify_m=1, verify_n=0,
                         threshold_mult=40 * 256)
    chan_both = case.job(wait=False, offer="none", mode=am.AIDED, id=next(ident), from_channel=1,
                         code_half_chip=600, carr_rate=am.s32(queue_hz), dwell_ms_m1=0, rounds_m1=0,
                         verify_m=1, verify_n=0, threshold_mult=40 * 256, chan=2, gen=10)
    case.script.append(f"both {am.AcqJob.pack(host_both):x} {am.AcqJob.pack(chan_both):x}")
    case.queue_ids = [job["id"] for job in case.jobs[-12:]]
    case.script.append(f"results {len(case.jobs)}")

    # Generation: a channel job made at generation 0x7E whose channel was restarted four times
    gen_hz = hz(-900.0)
    start = spans["generation"]
    case.signals.append({"half_chip": 7000, "doppler": gen_hz, "cn0": 45.0, "phase": 0.9,
                         "first": start - 5000, "last": start + 60_000, "name": "generation"})
    case.script.append(f"until {start}")
    case.job(offer="chan", mode=am.AIDED, id=next(ident), from_channel=1, code_half_chip=7000,
             carr_rate=am.s32(gen_hz), dwell_ms_m1=0, rounds_m1=0, verify_m=0, verify_n=0,
             threshold_mult=16 * 256, load=1, chan=2, gen=0x7E)
    case.samples_needed = int((start + 60_000) / 5.8) + 2000
    return case


CASES = {"map": lambda: case_map(32), "map_full": lambda: case_map_full(256),
         "false_alarm": lambda: case_false_alarm(32), "detect": lambda: case_detect(32),
         "aided": lambda: case_aided(32), "doppler": lambda: case_doppler(32)}


def load_case(name):
    return CASES[name]()


def load_stream(folder):
    data = np.load(os.path.join(folder, "stream.npz"))
    return am.Stream(data["close"], data["width"], data["i"], data["q"])


def check_common(name, folder):
    case = load_case(name)
    log = Log(os.path.join(folder, "tb.log"))
    stream = load_stream(folder)
    place(case.signals, stream)
    checker = Checker(case, stream, log)
    for text in log.errors:
        checker.fail(f"testbench: {text}")
    if not log.ended:
        checker.fail("testbench log has no END line (crash or time-out)")
    return case, log, checker


def check_map(name, folder):
    case, log, checker = check_common(name, folder)
    outcomes = checker.check_jobs()
    if len(outcomes) != len(case.jobs):
        checker.fail(f"{len(outcomes)} of {len(case.jobs)} jobs compared")
    cells = sum(len(outcome["dwells"][-1].values) for _, record, outcome in outcomes if record["map"] is not None)
    dwells = sum(len(outcome["dwells"]) for _, _, outcome in outcomes)
    check_events(checker, outcomes)
    loads = check_load_position(checker, outcomes, case.signals)
    print(f"acqv_{name}: {len(outcomes)} jobs, {dwells} dwells replayed, {cells} map cells compared, "
          f"{loads} loads placed against the satellite")
    for job, record, outcome in outcomes:
        result = record["result"]
        print(f"  id {job['id']}: mode {'aided' if job['mode'] else 'cold'} T {job['dwell_ms_m1'] + 1} ms "
              f"R {job['rounds_m1'] + 1}, dwells {len(outcome['dwells'])}, detected {result['detected']} "
              f"verified {result['verified']} code {result['code_half_chip']} peak {result['peak']} "
              f"threshold {result['threshold']}")
    return checker


def check_false_alarm(name, folder):
    case, log, checker = check_common(name, folder)
    outcomes = checker.check_jobs()
    if len(outcomes) != len(case.jobs):
        checker.fail(f"{len(outcomes)} of {len(case.jobs)} jobs compared")
    second, _ = am.quantized_variance(NOISE_SIGMA)
    table = np.mean(np.array(am.COS_TABLE, dtype=float) ** 2 + np.array(am.SIN_TABLE, dtype=float) ** 2)
    shift = SHIFTS[0]
    nominal = ((second * (24.0 / 4.092) * table + am.ROUND_VAR) * am.SAMPLES_PER_MS / 4.0**am.WIPE_SHIFT
               / 2**shift)
    thresholds = [int(round(-2.0 * nominal * math.log(target) - 0.5)) for target in FA_TARGETS]
    maps = []
    sigma2 = []
    engine_thresholds = []
    for job, record, outcome in outcomes:
        if record["map"] is None:
            continue
        dwell = outcome["dwells"][-1]
        maps.append(record["map"][:16 * case.lanes])
        sigma2.append(am.cell_sigma2(checker.stream, dwell, second, case.lanes) / 2**shift)
        engine_thresholds.append(dwell.threshold)
    maps = np.array(maps)
    sigma2 = np.array(sigma2)
    cells = maps.size
    print(f"acqv_false_alarm: {len(outcomes)} noise-only dwells of 1 ms on the RTL, {cells} cells, each map "
          "bit-exact against the model")
    print(f"  cell noise variance per component, model of the cell statistics: mean {sigma2.mean():.1f}, "
          f"range {sigma2.min():.1f} to {sigma2.max():.1f} (map units, shift {shift})")
    print(f"  measured map mean / 2 sigma^2: {maps.mean() / (2 * sigma2.mean()):.4f}")
    if cells < 100_000:
        checker.fail(f"only {cells} noise-only cells")
    print("  threshold B    expected rate  measured rate  ratio   counts (measured / expected)  batch-means s.e.")
    for target, threshold in zip(FA_TARGETS, thresholds):
        expected = np.exp(-(threshold + 0.5) / (2.0 * sigma2))
        per_dwell = (maps > threshold).sum(axis=1)
        measured = per_dwell.sum()
        expected_count = expected.sum()
        ratio = measured / expected_count
        spread = per_dwell.std(ddof=1) * math.sqrt(len(per_dwell)) / expected_count
        print(f"  {threshold:>10}    {expected_count / cells:.5f}        {measured / cells:.5f}        "
              f"{ratio:.3f}   {measured:>6} / {expected_count:8.1f}              {spread:.3f}")
        if abs(ratio - 1.0) > 0.20:
            checker.fail(f"false-alarm rate at B = {threshold} is {ratio:.3f} of exp(-B/2 sigma^2)")
    engine = np.array(engine_thresholds)[:, None]
    expected = np.exp(-(engine + 0.5) / (2.0 * sigma2)).sum()
    measured = (maps > engine).sum()
    print(f"  for information, the engine's CFAR threshold (multiplier {FA_MULT / 256:.2f}): {measured} cells "
          f"over it, {expected:.1f} expected from the same formula")
    return checker


def marcum_q1(a, b):
    from scipy.stats import ncx2
    return ncx2.sf(np.square(b), 2, np.square(a))


FRONT_END_BANDWIDTH = 16.0e6


def thesis_correlation_loss_db(beta, subcarrier=1.023e6, chip_rate=1.023e6, points=2_000_000):
    """Correlation loss of a sine-phased BOC signal over the double-sided bandwidth beta, from the
    reference thesis's BOC power spectral density and its correlation-loss integral (section 3.6.1).
    The test code is BOC(1,1), so that is the modulation taken here."""
    edges = np.linspace(-beta / 2.0, beta / 2.0, points + 1)
    freq = 0.5 * (edges[:-1] + edges[1:])
    ratio = np.sin(np.pi * freq / (2.0 * subcarrier)) * np.sin(np.pi * freq / chip_rate)
    psd = chip_rate * np.square(ratio / (np.pi * freq * np.cos(np.pi * freq / (2.0 * subcarrier))))
    return -10.0 * math.log10(psd.sum() * (edges[1] - edges[0]))


# The integrate-and-dump decimator and the replica together correlate with the unfiltered code,
# so for signal and noise through the same band limit they lose nothing beyond the correlation
# loss (kg_acq section of the specification)
DECIMATOR_LOSS_DB = 0.0


def detect_losses():
    second, cross = am.quantized_variance(NOISE_SIGMA)
    adc = cross**2 / (NOISE_SIGMA**2 * second)
    table = am.carrier_table_efficiency()
    wiped = second * (24.0 / 4.092) * np.mean(np.square(am.COS_TABLE) + np.square(am.SIN_TABLE))
    return {"correlation_db": thesis_correlation_loss_db(FRONT_END_BANDWIDTH), "decimator_db": DECIMATOR_LOSS_DB,
            "adc_db": -10 * math.log10(adc), "table_db": -10 * math.log10(table),
            "wipe_db": 10 * math.log10(1.0 + am.ROUND_VAR / wiped)}


def test_code_loss_db(code, taps):
    """For information: the power of the tick-sampled BOC(1,1) test code outside the FIR's pass band."""
    ticks = np.arange(4 * 24_000, dtype=np.int64)
    wave = am.replica_table(code)[((ticks * am.DECIM_INC) >> 32) % am.QUARTERS].astype(np.float64)
    filtered = np.convolve(np.concatenate((wave[-len(taps):], wave, wave[:len(taps)])), taps, mode="same")
    filtered = filtered[len(taps):len(taps) + len(wave)]
    return -10.0 * math.log10(np.dot(wave, filtered) / len(wave))


# Trials of one centre share their carriers and code positions, whatever their C/N0 and seed, so
# the last few are kept
@functools.lru_cache(maxsize=16)
def trial_carrier(doppler, half, total):
    tick = np.arange(-half, total + half, dtype=np.int64)
    cycles = np.mod(tick.astype(np.float64) * doppler / 2.0**32, 1.0)
    return np.exp(2j * np.pi * cycles).astype(np.complex64)


def trial_code_quarters(signal, half, total):
    return cached_code_quarters(am.code_key(signal), half, total)


@functools.lru_cache(maxsize=16)
def cached_code_quarters(key, half, total):
    ref, acc_ref, code_doppler, doppler, sub_quarter = key
    signal = {"ref": ref, "code_doppler": code_doppler, "doppler": doppler, "sub_quarter": sub_quarter}
    if acc_ref is not None:
        signal["acc_ref"] = acc_ref
    quarters = am.code_quarters(signal, np.arange(-half, total + half, dtype=np.int64))
    return (quarters % am.QUARTERS).astype(np.int32)


def model_dwell_values(lanes, code, ms, rounds, centre_code, centre, signals, dwells, seed, taps, shift,
                       nominal=False):
    """Map values of aided dwells run by the model alone on fresh streams, each with fresh noise
    and carrier phases, made by the same generator as the RTL streams. The decimator runs at the
    code rate of the centre, or with nominal at the fixed nominal rate with the replica stepping
    by the centre's code Doppler instead. Code-Doppler signals are on their cells at the dwell's
    first sample. Signals of one slot share a carrier, which is formed once per dwell."""
    rng = np.random.default_rng(seed)
    step = am.STEP[ms]
    length = am.SAMPLES_PER_MS * ms * rounds + 2 * lanes + 16
    ticks = int(length * 5.87) + 200
    schedule = [] if nominal else [(0, am.job_code_rate(am.NOMINAL_CODE_RATE, centre))]
    phase = am.decimator_phase(ticks, schedule)
    close = am.decimator_closes(ticks, schedule)
    total = int(close[-1]) + 1
    starts = np.concatenate(([0], close[:-1] + 1))
    width = close - starts + 1
    probe = am.Stream(close, width, None, None)
    first = 8
    kappa = am.quarter_lead_at(probe, DELAY, first)
    for signal in signals:
        signal["job_tick"] = int(probe.strobe[first]) - 2
        signal["ref"] = int(starts[first])
    place(signals, probe, phase)
    half = 0 if taps is None else len(taps) // 2
    tick = np.arange(-half, total + half, dtype=np.int64)
    sigma_in = NOISE_SIGMA if taps is None else NOISE_SIGMA / math.sqrt(float(np.sum(np.square(taps))))
    replica = am.replica_table(code)
    members = {}
    for number, signal in enumerate(signals):
        members.setdefault(signal["doppler"], []).append(number)
    groups = []
    for doppler, numbers in members.items():
        # Held as complex64, the type the product below works in, to avoid a cast on every dwell
        codes = np.empty((len(numbers), len(tick)), dtype=np.complex64)
        for row, number in enumerate(numbers):
            signal = signals[number]
            position = (signal["quarter_offset"] + trial_code_quarters(signal, half, total)) % am.QUARTERS
            codes[row] = am.signal_amplitude(signal, sigma_in) * replica[position]
        groups.append((numbers, codes, trial_carrier(doppler, half, total)))
    params = [shift_word(SHIFTS), am.NOMINAL_CODE_RATE, 0, DELAY, 0, 0, 0, 0]
    params[0] = (params[0] & ~(0x3F << (8 * (ms - 1)))) | (shift << (8 * (ms - 1)))
    model = am.AcqModel(lanes, code, params, DELAY, None)
    out = []
    for _ in range(dwells):
        phases = np.exp(2j * np.pi * rng.random(len(signals)))
        value = (rng.standard_normal(len(tick)) + 1j * rng.standard_normal(len(tick))) * sigma_in
        for numbers, codes, carrier in groups:
            value += carrier * (phases[numbers].astype(np.complex64) @ codes)
        if taps is not None:
            value = np.convolve(value, taps, mode="valid")
        sample_i = np.clip(np.rint(value.real), -7, 7)
        sample_q = np.clip(np.rint(value.imag), -7, 7)
        model.stream = am.Stream(close, width, np.add.reduceat(sample_i, starts).astype(np.int64),
                                 np.add.reduceat(sample_q, starts).astype(np.int64))
        dwell = am.Dwell("aided", (centre_code + lanes // 2) % am.HALF_CHIPS, centre, step, ms, rounds, shift,
                         first, first)
        if nominal:
            dwell.code_centre = 0
        model.run_dwell(dwell, kappa, DETECT_MULT)
        out.append(dwell.values)
    return np.array(out)


def check_detect(name, folder):
    case, log, checker = check_common(name, folder)
    outcomes = checker.check_jobs()
    if len(outcomes) != len(case.jobs):
        checker.fail(f"{len(outcomes)} of {len(case.jobs)} jobs compared")
    losses = detect_losses()
    total_loss = sum(losses.values())
    autocorrelation = am.quantized_autocorrelation(case.taps, NOISE_SIGMA)
    replica = am.replica_table(case.code)
    cells = np.array([16 * lane + slot for lane, slot in trial_cells()])
    print(f"acqv_detect: {len(outcomes)} RTL dwells bit-exact against the model, {len(cells)} trial cells each, "
          "then model dwells on fresh streams")
    print(f"  losses: correlation at 16 MHz {losses['correlation_db']:.3f} dB (reference thesis, section 3.6.1), "
          f"decimator {losses['decimator_db']:.3f} dB, quantization {losses['adc_db']:.3f} dB (samples) + "
          f"{losses['table_db']:.3f} dB (carrier table) + {losses['wipe_db']:.3f} dB (wiped samples), "
          f"total {total_loss:.3f} dB")
    print(f"  for information, the test code loses {test_code_loss_db(case.code, case.taps):.3f} dB in the 16 MHz FIR")
    rtl_jobs = iter(outcomes)
    for number, point in enumerate(DETECT_POINTS):
        ms = point["ms"]
        shift = SHIFTS[ms - 1]
        rtl = [next(rtl_jobs) for _ in range(point["rtl_dwells"])]
        rtl_values = np.array([record["map"][cells] for _, record, _ in rtl], dtype=np.int64)
        sigma2 = np.concatenate([am.cell_sigma2_band_limited(checker.stream, outcome["dwells"][-1], autocorrelation,
                                                             case.lanes, cells, replica, outcome["offset"])
                                 for _, _, outcome in rtl]) / 2**shift
        sigma2_mean = float(sigma2.mean())
        fixed = int(round(-2.0 * sigma2_mean * math.log(point["pfa"]) - 0.5))
        centre = hz(DETECT_HZ)

        # The computed noise variance against noise-only model dwells through the same band limit, at
        # 1 ms where they are cheap; the computation is the same for every T. The cells of one dwell
        # share its noise, so the error comes from the spread of the dwell means.
        if ms == 1:
            noise_means = model_dwell_values(case.lanes, case.code, ms, 1, DETECT_CODE, centre, [], NOISE_DWELLS,
                                             400, case.taps, shift).mean(axis=1) / (2.0 * sigma2_mean)
            ratio = float(noise_means.mean())
            spread = float(noise_means.std(ddof=1) / math.sqrt(len(noise_means)))
            print(f"  noise-only model dwells: map mean {ratio:.3f} +/- {spread:.3f} of 2 sigma^2")
            if abs(ratio - 1.0) > 3.0 * spread:
                checker.fail(f"noise-only map mean is {ratio:.4f} of 2 sigma^2 (s.e. {spread:.4f})")
        signals = trial_signals(case.lanes, DETECT_CODE, centre, am.STEP[ms], point["cn0"], code_doppler=True)
        model_values = model_dwell_values(case.lanes, case.code, ms, 1, DETECT_CODE, centre, signals,
                                          point["model_dwells"], 100 + number, case.taps, shift)[:, cells]
        values = np.concatenate((rtl_values.reshape(-1), model_values.reshape(-1)))
        trials = len(values)
        measured = float(np.mean(values > fixed))
        rtl_rate = float(np.mean(rtl_values > fixed))
        interval = 1.96 * math.sqrt(max(measured * (1 - measured), 1e-9) / trials)
        snr = 10.0 ** ((point["cn0"] - total_loss) / 10.0) * ms * 1e-3
        sigma = math.sqrt(sigma2_mean)
        reference = float(marcum_q1(math.sqrt(2.0 * snr), math.sqrt(fixed + 0.5) / sigma))
        print(f"  {point['cn0']:.0f} dB-Hz, T {ms} ms: {trials} trials ({rtl_values.size} on the RTL, Pd there "
              f"{rtl_rate:.3f}); cell noise variance {sigma2_mean:.1f} map units (spread "
              f"{sigma2.min():.1f} to {sigma2.max():.1f}), fixed B "
              f"{fixed} (cell Pfa {point['pfa']:g})")
        print(f"    Pd {measured:.3f} +/- {interval:.3f} (95 %), Marcum-Q {reference:.3f}, difference "
              f"{measured - reference:+.3f}")
        straddle = trial_signals(case.lanes, DETECT_CODE, centre, am.STEP[ms], point["cn0"], straddle=True,
                                 code_doppler=True)
        maps = model_dwell_values(case.lanes, case.code, ms, 1, DETECT_CODE, centre, straddle, 8, 200 + number,
                                  case.taps, shift)
        four = np.stack([maps[:, cells], maps[:, cells + 16], maps[:, cells + 1], maps[:, cells + 17]])
        print(f"    for information, code half-way between two lanes and Doppler half-way between two slots "
              f"(model, {maps.shape[0] * len(cells)} trials): any of the four cells over B {np.mean(four.max(axis=0) > fixed):.3f}, "
              f"nearest cell alone {np.mean(four[0] > fixed):.3f}")
        if interval > 0.02:
            checker.fail(f"{point['cn0']:.0f} dB-Hz: 95 % interval +/-{interval:.3f} is wider than 0.02")
        if abs(measured - reference) > 0.05:
            checker.fail(f"{point['cn0']:.0f} dB-Hz: Pd {measured:.3f} against Marcum-Q {reference:.3f}")
    return checker


def check_doppler(name, folder):
    case, log, checker = check_common(name, folder)
    outcomes = checker.check_jobs(verify_load=False)
    if len(outcomes) != len(case.jobs):
        checker.fail(f"{len(outcomes)} of {len(case.jobs)} jobs compared")
    print(f"acqv_doppler: {len(outcomes)} jobs and {sum(len(o['dwells']) for _, _, o in outcomes)} dwells of "
          "16 x 4 ms bit-exact against the model")
    signals = {signal["name"]: signal for signal in case.signals}
    for (job, record, outcome), centre_hz in zip(outcomes, DOPPLER_RTL):
        name = f"{centre_hz:+.0f}"
        signal = signals[name]
        result = record["result"]
        steps = [int(am.replica_steps(am.code_step(dwell.code_offset()), am.SAMPLES_PER_MS * dwell.ms * dwell.rounds
                                      + 2 * case.lanes - 1, dwell.fraction)[-1]) for dwell in outcome["dwells"]]
        # The satellite's quarter chip against the job's time link, taken on the sample that opened it
        truth = signal["quarter_offset"] - am.quarter_lead_at(checker.stream, DELAY, record["snap"])
        error = ((2 * result["code_half_chip"] - truth + am.QUARTERS // 2) % am.QUARTERS - am.QUARTERS // 2) / 4.0
        print(f"  {name} Hz: detected {result['detected']} verified {result['verified']}, code "
              f"{result['code_half_chip']}, {error:+.3f} chip from the satellite at the job's first sample; replica "
              f"steps per dwell {steps}")
        if not result["detected"] or (job["verify_n"] and not result["verified"]):
            checker.fail(f"{name} Hz: satellite not found")
        elif abs(error) > 0.25:
            checker.fail(f"{name} Hz: code phase {error:+.3f} chip from the satellite")

    # Detection statistics on the model, the same 59 cells as acqv_detect, against Marcum-Q with
    # the losses of acqv_detect less the correlation loss, because these streams have no band limit
    cells = np.array([16 * lane + slot for lane, slot in trial_cells()])
    shift = SHIFTS[3]
    noise = am.cell_sigma2(checker.stream, outcomes[0][2]["search"], am.quantized_variance(NOISE_SIGMA)[0],
                           case.lanes)[cells].mean() / 2**shift
    from scipy.stats import gamma, ncx2
    rounds = 16
    fixed = int(gamma.isf(DOPPLER_PFA, rounds, scale=2.0 * noise))
    losses = detect_losses()
    loss = losses["adc_db"] + losses["table_db"] + losses["wipe_db"] + losses["decimator_db"]
    print(f"  16 x 4 ms, fixed B {fixed} (cell Pfa {DOPPLER_PFA:g}), cell noise variance {noise:.1f} map units, "
          f"losses {loss:.3f} dB (quantization, carrier table, wiped samples, decimator); each satellite on its "
          "cell at the first sample, with its code Doppler")
    points = [(c, f) for c in DOPPLER_CN0 for f in DOPPLER_CENTRES]
    # Run centre by centre, so that the trials of both C/N0 share one set of carriers and code
    # positions. Each point keeps its own seed.
    trials = {}
    for number in sorted(range(len(points)), key=lambda number: DOPPLER_CENTRES.index(points[number][1])):
        cn0, centre_hz = points[number]
        centre = hz(centre_hz)
        trial = trial_signals(case.lanes, DOPPLER_CODE, centre, am.STEP[4], cn0, code_doppler=True)
        trials[number] = model_dwell_values(case.lanes, case.code, 4, rounds, DOPPLER_CODE, centre, trial,
                                            DOPPLER_MODEL_DWELLS[cn0], 300 + number, None, shift)[:, cells]
    for number, (cn0, centre_hz) in enumerate(points):
        values = trials[number]
        rate = float(np.mean(values > fixed))
        count = values.size
        # Normal interval, or the rule of three when no trial or every trial crossed
        interval = 1.96 * math.sqrt(rate * (1 - rate) / count) if 0 < rate < 1 else 3.0 / count
        snr = 10.0 ** ((cn0 - loss) / 10.0) * 4e-3
        reference = float(ncx2.sf((fixed + 0.5) / noise, 2 * rounds, 2.0 * snr * rounds))
        print(f"    {cn0:.0f} dB-Hz {centre_hz:+6.0f} Hz: Pd {rate:.3f} +/- {interval:.3f} (95 %, {count} model trials), "
              f"Marcum-Q {reference:.3f}, difference {rate - reference:+.3f}")
        if abs(rate - reference) > 0.05:
            checker.fail(f"{cn0:.0f} dB-Hz {centre_hz:+.0f} Hz: Pd {rate:.3f} against Marcum-Q {reference:.3f}")

    # For information: the worst place, and the decimator at the nominal rate
    cn0, centre_hz = DOPPLER_CN0[0], DOPPLER_CENTRES[1]
    centre = hz(centre_hz)
    straddle = trial_signals(case.lanes, DOPPLER_CODE, centre, am.STEP[4], cn0, straddle=True, code_doppler=True)
    maps = model_dwell_values(case.lanes, case.code, 4, rounds, DOPPLER_CODE, centre, straddle, DOPPLER_INFO_DWELLS,
                              320, None, shift)
    four = np.stack([maps[:, cells], maps[:, cells + 16], maps[:, cells + 1], maps[:, cells + 17]])
    print(f"  for information, {cn0:.0f} dB-Hz {centre_hz:+.0f} Hz with the code a quarter chip and the Doppler half a "
          f"step off a cell ({maps.shape[0] * len(cells)} model trials): any of the four cells over B "
          f"{np.mean(four.max(axis=0) > fixed):.3f}, nearest cell alone {np.mean(four[0] > fixed):.3f}")
    trial = trial_signals(case.lanes, DOPPLER_CODE, centre, am.STEP[4], cn0, code_doppler=True)
    values = model_dwell_values(case.lanes, case.code, 4, rounds, DOPPLER_CODE, centre, trial, DOPPLER_INFO_DWELLS,
                                330, None, shift, nominal=True)[:, cells]
    print(f"  for information, {cn0:.0f} dB-Hz {centre_hz:+.0f} Hz with the decimator at the nominal rate and the "
          f"replica stepping in quarter chips: Pd {np.mean(values > fixed):.3f} ({values.size} model trials)")
    return checker


def check_aided(name, folder):
    case, log, checker = check_common(name, folder)
    outcomes = checker.check_jobs()
    records = checker.records
    if len(outcomes) != len(case.jobs):
        checker.fail(f"{len(outcomes)} of {len(case.jobs)} jobs compared")
    check_events(checker, outcomes)
    by_id = {job["id"]: (job, record, outcome) for job, record, outcome in outcomes}
    signals = {signal["name"]: signal for signal in case.signals}

    # Window positions
    for number, offset in enumerate(am.zigzag()):
        job, record, outcome = by_id[number]
        late = (record["accept_tick"] - window_tick(number)) % (1 << 32)
        if late > WINDOW_ACCEPT_TICKS:
            checker.fail(f"window offset {offset:+d}: accepted at tick {record['accept_tick']}, "
                         f"{window_tick(number)} scheduled")
        result = record["result"]
        if not (result["detected"] and result["code_half_chip"] == signals["window"]["half_chip"]):
            checker.fail(f"window offset {offset:+d}: detected {result['detected']} at {result['code_half_chip']}")
        window = outcome["dwells"][-1]
        order = [offset_k for offset_k in am.zigzag()
                 if record["map"][16 * (case.lanes // 2 - offset_k) + 8] > window.threshold]
        if not order or order[0] != offset:
            checker.fail(f"window offset {offset:+d}: read-back window gives first crossing {order[:1]}")
    print(f"acqv_aided: satellite found on its cell at all {len(am.zigzag())} window offsets, zig-zag order "
          f"{am.zigzag()}")

    # Cold search in a later batch
    job, record, outcome = by_id[12]
    kinds = [dwell.kind for dwell in outcome["dwells"]]
    if kinds.count("cold") != 4 or not record["result"]["verified"] \
            or record["result"]["code_half_chip"] != signals["cold"]["half_chip"]:
        checker.fail(f"cold search: dwells {kinds}, result {record['result']}")
    print(f"acqv_aided: cold search ran {kinds.count('cold')} batch dwells and {kinds.count('verify')} "
          f"verification dwells, verified {record['result']['verified']}, code {record['result']['code_half_chip']}")

    # Verification failure
    job, record, outcome = by_id[13]
    if not (record["result"]["detected"] and not record["result"]["verified"] and record["cmd"] is None):
        checker.fail(f"verification failure case: result {record['result']}, command {record['cmd']}")
    print(f"acqv_aided: satellite lost after the search: detected {record['result']['detected']}, verified "
          f"{record['result']['verified']}, {len(outcome['dwells']) - 1} verification dwells, no load")

    # Queue
    refused = [entry for entry in records["refused"] if entry["id"] == case.refused]
    if len(refused) != 1:
        checker.fail(f"queue: the job offered to the full queue was not refused once ({records['refused']})")
    if any(record["id"] == case.refused for record in records["jobs"]):
        checker.fail("queue: the refused job was accepted later")
    accepted = [record["id"] for record in records["jobs"] if record["id"] in case.queue_ids]
    expected = case.queue_ids[:9] + [case.queue_ids[10], case.queue_ids[9], case.queue_ids[11]]
    if accepted != expected:
        checker.fail(f"queue: acceptance order {accepted}, expected {expected}")
    first_result = min(record["result_cycle"] for record in records["jobs"] if record["id"] == case.queue_ids[0])
    chan_accept = [record["accept_cycle"] for record in records["jobs"] if record["id"] == case.queue_ids[9]]
    if chan_accept and chan_accept[0] < first_result:
        checker.fail("queue: the channel job was taken while the queue was full")
    print(f"acqv_aided: queue refused job {case.refused} with queue_full, acceptance order {accepted}, "
          "results in acceptance order")

    # Generation
    job, record, outcome = by_id[case.jobs[-1]["id"]]
    command = record["cmd"]
    restarted = (job["gen"] + 4) & 0xFF
    if command is None:
        checker.fail("generation: no load command")
    else:
        word = command["word"]
        if word["gen"] != job["gen"] or word["chan"] != job["chan"]:
            checker.fail(f"generation: load carries channel {word['chan']} generation {word['gen']}")
        drops = word["gen"] != restarted
        aliases = (word["gen"] & 3) == (restarted & 3)
        if not drops:
            checker.fail("generation: the router rule would accept the stale load")
        print(f"acqv_aided: load for channel {word['chan']} carries generation 0x{word['gen']:02x}; after four "
              f"restarts the channel is at 0x{restarted:02x}, so the command router's generation rule drops it "
              f"(a two-bit generation would {'have matched' if aliases else 'differ'})")
    loads = check_load_position(checker, outcomes, case.signals)
    print(f"acqv_aided: {len(outcomes)} jobs bit-exact against the model, {loads} loads placed against the "
          "satellite")
    return checker


CHECKS = {"map": check_map, "map_full": check_map, "false_alarm": check_false_alarm, "detect": check_detect,
          "aided": check_aided, "doppler": check_doppler}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=("gen", "check"))
    parser.add_argument("name", choices=sorted(CASES))
    parser.add_argument("folder")
    args = parser.parse_args()
    if args.action == "gen":
        load_case(args.name).write(args.folder)
        return 0
    checker = CHECKS[args.name](args.name, args.folder)
    for note in checker.notes:
        print(f"note: {note}")
    for text in checker.failures[:40]:
        print(f"FAIL: {text}")
    if checker.failures:
        print(f"acqv_{args.name}: FAIL ({len(checker.failures)} differences)")
        return 1
    print(f"acqv_{args.name}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
