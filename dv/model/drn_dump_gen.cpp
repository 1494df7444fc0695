#include "drn_dump_gen.h"

#include <algorithm>
#include <cmath>

namespace drn {

namespace {

constexpr double TWO_32 = 4294967296.0;
constexpr int BLOCKS = 32;

// mean gain and power of the 16-entry oscillator table against a uniform phase
constexpr double LO_GAIN = 7.095;
constexpr double LO_POWER = 51.0;

double triangle(double chips) { return std::max(0.0, 1.0 - std::fabs(chips)); }

double sinc(double x) { return std::fabs(x) < 1e-9 ? 1.0 : std::sin(x) / x; }

int32_t clamp24(double value) {
  double r = std::nearbyint(value);
  return int32_t(std::min(8388607.0, std::max(-8388608.0, r)));
}

}  // namespace

double DumpGen::signal_phase(double t) const {
  return carrier_phase_cycles + doppler_hz * t + rate_hz_s * t * t / 2 + jerk_hz_s2 * t * t * t / 6;
}

double DumpGen::signal_frequency(double t) const { return doppler_hz + rate_hz_s * t + jerk_hz_s2 * t * t / 2; }

double DumpGen::signal_code(double t) const {
  double cycles = doppler_hz * t + rate_hz_s * t * t / 2 + jerk_hz_s2 * t * t * t / 6;
  return code_offset_chips + CHIP_RATE * t + CHIP_RATE / CARRIER_HZ * cycles;
}

void DumpGen::start(const MboxWord &word, uint64_t first_epoch) {
  carrier_word_ = word.carrier_word;
  code_word_ = word.code_word;
  pending_ = false;
  staged_ = false;
  carrier_fixed_ = 0;
  code_fixed_ = 0;
  first_ = first_epoch;
  count = first_epoch;
  epoch_ = 0;
  channel = word.channel;
  gen = word.gen;
  spacing = word.spacing ? word.spacing : 1;
}

void DumpGen::step_frequency(double hz) {
  double t = double(count - first_) / SAMPLE_RATE;
  doppler_hz += hz;
  carrier_phase_cycles -= hz * t;
  code_offset_chips -= CHIP_RATE / CARRIER_HZ * hz * t;
}

void DumpGen::apply(const MboxWord &word) {
  if (word.op != MBOX_UPDATE) return;
  staged_ = true;
  staged_carrier_ = word.carrier_word;
  staged_code_ = word.code_word;
}

CorrDump DumpGen::next() {
  if (pending_) {
    carrier_word_ = pending_carrier_;
    code_word_ = pending_code_;
    pending_ = false;
  }
  if (staged_) {
    pending_ = true;
    pending_carrier_ = staged_carrier_;
    pending_code_ = staged_code_;
    staged_ = false;
  }

  // integration length: the replica code runs one period
  __int128 period = (__int128)CODE_LENGTH << 32;
  __int128 remain = period - (code_fixed_ % period);
  uint64_t length = uint64_t((remain + code_word_ - 1) / code_word_);

  double t0 = double(count - first_) / SAMPLE_RATE;
  double replica_frequency = double(int32_t(carrier_word_ - if_word)) / TWO_32 * SAMPLE_RATE;
  double replica_phase0 = double(carrier_fixed_) / TWO_32;
  double replica_code0 = double(code_fixed_) / TWO_32;
  double chips_per_sample = double(code_word_) / TWO_32;

  double amplitude = std::sqrt(2.0 * std::pow(10.0, cn0_dbhz / 10.0) / SAMPLE_RATE) * gain * LO_GAIN;
  double sigma = std::sqrt((gain * gain + 1.0 / 12.0) * LO_POWER * noise_power);
  double keep = 1.0 - blank_duty;
  symbol = data && uniform_(rng_) < 0.5 ? -1 : 1;
  double d_chips = spacing / 6.0;

  // signal part, summed over short blocks
  double sum[2][3][2] = {};
  uint64_t half = length / 2;
  for (int h = 0; h < 2; h++) {
    uint64_t begin = h ? half : 0;
    uint64_t span = h ? length - half : half;
    for (int b = 0; b < BLOCKS; b++) {
      double n0 = begin + double(span) * b / BLOCKS;
      double nb = double(span) / BLOCKS;
      double nm = n0 + nb / 2;
      double t = t0 + nm / SAMPLE_RATE;
      double err = signal_phase(t) - (replica_phase0 + replica_frequency * nm / SAMPLE_RATE);
      double df = signal_frequency(t) - replica_frequency;
      double tau = signal_code(t) - (replica_code0 + chips_per_sample * nm);
      double scale = amplitude * symbol * nb * keep * sinc(M_PI * df * nb / SAMPLE_RATE);
      double taps[3] = {triangle(tau - d_chips), triangle(tau), triangle(tau + d_chips)};
      for (int k = 0; k < 3; k++) {
        sum[h][k][0] += scale * taps[k] * std::cos(2 * M_PI * err);
        sum[h][k][1] += scale * taps[k] * std::sin(2 * M_PI * err);
      }
    }
  }

  // truth at mid-integration
  double tm = t0 + length / 2.0 / SAMPLE_RATE;
  phase_error_cycles = signal_phase(tm) - (replica_phase0 + replica_frequency * length / 2.0 / SAMPLE_RATE);
  frequency_error_hz = signal_frequency(tm) - replica_frequency;
  code_error_chips = signal_code(tm) - (replica_code0 + chips_per_sample * length / 2.0);

  // noise: prompt halves independent, early and late correlated with the prompt
  CorrDump dump;
  dump.channel = channel;
  dump.gen = gen;
  double s1 = sigma * std::sqrt(keep * half);
  double s2 = sigma * std::sqrt(keep * (length - half));
  double total = sigma * std::sqrt(keep * length);
  double rho = std::max(0.0, 1.0 - d_chips);
  double rho_el = std::max(0.0, 1.0 - 2 * d_chips);
  double kappa = rho < 1.0 ? (rho_el - rho * rho) / (1.0 - rho * rho) : 0.0;
  double n[2][6] = {};
  if (noise) {
    for (int c = 0; c < 2; c++) {
      double p1 = normal_(rng_) * s1;
      double p2 = normal_(rng_) * s2;
      double p = (p1 + p2) / total;
      double u1 = normal_(rng_);
      double v = normal_(rng_);
      double u2 = kappa * u1 + std::sqrt(std::max(0.0, 1.0 - kappa * kappa)) * v;
      double w = std::sqrt(std::max(0.0, 1.0 - rho * rho));
      n[c][0] = (rho * p + w * u1) * total;
      n[c][1] = p1;
      n[c][2] = p2;
      n[c][3] = (rho * p + w * u2) * total;
      n[c][4] = normal_(rng_) * total;
    }
  }

  dump.ie = clamp24(sum[0][0][0] + sum[1][0][0] + n[0][0]);
  dump.qe = clamp24(sum[0][0][1] + sum[1][0][1] + n[1][0]);
  double ip1 = sum[0][1][0] + n[0][1];
  double qp1 = sum[0][1][1] + n[1][1];
  dump.ip_half = clamp24(ip1);
  dump.qp_half = clamp24(qp1);
  dump.ip = clamp24(ip1 + sum[1][1][0] + n[0][2]);
  dump.qp = clamp24(qp1 + sum[1][1][1] + n[1][2]);
  dump.il = clamp24(sum[0][2][0] + sum[1][2][0] + n[0][3]);
  dump.ql = clamp24(sum[0][2][1] + sum[1][2][1] + n[1][3]);
  dump.inoise = clamp24(n[0][4]);
  dump.qnoise = clamp24(n[1][4]);
  dump.blanked = int(std::min<double>(16383, std::nearbyint(blank_duty * length)));

  // advance the replica to the dump sample
  carrier_fixed_ += (__int128)int32_t(carrier_word_ - if_word) * length;
  code_fixed_ += (__int128)code_word_ * length;
  count += length;
  epoch_++;
  dump.epoch = epoch_;
  dump.epoch_count = count;
  return dump;
}

}  // namespace drn
