#pragma once

#include <cstdint>
#include <random>

#include "drn_corr_model.h"

namespace drn {

// correlator dumps of one channel drawn from the signal and replica state, without samples
class DumpGen {
 public:
  static constexpr double SAMPLE_RATE = 61.38e6;
  static constexpr double CHIP_RATE = 10.23e6;
  static constexpr double CARRIER_HZ = 1207.14e6;
  static constexpr int CODE_LENGTH = 10230;

  explicit DumpGen(uint32_t seed = 1) : rng_(seed) {}

  // signal, times in seconds from the first integration
  double cn0_dbhz = 45.0;
  double doppler_hz = 0.0;
  double rate_hz_s = 0.0;
  double jerk_hz_s2 = 0.0;
  double carrier_phase_cycles = 0.0;
  double code_offset_chips = 0.0;
  bool data = true;
  bool noise = true;

  // front end: quantizer gain in noise standard deviations, and the blanked fraction
  double gain = 2.0;
  double blank_duty = 0.0;
  // power of the kept samples against thermal noise alone, above 1 when pulse energy is left after blanking
  double noise_power = 1.0;

  // replica, set before the first dump from the start word
  int channel = 0;
  int gen = 1;
  int spacing = 3;
  uint32_t if_word = 0;
  void start(const MboxWord &word, uint64_t first_epoch);
  // an update word written after dump j takes effect at the epoch that ends integration j + 1
  void apply(const MboxWord &word);

  CorrDump next();

  // steps of the signal at the end of the last dump, carrier phase and code kept continuous by a frequency step
  void step_frequency(double hz);
  void step_phase(double cycles) { carrier_phase_cycles += cycles; }

  // truth at the middle of the last integration
  double phase_error_cycles = 0.0;
  double frequency_error_hz = 0.0;
  double code_error_chips = 0.0;
  int symbol = 1;
  uint64_t count = 0;

 private:
  double signal_phase(double t) const;
  double signal_frequency(double t) const;
  double signal_code(double t) const;

  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};

  uint32_t carrier_word_ = 0;
  uint32_t code_word_ = 0;
  bool pending_ = false;
  uint32_t pending_carrier_ = 0;
  uint32_t pending_code_ = 0;
  bool staged_ = false;
  uint32_t staged_carrier_ = 0;
  uint32_t staged_code_ = 0;
  __int128 carrier_fixed_ = 0;
  __int128 code_fixed_ = 0;
  uint64_t first_ = 0;
  uint32_t epoch_ = 0;
};

}  // namespace drn
