#include "drn_signal.h"

#include <cmath>

namespace drn {

namespace {

constexpr double TWO_PI = 6.283185307179586;

int quantize4(double value) {
  long code = std::lround(value);
  if (code > 7) code = 7;
  if (code < -8) code = -8;
  return int(code);
}

}  // namespace

double SignalSynth::amplitude(double cn0_dbhz) {
  // unit variance per component is N0 = 2 / fs, carrier power is A^2
  return std::sqrt(std::pow(10.0, cn0_dbhz / 10.0) * 2.0 / SAMPLE_RATE);
}

double SignalSynth::pulse_envelope(const PulsePair &pair, double t) {
  double sigma = pair.width_s / 2.3548;
  double a = (t - pair.time_s) / sigma;
  double b = (t - pair.time_s - pair.spacing_s) / sigma;
  return pair.amplitude * (std::exp(-0.5 * a * a) + std::exp(-0.5 * b * b));
}

double SignalSynth::carrier_cycles(const Satellite &sat, double t) {
  return sat.carrier_phase_cycles + sat.doppler_hz * t + sat.doppler_rate_hz_s * t * t / 2.0 +
         sat.doppler_jerk_hz_s2 * t * t * t / 6.0;
}

double SignalSynth::code_phase(const Satellite &sat, double t) {
  double phase = sat.code_phase_chips + CHIP_RATE * t;
  if (sat.code_doppler) phase += (carrier_cycles(sat, t) - sat.carrier_phase_cycles) * CHIP_RATE / CARRIER_HZ;
  return phase;
}

IqCode SignalSynth::next() {
  if (chips_.size() != satellites.size()) {
    chips_.clear();
    for (const auto &sat : satellites) chips_.push_back(code_chips(sat.code));
  }
  double t = double(index) / SAMPLE_RATE;
  double value_i = noise ? normal_(rng_) : 0.0;
  double value_q = noise ? normal_(rng_) : 0.0;

  for (size_t s = 0; s < satellites.size(); s++) {
    const Satellite &sat = satellites[s];
    const auto &chips = chips_[s];
    int length = sat.code.length;
    double phase = code_phase(sat, t);
    double periods = std::floor(phase / length);
    long chip = long(phase - periods * length);
    if (chip >= length) chip = length - 1;
    int sign = chips[size_t(chip)] ? -1 : 1;
    if (!sat.symbols.empty()) {
      long symbol = long(periods) % long(sat.symbols.size());
      if (symbol < 0) symbol += long(sat.symbols.size());
      if (sat.symbols[size_t(symbol)]) sign = -sign;
    }
    double angle = TWO_PI * (carrier_cycles(sat, t) + if_hz * t);
    double a = amplitude(sat.cn0_dbhz) * sign;
    value_i += a * std::cos(angle);
    value_q += a * std::sin(angle);
  }
  for (const auto &tone : tones) {
    double angle = TWO_PI * (tone.phase_cycles + (tone.frequency_hz + if_hz) * t);
    value_i += tone.amplitude * std::cos(angle);
    value_q += tone.amplitude * std::sin(angle);
  }
  for (const auto &pair : pulses) {
    if (t < pair.time_s - 5 * pair.width_s || t > pair.time_s + pair.spacing_s + 5 * pair.width_s) continue;
    double envelope = pulse_envelope(pair, t);
    double angle = TWO_PI * (pair.frequency_hz + if_hz) * t;
    value_i += envelope * std::cos(angle);
    value_q += envelope * std::sin(angle);
  }
  last_i = value_i;
  last_q = value_q;
  index++;
  return IqCode{quantize4(value_i * gain), quantize4(value_q * gain)};
}

}  // namespace drn
