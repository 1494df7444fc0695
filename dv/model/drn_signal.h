#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "drn_code.h"

namespace drn {

// one BPSK(10) satellite, times in seconds from sample 0
struct Satellite {
  CodeParams code;
  double cn0_dbhz = 45.0;
  double doppler_hz = 0.0;
  double doppler_rate_hz_s = 0.0;
  double doppler_jerk_hz_s2 = 0.0;
  double code_phase_chips = 0.0;
  double carrier_phase_cycles = 0.0;
  // one symbol per code period, 0 or 1, repeated when exhausted
  std::vector<uint8_t> symbols;
  bool code_doppler = true;
};

struct Tone {
  double frequency_hz = 0.0;
  double amplitude = 0.0;
  double phase_cycles = 0.0;
};

// dme-style pair: two gaussian pulses 12 us apart, 3.5 us half-amplitude width
struct PulsePair {
  double time_s = 0.0;
  double amplitude = 0.0;
  double frequency_hz = 0.0;
  double spacing_s = 12e-6;
  double width_s = 3.5e-6;
};

struct IqCode {
  int i = 0;
  int q = 0;
};

// complex baseband at the input's IF, noise of unit variance per component before the gain
class SignalSynth {
 public:
  static constexpr double SAMPLE_RATE = 61.38e6;
  static constexpr double CHIP_RATE = 10.23e6;
  static constexpr double CARRIER_HZ = 1207.14e6;

  explicit SignalSynth(uint32_t seed = 1) : rng_(seed) {}

  double if_hz = 0.0;
  bool noise = true;
  // quantizer step in noise standard deviations: code = round(x * gain), clamped to -8 .. 7
  double gain = 2.0;
  std::vector<Satellite> satellites;
  std::vector<Tone> tones;
  std::vector<PulsePair> pulses;

  // amplitude of a carrier of the given C/N0 against the unit noise
  static double amplitude(double cn0_dbhz);
  static double pulse_envelope(const PulsePair &pair, double t);

  // the next sample of the stream, starting at sample 0
  IqCode next();
  // the unquantized value of the last sample, for checks
  double last_i = 0.0;
  double last_q = 0.0;
  uint64_t index = 0;

  // code phase in chips and carrier phase in cycles at time t, for expected values
  static double code_phase(const Satellite &sat, double t);
  static double carrier_cycles(const Satellite &sat, double t);

 private:
  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  std::vector<std::vector<uint8_t>> chips_;
};

}  // namespace drn
