"""Reference model of kg_acq, written from its section of the specification: time link, dwell plans,
slot NCOs, BOC(1,1) replica, coherent rounds, power scaling, noncoherent map, CFAR threshold,
decisions, verification, result and load command. Also the E1 decimator, the decimated-sample
generator used by the acquisition tests and the noise statistics of a cell."""

import functools
import math

import numpy as np

from kg_types import COS_TABLE, SIN_TABLE, CodeCfg, NcoCmd, Struct

MASK32 = (1 << 32) - 1
QUARTERS = 16368  # quarter chips in one E1 code period, also samples per 4 ms
HALF_CHIPS = 8184
SAMPLES_PER_MS = 4092
TICKS_PER_PERIOD = 96000
TICK_RATE = 24.0e6
DECIM_INC = 732291924  # round(4.092 / 24 * 2^32), the decimator phase step at the nominal code rate
VALUE_MAX = (1 << 24) - 1
STEP = {1: 119305, 2: 59652, 3: 39768, 4: 29826}
NOMINAL_CODE_RATE = 183072981
WIPE_SHIFT = 4  # wiped samples are rounded to 6 bits and limited to +/-31
WIPE_MAX = 31
ROUND_VAR = ((1 << (2 * WIPE_SHIFT)) - 1) / 12.0  # rounding error of a wiped sample, input units
CODE_DOPPLER = 15974  # replica quarter chips per sample per carrier rate unit, 2^-20

CMD_LOAD = 2
SRC_LOAD = 2

AcqJob = Struct("kg_acq_job_t", [
    ("id", 8),
    ("mode", 1),
    ("from_channel", 1),
    ("load", 1),
    ("chan", 6),
    ("gen", 8),
    ("code", CodeCfg),
    ("code_half_chip", 14),
    ("carr_rate", 32, True),
    ("dwell_ms_m1", 2),
    ("rounds_m1", 4),
    ("verify_m", 4),
    ("verify_n", 4),
    ("threshold_mult", 16),
])

AcqResult = Struct("kg_acq_result_t", [
    ("id", 8),
    ("detected", 1),
    ("verified", 1),
    ("chan", 6),
    ("gen", 8),
    ("code_half_chip", 14),
    ("carr_rate", 32, True),
    ("peak", 24),
    ("threshold", 32),
    ("tick", 32),
])

AIDED = 1
COLD = 0


def s32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def zigzag(window=12):
    """Offsets k of the aided window cells c + k in search order: 0, -1, +1, -2, ..., +5, -6."""
    order = [0]
    step = 1
    while len(order) < window:
        order.append(-step)
        if len(order) < window:
            order.append(step)
        step += 1
    return order


# ---------------------------------------------------------------------------
# Decimated stream
# ---------------------------------------------------------------------------

def job_code_rate(nominal, carr_rate):
    """Code-rate word of a carrier rate (2^-32 chip per tick): nominal plus carrier over 1,540."""
    return (nominal + ((s32(carr_rate) * 681) >> 20)) & MASK32


def decimator_step(code_rate):
    """Decimator phase step of a code-rate word: four quarter chips per chip."""
    return (code_rate << 2) & MASK32


def decimator_phase(num_ticks, schedule=None):
    """Unwrapped decimator accumulator before the step of each tick, and after the last, with the
    accumulator at zero at tick 0. schedule lists (first tick, code-rate word) in tick order; the
    rate before the first entry is the nominal one."""
    steps = np.full(num_ticks, DECIM_INC, dtype=np.int64)
    for tick, rate in schedule or ():
        steps[tick:] = decimator_step(rate)
    return np.concatenate(([0], np.cumsum(steps)))


def decimator_closes(num_ticks, schedule=None):
    """Ticks whose sample closes a decimated sum: the step of that tick carries out of the
    32-bit accumulator."""
    whole = decimator_phase(num_ticks, schedule) >> 32
    return np.nonzero(whole[1:] > whole[:-1])[0]


def decimate(samples_i, samples_q, schedule=None):
    """Decimated sums of full-rate samples, as kg_fe_decim forms them."""
    close = decimator_closes(len(samples_i), schedule)
    start = np.concatenate(([0], close[:-1] + 1))
    cum_i = np.concatenate(([0], np.cumsum(np.asarray(samples_i, dtype=np.int64))))
    cum_q = np.concatenate(([0], np.cumsum(np.asarray(samples_q, dtype=np.int64))))
    return close, cum_i[close + 1] - cum_i[start], cum_q[close + 1] - cum_q[start]


def replica_table(code_bits):
    """Replica sample (+1/-1) for every quarter-chip position of the E1-C code."""
    quarters = np.arange(QUARTERS)
    bits = np.asarray(code_bits, dtype=np.int64)[quarters >> 2] ^ ((quarters >> 1) & 1)
    return 1 - 2 * bits


class Stream:
    """Decimated samples as the E1 front end delivers them. Sample j closes at tick close[j], is
    strobed in tick close[j] + 20 and holds width[j] requantized samples."""

    def __init__(self, close, width, i, q):
        self.close = close
        self.width = width
        self.i = i
        self.q = q

    @functools.cached_property
    def strobe(self):
        return self.close + 20

    def __len__(self):
        return len(self.close)


def quantized_variance(sigma):
    """E[Q(n)^2] and E[n Q(n)] for n ~ N(0, sigma^2) and Q = clip(round(n), -7, 7)."""
    levels = np.arange(-7, 8)
    edges_low = np.where(levels == -7, -np.inf, levels - 0.5)
    edges_high = np.where(levels == 7, np.inf, levels + 0.5)
    cdf = lambda x: 0.5 * (1.0 + np.vectorize(math.erf)(x / (sigma * math.sqrt(2.0))))
    pdf = lambda x: np.exp(-0.5 * (x / sigma) ** 2) / (sigma * math.sqrt(2.0 * math.pi))
    prob = cdf(edges_high) - cdf(edges_low)
    second = float(np.sum(levels**2 * prob))
    # E[n 1{a<n<b}] = sigma^2 (pdf(a) - pdf(b))
    partial = sigma**2 * (np.where(np.isinf(edges_low), 0.0, pdf(edges_low))
                          - np.where(np.isinf(edges_high), 0.0, pdf(edges_high)))
    cross = float(np.sum(levels * partial))
    return second, cross


L1_HZ = 1575.42e6
BAND_TAPS = 129


def band_limit_taps(bandwidth_hz=16.0e6, taps=BAND_TAPS, beta=8.0):
    """Low-pass FIR at 24 MSPS for a double-sided complex bandwidth, unity gain at DC (Kaiser
    windowed sinc). It stands in for the E1 front end's band limit."""
    half = taps // 2
    n = np.arange(-half, half + 1)
    cutoff = bandwidth_hz / 2.0 / TICK_RATE
    taps_out = 2.0 * cutoff * np.sinc(2.0 * cutoff * n) * np.kaiser(taps, beta)
    return taps_out / taps_out.sum()


def code_quarters(signal, ticks):
    """Quarter chips the code of one signal has moved at these ticks, before its quarter_offset.
    With code_doppler the code runs at (1 + f / L1) times the nominal rate. The code's
    quarter-chip phase at tick ref is acc_ref / 2^32 (the decimator accumulator there, so that
    the code's quarter chips line up with the decimated samples), ref times the nominal step
    unless given."""
    ref = signal.get("ref", 0)
    acc = signal.get("acc_ref", ref * DECIM_INC) + (ticks - ref) * DECIM_INC
    whole = acc >> 32
    if signal.get("code_doppler"):
        hertz = s32(signal["doppler"]) * TICK_RATE / 2.0**32
        fraction = (acc & MASK32) / 2.0**32
        drift = (ticks - signal.get("ref", 0)).astype(np.float64) * (DECIM_INC / 2.0**32) * hertz / L1_HZ
        whole = whole + np.floor(fraction + drift + signal.get("sub_quarter", 0.0)).astype(np.int64)
    return whole


def signal_amplitude(signal, noise_sigma):
    """Code amplitude of a signal of this C/N0 in complex noise of noise_sigma per component."""
    power = 10.0 ** (signal["cn0"] / 10.0) * 2.0 * noise_sigma**2 / TICK_RATE
    return math.sqrt(power)


def code_key(signal):
    """The fields code_quarters reads: signals with equal keys share their code's motion."""
    code_doppler = bool(signal.get("code_doppler"))
    return (signal.get("ref", 0), signal.get("acc_ref"), code_doppler, signal["doppler"] if code_doppler else None,
            signal.get("sub_quarter", 0.0))


def signal_code(signal, ticks, noise_sigma, replica, quarters=None):
    """Amplitude times code of one signal at these ticks, on quarter_offset's position at tick ref.
    quarters, when given, is code_quarters of these ticks for a signal of the same code_key."""
    if quarters is None:
        quarters = code_quarters(signal, ticks)
    position = (signal["quarter_offset"] + quarters) % QUARTERS
    return signal_amplitude(signal, noise_sigma) * replica[position]


def signal_part(signal, ticks, noise_sigma, replica, quarters=None):
    """Complex baseband of one signal at these ticks: its code times its carrier."""
    phase = signal.get("phase", 0.0)
    if "phases" in signal:
        bounds, values = signal["phases"]
        phase = np.asarray(values)[np.searchsorted(bounds, ticks, side="right") - 1]
    cycles = phase + (ticks.astype(np.float64) * signal["doppler"]) / 2.0**32
    code = signal_code(signal, ticks, noise_sigma, replica, quarters)
    return code * np.exp(2j * np.pi * np.mod(cycles, 1.0))


def generate_stream(rng, num_ticks, noise_sigma, signals=(), code_bits=None, taps=None, schedule=None):
    """Requantized 24 MSPS samples (signal plus complex Gaussian noise, rounded and clipped to +/-7)
    summed by the decimator. Each signal is a dict with quarter_offset (the quarter-chip position
    is quarter_offset + (n DECIM_INC >> 32) at tick n, so decimated sum j holds quarter chip
    quarter_offset + j alone), doppler (2^-32 cycle per tick), cn0 (dB-Hz), phase (cycles, or
    phases as tick bounds and one phase per span) and an optional tick window [first, last).
    With taps, signal and noise pass the FIR before the quantizer, and the noise is scaled so
    that noise_sigma holds after it; C/N0 refers to the noise density in the pass band. schedule
    sets the decimator's code rate as in decimator_phase."""
    close = decimator_closes(num_ticks, schedule)
    total = int(close[-1]) + 1
    start = np.concatenate(([0], close[:-1] + 1))
    width = close - start + 1
    chunk = 1 << 20
    replica = replica_table(code_bits) if code_bits is not None else None
    sigma_in = noise_sigma if taps is None else noise_sigma / math.sqrt(float(np.sum(np.square(taps))))
    history = 0 if taps is None else len(taps) - 1
    tail = np.zeros(history, dtype=np.complex128)
    sums_i = np.zeros(total, dtype=np.int64)
    sums_q = np.zeros(total, dtype=np.int64)
    for first in range(0, total + history // 2, chunk):
        ticks = np.arange(first, first + chunk, dtype=np.int64)
        value = rng.normal(0.0, sigma_in, len(ticks)) + 1j * rng.normal(0.0, sigma_in, len(ticks))
        # ticks counts up from first, so a signal's window is one slice of it. Signals with one
        # window and code_key move their codes alike, and that is formed once.
        shared = {}
        for signal in signals:
            low = min(max(signal.get("first", 0) - first, 0), chunk)
            high = min(max(signal.get("last", 1 << 62) - first, low), chunk)
            if high > low:
                key = (low, high) + code_key(signal)
                if key not in shared:
                    shared[key] = code_quarters(signal, ticks[low:high])
                value[low:high] += signal_part(signal, ticks[low:high], sigma_in, replica, shared[key])
        if taps is not None:
            # Filter delay of history / 2 ticks is taken out, so tick n stays tick n
            joined = np.concatenate((tail, value))
            tail = joined[-history:]
            value = np.convolve(joined, taps, mode="valid")
            ticks = ticks - history // 2
        keep = (ticks >= 0) & (ticks < total)
        out = ticks[keep]
        sums_i[out] = np.clip(np.round(value.real[keep]), -7, 7).astype(np.int64)
        sums_q[out] = np.clip(np.round(value.imag[keep]), -7, 7).astype(np.int64)
    cum_i = np.concatenate(([0], np.cumsum(sums_i)))
    cum_q = np.concatenate(([0], np.cumsum(sums_q)))
    out_i = cum_i[close + 1] - cum_i[start]
    out_q = cum_q[close + 1] - cum_q[start]
    return Stream(close, width, out_i, out_q)


# ---------------------------------------------------------------------------
# Engine model
# ---------------------------------------------------------------------------

def slot_rates(centre, delta):
    """Per-sample phase steps of the sixteen slots for a centre rate and spacing in tick units."""
    rates = []
    tick_rate = (centre - (delta << 3)) & MASK32
    for _ in range(16):
        rates.append(((s32(tick_rate) * 24023) >> 12) & MASK32)
        tick_rate = (tick_rate + delta) & MASK32
    return rates


def code_step(centre):
    """Replica advance beyond one quarter chip per sample, 2^-32 quarter chip, for a centre rate."""
    return (s32(centre) * CODE_DOPPLER) >> 20


def replica_steps(step, count, fraction=1 << 31):
    """Extra replica quarter chips popped up to dwell sample m, for m = 0 .. count - 1, from the
    replica NCO's fraction at the dwell's first sample."""
    return (fraction + np.arange(count, dtype=np.int64) * step) >> 32


def wipe(value):
    """Wiped sample (integers) rounded to the lane width."""
    return np.clip((value + (1 << (WIPE_SHIFT - 1))) >> WIPE_SHIFT, -WIPE_MAX, WIPE_MAX)


def time_offset(tick, count):
    """Sample-count offset O of a job started on the sample of this count and tick."""
    tau = tick % TICKS_PER_PERIOD
    quarter = (tau * 178782 + (1 << 19)) >> 20
    return (quarter - count) % QUARTERS


class Dwell:
    """One dwell and its results, cell index 16 l + s."""

    def __init__(self, kind, h0, centre, delta, ms, rounds, shift, start_index, start_count):
        self.kind = kind
        self.h0 = h0
        self.centre = centre & MASK32
        self.delta = delta
        self.ms = ms
        self.rounds = rounds
        self.shift = shift
        self.start_index = start_index
        self.start_count = start_count
        self.code_centre = self.centre  # carrier rate the decimator follows
        self.fraction = 1 << 31  # replica NCO at the first sample, carried over from earlier dwells
        self.drift = 0  # quarter chips gained by earlier dwells of the job
        self.values = None
        self.sum = 0
        self.mean = 0
        self.threshold = 0
        self.max_value = 0
        self.max_cell = 0

    def code_offset(self):
        return (self.centre - self.code_centre) & MASK32

    def cell_code(self, cell):
        return (self.h0 - (cell >> 4)) % HALF_CHIPS

    def cell_doppler(self, cell):
        return (self.centre + ((cell & 15) - 8) * self.delta) & MASK32


class AcqModel:
    def __init__(self, lanes, code_bits, params, delay, stream):
        self.lanes = lanes
        self.replica = replica_table(code_bits).astype(np.float32)
        # Row l is the replica delayed by 2 l quarter chips, the offset of lane l
        self.lane_replica = np.stack([np.roll(self.replica, 2 * lane) for lane in range(lanes)])
        self.params = list(params)
        self.delay = delay
        self.stream = stream
        self.cos = np.array(COS_TABLE, dtype=np.int32)
        self.sin = np.array(SIN_TABLE, dtype=np.int32)

    # Parameters
    def shift(self, ms):
        return (self.params[0] >> (8 * (ms - 1))) & 0x3F

    def batches(self):
        value = self.params[2] & 0xFFFF
        return value if value else -(-HALF_CHIPS // self.lanes)

    def tolerance(self):
        value = (self.params[2] >> 16) & 0xF
        return value if value else 2

    def sample_tick(self, index):
        return int(self.stream.strobe[index]) - self.delay

    # Dwell arithmetic
    _carrier_cache = {}

    def carrier(self, centre, delta, total):
        """cos and sin of every slot for every dwell sample, kept for repeated dwell plans."""
        key = (centre, delta, total)
        if key not in self._carrier_cache:
            if len(self._carrier_cache) > 8:
                self._carrier_cache.clear()
            steps = np.arange(total, dtype=np.int64)
            rates = np.array(slot_rates(centre, delta), dtype=np.int64)
            index = ((steps[None, :] * rates[:, None]) & MASK32) >> 27
            self._carrier_cache[key] = (self.cos[index], self.sin[index])
        return self._carrier_cache[key]

    def correlate(self, dwell, offset):
        """Map values (cells 16 l + s) of a dwell whose first sample is stream index start_index."""
        lanes = self.lanes
        length = SAMPLES_PER_MS * dwell.ms
        total = dwell.rounds * length + 2 * (lanes - 1)
        first = dwell.start_index
        samples_i = self.stream.i[first:first + total].astype(np.int32)
        samples_q = self.stream.q[first:first + total].astype(np.int32)
        if len(samples_i) < total:
            raise ValueError("sample stream too short for the dwell")
        # Lane l meets replica quarter 2 (h0 - l) + O + S0 + K + k(m) at dwell sample m, which is
        # quarter(2 l + m) - 2 l for quarter(n) = 2 h0 + O + S0 + n + k(n)
        extra = replica_steps(code_step(dwell.code_offset()), total, dwell.fraction)
        base = 2 * dwell.h0 + offset + dwell.start_count + dwell.drift
        quarter = (base + np.arange(total) + extra) % QUARTERS
        cos, sin = self.carrier(dwell.centre, dwell.delta, total)
        wiped = wipe(np.vstack((samples_i * cos + samples_q * sin, samples_q * cos - samples_i * sin)))
        wiped = wiped.astype(np.float32)

        # One round of every lane is one product: row l of band holds the lane's replica from
        # column 2 l, zero elsewhere. Every partial sum is an integer below 2^24 in magnitude (at
        # most 31 per sample over 16,368 samples), so float32 arithmetic is exact here.
        span = length + 2 * (lanes - 1)
        columns = np.arange(span)[None, :]
        lane_first = 2 * np.arange(lanes)[:, None]
        inside = ((columns >= lane_first) & (columns < lane_first + length)).astype(np.float32)
        values = np.zeros((lanes, 16), dtype=np.int64)
        for rnd in range(dwell.rounds):
            origin = rnd * length
            band = np.take(self.lane_replica, quarter[origin:origin + span], axis=1) * inside
            sums = band @ wiped[:, origin:origin + span].T
            sum_i = np.rint(sums[:, :16]).astype(np.int64)
            sum_q = np.rint(sums[:, 16:]).astype(np.int64)
            power = sum_i * sum_i + sum_q * sum_q
            if dwell.shift:
                scaled = (power + (1 << (dwell.shift - 1))) >> dwell.shift
            else:
                scaled = power
            scaled = np.minimum(scaled, VALUE_MAX)
            if rnd == 0:
                values = scaled
            else:
                values = np.minimum(values + scaled, VALUE_MAX)
        return values.reshape(-1)

    def run_dwell(self, dwell, offset, mult):
        values = self.correlate(dwell, offset)
        dwell.values = values
        dwell.sum = int(values.sum())
        dwell.mean = dwell.sum >> int(math.log2(16 * self.lanes))
        dwell.threshold = ((dwell.mean * mult) >> 8) & MASK32
        dwell.max_cell = int(np.argmax(values))
        dwell.max_value = int(values[dwell.max_cell])
        return dwell

    # Job sequencing
    def plan_search(self, job):
        ms = job["dwell_ms_m1"] + 1
        step = STEP[ms]
        lanes = self.lanes
        if job["mode"] == AIDED:
            return [("aided", (job["code_half_chip"] + lanes // 2) % HALF_CHIPS, job["carr_rate"] & MASK32, step)]
        groups = ms
        plan = []
        for batch in range(self.batches()):
            for group in range(groups):
                h0 = (job["code_half_chip"] + lanes - 1 + batch * lanes) % HALF_CHIPS
                centre = (job["carr_rate"] - 8 * (groups - 1) * step + 16 * group * step) & MASK32
                plan.append(("cold", h0, centre, step))
        return plan

    def window_detection(self, dwell):
        half = self.lanes // 2
        for k in zigzag():
            cell = 16 * (half - k) + 8
            if dwell.values[cell] > dwell.threshold:
                return cell
        return None

    def run_job(self, job, start_index, start_count_of, dwell_starts, recenter=True):
        """Replays one job. start_index is the stream index of the sample that opened the job,
        start_count_of maps a stream index to the engine's sample count, and dwell_starts lists the
        stream index of the first sample of every dwell the engine ran, in order. Each verification
        dwell is centred on the cell reported so far (recenter), which moves after every pass."""
        ms = job["dwell_ms_m1"] + 1
        rounds = job["rounds_m1"] + 1
        shift = self.shift(ms)
        offset = time_offset(self.sample_tick(start_index), start_count_of(start_index))
        mult = job["threshold_mult"]
        outcome = {"offset": offset, "dwells": [], "detected": False, "verified": False, "drift": 0}
        starts = list(dwell_starts)
        nco = {"fraction": 1 << 31, "drift": 0}

        def next_dwell(kind, h0, centre, delta):
            if not starts:
                raise ValueError("engine ran fewer dwells than the model needs")
            index = starts.pop(0)
            dwell = Dwell(kind, h0, centre, delta, ms, rounds, shift, index, start_count_of(index))
            dwell.code_centre = job["carr_rate"] & MASK32
            dwell.fraction, dwell.drift = nco["fraction"], nco["drift"]
            # A verification dwell starts with the replica on a multiple of the round length
            align = SAMPLES_PER_MS * ms if ms < 3 else QUARTERS
            position = (2 * h0 + offset + dwell.start_count + dwell.drift) % QUARTERS
            if kind == "verify" and position % align:
                raise ValueError(f"verification dwell starts at replica quarter {position}, not on a "
                                 f"multiple of {align}")
            self.run_dwell(dwell, offset, mult)
            # The replica NCO steps on every dwell sample after the first
            total = nco["fraction"] + (rounds * SAMPLES_PER_MS * ms + 2 * (self.lanes - 1)) * code_step(
                dwell.code_offset())
            nco["fraction"], nco["drift"] = total & MASK32, (nco["drift"] + (total >> 32)) % QUARTERS
            outcome["drift"] = nco["drift"]
            outcome["dwells"].append(dwell)
            return dwell

        search = None
        detect_cell = None
        for kind, h0, centre, delta in self.plan_search(job):
            dwell = next_dwell(kind, h0, centre, delta)
            if kind == "aided":
                detect_cell = self.window_detection(dwell)
            elif dwell.max_value > dwell.threshold:
                detect_cell = dwell.max_cell
            search = dwell
            if detect_cell is not None:
                break
        outcome["search"] = search
        if detect_cell is None:
            outcome["code"] = 0
            outcome["doppler"] = 0
            outcome["peak"] = outcome["dwells"][-1].max_value
            outcome["threshold"] = search.threshold
            outcome["extra_dwells"] = len(starts)
            return outcome

        outcome["detected"] = True
        found_code = search.cell_code(detect_cell)
        found_doppler = search.cell_doppler(detect_cell)
        report = (found_code, found_doppler, int(search.values[detect_cell]))
        centre_code, centre_doppler = found_code, found_doppler
        passes = 0
        runs = 0
        need, total = job["verify_m"], job["verify_n"]
        while True:
            if passes >= need:
                outcome["verified"] = True
                break
            if runs >= total or (total - runs) < (need - passes):
                break
            dwell = next_dwell("verify", (centre_code + self.lanes // 2) % HALF_CHIPS, centre_doppler,
                               STEP[ms] >> 2)
            runs += 1
            lane = dwell.max_cell >> 4
            if dwell.max_value > search.threshold and abs(lane - self.lanes // 2) <= self.tolerance():
                passes += 1
                report = (dwell.cell_code(dwell.max_cell), dwell.cell_doppler(dwell.max_cell), dwell.max_value)
                if recenter:
                    centre_code, centre_doppler = report[0], report[1]
        if not outcome["verified"]:
            report = (found_code, found_doppler, int(search.values[detect_cell]))
        outcome["code"], outcome["doppler"], outcome["peak"] = report
        outcome["threshold"] = search.threshold
        outcome["extra_dwells"] = len(starts)
        return outcome

    def load_command(self, job, outcome, result_tick, after_index, start_count_of):
        """Load command of a verified job, from the first sample after the result."""
        doppler = s32(outcome["doppler"])
        code_rate = job_code_rate(self.params[1], doppler)
        apply_tick = (result_tick + 2048) & MASK32
        sample_tick = self.sample_tick(after_index) & MASK32
        quarter = (2 * outcome["code"] + outcome["offset"] + start_count_of(after_index) + outcome["drift"]) % QUARTERS
        position = quarter * (1 << 30) + ((apply_tick - sample_tick) % (1 << 16)) * code_rate
        nco = {"carr_cycles": 0, "carr_phase": 0, "carr_rate": doppler, "code_period": 0, "code_sec": 0,
               "code_chip": (position >> 32) % 4092, "code_frac": position & MASK32, "code_rate": code_rate}
        return {"op": CMD_LOAD, "src": SRC_LOAD, "chan": job["chan"], "gen": job["gen"],
                "apply_tick": apply_tick, "carr_rate": doppler, "code_rate": code_rate, "carr_slew": 0,
                "code_slew": 0, "sec_slew": 0, "tap_set": 0, "code": job["code"], "nco": nco}


# ---------------------------------------------------------------------------
# Placement and statistics
# ---------------------------------------------------------------------------

def quarter_lead(stream, delay):
    """kappa such that a job's cell h correlates stream sample j with replica quarter 2h + kappa + j,
    for every starting sample. Raises if the time link does not give one constant."""
    ticks = stream.strobe[:QUARTERS] - delay
    tau = ticks % TICKS_PER_PERIOD
    quarter = (tau * 178782 + (1 << 19)) >> 20
    kappa = (quarter - np.arange(len(ticks))) % QUARTERS
    values = np.unique(kappa)
    if len(values) != 1:
        raise ValueError(f"time link not constant over the stream: {values}")
    return int(values[0])


def quarter_lead_at(stream, delay, index):
    """kappa of a job whose time link is taken on stream sample index. With the decimator off the
    nominal rate it drifts by the code Doppler of the decimator's rate."""
    tau = (int(stream.strobe[index]) - delay) % TICKS_PER_PERIOD
    return (((tau * 178782 + (1 << 19)) >> 20) - index) % QUARTERS


def on_cell_offset(stream, delay, half_chip, index=None):
    """quarter_offset for generate_stream that puts a signal on cell h of every job, or, with index,
    of a job whose time link is taken on that sample."""
    lead = quarter_lead(stream, delay) if index is None else quarter_lead_at(stream, delay, index)
    return (2 * half_chip + lead) % QUARTERS


def cell_sigma2(stream, dwell, noise_var, lanes):
    """Noise variance of one component of every cell's coherent sum (single round), before the
    power shift, from the widths of the decimated samples, the carrier table and the rounding of
    the wiped samples."""
    length = SAMPLES_PER_MS * dwell.ms
    total = length + 2 * (lanes - 1)
    first = dwell.start_index
    width = stream.width[first:first + total].astype(np.float64)
    steps = np.arange(total, dtype=np.int64)
    table = np.array(COS_TABLE, dtype=np.float64) ** 2 + np.array(SIN_TABLE, dtype=np.float64) ** 2
    sigma2 = np.zeros((lanes, 16))
    rates = slot_rates(dwell.centre, dwell.delta)
    for slot in range(16):
        gain = (width * table[((steps * rates[slot]) & MASK32) >> 27] * noise_var + ROUND_VAR) / 4.0**WIPE_SHIFT
        cum = np.concatenate(([0.0], np.cumsum(gain)))
        lane_first = 2 * np.arange(lanes)
        sigma2[:, slot] = cum[lane_first + length] - cum[lane_first]
    return sigma2.reshape(-1)


def carrier_table_efficiency(points=1 << 16):
    """Signal-to-noise efficiency of the 32-entry carrier table for a phase spread evenly over the
    cycle: |E[(c - j s) e^(j theta)]|^2 / E[c^2 + s^2]."""
    theta = (np.arange(points) + 0.5) * 2.0 * np.pi / points
    index = (np.arange(points) * 32) // points
    cos = np.array(COS_TABLE, dtype=np.float64)[index]
    sin = np.array(SIN_TABLE, dtype=np.float64)[index]
    gain = np.mean((cos - 1j * sin) * np.exp(1j * theta))
    return abs(gain) ** 2 / np.mean(cos**2 + sin**2)


def boc11_correlation_loss_db(bandwidth_hz):
    """Correlation loss of BOC(1,1) in a double-sided complex bandwidth: the power of the normalized
    BOC(m, n) spectrum inside the band (reference thesis, section 3.6.1), with m = n = 1, where
    sin(pi f / 2 f_sc) sin(pi f / f_c) / cos(pi f / 2 f_sc) reduces to 2 sin^2(pi f / 2 f_c)."""
    chip = 1.023e6
    f = np.linspace(-bandwidth_hz / 2.0, bandwidth_hz / 2.0, 400001)
    f = np.where(f == 0.0, 1e-3, f)
    psd = chip * (2.0 * np.sin(np.pi * f / (2.0 * chip)) ** 2 / (np.pi * f)) ** 2
    integrate = getattr(np, "trapezoid", None) or np.trapz
    return -10.0 * math.log10(integrate(psd, f))


def pack_job(code_slot=0, **fields):
    """A job word. The code fields are an E1 code slot's, as the host fills them."""
    job = {field[0]: 0 for field in AcqJob.fields}
    job["code"] = {field[0]: 0 for field in CodeCfg.fields}
    job["code"]["code_slot"] = code_slot
    job.update(fields)
    return job, AcqJob.pack(job)


def unpack_result(word):
    return AcqResult.unpack(word)


def unpack_cmd(word):
    return NcoCmd.unpack(word)


def quantizer_hermite(sigma, order=48):
    """E[Q(sigma z) h_n(z)] for the normalized Hermite polynomials h_n = He_n / sqrt(n!), n = 1 ..
    order, with Q = clip(round(x), -7, 7), from the integral of h_n times the Gaussian density
    over each level's interval, which is h_(n-1) times the density at its ends over sqrt(n)."""
    levels = np.arange(-7, 8, dtype=np.float64)
    low = np.where(levels == -7, -np.inf, levels - 0.5) / sigma
    high = np.where(levels == 7, np.inf, levels + 0.5) / sigma

    def density(x):
        return np.where(np.isinf(x), 0.0, np.exp(-0.5 * np.square(np.where(np.isinf(x), 0.0, x)))
                        / math.sqrt(2.0 * math.pi))

    def finite(x):
        return np.where(np.isinf(x), 0.0, x)

    coeffs = np.zeros(order + 1)
    prev_low, prev_high = np.zeros_like(low), np.zeros_like(high)
    cur_low, cur_high = np.ones_like(low), np.ones_like(high)
    for n in range(1, order + 1):
        coeffs[n] = np.sum(levels * (cur_low * density(low) - cur_high * density(high))) / math.sqrt(n)
        next_low = (finite(low) * cur_low - math.sqrt(n - 1) * prev_low) / math.sqrt(n)
        next_high = (finite(high) * cur_high - math.sqrt(n - 1) * prev_high) / math.sqrt(n)
        prev_low, prev_high, cur_low, cur_high = cur_low, cur_high, next_low, next_high
    return coeffs


def quantized_autocorrelation(taps, sigma):
    """E[Q(x_t) Q(x_(t+k))] for k = 0 .. len(taps) - 1 when x is white Gaussian noise through the
    FIR, scaled to sigma: the Hermite series sum c_n^2 rho_k^n (Price's theorem)."""
    taps = np.asarray(taps, dtype=np.float64)
    rho = np.correlate(taps, taps, mode="full")[len(taps) - 1:] / np.sum(np.square(taps))
    coeffs = quantizer_hermite(sigma)
    powers = np.power.outer(rho, np.arange(len(coeffs)))
    out = powers @ np.square(coeffs)
    out[0] = quantized_variance(sigma)[0]
    return out


def cell_sigma2_band_limited(stream, dwell, autocorrelation, lanes, cells, replica, offset):
    """Noise variance of one component of the coherent sums of some cells (single round, before
    the power shift) for band-limited noise with this autocorrelation at 24 MSPS. Each tick
    carries its decimated sample's replica and carrier weights, and the rounding of the wiped
    samples adds ROUND_VAR per sample."""
    length = SAMPLES_PER_MS * dwell.ms
    total = length + 2 * (lanes - 1)
    first = dwell.start_index
    width = stream.width[first:first + total].astype(np.int64)
    owner = np.repeat(np.arange(total), width)
    steps = np.arange(total, dtype=np.int64)
    rates = slot_rates(dwell.centre, dwell.delta)
    extra = replica_steps(code_step(dwell.code_offset()), total)
    reach = len(autocorrelation)
    out = []
    for cell in cells:
        lane, slot = cell >> 4, cell & 15
        index = ((steps * rates[slot]) & MASK32) >> 27
        positions = (2 * (dwell.h0 - lane) + offset + dwell.start_count + steps + extra) % QUARTERS
        sign = np.zeros(total)
        sign[2 * lane:2 * lane + length] = replica[positions[2 * lane:2 * lane + length]]
        weight_i = np.asarray(COS_TABLE, dtype=np.float64)[index] * sign
        weight_q = np.asarray(SIN_TABLE, dtype=np.float64)[index] * sign
        size = 1 << int(math.ceil(math.log2(len(owner) + reach)))
        spectrum = np.abs(np.fft.rfft(weight_i[owner], size)) ** 2 + np.abs(np.fft.rfft(weight_q[owner], size)) ** 2
        lagged = np.fft.irfft(spectrum, size)[:reach]
        variance = autocorrelation[0] * lagged[0] + 2.0 * np.dot(autocorrelation[1:], lagged[1:])
        out.append((variance + length * ROUND_VAR) / 4.0**WIPE_SHIFT)
    return np.array(out)
