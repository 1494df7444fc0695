#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "../acq/acq_bench.h"
#include "Vdrn_acq_tb.h"

namespace {

using Acq = acq::Harness<Vdrn_acq_tb, 1024, 80>;
using acq::format;

constexpr uint32_t CYCLE_TARGET = 4'600'000;

// full search with verification on the large build: the cycle count, the model's result, and every partial word
// of every pass, in which lanes 0 and 1,023 close together
void full_search(Acq &a, drn::Results &results, const char *name, int prn, double hz, uint32_t seed) {
  drn::Checker check;
  a.signal(0, prn, 45, hz, 2000.0 + 977.0 * seed, seed);
  acq::Search s = a.search(prn, 10, 0, 1);
  s.request.full = true;
  s.request.verify = true;
  s.request.fresh = true;
  s.request.handover = true;
  s.request.channel = 42;
  s.request.gen = a.gens[42];
  s.request.alpha = 0x0300;
  s.request.beta = 0x0100;
  drn::AcqResult model;
  acq::Seen seen;
  for (int index : acq::probe().find("pbuf")) acq::probe().rams[size_t(index)].logging = true;
  bool ran = acq::run_search(a, s, check, model, seen, true, 60'000'000, true);
  for (auto &ram : acq::probe().rams) ram.logging = false;
  bool edge = model.candidate_bin == 15 || model.candidate_bin == 16;
  std::printf("  %s: outcome %d, bin %d, CYCLES %u (target %u)\n", name, seen.outcome(),
              drn::acq_bin_index(model.candidate_bin), seen.cycles, CYCLE_TARGET);
  results.check(format("%s_model", name), ran && check.ok(), check.why());
  drn::Checker partials;
  drn::Checker cells;
  if (ran && !model.dwells.empty() && model.dwells.back().propagated) {
    acq::compare_partials(model, Acq::LANES, partials);
    acq::compare_cells(model.dwells.back().pass, Acq::LANES, cells);
  } else {
    partials.fail("no verification dwell to compare");
    cells.fail("no verification dwell to compare");
  }
  acq::probe().clear_logs();
  results.check(format("%s_partials", name), partials.ok(), partials.why());
  results.check(format("%s_cells", name), cells.ok(), cells.why());
  drn::Checker cycles;
  cycles.expect(ran && seen.outcome() == drn::ACQ_VERIFIED, format("outcome %d, a verified search expected", seen.outcome()));
  cycles.expect(ran && seen.cycles <= CYCLE_TARGET, format("CYCLES %u above %u", seen.cycles, CYCLE_TARGET));
  cycles.expect(!ran || edge == (std::fabs(hz) > 9500), format("candidate bin %d", drn::acq_bin_index(model.candidate_bin)));
  results.check(format("%s_cycles", name), cycles.ok(), cycles.why());
}

// the model's default settings are the register reset values, and the dwell thresholds are written as well
void settings(Acq &a, drn::Results &results) {
  drn::Checker check;
  const drn::AcqSettings &s = a.settings;
  const struct {
    uint16_t offset;
    uint32_t value;
  } expected[] = {
      {DRN_ACQ_SCALE, DRN_ACQ_SCALE_WORD(uint32_t(s.partial_shift), uint32_t(s.power_shift))},
      {DRN_ACQ_DRIFT, uint32_t(uint16_t(s.drift))},
      {DRN_ACQ_VERIFY, DRN_ACQ_VERIFY_WORD(uint32_t(s.verify_alpha), uint32_t(s.edge_alpha))},
      {DRN_ACQ_EDGE, uint32_t(s.edge_noncoh)},
      {DRN_ACQ_MAX_AGE, s.max_age},
  };
  for (const auto &e : expected) {
    auto r = a.regs.read(e.offset);
    check.expect(r.done && !r.error && r.data == e.value,
                 format("offset %03x reads %08x after reset, model settings %08x", e.offset, r.data, e.value));
  }
  a.regs.write(DRN_ACQ_VERIFY, DRN_ACQ_VERIFY_WORD(uint32_t(s.verify_alpha), uint32_t(s.edge_alpha)));
  a.regs.write(DRN_ACQ_EDGE, uint32_t(s.edge_noncoh));
  results.check("settings", check.ok(), check.why());
}

// one pass of N = 1 on the large build, in which lanes 0 and 1,023 close their partials together, every partial
// word, cell and the result against the model
void bit_exact(Acq &a, drn::Results &results) {
  a.signal(0, 3, 48, 2100.0, 3071.4, 31);
  acq::Search s = a.search(3, 1, 0, 1);
  s.request.start_phase = (a.predicted_phase(0) - Acq::LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
  s.request.fresh = true;
  s.request.handover = true;
  s.request.channel = 5;
  s.request.gen = a.gens[5];
  s.request.alpha = 0x0400;
  s.request.beta = 0x0180;
  drn::Checker check;
  drn::AcqResult model;
  acq::Seen seen;
  for (int index : acq::probe().find("pbuf")) acq::probe().rams[size_t(index)].logging = true;
  bool ran = acq::run_search(a, s, check, model, seen, true);
  for (auto &ram : acq::probe().rams) ram.logging = false;
  drn::Checker partials;
  drn::Checker cells;
  if (ran && !model.passes.empty()) {
    acq::compare_partials(model, Acq::LANES, partials);
    acq::compare_cells(model.passes.back(), Acq::LANES, cells);
  } else {
    partials.fail("search did not finish");
    cells.fail("search did not finish");
  }
  acq::probe().clear_logs();
  check.expect(!ran || model.outcome == drn::ACQ_FOUND,
               format("model outcome %d, a found signal expected", model.outcome));
  results.check("bit_exact_partials", partials.ok(), partials.why());
  results.check("bit_exact_cells", cells.ok(), cells.why());
  results.check("bit_exact_result", ran && check.ok(), check.why());
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Acq a;
  a.bench.arm_watchdog(200'000'000);
  // a group named as the last argument runs alone after the settings
  std::string only = argc > 1 && argv[argc - 1][0] != '+' ? argv[argc - 1] : "";
  auto want = [&](const char *name) { return only.empty() || only == name; };
  try {
    a.reset();
    a.bench.step(16);
    a.bench.new_errors();
    settings(a, results);
    if (want("full_search")) {
      full_search(a, results, "full_search", 9, 3100.0, 1);
      full_search(a, results, "full_search_edge", 10, -9900.0, 2);
    }
    // from its own reset and tick count, so that it runs the same alone or after the full searches
    if (want("bit_exact")) {
      a.restart("bit_exact");
      a.bench.new_errors();
      bit_exact(a, results);
    }
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  a.bench.top.final();
  return 0;
}
