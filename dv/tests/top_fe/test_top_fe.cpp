#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>

#include "Vdrn_top_small.h"
#include "drn_fe_model.h"
#include "drn_top_env.h"
#include "verilated.h"

namespace {

using Top = Vdrn_top_small;
using drn::format;

constexpr uint16_t FE = DRN_FE_BASE(0);
constexpr double PI = 3.14159265358979323846;
constexpr int DC_I_CODES = 2;
constexpr int DC_Q_CODES = -1;
constexpr double TONE_HZ = 500e3;
constexpr uint32_t NOTCH_STEP = 18;

struct FrontEndBench {
  drn::TopEnv<Top, 1> env;
  drn::FeModel model;
  bool offset = false;

  FrontEndBench() {
    // every sample the port sees also goes through the front-end model, in order
    env.override_sample = [this](int, uint64_t, drn::IqCode &code) {
      if (offset) {
        code.i = std::max(-8, std::min(7, code.i + DC_I_CODES));
        code.q = std::max(-8, std::min(7, code.q + DC_Q_CODES));
      }
      model.process(code.i, code.q);
    };
  }

  // samples stop so that registers and model refer to the same sample
  void pause() {
    env.samples.running = false;
    env.bench.step(60);
  }

  void resume() { env.samples.running = true; }
};

void dc_and_statistics(FrontEndBench &f, drn::Results &results) {
  drn::Checker check;
  auto &env = f.env;
  f.pause();
  env.write(FE + DRN_FE_STAT_LEN, 4096);
  env.write(FE + DRN_FE_SAT_LIMIT, 40);
  f.model.config.stat_length = 4096;
  f.model.config.sat_limit = 40;
  f.model.restart_stats();
  f.offset = true;
  f.resume();
  env.bench.step(3 * 4096 * 10 + 5000);
  f.pause();

  int32_t dc_i = int32_t(env.read(FE + DRN_FE_DC_I));
  int32_t dc_q = int32_t(env.read(FE + DRN_FE_DC_Q));
  std::printf("  DC %.3f %.3f codes after %llu samples\n", dc_i / 4096.0, dc_q / 4096.0,
              (unsigned long long)f.model.samples);
  check.expect(dc_i == f.model.dc_i && dc_q == f.model.dc_q,
               format("DC %d %d, model %d %d", dc_i, dc_q, f.model.dc_i, f.model.dc_q));
  check.expect(std::fabs(dc_i / 4096.0 - DC_I_CODES) < 0.5 && std::fabs(dc_q / 4096.0 - DC_Q_CODES) < 0.5,
               format("DC estimate %.3f %.3f against an offset of %d %d", dc_i / 4096.0, dc_q / 4096.0, DC_I_CODES,
                      DC_Q_CODES));

  const drn::FeStats &want = f.model.last_window;
  uint32_t seq = env.read(FE + DRN_FE_STAT_SEQ);
  uint32_t mag = env.read(FE + DRN_FE_STAT_MAG);
  uint32_t pow = env.read(FE + DRN_FE_STAT_POW);
  uint32_t sat = env.read(FE + DRN_FE_STAT_SAT);
  uint32_t blank = env.read(FE + DRN_FE_STAT_BLANK);
  check.expect(seq == f.model.stat_seq && seq >= 3, format("STAT_SEQ %u, model %u", seq, f.model.stat_seq));
  check.expect(mag == want.magnitude && pow == want.power && sat == want.saturated && blank == want.blanked,
               format("window mag %u pow %u sat %u blank %u, model %u %u %u %u", mag, pow, sat, blank, want.magnitude,
                      want.power, want.saturated, want.blanked));
  for (int bin = 0; bin < 16; bin++) {
    uint32_t hi = env.read(uint16_t(FE + DRN_FE_HIST_I(bin)));
    uint32_t hq = env.read(uint16_t(FE + DRN_FE_HIST_Q(bin)));
    check.expect(hi == want.hist_i[size_t(bin)] && hq == want.hist_q[size_t(bin)],
                 format("bin %d: %u %u, model %u %u", bin, hi, hq, want.hist_i[size_t(bin)], want.hist_q[size_t(bin)]));
  }
  bool sat_raised = env.read(DRN_HOST_IRQ_RAW) & (1u << DRN_IRQ_FE_SAT);
  check.expect(sat_raised == (f.model.sat_events > 0),
               format("saturation interrupt %d, model events %u", sat_raised, f.model.sat_events));
  f.resume();
  env.finish(check, results, "dc_and_statistics");
}

// a CW tone with notch 0 on: the zero against the model and against the tone frequency
void cw_notch(FrontEndBench &f, drn::Results &results) {
  drn::Checker check;
  auto &env = f.env;
  f.pause();
  drn::Tone tone;
  tone.frequency_hz = TONE_HZ;
  tone.amplitude = 3.0;
  env.synths[0].tones.push_back(tone);

  // a slower step than the reset value, so the zero settles within 4 % of the tone in 20,000 samples
  env.write(FE + DRN_FE_NOTCH_CFG, DRN_FE_NOTCH_CFG_WORD(4u, NOTCH_STEP));
  env.write(FE + DRN_FE_CLEAN_CTRL, DRN_FE_CLEAN_EN | DRN_FE_NOTCH_EN(0));
  f.model.config.notch_pole = 4;
  f.model.config.notch_step = NOTCH_STEP;
  f.model.config.clean_enable = true;
  f.model.config.notch_enable = {true, false};
  f.resume();
  env.bench.step(40000 * 10);
  f.pause();

  int32_t zi = int32_t(env.read(FE + DRN_FE_NOTCH_ZI(0)));
  int32_t zq = int32_t(env.read(FE + DRN_FE_NOTCH_ZQ(0)));
  auto ahead = f.model.notches_ahead();
  bool now = zi == f.model.notches[0].w_i && zq == f.model.notches[0].w_q;
  bool next = zi == ahead[0].w_i && zq == ahead[0].w_q;
  check.expect(now || next, format("notch 0 zero (%d, %d), model (%lld, %lld) or (%lld, %lld)", zi, zq,
                                   (long long)f.model.notches[0].w_i, (long long)f.model.notches[0].w_q,
                                   (long long)ahead[0].w_i, (long long)ahead[0].w_q));

  // a converged zero sits on the tone: angle 2 pi f / fs, up to its sign convention
  double angle = std::atan2(double(zq), double(zi));
  double want = 2.0 * PI * TONE_HZ / drn::SignalSynth::SAMPLE_RATE;
  double radius = std::hypot(double(zi), double(zq)) / 65536.0;
  std::printf("  notch 0 zero radius %.3f angle %.4f rad, tone at %.4f rad\n", radius, angle, want);
  check.expect(std::fabs(std::fabs(angle) - want) < 0.1 * want && radius > 0.9,
               format("zero radius %.3f angle %.4f rad, tone at %.4f rad", radius, angle, want));
  f.resume();
  env.finish(check, results, "cw_notch");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  FrontEndBench f;
  f.env.bench.settle_falling_edge = false;
  f.env.bench.arm_watchdog(2000000);
  try {
    drn::Checker check;
    f.env.start();
    check.expect(f.env.bench.new_errors() == 0, "assertion failed in reset");
    f.env.finish(check, results, "setup");
    dc_and_statistics(f, results);
    cw_notch(f, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  }
  f.env.progress("end");
  f.env.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
