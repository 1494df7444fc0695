#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "drn_dump_gen.h"
#include "drn_trk_model.h"

using namespace drn;

namespace {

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
};

// one channel from a host start, the loop closed through the dump generator; with settle at 0 the channel
// runs at the test level from its start and is measured from its first update
Run run(double cn0, double seconds, double settle, double duty, double freq_error, double code_error,
        double rate, uint32_t seed) {
  TrkModel model(1);
  DumpGen gen(seed);
  gen.cn0_dbhz = settle > 0 ? std::max(cn0, 45.0) : cn0;
  gen.doppler_hz = 1234.5;
  gen.rate_hz_s = rate;
  gen.carrier_phase_cycles = 0.3;
  gen.code_offset_chips = code_error;
  gen.blank_duty = duty;

  ChanCommand cmd;
  cmd.op = 1;
  cmd.channel = 0;
  cmd.prn = 1;
  cmd.spacing = 3;
  double start_hz = gen.doppler_hz + freq_error;
  cmd.carrier_word = uint32_t(int32_t(std::lround(start_hz / DumpGen::SAMPLE_RATE * 4294967296.0)));
  cmd.code_word = uint32_t(model.regs.code_nominal + trk::rnd(int64_t(int32_t(cmd.carrier_word)) * 35545, 22));
  cmd.start_count = 1000;
  MboxWord word = model.start(cmd);
  gen.start(word, cmd.start_count + 61380);

  Run result;
  int total = int(seconds * 1000);
  int skip = int(settle * 1000);
  long reference = 0;
  bool have_reference = false;
  for (int k = 0; k < total; k++) {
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

    // pull in at 45 dB-Hz or more, then hold the channel at the test level for a second before measuring
    if (skip > 0) {
      if (k == skip) gen.cn0_dbhz = cn0;
      if (k < skip + 1000) continue;
    }

    // costas error, half-cycle ambiguity removed against the settled branch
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
    double residual = error - branch / 2.0;
    result.sum += residual;
    result.sum2 += residual * residual;
    result.samples++;
  }
  return result;
}

double rms(const Run &r) {
  if (r.samples == 0) return NAN;
  double mean = r.sum / r.samples;
  return std::sqrt(std::max(0.0, r.sum2 / r.samples - mean * mean));
}

}  // namespace

int main(int argc, char **argv) {
  std::string mode = argc > 1 ? argv[1] : "";
  if (mode == "jitter" && argc >= 4) {
    double cn0 = std::atof(argv[2]);
    double seconds = std::atof(argv[3]);
    uint32_t seed = argc > 4 ? uint32_t(std::atoi(argv[4])) : 1;
    Run r = run(cn0, seconds + 3.0, 2.0, 0.0, 0.0, 0.0, 0.0, seed);
    std::printf("jitter cn0 %.1f seconds %.1f rms_cycles %.6f slips %d lost %d lock_ms %d\n", cn0, seconds, rms(r),
                r.slips, r.lost, r.lock_at);
    return 0;
  }
  if (mode == "slips" && argc >= 5) {
    double cn0 = std::atof(argv[2]);
    double seconds = std::atof(argv[3]);
    double duty = std::atof(argv[4]);
    uint32_t seed = argc > 5 ? uint32_t(std::atoi(argv[5])) : 1;
    Run r = run(cn0, seconds + 3.0, 2.0, duty, 0.0, 0.0, 0.0, seed);
    std::printf("slips cn0 %.1f seconds %.1f duty %.3f slips %d lost %d rms_cycles %.6f lock_ms %d\n", cn0, seconds,
                duty, r.slips, r.lost, rms(r), r.lock_at);
    return 0;
  }
  if (mode == "settle" && argc >= 4) {
    double cn0 = std::atof(argv[2]);
    double seconds = std::atof(argv[3]);
    uint32_t seed = argc > 4 ? uint32_t(std::atoi(argv[4])) : 1;
    Run r = run(cn0, seconds, 0.0, 0.0, 0.0, 0.0, 0.0, seed);
    std::printf("settle cn0 %.1f seconds %.1f seed %u slips %d lost %d lost_ms %d lock_ms %d locked_ms %d "
                "rms_cycles %.6f\n",
                cn0, seconds, seed, r.slips, r.lost, r.lost_at, r.lock_at, r.locked_updates, rms(r));
    return 0;
  }
  if (mode == "pullin" && argc >= 5) {
    double cn0 = std::atof(argv[2]);
    double freq = std::atof(argv[3]);
    double chips = std::atof(argv[4]);
    uint32_t seed = argc > 5 ? uint32_t(std::atoi(argv[5])) : 1;
    Run r = run(cn0, 4.0, 2.0, 0.0, freq, chips, 0.0, seed);
    std::printf("pullin cn0 %.1f freq %.1f chips %.3f lock_ms %d lost %d rms_cycles %.6f\n", cn0, freq, chips,
                r.lock_at, r.lost, rms(r));
    return 0;
  }
  std::fprintf(stderr,
               "usage: %s jitter CN0 SECONDS [SEED] | slips CN0 SECONDS DUTY [SEED] | settle CN0 SECONDS [SEED] | "
               "pullin CN0 HZ CHIPS [SEED]\n",
               argv[0]);
  return 2;
}
