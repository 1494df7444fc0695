#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "../acq/acq_bench.h"
#include "Vdrn_acq_tb.h"

namespace {

using Acq = acq::Harness<Vdrn_acq_tb, 1024, 80>;
using acq::format;

// the model's own run of the trial, on the capture counts the measurement uses
drn::AcqResult model_trial(const drn::AcqTrialOptions &options, const std::vector<drn::CodeParams> &codes, int index) {
  drn::AcqTrial trial(options, codes, index, true);
  std::vector<std::unique_ptr<drn::AcqSnapshot>> store;
  auto capture = [&](uint32_t nco, int noncoh, bool) {
    int length = (noncoh + 1) * drn::ACQ_PHASES + drn::ACQ_PARTIAL_SAMPLES;
    drn::AcqCapture served;
    served.start_count = trial.next_capture(noncoh);
    store.push_back(
        std::make_unique<drn::AcqSnapshot>(drn::acq_synthesize(trial.source, served.start_count, nco, length)));
    served.samples = store.back().get();
    return served;
  };
  const drn::AcqSnapshot *built = nullptr;
  auto raw = [&](const drn::AcqCapture &served, drn::AcqRaw &table, int, int, int partials) {
    if (built == served.samples) return;
    table.build_fft(*served.samples, trial.request.chips, partials);
    built = served.samples;
  };
  return drn::acq_search(trial.request, trial.settings, capture, raw, drn::AcqSearchOptions());
}

void match_one(Acq &a, drn::Results &results, const drn::AcqTrialOptions &options, int index) {
  drn::Checker check;
  drn::AcqTrial trial(options, a.codes, index, true);

  a.reset();
  a.env.set_count(1000);
  a.bench.step(16);
  a.bench.new_errors();
  a.regs.write(DRN_ACQ_VERIFY, DRN_ACQ_VERIFY_WORD(uint32_t(trial.settings.verify_alpha), uint32_t(trial.settings.edge_alpha)));
  a.regs.write(DRN_ACQ_EDGE, uint32_t(trial.settings.edge_noncoh));
  a.settings = trial.settings;
  a.env.signals[0] = trial.source;
  a.env.plan_missed = 0;
  a.env.plan_start = [&trial](int noncoh) { return trial.next_capture(noncoh); };

  acq::Search s;
  s.request = trial.request;
  s.code = trial.source.code;
  drn::AcqResult served;
  acq::Seen seen;
  bool ran = acq::run_search(a, s, check, served, seen, false, 60'000'000, true);
  a.env.plan_start = nullptr;
  check.expect(a.env.plan_missed == 0, format("%d captures were asked for after their planned start", a.env.plan_missed));

  // the served streams must be the measurement's own, so the model gives the same result on both
  drn::AcqResult measured = model_trial(options, a.codes, index);
  check.expect(!ran || (served.outcome == measured.outcome && served.code_phase == measured.code_phase &&
                        served.code_fine == measured.code_fine && served.doppler == measured.doppler && served.peak == measured.peak &&
                        served.floor == measured.floor && served.capture_count == measured.capture_count),
               format("model on the served captures: outcome %d phase %d doppler %08x, measurement run: %d %d %08x",
                      served.outcome, served.code_phase, served.doppler, measured.outcome, measured.code_phase,
                      measured.doppler));
  std::printf("  search %d: prn %d, %.1f Hz, outcome %d (model %d), phase %u, doppler %08x, CYCLES %u\n", index,
              trial.request.prn, trial.source.doppler_hz, seen.outcome(), measured.outcome, seen.phase, seen.doppler,
              seen.cycles);
  std::fflush(stdout);
  results.check(format("search_%03d", index), ran && check.ok(), check.why());
}

}  // namespace

// +part=k +parts=n runs every n-th of the 20 searches, from the k-th
int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  int part = 0;
  int parts = 1;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+part=", 0) == 0) part = std::atoi(arg.c_str() + 6);
    if (arg.rfind("+parts=", 0) == 0) parts = std::atoi(arg.c_str() + 7);
  }
  drn::Results results;
  Acq a;
  a.bench.arm_watchdog(400'000'000);
  drn::AcqTrialOptions options;
  try {
    // searches 12, 37, ..., 487 of the 500 with a signal
    for (int k = part; k < 20; k += parts) match_one(a, results, options, 12 + 25 * k);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  a.bench.top.final();
  return 0;
}
