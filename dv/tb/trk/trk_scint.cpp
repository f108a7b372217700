// Scintillation and phase events for the dump-level signal model
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

namespace {

constexpr double kTickHz = 24.0e6;
constexpr double kStepTicks = 12000.0;  // 0.5 ms between samples of the series

using Complex = std::complex<double>;

struct PhaseEvent {
  double tick;
  double cycles;
  double span_ticks;
};

struct Scint {
  bool on = false;
  double start_tick = 0.0;
  std::vector<double> gain;   // amplitude, mean power one
  std::vector<double> phase;  // cycles, unwrapped
  double s4 = 0.0;
  double sigma_phi = 0.0;
  std::vector<PhaseEvent> events;
};

std::vector<Scint> scint(64);

void fft(std::vector<Complex> &data, bool inverse) {
  const size_t n = data.size();
  for (size_t i = 1, j = 0; i < n; i++) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    double angle = 2.0 * M_PI / static_cast<double>(len) * (inverse ? 1.0 : -1.0);
    Complex root(std::cos(angle), std::sin(angle));
    for (size_t i = 0; i < n; i += len) {
      Complex w(1.0, 0.0);
      for (size_t k = 0; k < len / 2; k++) {
        Complex a = data[i + k];
        Complex b = data[i + k + len / 2] * w;
        data[i + k] = a + b;
        data[i + k + len / 2] = a - b;
        w *= root;
      }
    }
  }
}

// Complex white noise shaped in frequency by sqrt(psd(f)), scaled to unit
// mean power over the series
std::vector<Complex> shaped(size_t n, double step_s, std::mt19937_64 &rng, double (*psd)(double, double),
                            double parameter) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  std::vector<Complex> data(n);
  for (size_t k = 0; k < n; k++) {
    double f = (k <= n / 2 ? static_cast<double>(k) : static_cast<double>(k) - static_cast<double>(n)) /
               (static_cast<double>(n) * step_s);
    data[k] = Complex(gauss(rng), gauss(rng)) * std::sqrt(psd(f, parameter));
  }
  data[0] = 0.0;
  fft(data, true);
  double power = 0.0;
  for (const auto &value : data) power += std::norm(value);
  double scale = 1.0 / std::sqrt(power / static_cast<double>(n));
  for (auto &value : data) value *= scale;
  return data;
}

// Diffractive part: Gaussian autocorrelation exp(-(t / tau)^2)
double gaussian_psd(double f, double tau) { return std::exp(-std::pow(M_PI * f * tau, 2.0)); }

// Refractive phase: power law of slope -2.6 above a 0.5 Hz corner
double power_law_psd(double f, double) { return std::pow(0.25 + f * f, -1.3); }

}  // namespace

extern "C" {

// Scintillation on a channel from at_s seconds after start_tick for seconds:
// a Rician field with the Rician factor that gives s4 and a Gaussian
// decorrelation time tau_s, times a power-law phase of rms sigma_phi radians.
// The field's own phase turns fast through its deep fades, as in strong
// scintillation.
void trk_scint(int chan, long long start_tick, double at_s, double seconds, double s4, double sigma_phi,
               double tau_s, int seed) {
  Scint &sc = scint[chan];
  sc.on = true;
  sc.start_tick = static_cast<double>(start_tick) + at_s * kTickHz;
  const double step_s = kStepTicks / kTickHz;
  size_t n = 1;
  while (static_cast<double>(n) * step_s < seconds + 1.0) n <<= 1;
  std::mt19937_64 rng(static_cast<uint64_t>(seed) * 104729u + static_cast<uint64_t>(chan) * 7u + 3u);

  double k_factor = s4 < 1.0 ? ((1.0 - s4 * s4) + std::sqrt(1.0 - s4 * s4)) / (s4 * s4) : 0.0;
  std::vector<Complex> field = shaped(n, step_s, rng, gaussian_psd, tau_s);
  std::vector<Complex> refractive = shaped(n, step_s, rng, power_law_psd, 0.0);
  double direct = std::sqrt(k_factor / (k_factor + 1.0));
  double scatter = std::sqrt(1.0 / (k_factor + 1.0));

  sc.gain.assign(n, 0.0);
  sc.phase.assign(n, 0.0);
  double last = 0.0;
  double unwrapped = 0.0;
  for (size_t k = 0; k < n; k++) {
    Complex z = direct + scatter * field[k];
    sc.gain[k] = std::abs(z);
    double angle = std::arg(z) / (2.0 * M_PI);
    double step = angle - last;
    step -= std::round(step);
    unwrapped = (k == 0) ? angle : unwrapped + step;
    last = angle;
    // the real part of the unit-power complex series has variance one half
    sc.phase[k] = unwrapped + sigma_phi * std::sqrt(2.0) * refractive[k].real() / (2.0 * M_PI);
  }

  // Realized indices over the run
  size_t used = std::min(n, static_cast<size_t>(seconds / step_s));
  double sum_i = 0.0, sum_ii = 0.0, sum_p = 0.0, sum_pp = 0.0;
  for (size_t k = 0; k < used; k++) {
    double intensity = sc.gain[k] * sc.gain[k];
    sum_i += intensity;
    sum_ii += intensity * intensity;
    double p = sc.phase[k] * 2.0 * M_PI;
    sum_p += p;
    sum_pp += p * p;
  }
  double mean_i = sum_i / used;
  double mean_p = sum_p / used;
  sc.s4 = std::sqrt(std::max(0.0, sum_ii / used / (mean_i * mean_i) - 1.0));
  sc.sigma_phi = std::sqrt(std::max(0.0, sum_pp / used - mean_p * mean_p));
}

// A carrier phase change of the signal by cycles, spread linearly over
// span_s seconds (a step when zero), at_s seconds after start_tick
void trk_phase_event(int chan, long long start_tick, double at_s, double cycles, double span_s) {
  scint[chan].events.push_back({static_cast<double>(start_tick) + at_s * kTickHz, cycles, span_s * kTickHz});
}

void trk_scint_clear(int chan) { scint[chan] = Scint(); }

double trk_scint_s4(int chan) { return scint[chan].s4; }
double trk_scint_sigma_phi(int chan) { return scint[chan].sigma_phi; }

// Signal phase added to the ramp, in cycles, and the amplitude gain
double trk_extra_phase(int chan, double tick) {
  const Scint &sc = scint[chan];
  double phase = 0.0;
  for (const auto &event : sc.events) {
    if (tick <= event.tick) continue;
    double done = event.span_ticks > 0.0 ? std::min(1.0, (tick - event.tick) / event.span_ticks) : 1.0;
    phase += event.cycles * done;
  }
  if (sc.on && tick > sc.start_tick) {
    double at = (tick - sc.start_tick) / kStepTicks;
    size_t index = static_cast<size_t>(at);
    if (index + 1 < sc.phase.size()) {
      double frac = at - static_cast<double>(index);
      phase += sc.phase[index] + frac * (sc.phase[index + 1] - sc.phase[index]) - sc.phase[0];
    } else {
      phase += sc.phase.back() - sc.phase[0];
    }
  }
  return phase;
}

double trk_extra_gain(int chan, double tick) {
  const Scint &sc = scint[chan];
  if (!sc.on || tick <= sc.start_tick) return 1.0;
  double at = (tick - sc.start_tick) / kStepTicks;
  size_t index = static_cast<size_t>(at);
  if (index + 1 >= sc.gain.size()) return sc.gain.back();
  double frac = at - static_cast<double>(index);
  return sc.gain[index] + frac * (sc.gain[index + 1] - sc.gain[index]);
}
}
