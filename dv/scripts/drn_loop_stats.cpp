#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "drn_dump_gen.h"
#include "drn_fe_model.h"
#include "drn_signal.h"
#include "drn_trk_model.h"

using namespace drn;

namespace {

constexpr int SAMPLES_PER_MS = 61380;

// dme pairs at 150 kHz from the carrier, clipped by the 4-bit converter as in the top-level pulse test
constexpr double PULSE_AMPLITUDE = 12.0;
constexpr double PULSE_OFFSET_HZ = 150e3;
// a pair is about 7 us above half amplitude, so the duty sets a mean pair rate of duty / 7 us
constexpr double PAIR_DUTY_S = 7e-6;

// noise and pulses through the front-end model's blanker at its reset values; each millisecond gives the blanked
// fraction and the power of the kept samples against noise alone, which the dump generator applies to its dump
class PulsedFrontEnd {
 public:
  PulsedFrontEnd(double duty, uint32_t seed) : synth_(seed + 1000), rng_(seed + 2000) {
    synth_.gain = 2.0;
    fe_.config.clean_enable = true;
    fe_.config.blank_enable = true;
    rate_ = duty / PAIR_DUTY_S;
    next_pair_ = arrival();

    // settle dc removal and the estimate, then take the noise power of the output without pulses
    for (int k = 0; k < 4 * SAMPLES_PER_MS; k++) {
      IqCode x = synth_.next();
      fe_.process(x.i, x.q);
    }
    double power = 0.0;
    for (int k = 0; k < 4 * SAMPLES_PER_MS; k++) {
      IqCode x = synth_.next();
      FeSampleOut y = fe_.process(x.i, x.q);
      power += y.i * y.i + y.q * y.q;
    }
    reference_ = power / (4.0 * SAMPLES_PER_MS);
    synth_.index = 0;
  }

  // one millisecond of samples with pulses
  void next_ms(double &blanked_fraction, double &noise_power) {
    double t0 = double(synth_.index) / SignalSynth::SAMPLE_RATE;
    double t1 = t0 + 1e-3;
    auto &pulses = synth_.pulses;
    while (!pulses.empty() && pulses.front().time_s + 50e-6 < t0) pulses.erase(pulses.begin());
    while (next_pair_ < t1) {
      PulsePair pair;
      pair.time_s = next_pair_;
      pair.amplitude = PULSE_AMPLITUDE;
      pair.frequency_hz = PULSE_OFFSET_HZ;
      synth_.pulses.push_back(pair);
      next_pair_ += arrival();
      pairs++;
    }
    int blanked = 0;
    double power = 0.0;
    for (int k = 0; k < SAMPLES_PER_MS; k++) {
      IqCode x = synth_.next();
      FeSampleOut y = fe_.process(x.i, x.q);
      blanked += y.blank;
      power += y.i * y.i + y.q * y.q;
    }
    int kept = SAMPLES_PER_MS - blanked;
    blanked_fraction = double(blanked) / SAMPLES_PER_MS;
    noise_power = kept > 0 ? power / kept / reference_ : 1.0;
    blanked_total += blanked;
    samples_total += SAMPLES_PER_MS;
  }

  long pairs = 0;
  long blanked_total = 0;
  long samples_total = 0;

 private:
  double arrival() { return -std::log(1.0 - uniform_(rng_)) / rate_; }

  SignalSynth synth_;
  FeModel fe_;
  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
  double rate_ = 0.0;
  double next_pair_ = 0.0;
  double reference_ = 1.0;
};

struct Case {
  double cn0 = 45.0;
  // seconds at the test level; with settle above 0 the channel first pulls in at 45 dB-Hz or more for settle
  // seconds, and the jitter is measured after a further second at the test level
  double seconds = 10.0;
  double settle = 0.0;
  double pulse_duty = 0.0;
  double freq_error = 0.0;
  double code_error = 0.0;
  uint32_t seed = 1;
};

struct Run {
  int updates = 0;
  int lock_at = -1;
  int locked_updates = 0;
  int lost_at = -1;
  bool lost = false;
  double sum = 0.0;
  double sum2 = 0.0;
  int samples = 0;
  int slips = 0;
  double blanked = 0.0;
  double noise_power = 0.0;
  int pulsed_ms = 0;
  long pairs = 0;
};

// one channel from a host start, the loop closed through the dump generator
Run run(const Case &c) {
  TrkModel model(1);
  DumpGen gen(c.seed);
  gen.cn0_dbhz = c.settle > 0 ? std::max(c.cn0, 45.0) : c.cn0;
  gen.doppler_hz = 1234.5;
  gen.carrier_phase_cycles = 0.3;
  gen.code_offset_chips = c.code_error;
  std::unique_ptr<PulsedFrontEnd> front;
  if (c.pulse_duty > 0) front = std::make_unique<PulsedFrontEnd>(c.pulse_duty, c.seed);

  ChanCommand cmd;
  cmd.op = 1;
  cmd.channel = 0;
  cmd.prn = 1;
  cmd.spacing = 3;
  double start_hz = gen.doppler_hz + c.freq_error;
  cmd.carrier_word = uint32_t(int32_t(std::lround(start_hz / DumpGen::SAMPLE_RATE * 4294967296.0)));
  cmd.code_word = uint32_t(model.regs.code_nominal + trk::rnd(int64_t(int32_t(cmd.carrier_word)) * 35545, 22));
  cmd.start_count = 1000;
  MboxWord word = model.start(cmd);
  gen.start(word, cmd.start_count + 61380);

  Run result;
  int skip = int(c.settle * 1000);
  int hold = skip > 0 ? 1000 : 0;
  int total = skip + int(c.seconds * 1000);
  long reference = 0;
  bool have_reference = false;
  for (int k = 0; k < total; k++) {
    bool at_level = k >= skip;
    if (k == skip) gen.cn0_dbhz = c.cn0;
    if (front && at_level) {
      double blanked = 0.0;
      double power = 1.0;
      front->next_ms(blanked, power);
      gen.blank_duty = blanked;
      gen.noise_power = power;
      result.blanked += blanked;
      result.noise_power += power;
      result.pulsed_ms++;
    }

    CorrDump dump = gen.next();
    SymbolOut symbol;
    bool loss = false;
    model.update(dump, word, symbol, loss);
    result.updates++;
    if (loss) {
      result.lost = true;
      result.lost_at = k;
      break;
    }
    gen.apply(word);
    if (model.channel(0).phase_lock) {
      if (result.lock_at < 0) result.lock_at = k;
      result.locked_updates++;
    }
    if (!at_level) continue;

    // slips count from the first update at the test level, against the branch the loop held when it got there
    double error = gen.phase_error_cycles;
    long branch = std::lround(error * 2.0);
    if (!have_reference) {
      reference = branch;
      have_reference = true;
    }
    if (branch != reference) {
      result.slips += int(std::labs(branch - reference));
      reference = branch;
    }

    // costas error, half-cycle ambiguity removed against the branch
    if (k < skip + hold) continue;
    double residual = error - branch / 2.0;
    result.sum += residual;
    result.sum2 += residual * residual;
    result.samples++;
  }
  if (front) result.pairs = front->pairs;
  return result;
}

// a handover start with the errors of one acquisition record, optionally with a constant doppler rate
struct Pullin {
  double freq_error = 0.0;
  double code_error = 0.0;
  double rate = 0.0;
  int lock_at = -1;
  int slips = 0;
  int drops = 0;
  int first_drop = -1;
  int bad_declares = 0;
  int bad_locked = 0;
  int first_bad = -1;
  double worst_locked = 0.0;
  bool lost = false;
  int lost_at = -1;
  int fll_off_at = -1;
};

// start error in chips (positive when the replica leads) and frequency error in hertz (record minus signal) of the
// detected searches of the acquisition statistic
struct StartError {
  double chips = 0.0;
  double hz = 0.0;
};

std::vector<StartError> load_starts(const char *path) {
  std::vector<StartError> starts;
  FILE *file = std::fopen(path, "r");
  if (!file) return starts;
  StartError s;
  while (std::fscanf(file, "%lf %lf", &s.chips, &s.hz) == 2) starts.push_back(s);
  std::fclose(file);
  return starts;
}

Pullin run_handover(double cn0, double rate, double seconds, uint32_t seed, const std::vector<StartError> &starts) {
  std::mt19937_64 rng(uint64_t(seed) * 7919 + 17);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::uniform_int_distribution<size_t> pick(0, starts.size() - 1);
  const StartError &start = starts[pick(rng)];
  Pullin p;
  p.freq_error = start.hz;
  p.code_error = start.chips;
  p.rate = uniform(rng) < 0.5 ? -rate : rate;

  TrkModel model(1);
  DumpGen gen(seed);
  gen.cn0_dbhz = cn0;
  gen.doppler_hz = -4000.0 + 8000.0 * uniform(rng);
  gen.rate_hz_s = p.rate;
  gen.carrier_phase_cycles = uniform(rng);
  gen.code_offset_chips = -p.code_error;

  // the loop state of a handover start is that of a host start with the same words
  ChanCommand cmd;
  cmd.op = 1;
  cmd.channel = 0;
  cmd.prn = 1;
  cmd.spacing = model.regs.ho_spacing;
  double start_hz = gen.doppler_hz + p.freq_error;
  cmd.carrier_word = uint32_t(int32_t(std::lround(start_hz / DumpGen::SAMPLE_RATE * 4294967296.0)));
  cmd.code_word = uint32_t(model.regs.code_nominal + trk::rnd(int64_t(int32_t(cmd.carrier_word)) * 35545, 22));
  cmd.start_count = 1000;
  MboxWord word = model.start(cmd);
  gen.start(word, cmd.start_count + 61380);

  bool locked = false;
  long reference = 0;
  int total = int(seconds * 1000);
  for (int k = 0; k < total; k++) {
    CorrDump dump = gen.next();
    SymbolOut symbol;
    bool loss = false;
    model.update(dump, word, symbol, loss);
    if (loss) {
      p.lost = true;
      p.lost_at = k;
      break;
    }
    gen.apply(word);

    double error = gen.phase_error_cycles;
    long branch = std::lround(error * 2.0);
    double residual = std::fabs(error - branch / 2.0);
    bool now = model.channel(0).phase_lock;
    if (now && !locked) {
      if (p.lock_at < 0) {
        p.lock_at = k;
        reference = branch;
      }
      if (residual > 0.125) p.bad_declares++;
    }
    if (!now && locked) {
      p.drops++;
      if (p.first_drop < 0) p.first_drop = k;
    }
    if (now) {
      p.worst_locked = std::max(p.worst_locked, residual);
      if (residual > 0.125) {
        p.bad_locked++;
        if (p.first_bad < 0) p.first_bad = k;
      }
    }

    // slips count from the first declared lock, against the branch the loop held then
    if (p.lock_at >= 0 && branch != reference) {
      p.slips += int(std::labs(branch - reference));
      reference = branch;
    }
    locked = now;
  }
  return p;
}

double rms(const Run &r) {
  if (r.samples == 0) return NAN;
  double mean = r.sum / r.samples;
  return std::sqrt(std::max(0.0, r.sum2 / r.samples - mean * mean));
}

}  // namespace

int main(int argc, char **argv) {
  std::string mode = argc > 1 ? argv[1] : "";
  Case c;
  if (mode == "jitter" && argc >= 4) {
    c.cn0 = std::atof(argv[2]);
    c.seconds = std::atof(argv[3]) + 1.0;
    c.settle = 2.0;
    c.seed = argc > 4 ? uint32_t(std::atoi(argv[4])) : 1;
    Run r = run(c);
    std::printf("jitter cn0 %.1f seconds %.1f rms_cycles %.6f slips %d lost %d lock_ms %d\n", c.cn0, c.seconds - 1.0,
                rms(r), r.slips, r.lost, r.lock_at);
    return 0;
  }
  if (mode == "slips" && argc >= 5) {
    c.cn0 = std::atof(argv[2]);
    c.seconds = std::atof(argv[3]) + 1.0;
    c.pulse_duty = std::atof(argv[4]);
    c.settle = 2.0;
    c.seed = argc > 5 ? uint32_t(std::atoi(argv[5])) : 1;
    Run r = run(c);
    int ms = std::max(r.pulsed_ms, 1);
    std::printf("slips cn0 %.1f seconds %.1f duty %.3f slips %d lost %d rms_cycles %.6f lock_ms %d pairs %ld "
                "blanked %.5f noise_power %.4f\n",
                c.cn0, c.seconds - 1.0, c.pulse_duty, r.slips, r.lost, rms(r), r.lock_at, r.pairs, r.blanked / ms,
                r.noise_power / ms);
    return 0;
  }
  if (mode == "settle" && argc >= 4) {
    c.cn0 = std::atof(argv[2]);
    c.seconds = std::atof(argv[3]);
    c.seed = argc > 4 ? uint32_t(std::atoi(argv[4])) : 1;
    Run r = run(c);
    std::printf("settle cn0 %.1f seconds %.1f seed %u slips %d lost %d lost_ms %d lock_ms %d locked_ms %d "
                "rms_cycles %.6f\n",
                c.cn0, c.seconds, c.seed, r.slips, r.lost, r.lost_at, r.lock_at, r.locked_updates, rms(r));
    return 0;
  }
  if (mode == "handover" && argc >= 8) {
    double cn0 = std::atof(argv[2]);
    double rate = std::atof(argv[3]);
    double seconds = std::atof(argv[4]);
    uint32_t first = uint32_t(std::atoi(argv[5]));
    int count = std::atoi(argv[6]);
    std::vector<StartError> starts = load_starts(argv[7]);
    if (starts.empty()) {
      std::fprintf(stderr, "no start errors in %s\n", argv[7]);
      return 1;
    }
    for (int n = 0; n < count; n++) {
      uint32_t seed = first + uint32_t(n);
      Pullin p = run_handover(cn0, rate, seconds, seed, starts);
      std::printf("handover cn0 %.1f rate %.2f seed %u freq %.2f chips %.4f lock_ms %d slips %d drops %d "
                  "first_drop_ms %d bad_declares %d bad_locked %d first_bad_ms %d worst_locked %.4f lost %d "
                  "lost_ms %d\n",
                  cn0, p.rate, seed, p.freq_error, p.code_error, p.lock_at, p.slips, p.drops, p.first_drop,
                  p.bad_declares, p.bad_locked, p.first_bad, p.worst_locked, p.lost, p.lost_at);
    }
    return 0;
  }
  std::fprintf(stderr,
               "usage: %s jitter CN0 SECONDS [SEED] | slips CN0 SECONDS DUTY [SEED] | settle CN0 SECONDS [SEED] | "
               "handover CN0 RATE SECONDS FIRST_SEED COUNT STARTS\n",
               argv[0]);
  return 2;
}
