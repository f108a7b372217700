// Dump-level signal model for the tracking testbench. It keeps each channel's
// NCO as the engine does (integer phases, rates and slews applied at their
// apply ticks, stale generations dropped) and returns one epoch of correlator
// sums per call: code correlation shapes at every tap, one reflected ray, the
// true carrier phase and Doppler ramp, level changes and thermal noise at the
// requested C/N0, with the taps' noise correlated as the code autocorrelation
// dictates. It also keeps the slot's tap set as the engine does.
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <vector>

// Scintillation and phase events, trk_scint.cpp
extern "C" double trk_extra_phase(int chan, double tick);
extern "C" double trk_extra_gain(int chan, double tick);
extern "C" void trk_scint_clear(int chan);

namespace {

constexpr double kTickHz = 24.0e6;
constexpr double kTwoPow32 = 4294967296.0;
constexpr double kE1CarrierHz = 1575.42e6;
constexpr double kE5aCarrierHz = 1176.45e6;
constexpr double kE1ChipHz = 1.023e6;
constexpr double kE5aChipHz = 10.23e6;
constexpr int kSubSteps = 16;
constexpr double kMixGain = 6.03;     // rms gain of the carrier table
constexpr double kSampleSigma = 2.0;  // requantized noise rms per component

// Pilot taps in dump order, then the two near taps
constexpr int kPilotTaps = 7;
enum { kVe, kE, kP, kL, kVl, kNe, kNl };
// Tap set registers in the order of kg_tap_offsets_t
enum { kSetVe, kSetE, kSetNe, kSetNl, kSetL, kSetVl, kSetWords };

// Band-limited correlation table: delays +-2.5 chips in 1/512 chip
constexpr double kTableSpan = 2.5;
constexpr double kTableStep = 1.0 / 512.0;
constexpr int kFreqPoints = 16384;

struct Table {
  std::vector<double> values;
  double peak = 1.0;  // in-band share of the signal power
};

// Unit-area PSD at u chip rates: sine-phased BOC(1,1) or BPSK
double psd(bool is_e1, double u) {
  if (u == 0.0) return is_e1 ? 0.0 : 1.0;
  double x = M_PI * u;
  double g = is_e1 ? 2.0 * std::sin(x / 2.0) * std::sin(x / 2.0) / x : std::sin(x) / x;
  return g * g;
}

// The PSD through an ideal band pass (16 MHz E1, 20 MHz E5a, two-sided),
// transformed back by Simpson's rule, normalized to one at zero
const Table &band_table(bool is_e1) {
  static Table tables[2];
  Table &table = tables[is_e1 ? 1 : 0];
  if (!table.values.empty()) return table;
  double chip_hz = is_e1 ? 1.023e6 : 10.23e6;
  double edge = (is_e1 ? 16.0e6 : 20.0e6) / 2.0 / chip_hz;
  double du = 2.0 * edge / kFreqPoints;
  std::vector<double> u(kFreqPoints + 1), g(kFreqPoints + 1);
  for (int k = 0; k <= kFreqPoints; k++) {
    u[k] = -edge + k * du;
    double weight = (k == 0 || k == kFreqPoints) ? 1.0 : (k % 2 ? 4.0 : 2.0);
    g[k] = psd(is_e1, u[k]) * weight * du / 3.0;
  }
  int points = static_cast<int>(std::lround(2.0 * kTableSpan / kTableStep)) + 1;
  table.values.resize(points);
  for (int i = 0; i < points; i++) {
    double tau = -kTableSpan + i * kTableStep;
    double sum = 0.0;
    for (int k = 0; k <= kFreqPoints; k++) sum += std::cos(2.0 * M_PI * u[k] * tau) * g[k];
    table.values[i] = sum;
  }
  table.peak = table.values[points / 2];
  for (double &v : table.values) v /= table.peak;
  return table;
}

double table_lookup(const Table &table, double x) {
  double pos = (x + kTableSpan) / kTableStep;
  if (pos <= 0.0 || pos >= table.values.size() - 1) return 0.0;
  int i = static_cast<int>(pos);
  double frac = pos - i;
  return table.values[i] + frac * (table.values[i + 1] - table.values[i]);
}

// One reflected ray: later by delay chips, amplitude ratio, phase and a
// phase rate, switched on at on_tick and grown linearly over ramp_ticks
struct Ray {
  bool on = false;
  double delay = 0.0;
  double amp = 0.0;
  double phase = 0.0;  // cycles
  double fade_hz = 0.0;
  double on_tick = 0.0;
  double ramp_ticks = 0.0;
};

struct TapSetCmd {
  int64_t apply_tick;
  int gen;
  int set;
};

struct Command {
  int64_t apply_tick;
  int kind;  // 0 rate, 1 slew
  int gen;
  int32_t carr_rate;
  uint32_t code_rate;
  int32_t carr_slew;
  int32_t code_slew;
  int sec_slew;
};

struct Channel {
  bool is_e1 = false;
  int code_len = 10230;
  int sec_len = 100;
  double carrier_hz = kE5aCarrierHz;
  double chip_hz = kE5aChipHz;
  double amplitude = 0.0;
  int gen = 0;

  // Truth, as functions of the tick
  double start_tick = 0.0;
  double true_phase0 = 0.0;  // cycles at the start tick
  double true_doppler0 = 0.0;
  double true_doppler_rate = 0.0;
  double true_code0 = 0.0;  // chips at the start tick
  int true_sec0 = 0;        // secondary index of the signal's first epoch
  std::vector<std::pair<double, double>> levels;  // (tick, amplitude gain) from that tick on

  // NCO in the engine's integer units
  int64_t tick = 0;
  int64_t carr_phase = 0;  // 2^-32 cycle, cycles above
  int32_t carr_rate = 0;
  int64_t code_pos = 0;  // 2^-32 chip within the epoch
  uint32_t code_rate = 0;
  int sec_index = 0;
  std::vector<int> sec_code;
  std::deque<Command> pending;
  std::mt19937_64 rng;
  std::normal_distribution<double> gauss{0.0, 1.0};
  // NE and NL draw their own part of the noise from a second generator, so
  // the first one keeps the sequence of release 1.0
  std::mt19937_64 near_rng;
  std::normal_distribution<double> near_gauss{0.0, 1.0};

  // Bookkeeping for the test's checks
  int stale_dropped = 0;
  int late_received = 0;
  double last_phase_err = 0.0;
  double last_code_err = 0.0;
  double last_freq_err = 0.0;
  // Diagnostic: the signal correlates as if the code were exact
  bool ideal_code = false;

  // Band-limited shape (off: the ideal shapes of release 1.0)
  bool band_limited = false;
  double loss_db = 0.0;
  Ray ray;

  // Tap sets: the configuration port, the slot's latched offsets and set,
  // and one pending tap set command
  int cfg_std[kSetWords] = {0};
  int cfg_mp[kSetWords] = {0};
  int active[kSetWords] = {0};
  int tap_set = 0;
  bool have_tapset = false;
  TapSetCmd tapset{0, 0, 0};
  int tapset_late = 0;
  int tapset_applied = 0;
  int tapset_stale = 0;
  int64_t tapset_tick = -1;  // boundary of the last switch
};

std::vector<Channel> channels(64);

double true_phase(const Channel &ch, double tick) {
  double t = (tick - ch.start_tick) / kTickHz;
  double phase = ch.true_phase0 + ch.true_doppler0 * t + 0.5 * ch.true_doppler_rate * t * t;
  return phase;
}

double true_doppler(const Channel &ch, double tick) {
  return ch.true_doppler0 + ch.true_doppler_rate * (tick - ch.start_tick) / kTickHz;
}

// Code phase in chips: the chip rate carries the Doppler scaled by the band
double true_code(const Channel &ch, double tick) {
  double t = (tick - ch.start_tick) / kTickHz;
  double ratio = ch.chip_hz / ch.carrier_hz;
  return ch.true_code0 + ch.chip_hz * t + ratio * (ch.true_doppler0 * t + 0.5 * ch.true_doppler_rate * t * t);
}

double correlation(const Channel &ch, double offset) {
  if (ch.band_limited) return table_lookup(band_table(ch.is_e1), offset);
  double x = std::fabs(offset);
  if (ch.is_e1) {
    if (x <= 0.5) return 1.0 - 3.0 * x;
    if (x <= 1.0) return x - 1.0;
    return 0.0;
  }
  return x < 1.0 ? 1.0 - x : 0.0;
}

int wrap_sec(const Channel &ch, long long index) {
  return static_cast<int>(((index % ch.sec_len) + ch.sec_len) % ch.sec_len);
}

// A slew that takes the code across an epoch boundary moves the secondary
// index with it and makes no dump of its own
void apply_due(Channel &ch, int64_t epoch_len) {
  while (!ch.pending.empty() && ch.pending.front().apply_tick <= ch.tick) {
    const Command cmd = ch.pending.front();
    ch.pending.pop_front();
    if (cmd.gen != ch.gen) {
      ch.stale_dropped++;
      continue;
    }
    if (cmd.kind == 0) {
      ch.carr_rate = cmd.carr_rate;
      ch.code_rate = cmd.code_rate;
    } else {
      ch.carr_phase += cmd.carr_slew;
      ch.code_pos += cmd.code_slew;
      if (ch.code_pos < 0) {
        ch.code_pos += epoch_len;
        ch.sec_index = wrap_sec(ch, ch.sec_index - 1);
      } else if (ch.code_pos >= epoch_len) {
        ch.code_pos -= epoch_len;
        ch.sec_index = wrap_sec(ch, ch.sec_index + 1);
      }
      ch.sec_index = wrap_sec(ch, ch.sec_index + cmd.sec_slew);
    }
  }
}

// Ray amplitude and phase (cycles) at a tick
double ray_amplitude(const Channel &ch, double tick) {
  if (!ch.ray.on || tick < ch.ray.on_tick) return 0.0;
  if (ch.ray.ramp_ticks > 0.0 && tick < ch.ray.on_tick + ch.ray.ramp_ticks)
    return ch.ray.amp * (tick - ch.ray.on_tick) / ch.ray.ramp_ticks;
  return ch.ray.amp;
}

double ray_phase(const Channel &ch, double tick) {
  return ch.ray.phase + ch.ray.fade_hz * (tick - ch.ray.on_tick) / kTickHz;
}

// A pending tap set applies at the first epoch boundary at or after its tick
void apply_tapset(Channel &ch) {
  if (!ch.have_tapset || ch.tapset.apply_tick > ch.tick) return;
  ch.have_tapset = false;
  ch.tap_set = ch.tapset.set;
  const int *source = ch.tap_set ? ch.cfg_mp : ch.cfg_std;
  for (int k = 0; k < kSetWords; k++) ch.active[k] = source[k];
  ch.tapset_applied++;
  ch.tapset_tick = ch.tick;
}

void enqueue(Channel &ch, const Command &cmd) {
  if (cmd.apply_tick < ch.tick) ch.late_received++;
  auto pos = std::upper_bound(ch.pending.begin(), ch.pending.end(), cmd,
                              [](const Command &a, const Command &b) { return a.apply_tick < b.apply_tick; });
  ch.pending.insert(pos, cmd);
}

}  // namespace

extern "C" {

// Starts a channel at start_tick: the signal at doppler_hz (ramping by
// doppler_rate Hz/s), the NCO init_err_hz away from it, the code
// code_err_chips ahead of the replica, the carrier init_phase_deg ahead and
// the signal's secondary phase sec_offset chips ahead of the sequencer.
void trk_init(int chan, int is_e1, double cn0_dbhz, double loss_db, double doppler_hz, double doppler_rate,
              double init_err_hz, double code_err_chips, int init_phase_deg, int sec_offset, int seed,
              long long start_tick, int gen) {
  Channel &ch = channels[chan];
  int cfg_std[kSetWords], cfg_mp[kSetWords];
  std::copy(ch.cfg_std, ch.cfg_std + kSetWords, cfg_std);
  std::copy(ch.cfg_mp, ch.cfg_mp + kSetWords, cfg_mp);
  ch = Channel();
  std::copy(cfg_std, cfg_std + kSetWords, ch.cfg_std);
  std::copy(cfg_mp, cfg_mp + kSetWords, ch.cfg_mp);
  std::copy(cfg_std, cfg_std + kSetWords, ch.active);
  ch.loss_db = loss_db;
  trk_scint_clear(chan);
  ch.is_e1 = is_e1 != 0;
  ch.code_len = ch.is_e1 ? 4092 : 10230;
  ch.sec_len = ch.is_e1 ? 25 : 100;
  ch.carrier_hz = ch.is_e1 ? kE1CarrierHz : kE5aCarrierHz;
  ch.chip_hz = ch.is_e1 ? kE1ChipHz : kE5aChipHz;
  ch.gen = gen;
  ch.rng.seed(static_cast<uint64_t>(seed) * 7919u + static_cast<uint64_t>(chan));
  ch.near_rng.seed(static_cast<uint64_t>(seed) * 7919u + static_cast<uint64_t>(chan) + 0x5bd1e995u);
  double cn0 = std::pow(10.0, (cn0_dbhz - loss_db) / 10.0);
  ch.amplitude = std::sqrt(2.0 * kSampleSigma * kSampleSigma * cn0 / kTickHz);
  ch.start_tick = static_cast<double>(start_tick);
  ch.true_doppler0 = doppler_hz;
  ch.true_doppler_rate = doppler_rate;
  ch.true_phase0 = init_phase_deg / 360.0;
  ch.true_code0 = code_err_chips;
  // Random secondary code with good autocorrelation, as the real codes have:
  // every other rotation, and every complement, differs from it in at least
  // min_distance chips, so secondary sync is never ambiguous by chance
  ch.sec_code.resize(ch.sec_len);
  const int min_distance = ch.is_e1 ? 9 : 36;
  while (true) {
    for (int i = 0; i < ch.sec_len; i++) ch.sec_code[i] = static_cast<int>(ch.rng() & 1u);
    int worst = ch.sec_len;
    for (int r = 0; r < ch.sec_len; r++) {
      int diff = 0;
      for (int i = 0; i < ch.sec_len; i++) diff += ch.sec_code[i] != ch.sec_code[(i + r) % ch.sec_len];
      if (r != 0) worst = std::min(worst, diff);
      worst = std::min(worst, ch.sec_len - diff);
    }
    if (worst >= min_distance) break;
  }
  ch.true_sec0 = wrap_sec(ch, sec_offset);
  ch.sec_index = 0;

  double nco_doppler = doppler_hz + init_err_hz;
  ch.carr_rate = static_cast<int32_t>(std::llround(nco_doppler / kTickHz * kTwoPow32));
  double code_hz = ch.chip_hz * (1.0 + nco_doppler / ch.carrier_hz);
  ch.code_rate = static_cast<uint32_t>(std::llround(code_hz / kTickHz * kTwoPow32));
  ch.carr_phase = 0;
  ch.code_pos = 0;
  ch.tick = start_tick;
}

// Signal level relative to the start from at_s seconds after the start on,
// in dB. Calls must come in time order.
void trk_level(int chan, double at_s, double rel_db) {
  Channel &ch = channels[chan];
  ch.levels.emplace_back(ch.start_tick + at_s * kTickHz, std::pow(10.0, rel_db / 20.0));
}

// Diagnostic: correlate the signal as if the code error were zero, so the
// carrier sees no prompt loss from the DLL
void trk_ideal_code(int chan, int on) { channels[chan].ideal_code = on != 0; }

// Moves the code rate of a channel just started by chips_per_s away from the
// carrier's, as a host start or load with a wrong code rate would
void trk_code_rate_error(int chan, double chips_per_s) {
  Channel &ch = channels[chan];
  ch.code_rate = static_cast<uint32_t>(static_cast<int64_t>(ch.code_rate) +
                                       std::llround(chips_per_s / kTickHz * kTwoPow32));
}

void trk_rate(int chan, long long apply_tick, int gen, int carr_rate, int code_rate) {
  Command cmd{apply_tick, 0, gen, carr_rate, static_cast<uint32_t>(code_rate), 0, 0, 0};
  enqueue(channels[chan], cmd);
}

void trk_slew(int chan, long long apply_tick, int gen, int carr_slew, int code_slew, int sec_slew) {
  Command cmd{apply_tick, 1, gen, 0, 0, carr_slew, code_slew, sec_slew};
  enqueue(channels[chan], cmd);
}

}  // extern "C"

namespace {

// One epoch with the slot's latched offsets. out[0..17] the nine taps as
// I,Q pairs in dump order (VE, E, P, L, VL, data prompt, noise, NE, NL);
// out[18..19] first-half prompt; out[20] epoch end tick (low 32 bits);
// out[21] secondary chip; out[22] secondary index; out[23] carrier rate;
// out[24] code rate; out[25] tap set.
void run_epoch(Channel &ch, int chan, int *out) {
  const int64_t epoch_len = static_cast<int64_t>(ch.code_len) << 32;
  const int64_t half_len = epoch_len / 2;
  apply_tapset(ch);
  const int epoch_set = ch.tap_set;
  // Offsets in chips, positive toward late (negative offsets are early taps)
  double offsets[kPilotTaps];
  offsets[kVe] = ch.active[kSetVe] / 64.0;
  offsets[kE] = ch.active[kSetE] / 64.0;
  offsets[kP] = 0.0;
  offsets[kL] = ch.active[kSetL] / 64.0;
  offsets[kVl] = ch.active[kSetVl] / 64.0;
  offsets[kNe] = ch.active[kSetNe] / 64.0;
  offsets[kNl] = ch.active[kSetNl] / 64.0;
  const int64_t step_ticks = std::max<int64_t>(1, static_cast<int64_t>(ch.code_len) * 24 / kSubSteps / 10);
  double sig_i[kPilotTaps] = {0}, sig_q[kPilotTaps] = {0};
  double half_i = 0.0, half_q = 0.0;
  double half_ticks = 0.0;
  double ticks_total = 0.0;
  double phase_sum_i = 0.0, phase_sum_q = 0.0, code_err_sum = 0.0;
  int32_t last_carr_rate = ch.carr_rate;
  uint32_t last_code_rate = ch.code_rate;

  // Walk the epoch in pieces bounded by sub-steps, command ticks and the
  // half-epoch boundary of the first-half prompt
  while (true) {
    apply_due(ch, epoch_len);
    bool first_half = ch.code_pos < half_len;
    int64_t target = first_half ? half_len : epoch_len;
    int64_t ticks_left = (target - ch.code_pos + ch.code_rate - 1) / ch.code_rate;
    int64_t span = std::min(ticks_left, step_ticks);
    if (!ch.pending.empty() && ch.pending.front().apply_tick < ch.tick + span)
      span = ch.pending.front().apply_tick - ch.tick;
    if (span <= 0) span = 1;
    double mid = ch.tick + 0.5 * span;
    double nco_phase = (ch.carr_phase + 0.5 * span * static_cast<double>(ch.carr_rate)) / kTwoPow32;
    double nco_code = (ch.code_pos + 0.5 * span * static_cast<double>(ch.code_rate)) / kTwoPow32;
    double truth_code = std::fmod(true_code(ch, mid), static_cast<double>(ch.code_len));
    if (truth_code < 0.0) truth_code += ch.code_len;
    double code_err = truth_code - nco_code;
    if (code_err > ch.code_len / 2.0) code_err -= ch.code_len;
    if (code_err < -ch.code_len / 2.0) code_err += ch.code_len;
    double phase_err = true_phase(ch, mid) + trk_extra_phase(chan, mid) - nco_phase;
    double gain = trk_extra_gain(chan, mid);
    for (const auto &level : ch.levels)
      if (mid >= level.first) gain = level.second * trk_extra_gain(chan, mid);
    long long true_epoch = static_cast<long long>(std::floor(true_code(ch, mid) / ch.code_len));
    int true_sec = wrap_sec(ch, true_epoch + ch.true_sec0);
    double amp = ch.amplitude * gain * kMixGain * span * (ch.sec_code[true_sec] ? -1.0 : 1.0);
    double signal_code_err = ch.ideal_code ? 0.0 : code_err;
    double c = std::cos(2.0 * M_PI * phase_err), s = std::sin(2.0 * M_PI * phase_err);
    // The ray shares the direct path's secondary chip, which is off by its
    // delay for a fraction of a chip at each primary epoch boundary
    double ray_amp = ray_amplitude(ch, mid);
    double ray_c = 0.0, ray_s = 0.0;
    if (ray_amp != 0.0) {
      double ray_angle = 2.0 * M_PI * (phase_err + ray_phase(ch, mid));
      ray_c = ray_amp * std::cos(ray_angle);
      ray_s = ray_amp * std::sin(ray_angle);
    }
    for (int t = 0; t < kPilotTaps; t++) {
      double x = signal_code_err + offsets[t];
      double r = correlation(ch, x);
      sig_i[t] += amp * r * c;
      sig_q[t] += amp * r * s;
      if (ray_amp != 0.0) {
        double rr = correlation(ch, x - ch.ray.delay);
        sig_i[t] += amp * rr * ray_c;
        sig_q[t] += amp * rr * ray_s;
      }
    }
    if (first_half) {
      double r = correlation(ch, signal_code_err);
      half_i += amp * r * c;
      half_q += amp * r * s;
      if (ray_amp != 0.0) {
        double rr = correlation(ch, signal_code_err - ch.ray.delay);
        half_i += amp * rr * ray_c;
        half_q += amp * rr * ray_s;
      }
      half_ticks += span;
    }
    phase_sum_i += c * span;
    phase_sum_q += s * span;
    code_err_sum += code_err * span;
    ticks_total += span;
    last_carr_rate = ch.carr_rate;
    last_code_rate = ch.code_rate;
    ch.carr_phase += static_cast<int64_t>(ch.carr_rate) * span;
    ch.code_pos += static_cast<int64_t>(ch.code_rate) * span;
    ch.tick += span;
    if (ch.code_pos >= epoch_len) {
      ch.code_pos -= epoch_len;
      break;
    }
  }

  // Correlated tap noise: covariance from the code correlation of the
  // offsets
  double sigma = kSampleSigma * kMixGain * std::sqrt(ticks_total);
  double cov[kPilotTaps][kPilotTaps], chol[kPilotTaps][kPilotTaps] = {{0}};
  for (int a = 0; a < kPilotTaps; a++)
    for (int b = 0; b < kPilotTaps; b++) cov[a][b] = correlation(ch, offsets[a] - offsets[b]);
  for (int a = 0; a < kPilotTaps; a++) {
    for (int b = 0; b <= a; b++) {
      double sum = cov[a][b];
      for (int k = 0; k < b; k++) sum -= chol[a][k] * chol[b][k];
      chol[a][b] = (a == b) ? std::sqrt(std::max(sum, 1e-12)) : sum / chol[b][b];
    }
  }
  double white_i[kPilotTaps], white_q[kPilotTaps], noise_i[kPilotTaps] = {0}, noise_q[kPilotTaps] = {0};
  for (int a = 0; a < kNe; a++) {
    white_i[a] = ch.gauss(ch.rng);
    white_q[a] = ch.gauss(ch.rng);
  }
  auto clamp24 = [](double v) {
    double limit = 8388607.0;
    return static_cast<int>(std::llround(std::max(-limit, std::min(limit, v))));
  };

  // Data prompt and noise tap carry noise alone
  out[10] = clamp24(sigma * ch.gauss(ch.rng));
  out[11] = clamp24(sigma * ch.gauss(ch.rng));
  out[12] = clamp24(sigma * ch.gauss(ch.rng));
  out[13] = clamp24(sigma * ch.gauss(ch.rng));
  double half_white_i = ch.gauss(ch.rng);
  double half_white_q = ch.gauss(ch.rng);
  for (int a = kNe; a < kPilotTaps; a++) {
    white_i[a] = ch.near_gauss(ch.near_rng);
    white_q[a] = ch.near_gauss(ch.near_rng);
  }
  for (int a = 0; a < kPilotTaps; a++)
    for (int k = 0; k <= a; k++) {
      noise_i[a] += chol[a][k] * white_i[k];
      noise_q[a] += chol[a][k] * white_q[k];
    }
  for (int t = 0; t < 5; t++) {
    out[2 * t] = clamp24(sig_i[t] + sigma * noise_i[t]);
    out[2 * t + 1] = clamp24(sig_q[t] + sigma * noise_q[t]);
  }
  out[14] = clamp24(sig_i[kNe] + sigma * noise_i[kNe]);
  out[15] = clamp24(sig_q[kNe] + sigma * noise_q[kNe]);
  out[16] = clamp24(sig_i[kNl] + sigma * noise_i[kNl]);
  out[17] = clamp24(sig_q[kNl] + sigma * noise_q[kNl]);

  // The half prompt's noise is the part of the prompt's noise from its own
  // ticks: share f of it and add the independent rest
  double share = half_ticks / ticks_total;
  double rest = sigma * std::sqrt(std::max(0.0, share - share * share));
  out[18] = clamp24(half_i + share * sigma * noise_i[kP] + rest * half_white_i);
  out[19] = clamp24(half_q + share * sigma * noise_q[kP] + rest * half_white_q);
  out[20] = static_cast<int>(static_cast<uint32_t>(ch.tick));
  out[21] = ch.sec_code[ch.sec_index];
  out[22] = ch.sec_index;
  out[23] = last_carr_rate;
  out[24] = static_cast<int>(last_code_rate);
  out[25] = epoch_set;
  ch.last_phase_err = std::atan2(phase_sum_q, phase_sum_i) / (2.0 * M_PI);
  ch.last_code_err = code_err_sum / ticks_total;
  ch.last_freq_err = true_doppler(ch, ch.tick) - ch.carr_rate * kTickHz / kTwoPow32;
  ch.sec_index = (ch.sec_index + 1) % ch.sec_len;
}

}  // namespace

extern "C" {

// One epoch with the slot's own tap set, in the layout of run_epoch
void trk_epoch_taps(int chan, int *out) { run_epoch(channels[chan], chan, out); }

// One epoch with the taps of release 1.0 given directly in sixteenths of a
// chip (positive early): out[0..13] VE, E, P, L, VL, data prompt, noise as
// I,Q pairs; out[14..15] first-half prompt; out[16] epoch end tick (low 32
// bits); out[17] secondary chip; out[18] secondary index; out[19] carrier
// rate; out[20] code rate.
void trk_epoch(int chan, int off_ve, int off_e, int off_l, int off_vl, int *out) {
  Channel &ch = channels[chan];
  int words[26];
  ch.have_tapset = false;
  ch.active[kSetVe] = -4 * off_ve;
  ch.active[kSetE] = -4 * off_e;
  ch.active[kSetL] = -4 * off_l;
  ch.active[kSetVl] = -4 * off_vl;
  ch.active[kSetNe] = 0;
  ch.active[kSetNl] = 0;
  run_epoch(ch, chan, words);
  for (int k = 0; k < 14; k++) out[k] = words[k];
  for (int k = 0; k < 7; k++) out[14 + k] = words[18 + k];
}

// Tap sets on the slot's configuration port, in sixty-fourths of a chip in
// the order VE, E, NE, NL, L, VL. A running slot takes them only when a tap
// set command applies, and a start or load takes the standard set.
void trk_taps(int chan, const int *std_set, const int *mp_set) {
  Channel &ch = channels[chan];
  for (int k = 0; k < kSetWords; k++) {
    ch.cfg_std[k] = std_set[k];
    ch.cfg_mp[k] = mp_set[k];
  }
}

// A tap set command; a second one replaces a pending one. The model's tick
// is the boundary of the last epoch it computed, which the engine has
// already passed, so a pending command due there is applied first.
void trk_tapset(int chan, long long apply_tick, int gen, int set) {
  Channel &ch = channels[chan];
  if (gen != ch.gen) {
    ch.tapset_stale++;
    return;
  }
  apply_tapset(ch);
  if (apply_tick < ch.tick) ch.tapset_late++;
  ch.tapset = TapSetCmd{apply_tick, gen, set};
  ch.have_tapset = true;
}

// Noise generator restarted from a seed, so two channels can share noise
void trk_reseed(int chan, int seed) {
  channels[chan].rng.seed(static_cast<uint64_t>(seed) * 104729u + 17u);
  channels[chan].near_rng.seed(static_cast<uint64_t>(seed) * 104729u + 0x5bd1e995u);
}

// Code rate word of the signal at the channel's tick
int trk_true_code_word(int chan) {
  const Channel &ch = channels[chan];
  double code_hz = ch.chip_hz * (1.0 + true_doppler(ch, static_cast<double>(ch.tick)) / ch.carrier_hz);
  return static_cast<int>(static_cast<uint32_t>(std::llround(code_hz / kTickHz * kTwoPow32)));
}

// Latched offset of the slot, index in the order VE, E, NE, NL, L, VL
int trk_active_offset(int chan, int index) { return channels[chan].active[index]; }

int trk_tap_set(int chan) { return channels[chan].tap_set; }
int trk_tapset_late(int chan) { return channels[chan].tapset_late; }
int trk_tapset_applied(int chan) { return channels[chan].tapset_applied; }
int trk_tapset_stale(int chan) { return channels[chan].tapset_stale; }
long long trk_tapset_tick(int chan) { return channels[chan].tapset_tick; }

// Band-limited correlation (16 MHz E1, 20 MHz E5a) on every tap of a
// channel just started; the C/N0 loss then follows from the band instead of
// the loss given at the start
void trk_band_limited(int chan, int on) {
  Channel &ch = channels[chan];
  if (on && !ch.band_limited) {
    double table_loss = -10.0 * std::log10(band_table(ch.is_e1).peak);
    ch.amplitude *= std::sqrt(std::pow(10.0, (ch.loss_db - table_loss) / 10.0));
  }
  ch.band_limited = on != 0;
}

double trk_band_loss_db(int is_e1) { return -10.0 * std::log10(band_table(is_e1 != 0).peak); }

double trk_table(int is_e1, double x) { return table_lookup(band_table(is_e1 != 0), x); }

// One reflected ray, from at_s seconds after the start, grown over ramp_s
void trk_ray(int chan, double delay_chips, double amp_ratio, double phase_deg, double fade_hz, double at_s,
             double ramp_s) {
  Channel &ch = channels[chan];
  ch.ray.on = amp_ratio != 0.0;
  ch.ray.delay = delay_chips;
  ch.ray.amp = amp_ratio;
  ch.ray.phase = phase_deg / 360.0;
  ch.ray.fade_hz = fade_hz;
  ch.ray.on_tick = ch.start_tick + at_s * kTickHz;
  ch.ray.ramp_ticks = ramp_s * kTickHz;
}

// Truth errors of the last epoch: carrier phase averaged over the epoch in
// cycles (wrapped to half a cycle), code in chips, frequency in Hz
double trk_phase_err(int chan) { return channels[chan].last_phase_err; }
double trk_code_err(int chan) { return channels[chan].last_code_err; }
double trk_freq_err(int chan) { return channels[chan].last_freq_err; }

// Carrier phase of the signal less the NCO's at the current tick, in cycles,
// not wrapped, so a slip shows as a step of a whole cycle
double trk_phase_unwrapped(int chan) {
  const Channel &ch = channels[chan];
  return true_phase(ch, static_cast<double>(ch.tick)) + trk_extra_phase(chan, static_cast<double>(ch.tick)) -
         static_cast<double>(ch.carr_phase) / kTwoPow32;
}

// Secondary chips by which the sequencer must move forward to match the signal
int trk_sec_offset(int chan) {
  const Channel &ch = channels[chan];
  double replica = static_cast<double>(ch.code_pos) / kTwoPow32;
  long long true_epoch = std::llround((true_code(ch, static_cast<double>(ch.tick)) - replica) / ch.code_len);
  return wrap_sec(ch, true_epoch + ch.true_sec0 - ch.sec_index);
}

long long trk_tick(int chan) { return channels[chan].tick; }
int trk_stale_dropped(int chan) { return channels[chan].stale_dropped; }
int trk_late_received(int chan) { return channels[chan].late_received; }
}
