#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <new>
#include <string>
#include <vector>

#include <sys/mman.h>

#include "Vdrn_acq_tb.h"
#include "acq_bench.h"

namespace {

using Acq = acq::Harness<Vdrn_acq_tb, 256, 20>;
using acq::format;
using acq::Search;
using acq::Seen;
using acq::run_search;
using acq::run_model;
using acq::compare_result;
using acq::word_hz;
using drn::Bits;

constexpr int LANES = Acq::LANES;

void setup_settings(Acq &a) {
  a.regs.write(DRN_ACQ_SCALE, DRN_ACQ_SCALE_WORD(uint32_t(a.settings.partial_shift), uint32_t(a.settings.power_shift)));
  a.regs.write(DRN_ACQ_DRIFT, uint32_t(uint16_t(a.settings.drift)));
  a.regs.write(DRN_ACQ_VERIFY, DRN_ACQ_VERIFY_WORD(uint32_t(a.settings.verify_alpha), uint32_t(a.settings.edge_alpha)));
  a.regs.write(DRN_ACQ_EDGE, uint32_t(a.settings.edge_noncoh));
}

void registers(Acq &a, drn::Results &results) {
  drn::Checker check;
  struct Expect {
    uint16_t offset;
    uint32_t value;
  };
  const Expect resets[] = {{DRN_ID, DRN_ID_VALUE(DRN_REGION_ACQ)}, {DRN_VERSION, DRN_ACQ_VERSION_VALUE},     {DRN_ACQ_STATUS, 0},
                           {DRN_ACQ_SCALE, 0x0502},         {DRN_ACQ_DRIFT, 0x4FEC},           {DRN_ACQ_VERIFY, 0x03660280},
                           {DRN_ACQ_EDGE, 5},               {DRN_ACQ_MAX_AGE, 3069000},        {DRN_ACQ_RESEARCH, 4},
                           {DRN_ACQ_RESEARCH_THRESH, 0x01800800}, {DRN_ACQ_CYCLES, 0},         {DRN_ACQ_SEARCHES, 0},
                           {DRN_ACQ_DROPS, 0},              {DRN_ACQ_RESULT, 0}};
  for (const auto &e : resets) {
    auto r = a.regs.read(e.offset);
    check.expect(r.done && !r.error && r.data == e.value,
                 format("offset %03x reads %08x (error %d), expected %08x", e.offset, r.data, r.error, e.value));
  }
  auto ro = a.regs.write(DRN_ID, 0);
  check.expect(ro.done && ro.error, "write to ID not refused");
  auto unmapped = a.regs.read(DRN_REGION_SIZE - 4);
  check.expect(unmapped.done && unmapped.error, "unmapped read not refused");
  auto snap_id = a.snap_access(false, DRN_ID, 0);
  check.expect(snap_id.done && snap_id.data == DRN_ID_VALUE(DRN_REGION_SNAP), format("snapshot ID %08x", snap_id.data));
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("registers", check.ok(), check.why());
}

// one pass around the signal, every partial and cell and the result against the model
void bit_exact(Acq &a, drn::Results &results) {
  a.signal(0, 3, 48, 2100, 3071.4, 31);
  Search s = a.search(3, 2, 0, 1);
  s.request.start_phase = (a.predicted_phase(0) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
  s.request.handover = true;
  s.request.channel = 5;
  s.request.fresh = true;
  s.request.alpha = 0x0400;
  s.request.beta = 0x0180;
  a.set_gen(5, 0x5A);
  s.request.gen = 0x5A;
  for (auto &ram : acq::probe().rams) ram.logging = true;

  drn::Checker check;
  drn::AcqResult model;
  Seen seen;
  a.env.clear_log();
  acq::probe().clear_logs();
  a.stage(s);
  auto submitted = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
  // generation changes after queueing must not reach the record
  a.set_gen(5, 0x5B);
  bool ran = check.expect(submitted.done && !submitted.error, "submit refused") &&
             check.expect(a.wait_done(1, 30'000'000), "no evt_done");
  if (ran) {
    a.bench.step(4);
    seen = a.read_result();
    try {
      model = run_model(a, s, check, true);
    } catch (const std::exception &error) {
      check.fail(error.what());
      ran = false;
    }
  }
  if (ran) {
    drn::Checker partials;
    acq::compare_partials(model, LANES, partials);
    results.check("bit_exact_partials", partials.ok(), partials.why());
    drn::Checker cells;
    acq::compare_cells(model.passes.back(), LANES, cells);
    results.check("bit_exact_cells", cells.ok(), cells.why());
    compare_result(a, s, model, seen, check);
    check.expect(model.outcome == drn::ACQ_FOUND, format("model outcome %d, a found signal expected", model.outcome));
  } else {
    results.check("bit_exact_partials", false, "search did not finish");
    results.check("bit_exact_cells", false, "search did not finish");
  }
  for (auto &ram : acq::probe().rams) ram.logging = false;
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("bit_exact_result", check.ok(), check.why());
}

// DR-2: edges of the Doppler range with verification, sign and handover frequency
void doppler(Acq &a, drn::Results &results, double hz, const char *name, uint32_t seed) {
  drn::Checker check;
  a.signal(0, 7, 47, hz, 811.0 + seed, seed);
  Search s = a.search(7, 2, 0, 1);
  s.request.start_phase = (a.predicted_phase(0) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
  s.request.verify = true;
  s.request.handover = true;
  s.request.channel = 2;
  s.request.gen = a.gens[2];
  s.request.fresh = true;
  s.request.alpha = 0x0400;
  s.request.beta = 0x0180;
  drn::AcqResult model;
  Seen seen;
  if (run_search(a, s, check, model, seen)) {
    double error = word_hz(seen.doppler) - hz;
    check.expect(seen.outcome() == drn::ACQ_VERIFIED, format("outcome %d", seen.outcome()));
    check.expect(std::fabs(error) <= 250.0,
                 format("handover frequency %.1f Hz for %.1f Hz", word_hz(seen.doppler), hz));
    check.expect(hz == 0 || (word_hz(seen.doppler) > 0) == (hz > 0), "wrong Doppler sign");
    std::printf("  bin %d, %zu dwells, alias %d, code_fine %d\n", drn::acq_bin_index(model.candidate_bin),
                model.dwells.size(), model.edge_alias, model.code_fine);
    double truth = drn::acq_true_phase(a.env.signals[0], seen.count);
    double phase_error = std::remainder(double(seen.phase) - truth, double(drn::ACQ_PHASES));
    check.expect(std::fabs(phase_error) <= 2.0,
                 format("code phase %u, true %.2f half-chips", seen.phase, truth));
  }
  results.check(name, check.ok(), check.why());
}

struct SnapPredict {
  bool valid = false;
  int input = 0;
  int noncoh = 0;
  uint32_t nco = 0;
  uint64_t start = 0;
  uint64_t prns = 0;
  uint32_t max_age = 30690000;

  bool reuse(const acq::CaptureEvent &event, uint64_t count) const {
    int noncoh = std::min(event.noncoh, 10);
    return valid && !event.fresh && event.input == input && event.nco == nco && noncoh <= this->noncoh &&
           count - start <= max_age && !((prns >> event.prn) & 1);
  }
  void served(const acq::CaptureEvent &event) {
    if (!event.reused) {
      valid = true;
      input = event.input;
      noncoh = std::min(event.noncoh, 10);
      nco = event.nco;
      start = event.start_count;
      prns = 0;
    }
    prns |= uint64_t(1) << event.prn;
  }
};

// one short search and the reuse decision drn_snap took for it
void reuse_case(Acq &a, drn::Results &results, SnapPredict &predict, const char *name, Search s, bool expect_reuse) {
  drn::Checker check;
  uint32_t reuses_before = a.snap_access(false, DRN_SNAP_REUSES, 0).data;
  drn::AcqResult model;
  Seen seen;
  bool ran = run_search(a, s, check, model, seen);
  if (ran && check.expect(!a.env.captures.empty() && a.env.captures[0].done, "no capture")) {
    const auto &event = a.env.captures[0];
    bool predicted = predict.reuse(event, event.start_count + 1);
    check.expect(predicted == expect_reuse, "test sequence does not set up the intended case");
    check.expect(event.reused == expect_reuse, format("reused %d, expected %d", event.reused, expect_reuse));
    check.expect(a.env.starts == (expect_reuse ? 0 : 1), format("%d capture starts", a.env.starts));
    uint32_t reuses = a.snap_access(false, DRN_SNAP_REUSES, 0).data;
    check.expect(reuses - reuses_before == (expect_reuse ? 1u : 0u), "REUSES counter");
    predict.served(event);
  }
  results.check(name, check.ok(), check.why());
}

// DR-5: snapshot reuse and the cases that must capture again
void reuse(Acq &a, drn::Results &results) {
  SnapPredict predict;
  a.snap_access(true, DRN_SNAP_CTRL, DRN_SNAP_CTRL_INVALIDATE);
  for (int input = 0; input < 3; input++) a.signal(input, 11 + input, 46, -3000 + 2500 * input, 97.0 * input, 50 + input);
  auto make = [&](int prn, int noncoh, int input, bool fresh) {
    Search s = a.search(prn, noncoh, 0, 1);
    s.request.input = input;
    s.request.fresh = fresh;
    s.request.start_phase = 1000;
    return s;
  };

  reuse_case(a, results, predict, "reuse_first_capture", make(11, 1, 0, false), false);
  reuse_case(a, results, predict, "reuse_valid", make(12, 1, 0, false), true);
  reuse_case(a, results, predict, "reuse_prn_searched", make(11, 1, 0, false), false);
  reuse_case(a, results, predict, "reuse_larger_n", make(12, 2, 0, false), false);
  reuse_case(a, results, predict, "reuse_smaller_n", make(13, 1, 0, false), true);
  reuse_case(a, results, predict, "reuse_other_input", make(14, 1, 1, false), false);
  reuse_case(a, results, predict, "reuse_fresh", make(15, 1, 1, true), false);

  // age: a MAX_AGE in drn_snap below the 125,829 samples of a capture of N = 1, so that the last capture is too old
  // once it has ended
  a.snap_access(true, DRN_SNAP_MAX_AGE, 100000);
  predict.max_age = 100000;
  reuse_case(a, results, predict, "reuse_too_old", make(16, 1, 1, false), false);
  a.snap_access(true, DRN_SNAP_MAX_AGE, 30690000);
  predict.max_age = 30690000;

  // abort in mid-capture clears the description, so the next request captures again
  {
    drn::Checker check;
    a.env.clear_log();
    uint32_t aborts_before = a.snap_access(false, DRN_SNAP_ABORTS, 0).data;
    auto submitted = a.submit(make(17, 1, 1, true));
    check.expect(submitted.done && !submitted.error, "submit refused");
    check.expect(a.bench.wait_for([&] { return a.env.starts > 0; }, 400000), "capture never started");
    a.bench.step(20000);
    a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT);
    check.expect(a.wait_done(1, 1'000'000), "no evt_done after abort");
    a.bench.step(4);
    Seen seen = a.read_result();
    check.expect(seen.outcome() == drn::ACQ_ABORTED, format("outcome %d after abort", seen.outcome()));
    check.expect(a.env.abort_pulses == 1, format("%d cap_abort cycles", a.env.abort_pulses));
    check.expect(a.snap_access(false, DRN_SNAP_ABORTS, 0).data - aborts_before == 1, "ABORTS counter");
    check.expect((a.snap_access(false, DRN_SNAP_STATUS, 0).data & DRN_SNAP_STATUS_VALID) == 0, "description still valid");
    check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    predict.valid = false;
    results.check("reuse_abort_setup", check.ok(), check.why());
  }
  reuse_case(a, results, predict, "reuse_after_abort", make(18, 1, 1, false), false);
}

// an IF_WORD write between two searches on one input: the second search must capture again, so its Doppler is
// taken against the new word
void reuse_if_change(Acq &a, drn::Results &results) {
  drn::Checker check;
  const double doppler = 1800.0;
  const double if_step = 2500.0;
  a.snap_access(true, DRN_SNAP_CTRL, DRN_SNAP_CTRL_INVALIDATE);
  a.signal(0, 19, 48, doppler, 5555.5, 81);
  a.env.if_words[0] = 0;
  Search first = a.search(20, 2, 1000, 1);
  drn::AcqResult model;
  Seen seen;
  bool ran = run_search(a, first, check, model, seen);
  uint64_t old_start = ran && !a.env.captures.empty() ? a.env.captures[0].start_count : 0;

  // the front end pulses if_write in the cycle its IF_WORD write is answered
  a.env.if_words[0] = acq::hz_word(if_step);
  a.bench.top.if_write = 1;
  a.bench.step();
  a.bench.top.if_write = 0;

  // submit when a capture would start a whole number of code periods after the old one, so one pass covers the
  // signal on either capture
  a.bench.wait_for([&] { return (a.env.count + 1030 - old_start) % drn::ACQ_INPUT_PER_MS == 0; }, 700000);
  Search second = a.search(19, 2, 0, 1);
  second.request.start_phase =
      (int(std::lround(drn::acq_true_phase(a.env.signals[0], old_start))) - LANES / 2 + drn::ACQ_PHASES) %
      drn::ACQ_PHASES;
  if (ran && run_search(a, second, check, model, seen)) {
    bool reused = !a.env.captures.empty() && a.env.captures[0].reused;
    double error = word_hz(seen.doppler) - (doppler - if_step);
    check.expect(!reused, "the capture made before the IF_WORD write was reused");
    check.expect(seen.outcome() == drn::ACQ_FOUND && std::fabs(error) <= 625.0,
                 format("outcome %d, Doppler %.1f Hz against %.1f Hz at the new IF_WORD", seen.outcome(),
                        word_hz(seen.doppler), doppler - if_step));
  }
  a.env.if_words[0] = 0;
  results.check("reuse_if_change", check.ok(), check.why());
}

// abort while capturing and while replaying, then a submit in the first cycle after the abort write
void abort_case(Acq &a, drn::Results &results, bool in_replay, const char *name) {
  drn::Checker check;
  a.signal(0, 21, 46, 4400, 5100.5, in_replay ? 71 : 72);
  Search first = a.search(21, 2, 500, 1);
  first.request.fresh = true;
  first.request.handover = true;
  first.request.channel = 1;
  // the queued and the next request are served as drn_snap decides, by reuse where the abort left the capture
  Search queued = a.search(22, 1, 2000, 1);
  Search next = a.search(21, 1, 0, 1);

  a.env.clear_log();
  check.expect(!a.submit(first).error, "first submit refused");
  check.expect(!a.submit(queued).error, "queued submit refused");
  if (in_replay) {
    check.expect(a.bench.wait_for([&] { return !a.env.replays.empty() && a.env.replays[0].samples > 5000; }, 6'000'000),
                 "replay never started");
  } else {
    check.expect(a.bench.wait_for([&] { return a.env.starts > 0; }, 400000), "capture never started");
    a.bench.step(30000);
  }
    a.stage(next);
  auto abort = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT);
  auto submit = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
  check.expect(abort.done && !abort.error && submit.done && !submit.error, "abort or submit refused");
  check.expect(a.wait_done(1, 6'000'000), "no evt_done after abort");
  a.bench.step(4);
  Seen seen = a.read_result();
  check.expect(seen.outcome() == drn::ACQ_ABORTED, format("outcome %d after abort", seen.outcome()));
  check.expect(a.env.handovers.empty(), "handover after abort");
  check.expect(a.env.abort_pulses == (in_replay ? 0 : 1), format("%d cap_abort cycles", a.env.abort_pulses));
  if (in_replay && !a.env.replays.empty())
    check.expect(a.env.replays[0].samples == uint64_t(a.env.replays[0].length), "aborted replay not read to its end");
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check(name, check.ok(), check.why());

  // the queue is kept: the queued search, then the one submitted after the abort
  for (int round = 0; round < 2; round++) {
    drn::Checker after;
    const Search &s = round == 0 ? queued : next;
    a.env.clear_log();
    if (after.expect(a.wait_done(1, 15'000'000), "queued search never finished")) {
      a.bench.step(4);
      Seen result = a.read_result();
      try {
        drn::AcqResult model = run_model(a, s, after, false);
        compare_result(a, s, model, result, after);
      } catch (const std::exception &error) {
        after.fail(error.what());
      }
    }
    after.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    results.check(format("%s_%s", name, round == 0 ? "queued" : "next"), after.ok(), after.why());
  }
}

// noise only, verification on: no search may hand over
void noise_only(Acq &a, drn::Results &results) {
  for (int run = 0; run < 3; run++) {
    drn::Checker check;
    a.signal(0, 30, 0, 0, 0, 900 + run);
    Search s = a.search(30 + run, 2, 4000 * run, 2);
    s.request.fresh = true;
    s.request.verify = true;
    s.request.handover = true;
    s.request.channel = 3;
    s.request.gen = a.gens[3];
    s.request.alpha = 0x0300;
    s.request.beta = 0x0100;
    drn::AcqResult model;
    Seen seen;
    if (run_search(a, s, check, model, seen)) {
      check.expect(a.env.handovers.empty(), "noise handed over");
      check.expect(seen.outcome() == drn::ACQ_NOT_FOUND || seen.outcome() == drn::ACQ_REJECTED,
                   format("outcome %d on noise", seen.outcome()));
    }
    results.check(format("noise_only_%d", run), check.ok(), check.why());
  }
}

// request checks: a full queue and malformed requests are refused with an error
void queue_full(Acq &a, drn::Results &results) {
  drn::Checker check;
  a.signal(0, 40, 0, 0, 0, 77);
  Search running = a.search(40, 3, 0, 1);
  running.request.fresh = true;
  a.env.clear_log();
  check.expect(!a.submit(running).error, "first submit refused");
  check.expect(a.bench.wait_for([&] { return (a.regs.read(DRN_ACQ_STATUS).data & 1) != 0; }, 100), "never busy");
  for (int n = 0; n < 8; n++) check.expect(!a.submit(a.search(41 + n, 1, 0, 1)).error, format("submit %d refused", n));
  uint32_t status = a.regs.read(DRN_ACQ_STATUS).data;
  check.expect((status & 3) == 3 && DRN_ACQ_STATUS_QUEUED(status) == 8, format("STATUS %08x with eight queued", status));
  auto refused = a.submit(a.search(50, 1, 0, 1));
  check.expect(refused.done && refused.error, "ninth submit accepted");
  check.expect(DRN_ACQ_STATUS_QUEUED(a.regs.read(DRN_ACQ_STATUS).data) == 8, "ninth request queued");

  auto flush = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_FLUSH);
  check.expect(flush.done && !flush.error, "flush refused");
  status = a.regs.read(DRN_ACQ_STATUS).data;
  check.expect((status & 2) == 0 && DRN_ACQ_STATUS_QUEUED(status) == 0, format("STATUS %08x after flush", status));

  struct Bad {
    const char *what;
    std::function<void(Search &)> edit;
    uint32_t command;
  };
  const Bad bads[] = {
      {"N of 0", [](Search &s) { s.request.noncoh = 0; }, DRN_ACQ_CMD_SUBMIT},
      {"N of 11", [](Search &s) { s.request.noncoh = 11; }, DRN_ACQ_CMD_SUBMIT},
      {"start 20,460", [](Search &s) { s.request.start_phase = 20460; }, DRN_ACQ_CMD_SUBMIT},
      {"zero passes", [](Search &s) { s.request.num_passes = 0; }, DRN_ACQ_CMD_SUBMIT},
      {"channel 20", [](Search &s) { s.request.handover = true; s.request.channel = 20; }, DRN_ACQ_CMD_SUBMIT},
      {"code length 10,229", [](Search &s) { s.code.length = 10229; }, DRN_ACQ_CMD_SUBMIT},
      {"FLUSH with SUBMIT", [](Search &) {}, DRN_ACQ_CMD_SUBMIT | DRN_ACQ_CMD_FLUSH},
  };
  for (const auto &bad : bads) {
    Search s = a.search(51, 1, 0, 1);
    bad.edit(s);
    a.stage(s);
    auto r = a.regs.write(DRN_ACQ_CMD, bad.command);
    check.expect(r.done && r.error, format("submit with %s accepted", bad.what));
    check.expect(DRN_ACQ_STATUS_QUEUED(a.regs.read(DRN_ACQ_STATUS).data) == 0, format("submit with %s queued", bad.what));
  }

  a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT);
  check.expect(a.wait_done(1, 20'000'000), "no evt_done after abort");
  a.bench.step(20);
  check.expect((a.regs.read(DRN_ACQ_STATUS).data & 1) == 0, "busy after abort with an empty queue");
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("queue_full", check.ok(), check.why());
}

// SUBMIT refused in a write that also carries FLUSH or ABORT
void queue_refused(Acq &a, drn::Results &results, const std::function<void(const std::string &)> &begin) {
  // A plain abort in the capture wait ends the search well inside this window, which the last step checks, while the
  // capture of N = 1 runs for about 1.26 million cycles.
  constexpr int window = 20'000;
  auto status = [&] { return a.regs.read(DRN_ACQ_STATUS).data; };
  auto start_running = [&](drn::Checker &check, int prn, uint32_t seed) {
    a.signal(0, prn, 0, 0, 0, seed);
    Search running = a.search(prn, 1, 0, 1);
    running.request.fresh = true;
    a.env.clear_log();
    check.expect(!a.submit(running).error, "first submit refused");
    return check.expect(a.bench.wait_for([&] { return a.env.starts > 0; }, 100'000), "capture never started");
  };

  // nothing queued or removed
  begin("queue_refused_flush");
  drn::Checker flush;
  if (start_running(flush, 40, 81)) {
    for (int prn : {41, 42})
      flush.expect(!a.submit(a.search(prn, 1, 0, 1)).error, format("submit of PRN %d refused", prn));
    uint32_t before = status();
    flush.expect((before & 3) == 1 && DRN_ACQ_STATUS_QUEUED(before) == 2,
                 format("STATUS %08x with two queued", before));
    a.stage(a.search(43, 1, 0, 1));
    auto refused = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT | DRN_ACQ_CMD_FLUSH);
    uint32_t after = status();
    flush.expect(refused.done && refused.error, "SUBMIT with FLUSH accepted");
    flush.expect(after == before, format("STATUS %08x after SUBMIT with FLUSH, %08x before", after, before));

    // both queued requests still run, in order
    int ran = 0;
    for (int prn : {41, 42}) {
      size_t captures = a.env.captures.size();
      a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT);
      bool next = a.bench.wait_for([&] { return a.env.captures.size() > captures; }, 100'000);
      if (!flush.expect(next, format("PRN %d never requested a capture", prn))) break;
      int seen = a.env.captures.back().prn;
      uint32_t queued = DRN_ACQ_STATUS_QUEUED(status());
      flush.expect(seen == prn && int(queued) == 1 - ran,
                   format("capture for PRN %d with %u queued, expected PRN %d with %d", seen, queued, prn, 1 - ran));
      ran++;
    }
    a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT | DRN_ACQ_CMD_FLUSH);
    bool idle = a.bench.wait_for([&] { return status() == 0; }, 200'000);
    flush.expect(idle && a.env.evt_dones == ran + 1,
                 format("idle %d with %d evt_done pulses, %d expected", idle, a.env.evt_dones, ran + 1));
  }
  flush.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("queue_refused_flush", flush.ok(), flush.why());

  // the running search goes on
  begin("queue_refused_abort");
  drn::Checker abort;
  if (start_running(abort, 20, 82)) {
    abort.expect(!a.submit(a.search(21, 1, 0, 1)).error, "submit of PRN 21 refused");
    auto refuse = [&](const Search &s, const char *what) {
      uint32_t before = status();
      a.stage(s);
      auto refused = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT | DRN_ACQ_CMD_ABORT);
      abort.expect(refused.done && refused.error, format("SUBMIT with ABORT accepted with %s", what));
      a.bench.step(window);
      uint32_t after = status();
      abort.expect(a.env.evt_dones == 0 && a.env.abort_pulses == 0 && after == before,
                   format("%s: %d evt_done pulses and %d cap_abort cycles within %d cycles, STATUS %08x after %08x",
                          what, a.env.evt_dones, a.env.abort_pulses, window, after, before));
    };
    refuse(a.search(22, 0, 0, 1), "N of 0");

    for (int n = 0; n < 8 && !(status() & DRN_ACQ_STATUS_FULL); n++) a.submit(a.search(23 + n, 1, 0, 1));
    uint32_t full = status();
    abort.expect((full & 3) == 3 && DRN_ACQ_STATUS_QUEUED(full) == 8, format("STATUS %08x with eight queued", full));
    refuse(a.search(31, 1, 0, 1), "a full queue");

    // the same abort alone ends the search inside the window
    int dones = a.env.evt_dones;
    int pulses = a.env.abort_pulses;
    auto plain = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT);
    bool ended = a.wait_done(dones + 1, window);
    abort.expect(plain.done && !plain.error && ended && a.env.abort_pulses == pulses + 1,
                 format("plain abort: error %d, ended %d, %d cap_abort cycles", plain.error, ended,
                        a.env.abort_pulses - pulses));
    if (ended) {
      a.bench.step(4);
      uint32_t result = a.regs.read(DRN_ACQ_RESULT).data;
      abort.expect(DRN_ACQ_OUTCOME(result) == DRN_ACQ_OUTCOME_ABORTED && DRN_ACQ_RESULT_PRN(result) == 20,
                   format("RESULT %08x after the plain abort", result));
    }

    // the head runs next, then the rest is flushed
    bool next = a.bench.wait_for([&] { return a.env.captures.size() > 1; }, 100'000);
    abort.expect(next && a.env.captures.back().prn == 21, "PRN 21 did not run after the abort");
    a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT | DRN_ACQ_CMD_FLUSH);
    bool idle = a.bench.wait_for([&] { return status() == 0; }, 200'000);
    abort.expect(idle && a.env.evt_dones == 2, format("idle %d with %d evt_done pulses", idle, a.env.evt_dones));
  }
  abort.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("queue_refused_abort", abort.ok(), abort.why());
}


Bits research_record(const Search &s, uint32_t doppler) {
  const auto &layout = acq::research_layout();
  Bits record = layout.make();
  layout.put(record, "channel", uint64_t(s.request.channel));
  layout.put(record, "gen", uint64_t(s.request.gen));
  layout.put(record, "input_sel", uint64_t(s.request.input));
  layout.put(record, "prn", uint64_t(s.request.prn));
  const auto &cl = drn::code_layout();
  Bits code = cl.make();
  cl.put(code, "taps1", s.code.taps1);
  cl.put(code, "taps2", s.code.taps2);
  cl.put(code, "init1", s.code.init1);
  cl.put(code, "init2", s.code.init2);
  cl.put(code, "out1", s.code.out1);
  cl.put(code, "out2", s.code.out2);
  cl.put(code, "trunc1", uint64_t(s.code.trunc1));
  cl.put(code, "length", uint64_t(s.code.length));
  for (int b = 0; b < 112; b++) record.set(layout.lsb("code") + b, code.bit(b));
  layout.put(record, "centre_phase", uint64_t(s.request.centre_phase));
  layout.put(record, "doppler", doppler);
  layout.put(record, "phase_count", s.request.phase_count);
  return record;
}

// the re-search held on its port for up to the given cycles, true when it was accepted, and left offered if not
// accepted and kept
bool offer_research(Acq &a, const Search &s, uint32_t doppler, int cycles, bool keep = false) {
  drn::to_port(a.bench.top.research, research_record(s, doppler));
  a.bench.top.research_valid = 1;
  bool accepted = a.bench.wait_for([&] { return a.bench.top.research_ready != 0; }, uint64_t(cycles));
  if (accepted) a.bench.step();
  if (accepted || !keep) a.bench.top.research_valid = 0;
  return accepted;
}

// the request reaches the queue in the cycle after its acceptance, so one more cycle passes before the caller goes on
void drive_research(Acq &a, const Search &s, uint32_t doppler) {
  offer_research(a, s, doppler, 100);
  a.bench.step();
}

Search research_search(Acq &a, int prn, int channel, double hz) {
  Search s = a.search(prn, 4, 0, 1);
  s.request.research = true;
  s.request.handover = true;
  s.request.channel = channel;
  s.request.gen = a.gens[channel];
  s.request.nco_offset = acq::hz_word(hz);
  s.request.alpha = 0x0800;
  s.request.beta = 0x0180;
  s.request.phase_count = a.env.count;
  s.request.centre_phase = int(std::lround(drn::acq_true_phase(a.env.signals[0], a.env.count))) % drn::ACQ_PHASES;
  return s;
}

// a re-search driven on its port and compared with the model
bool run_research(Acq &a, const Search &s, drn::Checker &check, drn::AcqResult &model, Seen &seen,
                  uint64_t limit = 10'000'000) {
  a.env.clear_log();
  drive_research(a, s, s.request.nco_offset);
  if (!check.expect(a.wait_done(1, limit), "no evt_done")) return false;
  a.bench.step(4);
  seen = a.read_result();
  try {
    model = run_model(a, s, check, false);
  } catch (const std::exception &error) {
    check.fail(error.what());
    return false;
  }
  compare_result(a, s, model, seen, check);
  return true;
}

// the one record of a re-search that found no satellite, read on the port
void check_status_record(Acq &a, const Search &s, int status, drn::Checker &check) {
  check.expect(a.env.handovers.size() == 1 && a.env.evt_handovers == 0,
               format("%zu records and %d evt_handover pulses, one record without a pulse expected",
                      a.env.handovers.size(), a.env.evt_handovers));
  if (a.env.handovers.size() != 1) return;
  const auto &h = acq::handover_layout();
  const Bits &bits = a.env.handovers[0];
  check.expect(h.get(bits, "status") == uint64_t(status),
               format("record status %llu, expected %d", (unsigned long long)h.get(bits, "status"), status));
  check.expect(h.get(bits, "channel") == uint64_t(s.request.channel) && h.get(bits, "gen") == uint64_t(s.request.gen),
               format("record channel %llu gen %llu, expected %d %d", (unsigned long long)h.get(bits, "channel"),
                      (unsigned long long)h.get(bits, "gen"), s.request.channel, s.request.gen));
  check.expect(h.get(bits, "prn") == uint64_t(s.request.prn) && h.get(bits, "input_sel") == uint64_t(s.request.input),
               "record PRN or input");
}

// re-search from drn_trk: its own generation, stale and duplicate drops
void research(Acq &a, drn::Results &results) {
  {
    drn::Checker check;
    a.signal(0, 25, 47, 1500.0, 3333.3, 401);
    a.set_gen(4, 9);
    Search s = research_search(a, 25, 4, 1500.0);
    a.env.clear_log();
    drive_research(a, s, s.request.nco_offset);
    if (check.expect(a.wait_done(1, 10'000'000), "no evt_done")) {
      a.bench.step(4);
      Seen seen = a.read_result();
      try {
        drn::AcqResult model = run_model(a, s, check, false);
        compare_result(a, s, model, seen, check);
        check.expect(seen.outcome() == drn::ACQ_FOUND, format("outcome %d", seen.outcome()));
        double truth = drn::acq_true_phase(a.env.signals[0], seen.count);
        check.expect(std::fabs(std::remainder(double(seen.phase) - truth, double(drn::ACQ_PHASES))) <= 2.0,
                     format("phase %u, true %.2f", seen.phase, truth));
      } catch (const std::exception &error) {
        check.fail(error.what());
      }
    }
    check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    results.check("research_handover", check.ok(), check.why());
  }

  {
    drn::Checker check;
    uint32_t drops = a.regs.read(DRN_ACQ_DROPS).data;
    a.set_gen(6, 4);
    Search s = research_search(a, 26, 6, 0.0);
    s.request.gen = 3;
    a.env.clear_log();
    drive_research(a, s, s.request.nco_offset);
    a.bench.step(20000);
    check.expect(a.env.captures.empty() && a.env.evt_dones == 0, "stale re-search was searched");
    uint32_t now = a.regs.read(DRN_ACQ_DROPS).data;
    check.expect((now >> 16) - (drops >> 16) == 1 && (now & 0xffff) == (drops & 0xffff),
                 format("DROPS %08x after %08x", now, drops));
    check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    results.check("research_stale", check.ok(), check.why());
  }

  {
    drn::Checker check;
    uint32_t drops = a.regs.read(DRN_ACQ_DROPS).data;
    a.signal(0, 27, 0, 0, 0, 403);
    Search host = a.search(27, 1, 0, 1);
    host.request.fresh = true;
    a.env.clear_log();
    check.expect(!a.submit(host).error, "host submit refused");
    a.set_gen(7, 2);
    // one window is enough to show that the pending re-search runs
    a.regs.write(DRN_ACQ_RESEARCH, 1);
    Search s = research_search(a, 28, 7, -700.0);
    s.request.noncoh = 1;
    drive_research(a, s, s.request.nco_offset);
    drive_research(a, s, s.request.nco_offset);
    uint32_t status = a.regs.read(DRN_ACQ_STATUS).data;
    check.expect(DRN_ACQ_STATUS_QUEUED(status) == 1, format("STATUS %08x with one re-search queued", status));
    uint32_t now = a.regs.read(DRN_ACQ_DROPS).data;
    check.expect((now & 0xffff) - (drops & 0xffff) == 1, format("DROPS %08x after %08x", now, drops));
    check.expect(a.wait_done(2, 20'000'000), "queued re-search never finished");
    a.bench.step(4);
    Seen seen = a.read_result();
    check.expect(((seen.result >> 6) & 1) == 1 && ((seen.result >> 16) & 127) == 7, "last result not the re-search");
    a.regs.write(DRN_ACQ_RESEARCH, 4);
    check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    results.check("research_duplicate", check.ok(), check.why());
  }
}

// a re-search at the channel's own frequency and a quarter bin above it, with RESEARCH.NONCOH at 2
void research_centre(Acq &a, drn::Results &results, const std::function<void(const std::string &)> &begin,
                     const std::string &only) {
  const double channel_hz = 2210.0;
  const double steps[] = {0.0, 156.25};
  const char *names[] = {"research_centre_on_bin", "research_centre_quarter"};
  for (int n = 0; n < 2; n++) {
    if (!only.empty() && only != "research_centre" && only != names[n]) continue;
    begin(names[n]);
    a.regs.write(DRN_ACQ_RESEARCH, 2);
    drn::Checker check;
    double hz = channel_hz + steps[n];
    a.signal(0, 23, 47, hz, 1234.5 + 2000.0 * n, 421 + n);
    a.set_gen(11, 3 + n);
    Search s = research_search(a, 23, 11, channel_hz);
    s.request.noncoh = 2;
    a.env.clear_log();
    drive_research(a, s, s.request.nco_offset);
    if (check.expect(a.wait_done(1, 10'000'000), "no evt_done")) {
      a.bench.step(4);
      Seen seen = a.read_result();
      try {
        drn::AcqResult model = run_model(a, s, check, false);
        compare_result(a, s, model, seen, check);
        check.expect(seen.outcome() == drn::ACQ_FOUND && a.env.handovers.size() == 1,
                     format("outcome %d, %zu handovers", seen.outcome(), a.env.handovers.size()));
        double error = word_hz(seen.doppler) - hz;
        std::printf("  re-search %.2f Hz from the channel's %.1f Hz: handover %.2f Hz, error %+.2f Hz\n", steps[n],
                    channel_hz, word_hz(seen.doppler), error);
        check.expect(std::fabs(error) <= 125.0,
                     format("handover %.1f Hz for a satellite at %.1f Hz", word_hz(seen.doppler), hz));
        double truth = drn::acq_true_phase(a.env.signals[0], seen.count);
        check.expect(std::fabs(std::remainder(double(seen.phase) - truth, double(drn::ACQ_PHASES))) <= 2.0,
                     format("phase %u, true %.2f", seen.phase, truth));
      } catch (const std::exception &error) {
        check.fail(error.what());
      }
    }
    check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    results.check(names[n], check.ok(), check.why());
  }
  a.regs.write(DRN_ACQ_RESEARCH, 4);
}

// a re-search on noise alone ends NOT_FOUND with a record of that status
void research_not_found(Acq &a, drn::Results &results) {
  drn::Checker check;
  a.signal(0, 29, 0, 0, 0, 441);
  a.set_gen(13, 21);
  Search s = research_search(a, 29, 13, -2900.0);
  s.request.noncoh = 1;
  a.regs.write(DRN_ACQ_RESEARCH, 1);
  drn::AcqResult model;
  Seen seen;
  if (run_research(a, s, check, model, seen)) {
    check.expect(seen.outcome() == drn::ACQ_NOT_FOUND, format("outcome %d on noise", seen.outcome()));
    check_status_record(a, s, acq::HO_NOT_FOUND, check);
  }
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("research_not_found_record", check.ok(), check.why());
}

// 55 dB-Hz: a search without a dwell, one with a dwell and a re-search are found, timed and refined
void strong(Acq &a, drn::Results &results, int kind, const char *name) {
  drn::Checker check;
  const double hz[] = {-6230.0, 3377.0, 4410.0};
  const double channel_hz = 4180.0;
  int prn = 15 + kind;
  a.signal(0, prn, 55, hz[kind], 2345.6 + 1000.0 * kind, 1700 + kind);
  drn::AcqResult model;
  Seen seen;
  bool ran = false;
  if (kind < 2) {
    Search s = a.search(prn, 2, 0, 1);
    s.request.start_phase = (a.predicted_phase(0) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
    s.request.verify = kind == 1;
    s.request.handover = true;
    s.request.channel = 2;
    s.request.gen = a.gens[2];
    s.request.fresh = true;
    s.request.alpha = 0x0400;
    s.request.beta = 0x0180;
    ran = run_search(a, s, check, model, seen);
    check.expect(!ran || model.saturated == 0, format("%d decisions read a cell at its limit", model.saturated));
  } else {
    a.set_gen(11, 5);
    Search s = research_search(a, prn, 11, channel_hz);
    ran = run_research(a, s, check, model, seen);
    check.expect(!ran || model.saturated == 0, format("%d decisions read a cell at its limit", model.saturated));
  }
  if (ran) {
    int expected = kind == 1 ? drn::ACQ_VERIFIED : drn::ACQ_FOUND;
    check.expect(seen.outcome() == expected && a.env.handovers.size() == 1,
                 format("outcome %d, %zu handovers", seen.outcome(), a.env.handovers.size()));
    double truth = drn::acq_true_phase(a.env.signals[0], seen.count);
    check.expect(std::fabs(std::remainder(double(seen.phase) - truth, double(drn::ACQ_PHASES))) <= 2.0,
                 format("phase %u, true %.2f half-chips", seen.phase, truth));
    double error = word_hz(seen.doppler) - hz[kind];
    check.expect(std::fabs(error) <= 160.0, format("frequency %.1f Hz for %.1f Hz", word_hz(seen.doppler), hz[kind]));
    if (std::getenv("DRN_VERBOSE"))
      std::printf("  %s: peak %u floor %u, frequency error %+.1f Hz\n", name, seen.peak, seen.floor, error);
  }
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check(name, check.ok(), check.why());
}

// re-searches of codes other than 10,230 chips end REJECTED when they leave the queue, without a capture, the last
// with its record held for 20 cycles
void research_length(Acq &a, drn::Results &results) {
  const int lengths[] = {2046, 10231, 2046};
  a.signal(0, 24, 47, 800.0, 100.0, 431);
  a.set_gen(12, 6);
  for (int run = 0; run < 3; run++) {
    int length = lengths[run];
    bool held = run == 2;
    drn::Checker check;
    drn::Checker record;
    uint32_t drops = a.regs.read(DRN_ACQ_DROPS).data;
    uint32_t searches = a.regs.read(DRN_ACQ_SEARCHES).data;
    Search s = research_search(a, 24, 12, 800.0);
    s.code.length = length;
    s.code.trunc1 = std::min(s.code.trunc1, length);
    s.request.chips = drn::code_chips(s.code);
    s.request.code_length = length;
    a.env.clear_log();
    a.env.handover_hold = held;
    drive_research(a, s, s.request.nco_offset);
    if (held) {
      check.expect(a.bench.wait_for([&] { return a.bench.top.handover_valid != 0; }, 1000), "no record offered");
      a.bench.step(20);
      a.env.handover_hold = false;
    }
    if (check.expect(a.wait_done(1, 200'000), "no evt_done")) {
      a.bench.step(4);
      Seen seen = a.read_result();
      try {
        drn::AcqResult model = run_model(a, s, check, false);
        compare_result(a, s, model, seen, check);
      } catch (const std::exception &error) {
        check.fail(error.what());
      }
      check.expect(seen.outcome() == drn::ACQ_REJECTED, format("outcome %d", seen.outcome()));
      check.expect((seen.result & DRN_ACQ_RESULT_RESEARCH) != 0 && ((seen.result >> 16) & 127) == 12,
                   format("RESULT %08x", seen.result));
      check.expect(seen.cycles == 1, format("CYCLES %u", seen.cycles));
      check.expect(a.env.captures.empty() && a.env.starts == 0 && a.env.replays.empty(), "capture or replay made");
      check.expect(a.regs.read(DRN_ACQ_DROPS).data == drops, "re-search counted as dropped");
      check.expect(a.regs.read(DRN_ACQ_SEARCHES).data - searches == 1, "SEARCHES did not count the re-search");
      check_status_record(a, s, acq::HO_REJECTED, record);
    } else {
      record.fail("no evt_done");
    }
    check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    std::string name = held ? "held" : std::to_string(length);
    results.check("research_length_" + name, check.ok(), check.why());
    results.check("research_rejected_record_" + name, record.ok(), record.why());
  }
}

// host request entering the queue model, and the head leaving it when the unit is free
void model_submit(drn::AcqQueue &queue, const std::vector<int> &gens, int tag, bool idle) {
  drn::AcqQueue::Cycle cycle;
  cycle.submit = true;
  cycle.host.tag = tag;
  queue.step(cycle, gens);
  if (!idle) return;
  drn::AcqQueue::Cycle leave;
  leave.leave = true;
  queue.step(leave, gens);
}

void model_research(drn::AcqQueue &queue, const std::vector<int> &gens, const Search &s) {
  drn::AcqQueue::Cycle cycle;
  cycle.research_valid = true;
  cycle.research.channel = s.request.channel;
  cycle.research.gen = s.request.gen;
  cycle.research.tag = s.request.prn;
  queue.step(cycle, gens);
  // the request leaves the input register in the next cycle
  drn::AcqQueue::Cycle next;
  queue.step(next, gens);
}

std::vector<int> gen_list(const Acq &a) { return std::vector<int>(a.gens.begin(), a.gens.end()); }

// the re-search that the model runs next, with the stale entries ahead of it dropped
bool model_next_research(drn::AcqQueue &queue, const std::vector<int> &gens, drn::AcqQueueEntry &ran) {
  while (queue.size()) {
    drn::AcqQueue::Cycle cycle;
    cycle.leave = true;
    queue.step(cycle, gens);
    if (cycle.stale) continue;
    ran = cycle.head;
    return cycle.head.research;
  }
  return false;
}

// a re-search queued behind a host request and made stale, then one of a newer generation and a true duplicate
void research_generation(Acq &a, drn::Results &results) {
  drn::Checker check;
  drn::AcqQueue queue(Acq::CHANNELS);
  uint32_t drops = a.regs.read(DRN_ACQ_DROPS).data;
  a.regs.write(DRN_ACQ_RESEARCH, 1);
  a.signal(0, 31, 47, 1900.0, 4321.5, 2101);
  Search host = a.search(32, 1, 0, 1);
  host.request.fresh = true;
  Search waiting = a.search(30, 1, 0, 1);
  a.env.clear_log();
  check.expect(!a.submit(host).error, "host submit refused");
  model_submit(queue, gen_list(a), 32, true);
  check.expect(!a.submit(waiting).error, "second host submit refused");
  model_submit(queue, gen_list(a), 30, false);

  a.set_gen(3, 2);
  Search old = research_search(a, 31, 3, 1900.0);
  old.request.noncoh = 1;
  drive_research(a, old, old.request.nco_offset);
  model_research(queue, gen_list(a), old);
  a.set_gen(3, 5);
  Search newer = research_search(a, 31, 3, 1900.0);
  newer.request.noncoh = 1;
  drive_research(a, newer, newer.request.nco_offset);
  model_research(queue, gen_list(a), newer);
  drive_research(a, newer, newer.request.nco_offset);
  model_research(queue, gen_list(a), newer);

  uint32_t status = a.regs.read(DRN_ACQ_STATUS).data;
  check.expect(DRN_ACQ_STATUS_QUEUED(status) == queue.size(),
               format("STATUS %08x, model queues %zu", status, queue.size()));
  uint32_t now = a.regs.read(DRN_ACQ_DROPS).data;
  check.expect((now & 0xffff) - (drops & 0xffff) == queue.duplicates && (now >> 16) == (drops >> 16),
               format("DROPS %08x after %08x, model counts %u duplicates", now, drops, queue.duplicates));

  drn::AcqQueueEntry ran;
  bool research = model_next_research(queue, gen_list(a), ran);
  check.expect(!research && ran.tag == 30, "model does not run the second host request next");
  research = model_next_research(queue, gen_list(a), ran);
  check.expect(research && ran.gen == 5, format("model runs gen %d", ran.gen));
  bool hosts = a.wait_done(1, 2'000'000);
  a.env.clear_log();
  hosts = hosts && a.wait_done(1, 2'000'000);
  if (check.expect(hosts, "host searches never finished")) {
    a.env.clear_log();
    a.bench.step(2);
    if (check.expect(a.wait_done(1, 2'000'000), "newer re-search never finished")) {
      a.bench.step(4);
      Seen seen = a.read_result();
      try {
        drn::AcqResult model = run_model(a, newer, check, false);
        compare_result(a, newer, model, seen, check);
        check.expect(seen.outcome() == drn::ACQ_FOUND, format("outcome %d", seen.outcome()));
      } catch (const std::exception &error) {
        check.fail(error.what());
      }
      now = a.regs.read(DRN_ACQ_DROPS).data;
      check.expect((now >> 16) - (drops >> 16) == queue.stales && (now & 0xffff) - (drops & 0xffff) == queue.duplicates,
                   format("DROPS %08x after %08x, model counts %u stale and %u duplicates", now, drops, queue.stales,
                          queue.duplicates));
      a.bench.step(20000);
      status = a.regs.read(DRN_ACQ_STATUS).data;
      check.expect((status & 1) == 0 && DRN_ACQ_STATUS_QUEUED(status) == 0 && a.env.evt_dones == 1,
                   format("STATUS %08x and %d evt_done pulses after the re-search", status, a.env.evt_dones));
    }
  }
  a.regs.write(DRN_ACQ_RESEARCH, 4);
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("research_newer_gen", check.ok(), check.why());
}

// a duplicate offered to a full queue is accepted and dropped, a newer generation waits until the flush makes room
void research_duplicate_full(Acq &a, drn::Results &results) {
  drn::Checker check;
  drn::AcqQueue queue(Acq::CHANNELS);
  uint32_t drops = a.regs.read(DRN_ACQ_DROPS).data;
  a.regs.write(DRN_ACQ_RESEARCH, 1);
  a.signal(0, 42, 0, 0, 0, 2151);
  Search running = a.search(42, 3, 0, 1);
  running.request.fresh = true;
  a.env.clear_log();
  check.expect(!a.submit(running).error, "first submit refused");
  model_submit(queue, gen_list(a), 42, true);
  check.expect(a.bench.wait_for([&] { return (a.regs.read(DRN_ACQ_STATUS).data & 1) != 0; }, 100), "never busy");
  for (int n = 0; n < 7; n++) {
    check.expect(!a.submit(a.search(43 + n, 1, 0, 1)).error, format("submit %d refused", n));
    model_submit(queue, gen_list(a), 43 + n, false);
  }
  a.set_gen(17, 4);
  Search s = research_search(a, 42, 17, 0.0);
  s.request.noncoh = 1;
  drive_research(a, s, s.request.nco_offset);
  model_research(queue, gen_list(a), s);
  uint32_t status = a.regs.read(DRN_ACQ_STATUS).data;
  check.expect(DRN_ACQ_STATUS_QUEUED(status) == queue.size(),
               format("STATUS %08x, model queues %zu", status, queue.size()));

  drn::AcqQueue::Cycle cycle;
  cycle.research_valid = true;
  cycle.research.channel = 17;
  cycle.research.gen = 4;
  queue.step(cycle, gen_list(a));
  bool taken = offer_research(a, s, s.request.nco_offset, 20);
  check.expect(taken == cycle.research_ready, format("duplicate at a full queue accepted %d, model %d", taken,
                                                     cycle.research_ready));
  cycle = drn::AcqQueue::Cycle{};
  queue.step(cycle, gen_list(a));
  check.expect(cycle.duplicate, "model does not drop the duplicate at a full queue");

  // the newer generation waits in the input register, a second copy fills it and the third stays offered, since a
  // request is never withdrawn
  a.set_gen(17, 5);
  Search newer = s;
  newer.request.gen = 5;
  newer.request.phase_count = a.env.count;
  newer.request.centre_phase = 0;
  for (int copy = 0; copy < 3; copy++) {
    cycle = drn::AcqQueue::Cycle{};
    cycle.research_valid = true;
    cycle.research = drn::AcqQueueEntry{true, 17, 5, 42};
    queue.step(cycle, gen_list(a));
    taken = offer_research(a, newer, newer.request.nco_offset, 20, copy == 2);
    check.expect(taken == cycle.research_ready && taken == (copy < 2),
                 format("newer generation, copy %d at a full queue, accepted %d, model %d", copy, taken,
                        cycle.research_ready));
  }
  status = a.regs.read(DRN_ACQ_STATUS).data;
  check.expect(DRN_ACQ_STATUS_QUEUED(status) == queue.size() && queue.size() == drn::AcqQueue::DEPTH &&
                   queue.waiting() == 2,
               format("STATUS %08x with the input register full, model queues %zu and holds %zu", status,
                      queue.size(), queue.waiting()));
  uint32_t now = a.regs.read(DRN_ACQ_DROPS).data;
  check.expect((now & 0xffff) - (drops & 0xffff) == queue.duplicates && (now >> 16) == (drops >> 16),
               format("DROPS %08x after %08x, model counts %u duplicates", now, drops, queue.duplicates));

  // the flush keeps the stale re-search, which is dropped at the head, and makes room for the newer one, so the
  // input register takes the third copy. The offer is withdrawn in the cycle after its acceptance, which can fall
  // inside the register write.
  bool accepted = false;
  a.bench.at_edge = [&] { accepted = accepted || (a.bench.top.research_valid && a.bench.top.research_ready); };
  a.bench.before_edge = [&] {
    if (accepted) a.bench.top.research_valid = 0;
  };
  a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_FLUSH | DRN_ACQ_CMD_ABORT);
  cycle = drn::AcqQueue::Cycle{};
  cycle.flush = true;
  cycle.research_valid = true;
  cycle.research = drn::AcqQueueEntry{true, 17, 5, 42};
  queue.step(cycle, gen_list(a));
  while (!cycle.research_ready) {
    cycle = drn::AcqQueue::Cycle{};
    cycle.research_valid = true;
    cycle.research = drn::AcqQueueEntry{true, 17, 5, 42};
    queue.step(cycle, gen_list(a));
  }
  taken = a.bench.wait_for([&] { return accepted; }, 100);
  a.bench.step();
  a.bench.at_edge = nullptr;
  a.bench.before_edge = nullptr;
  a.bench.top.research_valid = 0;
  check.expect(taken, "third copy never accepted after the flush");
  drn::AcqQueueEntry ran;
  check.expect(model_next_research(queue, gen_list(a), ran) && ran.gen == 5 && queue.stales == 1,
               "model does not run the newer re-search");
  if (check.expect(a.wait_done(1, 2'000'000), "no evt_done after the abort")) {
    a.env.clear_log();
    a.bench.step(2);
    if (check.expect(a.wait_done(1, 3'000'000), "newer re-search never finished")) {
      a.bench.step(4);
      Seen seen = a.read_result();
      try {
        drn::AcqResult model = run_model(a, newer, check, false);
        compare_result(a, newer, model, seen, check);
      } catch (const std::exception &error) {
        check.fail(error.what());
      }
    }
  }
  a.bench.step(2000);
  status = a.regs.read(DRN_ACQ_STATUS).data;
  now = a.regs.read(DRN_ACQ_DROPS).data;
  check.expect((status & 1) == 0 && DRN_ACQ_STATUS_QUEUED(status) == 0 && a.env.evt_dones == 1,
               format("STATUS %08x and %d evt_done pulses", status, a.env.evt_dones));
  check.expect((now >> 16) - (drops >> 16) == queue.stales && (now & 0xffff) - (drops & 0xffff) == queue.duplicates,
               format("DROPS %08x after %08x, model counts %u stale and %u duplicates", now, drops, queue.stales,
                      queue.duplicates));
  a.regs.write(DRN_ACQ_RESEARCH, 4);
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("research_duplicate_full", check.ok(), check.why());
}

// a duplicate re-search offered in the cycle of a queued host submit is accepted and dropped in that cycle
void research_duplicate_host_submit(Acq &a, drn::Results &results) {
  drn::Checker check;
  drn::AcqQueue queue(Acq::CHANNELS);
  uint32_t drops = a.regs.read(DRN_ACQ_DROPS).data;
  a.signal(0, 53, 0, 0, 0, 2201);
  Search running = a.search(53, 1, 0, 1);
  running.request.fresh = true;
  a.env.clear_log();
  check.expect(!a.submit(running).error, "first submit refused");
  model_submit(queue, gen_list(a), 53, true);
  check.expect(a.bench.wait_for([&] { return (a.regs.read(DRN_ACQ_STATUS).data & 1) != 0; }, 100), "never busy");

  a.set_gen(18, 7);
  Search s = research_search(a, 54, 18, 0.0);
  drive_research(a, s, s.request.nco_offset);
  model_research(queue, gen_list(a), s);

  // the duplicate is taken by the input register in the cycle before the CMD write, which takes effect in the cycle
  // it is presented, so both meet at the queue
  Search host = a.search(55, 1, 0, 1);
  a.stage(host);
  uint64_t submit_cycle = 0;
  uint64_t accept_cycle = 0;
  bool accepted = false;
  a.bench.at_edge = [&] {
    Bits request = drn::from_port(a.bench.top.reg_req, drn::reg_req_layout().width());
    const auto &layout = drn::reg_req_layout();
    if (!submit_cycle && layout.get(request, "valid") && layout.get(request, "write") &&
        layout.get(request, "addr") == DRN_ACQ_CMD)
      submit_cycle = a.bench.cycle;
    if (!accepted && a.bench.top.research_valid && a.bench.top.research_ready) {
      accepted = true;
      accept_cycle = a.bench.cycle;
    }
  };
  a.bench.before_edge = [&] {
    if (accepted) a.bench.top.research_valid = 0;
  };
  drn::to_port(a.bench.top.research, research_record(s, s.request.nco_offset));
  a.bench.top.research_valid = 1;
  a.bench.step();
  auto submitted = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
  a.bench.wait_for([&] { return accepted; }, 20);
  a.bench.step();
  a.bench.at_edge = nullptr;
  a.bench.before_edge = nullptr;
  a.bench.top.research_valid = 0;

  drn::AcqQueue::Cycle offer;
  offer.research_valid = true;
  offer.research = drn::AcqQueueEntry{true, 18, s.request.gen, s.request.prn};
  queue.step(offer, gen_list(a));
  drn::AcqQueue::Cycle cycle;
  cycle.submit = true;
  cycle.host.tag = 55;
  queue.step(cycle, gen_list(a));
  check.expect(offer.research_ready && cycle.submitted && cycle.duplicate, "model does not take both");
  check.expect(submitted.done && !submitted.error, "host submit refused");
  check.expect(accepted && submit_cycle != 0 && accept_cycle + 1 == submit_cycle,
               format("duplicate accepted %d in cycle %llu, submit in cycle %llu", accepted,
                      (unsigned long long)accept_cycle, (unsigned long long)submit_cycle));
  uint32_t status = a.regs.read(DRN_ACQ_STATUS).data;
  uint32_t now = a.regs.read(DRN_ACQ_DROPS).data;
  check.expect(DRN_ACQ_STATUS_QUEUED(status) == queue.size() && queue.size() == 2,
               format("STATUS %08x, model queues %zu", status, queue.size()));
  check.expect((now & 0xffff) - (drops & 0xffff) == 1 && (now >> 16) == (drops >> 16),
               format("DROPS %08x after %08x, one duplicate expected", now, drops));

  // the running search is aborted, the host request flushed and the re-search made stale, so the unit idles
  a.set_gen(18, 8);
  a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT | DRN_ACQ_CMD_FLUSH);
  check.expect(a.bench.wait_for([&] {
    uint32_t value = a.regs.read(DRN_ACQ_STATUS).data;
    return (value & 1) == 0 && DRN_ACQ_STATUS_QUEUED(value) == 0;
  }, 2'000'000), "unit never idle after the abort");
  now = a.regs.read(DRN_ACQ_DROPS).data;
  check.expect((now >> 16) - (drops >> 16) == 1 && (now & 0xffff) - (drops & 0xffff) == 1,
               format("DROPS %08x after %08x, one stale and one duplicate expected", now, drops));
  check.expect(a.env.evt_dones == 1 && a.env.handovers.empty(),
               format("%d evt_done pulses and %zu records, only the aborted search expected", a.env.evt_dones,
                      a.env.handovers.size()));
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("research_duplicate_host_submit", check.ok(), check.why());
}

// CMD.FLUSH with host requests and a re-search queued behind a running search
void research_flush(Acq &a, drn::Results &results) {
  drn::Checker check;
  drn::AcqQueue queue(Acq::CHANNELS);
  a.regs.write(DRN_ACQ_RESEARCH, 1);
  a.signal(0, 33, 47, -2400.0, 765.5, 2111);
  Search running = a.search(34, 1, 0, 1);
  running.request.fresh = true;
  a.env.clear_log();
  check.expect(!a.submit(running).error, "first submit refused");
  model_submit(queue, gen_list(a), 34, true);
  check.expect(!a.submit(a.search(35, 1, 0, 1)).error, "second submit refused");
  model_submit(queue, gen_list(a), 35, false);
  a.set_gen(8, 6);
  Search s = research_search(a, 33, 8, -2400.0);
  s.request.noncoh = 1;
  drive_research(a, s, s.request.nco_offset);
  model_research(queue, gen_list(a), s);
  check.expect(!a.submit(a.search(36, 1, 0, 1)).error, "third submit refused");
  model_submit(queue, gen_list(a), 36, false);

  auto flush = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_FLUSH);
  check.expect(flush.done && !flush.error, "flush refused");
  drn::AcqQueue::Cycle cycle;
  cycle.flush = true;
  queue.step(cycle, gen_list(a));
  uint32_t status = a.regs.read(DRN_ACQ_STATUS).data;
  check.expect(DRN_ACQ_STATUS_QUEUED(status) == queue.size(),
               format("STATUS %08x after the flush, model queues %zu", status, queue.size()));

  drn::AcqQueueEntry ran;
  bool research = model_next_research(queue, gen_list(a), ran);
  check.expect(research && ran.channel == 8 && queue.size() == 0, "model does not run the re-search alone");
  if (check.expect(a.wait_done(1, 2'000'000), "running search never finished")) {
    a.env.clear_log();
    a.bench.step(2);
    if (check.expect(a.wait_done(1, 2'000'000), "re-search never finished")) {
      a.bench.step(4);
      Seen seen = a.read_result();
      try {
        drn::AcqResult model = run_model(a, s, check, false);
        compare_result(a, s, model, seen, check);
        check.expect(seen.outcome() == drn::ACQ_FOUND, format("outcome %d", seen.outcome()));
      } catch (const std::exception &error) {
        check.fail(error.what());
      }
      a.bench.step(20000);
      status = a.regs.read(DRN_ACQ_STATUS).data;
      check.expect((status & 1) == 0 && DRN_ACQ_STATUS_QUEUED(status) == 0 && a.env.evt_dones == 1,
                   format("STATUS %08x and %d evt_done pulses after the re-search", status, a.env.evt_dones));
    }
  }
  a.regs.write(DRN_ACQ_RESEARCH, 4);
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("research_flush", check.ok(), check.why());
}

// a re-search of a 2,046-chip code, which ends REJECTED in the cycle it leaves the queue and offers its record in the
// next, so the cycle in which it leaves can be read from the port
Search short_research(Acq &a, int channel, int gen) {
  Search s = a.search(24, 1, 0, 1);
  s.code.length = 2046;
  s.code.trunc1 = std::min(s.code.trunc1, 2046);
  s.request.chips = drn::code_chips(s.code);
  s.request.code_length = 2046;
  s.request.research = true;
  s.request.handover = true;
  s.request.channel = channel;
  s.request.gen = gen;
  return s;
}

// cycles of the research handshake, of every record offer and of evt_done, with an optional stimulus per cycle
struct QueueWatch {
  bool took = false;
  uint64_t taken = 0;
  bool release = false;
  bool offering = false;
  std::vector<uint64_t> offers;
  std::vector<uint64_t> dones;
  std::vector<uint64_t> accepts;
  std::function<void(uint64_t)> drive;
  std::function<void(uint64_t)> sample;

  void install(Acq &a) {
    a.bench.before_edge = [this, &a] {
      if (drive) drive(a.bench.cycle);
      if (release && took) {
        a.bench.top.research_valid = 0;
        release = false;
      }
    };
    a.bench.at_edge = [this, &a] {
      auto &top = a.bench.top;
      uint64_t cycle = a.bench.cycle;
      if (top.research_valid && top.research_ready && !took) {
        took = true;
        taken = cycle;
      }
      if (top.handover_valid && !offering) {
        offers.push_back(cycle);
        offering = true;
      }
      if (top.handover_valid && top.handover_ready) {
        accepts.push_back(cycle);
        offering = false;
      }
      if (top.evt_done) dones.push_back(cycle);
      if (sample) sample(cycle);
    };
  }
  static void remove(Acq &a) {
    a.bench.before_edge = nullptr;
    a.bench.at_edge = nullptr;
  }

  // offer s from the next cycle on and take it off the port after its acceptance
  void offer(Acq &a, const Search &s) {
    took = false;
    release = true;
    drn::to_port(a.bench.top.research, research_record(s, 0));
    a.bench.top.research_valid = 1;
  }
};

drn::AcqQueue::Cycle arrival(const Search &s) {
  drn::AcqQueue::Cycle cycle;
  cycle.research_valid = true;
  cycle.research = drn::AcqQueueEntry{true, s.request.channel, s.request.gen, s.request.prn};
  return cycle;
}

// stale heads leave one per cycle while the unit is busy
void model_settle(drn::AcqQueue &queue, const std::vector<int> &gens) {
  for (size_t n = 0; n <= drn::AcqQueue::DEPTH; n++) {
    drn::AcqQueue::Cycle idle;
    queue.step(idle, gens);
    if (!idle.left && !idle.duplicate && !idle.queued) return;
  }
}

// records of the rejected re-searches in the order of the model, after the record that was offered first
void check_records(Acq &a, const std::vector<std::pair<int, int>> &expected, drn::Checker &check) {
  const auto &h = acq::handover_layout();
  std::string seen;
  for (const auto &bits : a.env.handovers)
    seen += format(" %llu/%llu/%llu", (unsigned long long)h.get(bits, "channel"), (unsigned long long)h.get(bits, "gen"),
                   (unsigned long long)h.get(bits, "status"));
  std::string model;
  for (const auto &entry : expected) model += format(" %d/%d/%d", entry.first, entry.second, int(acq::HO_REJECTED));
  check.expect(seen == model, format("records (channel/gen/status)%s, model%s", seen.c_str(), model.c_str()));
  check.expect(a.env.evt_dones == int(expected.size()) && a.env.evt_handovers == 0,
               format("%d evt_done and %d evt_handover pulses for %zu records", a.env.evt_dones, a.env.evt_handovers,
                      expected.size()));
  check.expect(a.env.captures.empty() && a.env.replays.empty(), "a host request ran");
}

void check_counts(Acq &a, const drn::AcqQueue &queue, uint32_t drops, const char *when, drn::Checker &check) {
  uint32_t status = a.regs.read(DRN_ACQ_STATUS).data;
  uint32_t now = a.regs.read(DRN_ACQ_DROPS).data;
  check.expect(DRN_ACQ_STATUS_QUEUED(status) == queue.size(),
               format("%s: STATUS %08x, model queues %zu", when, status, queue.size()));
  check.expect((now & 0xffff) - (drops & 0xffff) == queue.duplicates && (now >> 16) - (drops >> 16) == queue.stales,
               format("%s: DROPS %08x after %08x, model counts %u duplicates and %u stale", when, now, drops,
                      queue.duplicates, queue.stales));
}

// the unit kept busy by a rejected re-search whose record is held, with the model stepped alike
void hold_unit(Acq &a, QueueWatch &watch, drn::AcqQueue &queue, const Search &blocker, drn::Checker &check) {
  a.env.clear_log();
  a.env.handover_hold = true;
  a.set_gen(blocker.request.channel, blocker.request.gen);
  drive_research(a, blocker, 0);
  model_research(queue, gen_list(a), blocker);
  check.expect(a.bench.wait_for([&] { return a.bench.top.handover_valid != 0; }, 200), "blocking record not offered");
  drn::AcqQueue::Cycle leave;
  leave.leave = true;
  queue.step(leave, gen_list(a));
  watch.took = false;
}

// CMD.FLUSH written in the cycle in which a re-search is offered, first a new one and then a duplicate of a kept one
void flush_offer(Acq &a, drn::Results &results) {
  drn::Checker check;
  drn::AcqQueue queue(Acq::CHANNELS);
  QueueWatch watch;
  watch.install(a);
  uint32_t drops = a.regs.read(DRN_ACQ_DROPS).data;
  hold_unit(a, watch, queue, short_research(a, 2, 1), check);

  // two host requests around a re-search, all behind the held record
  check.expect(!a.submit(a.search(35, 1, 0, 1)).error, "first host submit refused");
  model_submit(queue, gen_list(a), 35, false);
  a.set_gen(8, 6);
  Search kept = short_research(a, 8, 6);
  drive_research(a, kept, 0);
  model_research(queue, gen_list(a), kept);
  check.expect(!a.submit(a.search(36, 1, 0, 1)).error, "second host submit refused");
  model_submit(queue, gen_list(a), 36, false);
  check_counts(a, queue, drops, "before the flush", check);

  a.set_gen(9, 3);
  Search fresh = short_research(a, 9, 3);
  for (const Search *offered : {&fresh, &kept}) {
    // taken in the cycle before the flush, so it leaves the input register in the cycle of the flush
    watch.offer(a, *offered);
    uint64_t cycle = a.bench.cycle;
    a.bench.step();
    auto write = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_FLUSH);
    check.expect(write.done && !write.error, "flush refused");
    drn::AcqQueue::Cycle step = arrival(*offered);
    queue.step(step, gen_list(a));
    drn::AcqQueue::Cycle flushing;
    flushing.flush = true;
    queue.step(flushing, gen_list(a));
    check.expect(a.bench.wait_for([&] { return watch.took; }, 100), "offer never accepted");
    check.expect(watch.taken == cycle && step.research_ready && flushing.arrived,
                 format("channel %d gen %d taken %lld cycles before the flush, model ready %d", offered->request.channel,
                        offered->request.gen, (long long)(cycle + 1 - watch.taken), step.research_ready));
    check_counts(a, queue, drops, offered == &fresh ? "after a new re-search" : "after a duplicate", check);
  }

  // the held record goes, then the re-searches that the model keeps, in its order
  std::vector<std::pair<int, int>> expected{{2, 1}};
  drn::AcqQueueEntry ran;
  while (model_next_research(queue, gen_list(a), ran)) expected.push_back({ran.channel, ran.gen});
  check.expect(queue.size() == 0, "model runs a host request");
  a.env.handover_hold = false;
  a.bench.wait_for([&] { return a.env.evt_dones >= int(expected.size()); }, 2000);
  a.bench.step(200);
  check_records(a, expected, check);
  check_counts(a, queue, drops, "at the end", check);
  QueueWatch::remove(a);
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("research_flush_offer", check.ok(), check.why());
}

// re-searches offered in the cycle in which a stale entry of their channel leaves the queue: one with the leaving
// generation, then one with a newer generation
void leave_stale(Acq &a, drn::Results &results) {
  drn::Checker check;
  drn::AcqQueue queue(Acq::CHANNELS);
  QueueWatch watch;
  watch.install(a);
  uint32_t drops = a.regs.read(DRN_ACQ_DROPS).data;
  hold_unit(a, watch, queue, short_research(a, 2, 1), check);
  a.set_gen(5, 2);
  Search first = short_research(a, 5, 2);
  drive_research(a, first, 0);
  model_research(queue, gen_list(a), first);
  a.set_gen(6, 4);
  Search second = short_research(a, 6, 4);
  drive_research(a, second, 0);
  model_research(queue, gen_list(a), second);
  check_counts(a, queue, drops, "queued", check);

  // the head goes stale in the cycle after the offer is taken, in which the offer leaves the input register
  auto offer_as_stale = [&](const Search &offered, int channel, int gen, const char *when) {
    watch.offer(a, offered);
    uint64_t cycle = a.bench.cycle;
    drn::AcqQueue::Cycle step = arrival(offered);
    queue.step(step, gen_list(a));
    a.bench.step();
    a.set_gen(channel, gen);
    drn::AcqQueue::Cycle next;
    queue.step(next, gen_list(a));
    check.expect(a.bench.wait_for([&] { return watch.took; }, 100), format("%s: offer never accepted", when));
    check.expect(watch.taken == cycle && step.research_ready && next.arrived && next.stale,
                 format("%s: taken %lld cycles before the head went stale, model ready %d, head stale %d", when,
                        (long long)(cycle + 1 - watch.taken), step.research_ready, next.stale));
    a.bench.step(4);
    model_settle(queue, gen_list(a));
    check_counts(a, queue, drops, when, check);
  };
  offer_as_stale(first, 5, 3, "leaving generation offered");

  // the pending generation of the channel is now empty, so the same generation is queued again
  drive_research(a, first, 0);
  model_research(queue, gen_list(a), first);
  check_counts(a, queue, drops, "leaving generation offered again", check);

  Search newer = short_research(a, 6, 5);
  offer_as_stale(newer, 6, 5, "newer generation offered");
  drive_research(a, newer, 0);
  model_research(queue, gen_list(a), newer);
  check_counts(a, queue, drops, "newer generation offered again", check);

  std::vector<std::pair<int, int>> expected{{2, 1}};
  drn::AcqQueueEntry ran;
  while (model_next_research(queue, gen_list(a), ran)) expected.push_back({ran.channel, ran.gen});
  a.env.handover_hold = false;
  a.bench.wait_for([&] { return a.env.evt_dones >= int(expected.size()); }, 2000);
  a.bench.step(200);
  check_records(a, expected, check);
  check_counts(a, queue, drops, "at the end", check);
  QueueWatch::remove(a);
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("research_leave_stale", check.ok(), check.why());
}

// a re-search that is not a duplicate arrives at the queue in the cycle of a host submit that takes its last place
void host_submit_arrival(Acq &a, drn::Results &results) {
  drn::Checker check;
  drn::AcqQueue queue(Acq::CHANNELS);
  QueueWatch watch;
  watch.install(a);
  uint32_t drops = a.regs.read(DRN_ACQ_DROPS).data;
  hold_unit(a, watch, queue, short_research(a, 2, 1), check);
  for (int n = 0; n < drn::AcqQueue::DEPTH - 1; n++) {
    check.expect(!a.submit(a.search(40 + n, 1, 0, 1)).error, format("submit %d refused", n));
    model_submit(queue, gen_list(a), 40 + n, false);
  }
  check_counts(a, queue, drops, "one place left", check);

  // taken in the cycle before the CMD write, so it leaves the input register in the cycle of the submit
  uint64_t submit_cycle = 0;
  watch.sample = [&](uint64_t cycle) {
    Bits request = drn::from_port(a.bench.top.reg_req, drn::reg_req_layout().width());
    const auto &layout = drn::reg_req_layout();
    if (!submit_cycle && layout.get(request, "valid") && layout.get(request, "write") &&
        layout.get(request, "addr") == DRN_ACQ_CMD)
      submit_cycle = cycle;
  };
  a.set_gen(11, 3);
  Search waiting = short_research(a, 11, 3);
  a.stage(a.search(47, 1, 0, 1));
  watch.offer(a, waiting);
  a.bench.step();
  auto submitted = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
  watch.sample = nullptr;
  drn::AcqQueue::Cycle offer = arrival(waiting);
  queue.step(offer, gen_list(a));
  drn::AcqQueue::Cycle cycle;
  cycle.submit = true;
  cycle.host.tag = 47;
  queue.step(cycle, gen_list(a));
  check.expect(offer.research_ready && cycle.arrived && cycle.submitted && !cycle.queued,
               "model does not queue the host request ahead of the re-search");
  check.expect(submitted.done && !submitted.error, "host submit refused");
  check.expect(watch.took && submit_cycle != 0 && watch.taken + 1 == submit_cycle,
               format("re-search accepted %d in cycle %llu, submit in cycle %llu", watch.took,
                      (unsigned long long)watch.taken, (unsigned long long)submit_cycle));
  check_counts(a, queue, drops, "after the submit", check);
  check.expect(queue.size() == drn::AcqQueue::DEPTH && queue.waiting() == 1,
               format("model queues %zu and holds %zu", queue.size(), queue.waiting()));

  // the flush leaves room, so the re-search is queued and runs after the held record
  auto flush = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_FLUSH);
  check.expect(flush.done && !flush.error, "flush refused");
  drn::AcqQueue::Cycle flushing;
  flushing.flush = true;
  queue.step(flushing, gen_list(a));
  model_settle(queue, gen_list(a));
  check_counts(a, queue, drops, "after the flush", check);
  std::vector<std::pair<int, int>> expected{{2, 1}};
  drn::AcqQueueEntry ran;
  while (model_next_research(queue, gen_list(a), ran)) expected.push_back({ran.channel, ran.gen});
  check.expect(expected.size() == 2 && queue.size() == 0, "model does not run the re-search alone");
  a.env.handover_hold = false;
  a.bench.wait_for([&] { return a.env.evt_dones >= int(expected.size()); }, 2000);
  a.bench.step(200);
  check_records(a, expected, check);
  check_counts(a, queue, drops, "at the end", check);
  QueueWatch::remove(a);
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("research_host_submit_arrival", check.ok(), check.why());
}

// a re-search offered in a chosen cycle after the evt_done of the search ahead of a queued re-search of its channel,
// which leaves the queue to run when the unit is idle. The cycle in which it leaves is read from its record, and
// the model is stepped with the offer leaving the input register before, in or after that cycle.
struct LeaveRun {
  int leave = -1;
  int offered = -1;
  int gap = -1;
};

// With gap, the cycles from the release of the blocking record to evt_done in an earlier run, the offer is placed
// from that release, so that it can fall before evt_done.
LeaveRun leave_run(Acq &a, drn::Results &results, const char *name, int gen, int offset, int gap = -1) {
  drn::Checker check;
  drn::AcqQueue queue(Acq::CHANNELS);
  QueueWatch watch;
  watch.install(a);
  uint32_t drops = a.regs.read(DRN_ACQ_DROPS).data;
  hold_unit(a, watch, queue, short_research(a, 2, 1), check);
  a.set_gen(5, 2);
  Search queued = short_research(a, 5, 2);
  drive_research(a, queued, 0);
  model_research(queue, gen_list(a), queued);
  Search late = short_research(a, 5, gen);

  // the blocking record is taken, the queued one is held, and the newer generation becomes current once the queued
  // entry has left, so that a queued offer is not stale
  uint64_t done = 0;
  uint64_t released = 0;
  bool offered = false;
  watch.drive = [&](uint64_t cycle) {
    auto &top = a.bench.top;
    if (watch.accepts.size() == 1) a.env.handover_hold = true;
    if (top.evt_done && !done) done = cycle;
    bool due = gap < 0 ? done && cycle == done + uint64_t(offset)
                       : int64_t(cycle) == int64_t(released) + gap + offset;
    if (!offered && due) {
      watch.offer(a, late);
      offered = true;
    }
    if (gen != 2 && watch.accepts.size() == 1 && top.handover_valid && a.gens[5] != gen) a.set_gen(5, gen);
  };
  a.env.handover_hold = false;
  released = a.bench.cycle;
  a.bench.wait_for([&] { return watch.offers.size() >= 2 && offered && watch.took; }, 2000);
  a.bench.step(20);
  watch.drive = nullptr;
  LeaveRun run;
  if (check.expect(done && offered && watch.took && watch.offers.size() >= 2,
                   "the queued re-search never left or the offer was never made")) {
    uint64_t leave = watch.offers[1] - 1;
    run.leave = int(leave - done);
    run.offered = int(int64_t(watch.taken) - int64_t(done));
    run.gap = int(done - released);
    // every cycle from the first of the two events to the one in which the offer leaves the input register
    std::vector<int> before = gen_list(a);
    before[5] = 2;
    uint64_t first = std::min(watch.taken, leave);
    uint64_t last = std::max(watch.taken + 1, leave);
    for (uint64_t cycle = first; cycle <= last; cycle++) {
      drn::AcqQueue::Cycle step;
      if (cycle == watch.taken) step = arrival(late);
      step.leave = cycle == leave;
      queue.step(step, cycle <= leave ? before : gen_list(a));
    }
    check.expect(run.leave >= 1, format("the head left %d cycles after evt_done", run.leave));
    check_counts(a, queue, drops, "after the offer", check);

    // the channel's pending generation after that cycle decides whether the same offer is a duplicate
    drive_research(a, late, 0);
    model_research(queue, gen_list(a), late);
    check_counts(a, queue, drops, "offered again", check);
  }

  std::vector<std::pair<int, int>> expected{{2, 1}, {5, 2}};
  drn::AcqQueueEntry ran;
  while (model_next_research(queue, gen_list(a), ran)) expected.push_back({ran.channel, ran.gen});
  a.env.handover_hold = false;
  a.bench.wait_for([&] { return a.env.evt_dones >= int(expected.size()); }, 2000);
  a.bench.step(200);
  check_records(a, expected, check);
  check_counts(a, queue, drops, "at the end", check);
  QueueWatch::remove(a);
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  std::printf("  %s: head left %d cycles and the offer was taken %d cycles after evt_done\n", name, run.leave,
              run.offered);
  results.check(name, check.ok(), check.why());
  return run;
}

// an offer in the cycle of evt_done finds where the head leaves, then the same generation taken in the cycle before
// and in that cycle, so that it leaves the input register with the head and after it, and a newer one with the head
void leave_running(Acq &a, drn::Results &results, const std::function<void(const std::string &)> &begin) {
  begin("research_leave_run_before");
  LeaveRun probe = leave_run(a, results, "research_leave_run_before", 2, 0);
  int at = std::max(probe.leave, 1);
  begin("research_leave_run_early");
  LeaveRun early = leave_run(a, results, "research_leave_run_early", 2, at - 2, probe.gap);
  begin("research_leave_run_same");
  LeaveRun same = leave_run(a, results, "research_leave_run_same", 2, at - 1);
  begin("research_leave_run_after");
  leave_run(a, results, "research_leave_run_after", 2, at);
  begin("research_leave_run_newer");
  LeaveRun newer = leave_run(a, results, "research_leave_run_newer", 3, at - 1);
  results.check("research_leave_run_cycle",
                same.offered + 1 == same.leave && newer.offered + 1 == newer.leave && early.offered + 2 == early.leave,
                format("offers taken %d, %d and %d cycles after evt_done, the head left %d, %d and %d cycles after it",
                       same.offered, newer.offered, early.offered, same.leave, newer.leave, early.leave));
}

// CMD.ABORT while a re-search waits for its capture and while its replay runs
void research_abort(Acq &a, drn::Results &results) {
  const char *names[] = {"research_abort_capture", "research_abort_replay"};
  a.regs.write(DRN_ACQ_RESEARCH, 1);
  for (int n = 0; n < 2; n++) {
    drn::Checker check;
    a.signal(0, 37, 47, 3100.0, 2222.5 + 3000.0 * n, 2121 + n);
    a.set_gen(9, 7 + n);
    Search s = research_search(a, 37, 9, 3100.0);
    s.request.noncoh = 1;
    a.env.clear_log();
    drive_research(a, s, s.request.nco_offset);
    bool reached = n == 0 ? a.bench.wait_for([&] { return !a.env.captures.empty(); }, 100'000)
                          : a.bench.wait_for([&] { return !a.env.replays.empty(); }, 3'000'000);
    if (check.expect(reached, "the re-search never reached its capture or replay")) {
      a.bench.step(500);
      auto abort = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT);
      check.expect(abort.done && !abort.error, "abort refused");
      if (check.expect(a.wait_done(1, 1'000'000), "no evt_done after the abort")) {
        a.bench.step(4);
        Seen seen = a.read_result();
        drn::AcqResult model = drn::acq_aborted(s.request);
        check.expect(seen.outcome() == model.outcome, format("outcome %d, model %d", seen.outcome(), model.outcome));
        check.expect(((seen.result >> 5) & 1) == 0 && a.env.evt_handovers == 0, "aborted re-search handed over");
        check.expect(a.env.replays.size() == size_t(n), format("%zu replays", a.env.replays.size()));
        for (const auto &replay : a.env.replays)
          check.expect(replay.samples == uint64_t(replay.length), "replay not read to its end");
        check_status_record(a, s, model.status, check);
        if (a.env.handovers.size() == 1) {
          const auto &h = acq::handover_layout();
          const Bits &bits = a.env.handovers[0];
          bool zero = true;
          for (const char *field : {"code_phase", "code_fine", "doppler", "capture_count", "age", "peak", "second", "floor"})
            zero = zero && h.get(bits, field) == 0;
          check.expect(zero, "a field of the aborted record is not 0");
          Bits code(112);
          for (int b = 0; b < 112; b++) code.set(b, bits.bit(h.lsb("code") + b));
          const auto &cl = drn::code_layout();
          check.expect(cl.get(code, "taps1") == s.code.taps1 && cl.get(code, "taps2") == s.code.taps2 &&
                           cl.get(code, "init1") == s.code.init1 && cl.get(code, "init2") == s.code.init2 &&
                           cl.get(code, "out1") == s.code.out1 && cl.get(code, "out2") == s.code.out2 &&
                           cl.get(code, "length") == uint64_t(s.code.length) &&
                           cl.get(code, "trunc1") == uint64_t(s.code.trunc1),
                       "record code parameters");
        }
      }
    }
    a.bench.step(100);
    check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    results.check(names[n], check.ok(), check.why());
  }
  a.regs.write(DRN_ACQ_RESEARCH, 4);
}

// MAX_AGE far below the age of a re-search capture: the re-search still hands over
void research_max_age(Acq &a, drn::Results &results) {
  drn::Checker check;
  a.regs.write(DRN_ACQ_MAX_AGE, 1000);
  a.settings.max_age = 1000;
  a.regs.write(DRN_ACQ_RESEARCH, 1);
  a.signal(0, 39, 47, -1300.0, 5555.5, 2131);
  a.set_gen(10, 4);
  Search s = research_search(a, 39, 10, -1300.0);
  s.request.noncoh = 1;
  drn::AcqResult model;
  Seen seen;
  if (run_research(a, s, check, model, seen)) {
    check.expect(seen.outcome() == drn::ACQ_FOUND && a.env.handovers.size() == 1,
                 format("outcome %d, %zu records", seen.outcome(), a.env.handovers.size()));
    check.expect(seen.age > 1000, format("AGE %u, not above MAX_AGE", seen.age));
  }
  a.regs.write(DRN_ACQ_MAX_AGE, 3069000);
  a.settings.max_age = 3069000;
  a.regs.write(DRN_ACQ_RESEARCH, 4);
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("research_max_age", check.ok(), check.why());
}

// RESEARCH and EDGE written with 0, 11 and 15, then a re-search with RESEARCH written 0
void window_clamp(Acq &a, drn::Results &results) {
  {
    drn::Checker check;
    for (uint32_t written : {0u, 11u, 15u, 10u, 1u}) {
      for (uint16_t offset : {uint16_t(DRN_ACQ_RESEARCH), uint16_t(DRN_ACQ_EDGE)}) {
        auto write = a.regs.write(offset, written);
        auto read = a.regs.read(offset);
        check.expect(write.done && !write.error && read.done && read.data == uint32_t(drn::acq_window_count(written)),
                     format("offset %03x written %u reads %u (error %d), model %d", offset, written, read.data,
                            write.error, drn::acq_window_count(written)));
      }
    }
    a.regs.write(DRN_ACQ_EDGE, uint32_t(a.settings.edge_noncoh));
    check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    results.check("window_clamp_registers", check.ok(), check.why());
  }

  // 15 gives the longest pass that the snapshot holds, ten windows
  for (uint32_t written : {0u, 15u}) {
    drn::Checker check;
    a.regs.write(DRN_ACQ_RESEARCH, written);
    a.signal(0, 41, 47, 600.0, 1818.5 + written, 2141 + written);
    a.set_gen(16, 3 + int(written));
    Search s = research_search(a, 41, 16, 600.0);
    s.request.noncoh = drn::acq_window_count(written);
    drn::AcqResult model;
    Seen seen;
    if (run_research(a, s, check, model, seen))
      check.expect(seen.outcome() == drn::ACQ_FOUND, format("outcome %d", seen.outcome()));
    a.regs.write(DRN_ACQ_RESEARCH, 4);
    check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    results.check(format("window_clamp_research_%u", written), check.ok(), check.why());
  }
}

// reset in mid-search, then a register access and a submit in the first cycles after it
void reset_mid_search(Acq &a, drn::Results &results) {
  drn::Checker check;
  a.signal(0, 33, 46, -2500.0, 777.7, 501);
  Search first = a.search(33, 2, 0, 1);
  first.request.fresh = true;
  a.env.clear_log();
  check.expect(!a.submit(first).error, "submit refused");
  check.expect(!a.submit(a.search(34, 1, 0, 1)).error, "second submit refused");
  check.expect(a.bench.wait_for([&] { return !a.env.replays.empty() && a.env.replays[0].samples > 3000; }, 6'000'000),
               "replay never started");
  a.bench.assert_reset();
  for (int n = 0; n < 6; n++) {
    a.bench.step();
    check.expect(a.bench.top.research_ready == 0 && a.bench.top.cap_req_valid == 0 && a.bench.top.handover_valid == 0,
                 "ready or valid high in reset");
  }
  a.bench.top.rst_n = 1;
  a.bench.top.clk = 0;
  a.bench.top.eval();
  check.expect(a.bench.top.research_ready == 0, "research_ready high in the first cycle after reset");
  auto status = a.regs.read(DRN_ACQ_STATUS);
  check.expect(status.done && !status.error && status.data == 0, format("STATUS %08x after reset", status.data));
  check.expect(a.regs.read(DRN_ACQ_RESULT).data == 0 && a.regs.read(DRN_ACQ_SEARCHES).data == 0, "results survive reset");
  setup_settings(a);

  a.env.clear_log();
  a.signal(0, 33, 46, -2500.0, 777.7, 502);
  Search after = a.search(33, 2, 0, 1);
  after.request.start_phase = (a.predicted_phase(0) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
  drn::AcqResult model;
  Seen seen;
  if (run_search(a, after, check, model, seen)) {
    check.expect(!model.reused, "capture reused across reset");
    check.expect(seen.outcome() == drn::ACQ_FOUND, format("outcome %d after reset", seen.outcome()));
  }
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("reset_mid_search", check.ok(), check.why());
}


// DR-10: no handover without a dwell from a capture older than MAX_AGE
void stale_capture(Acq &a, drn::Results &results) {
  a.signal(0, 36, 47, 3700.0, 4444.4, 601);
  drn::Satellite other;
  other.code = a.code(37);
  other.cn0_dbhz = 47;
  other.doppler_hz = -6100.0;
  other.code_phase_chips = 901.0;
  a.env.signals[0].others = {other};
  Search first = a.search(35, 1, 0, 1);
  first.request.fresh = true;
  first.request.start_phase = (a.predicted_phase(0) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
  a.regs.write(DRN_ACQ_MAX_AGE, 100000);
  a.settings.max_age = 100000;
  drn::Checker setup;
  drn::AcqResult model;
  Seen seen;
  // the capture of N = 1 spans 125,829 samples, so it is older than MAX_AGE once it has ended
  run_search(a, first, setup, model, seen);

  for (int verify = 0; verify < 2; verify++) {
    drn::Checker check;
    Search s = a.search(verify ? 37 : 36, 1, first.request.start_phase, 1);
    if (verify) {
      drn::AcqSignal second = a.env.signals[0];
      second.code = other.code;
      second.chip_at_zero = other.code_phase_chips;
      second.doppler_hz = other.doppler_hz;
      int phase = int(std::lround(drn::acq_true_phase(second, model.search_count)));
      s.request.start_phase = (phase - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
    }
    s.request.handover = true;
    s.request.channel = 8;
    s.request.gen = a.gens[8];
    s.request.verify = verify;
    check.expect(setup.ok(), setup.why());
    if (run_search(a, s, check, model, seen)) {
      check.expect(model.reused, "the search did not reuse the old capture");
      if (verify) {
        check.expect(seen.outcome() == drn::ACQ_VERIFIED && a.env.handovers.size() == 1,
                     format("outcome %d, %zu handovers after a dwell", seen.outcome(), a.env.handovers.size()));
      } else {
        check.expect(seen.outcome() == drn::ACQ_STALE && a.env.handovers.empty(),
                     format("outcome %d, %zu handovers from an old capture", seen.outcome(), a.env.handovers.size()));
      }
    }
    results.check(verify ? "old_capture_verified" : "old_capture_stale", check.ok(), check.why());
  }
  a.regs.write(DRN_ACQ_MAX_AGE, 3069000);
  a.settings.max_age = 3069000;
  a.env.signals[0].others.clear();
}


// chip 0 of every satellite placed at a chosen input sample, with its fractional offset within the cell
struct PhaseCase {
  int prn = 0;
  int phase = 0;
  double offset = 0.0;
  double doppler = 0.0;
  drn::Satellite satellite;
};

drn::Satellite place_epoch(const drn::CodeParams &code, double cn0, double doppler, double epoch_sample) {
  drn::Satellite sat;
  sat.code = code;
  sat.cn0_dbhz = cn0;
  sat.doppler_hz = doppler;
  double rate = drn::SignalSynth::CHIP_RATE * (1.0 + doppler / drn::SignalSynth::CARRIER_HZ);
  double chips = std::fmod(rate * epoch_sample / drn::SignalSynth::SAMPLE_RATE, double(code.length));
  sat.code_phase_chips = double(code.length) - chips;
  sat.carrier_phase_cycles = std::fmod(epoch_sample * 1e-3, 1.0);
  return sat;
}

// input samples from the true start of chip 0 to the sample that a record names, positive when the record is late
double epoch_error(const drn::Satellite &sat, uint64_t capture_count, int code_phase, int code_fine = 0) {
  double sample = double(drn::acq_epoch_sample(capture_count, code_phase, code_fine));
  double chips = drn::SignalSynth::code_phase(sat, sample / drn::SignalSynth::SAMPLE_RATE);
  double rate = drn::SignalSynth::CHIP_RATE * (1.0 + sat.doppler_hz / drn::SignalSynth::CARRIER_HZ);
  return std::remainder(chips, double(sat.code.length)) * drn::SignalSynth::SAMPLE_RATE / rate;
}

struct ErrorStats {
  std::vector<double> values;
  double mean() const {
    double sum = 0.0;
    for (double v : values) sum += v;
    return values.empty() ? 0.0 : sum / double(values.size());
  }
  double spread() const {
    if (values.size() < 2) return 0.0;
    double m = mean();
    double squares = 0.0;
    for (double v : values) squares += (v - m) * (v - m);
    return std::sqrt(squares / double(values.size() - 1));
  }
  double worst() const {
    double w = 0.0;
    for (double v : values) w = std::max(w, std::fabs(v));
    return w;
  }
};

// handover phases against the truth at 16 offsets over one half-chip, eight searches on each of two captures
void phase_accuracy(Acq &a, drn::Results &results) {
  const int offsets = 8;
  ErrorStats first_sample;
  ErrorStats crossing;
  for (int set = 0; set < 2; set++) {
    const int noncoh = set == 0 ? 1 : 2;
    const uint64_t start = a.env.count + 20000;
    std::vector<PhaseCase> cases(offsets);
    for (int i = 0; i < offsets; i++) {
      auto &c = cases[i];
      c.prn = 41 + 8 * set + i;
      c.phase = 700 + 2540 * i + 1210 * set;
      c.offset = 0.1 + 3.0 * (double(i * 3 % offsets) + 0.5 * set) / offsets;
      c.doppler = -5600.0 + 1600.0 * i + 97.0 + 290.0 * set;
      double epoch = double(start) + 3.0 * c.phase + c.offset;
      c.satellite = place_epoch(a.code(c.prn), 50.0, c.doppler, epoch);
      c.satellite.symbols.resize(20);
      for (size_t k = 0; k < c.satellite.symbols.size(); k++) c.satellite.symbols[k] = uint8_t((k * 7 + i) % 3 == 0);
    }
    auto &source = a.env.signals[0];
    source.present = false;
    source.noise_seed = 700 + set;
    source.others.clear();
    for (const auto &c : cases) source.others.push_back(c.satellite);
    a.env.plan_start = [start](int) { return start; };

    for (int i = 0; i < offsets; i++) {
      const auto &c = cases[i];
      drn::Checker check;
      Search s = a.search(c.prn, noncoh, (c.phase - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES, 1);
      s.request.fresh = i == 0;
      s.request.verify = set == 1 && i == offsets - 1;
      s.request.handover = true;
      s.request.channel = 9;
      s.request.gen = a.gens[9];
      drn::AcqResult model;
      Seen seen;
      if (run_search(a, s, check, model, seen)) {
        check.expect(a.env.plan_missed == 0, "planned capture count already passed");
        check.expect(i == 0 || model.reused, "search did not reuse the capture");
        bool found = seen.outcome() == (s.request.verify ? drn::ACQ_VERIFIED : drn::ACQ_FOUND);
        check.expect(found && a.env.handovers.size() == 1,
                     format("outcome %d, %zu handovers", seen.outcome(), a.env.handovers.size()));
        if (found && a.env.handovers.size() == 1) {
          const auto &h = acq::handover_layout();
          int phase = int(h.get(a.env.handovers[0], "code_phase"));
          uint64_t count = h.get(a.env.handovers[0], "capture_count");
          double error = epoch_error(c.satellite, count, phase, acq::code_fine(a.env.handovers[0]));
          double hz = word_hz(uint32_t(h.get(a.env.handovers[0], "doppler"))) - c.doppler;
          crossing.values.push_back(error / 3.0);
          first_sample.values.push_back(std::floor(error) / 3.0);
          std::printf("  phase %d offset %.4f: record %d at %llu, %+.0f samples from the first sample of chip 0 "
                      "(%+.3f from its start), frequency error %+.1f Hz\n",
                      c.phase, c.offset, phase, (unsigned long long)count, std::floor(error), error, hz);
          check.expect(std::fabs(std::floor(error)) <= 2.0,
                       format("record %+.0f input samples from the first sample of chip 0", std::floor(error)));
        }
      }
      a.env.plan_start = nullptr;
      results.check(format("phase_search_%d", offsets * set + i), check.ok(), check.why());
    }
  }
  a.env.signals[0].others.clear();

  drn::Checker check;
  std::printf("  error in half-chips over %zu records, against the first sample of chip 0: mean %+.3f, standard "
              "deviation %.3f, largest %.3f; against the start of chip 0: mean %+.3f, standard deviation %.3f, "
              "largest %.3f\n",
              first_sample.values.size(), first_sample.mean(), first_sample.spread(), first_sample.worst(),
              crossing.mean(), crossing.spread(), crossing.worst());
  check.expect(first_sample.values.size() == size_t(2 * offsets),
               format("%zu of %d records", first_sample.values.size(), 2 * offsets));
  check.expect(std::fabs(first_sample.mean()) <= 0.1, format("mean error %+.3f half-chips", first_sample.mean()));
  results.check("phase_bias", check.ok(), check.why());
}

// start error of model records as the tracking chapter defines it, eight satellites a capture and 64 offsets evenly
// over one half-chip. The conversion places the epoch half a sample before the named sample, and the error is
// positive when the replica leads.
void handover_start(Acq &a, drn::Results &results) {
  const int captures = 8;
  const int per_capture = 8;
  const int total = captures * per_capture;
  drn::AcqSettings settings = a.settings;
  ErrorStats start_error;
  ErrorStats unrefined;
  std::map<int, int> steps;
  int outside = 0;
  drn::Checker check;
  for (int set = 0; set < captures; set++) {
    const uint64_t start = 2'000'000 + 500'000 * uint64_t(set);
    std::vector<PhaseCase> cases(per_capture);
    drn::AcqSignal source;
    source.present = false;
    source.noise_seed = 1300 + set;
    for (int i = 0; i < per_capture; i++) {
      auto &c = cases[i];
      int k = i * captures + set;
      c.prn = 1 + (11 * set + 7 * i) % 63;
      c.phase = 600 + 2500 * i + 137 * set;
      // from one sample before the cell's first sample to two after it, one half-chip in all
      c.offset = -1.0 + 3.0 * (k + 0.5) / total;
      c.doppler = -9000.0 + 18000.0 * ((k * 37) % total) / total;
      c.satellite = place_epoch(a.code(c.prn), 50.0, c.doppler, double(start) + 3.0 * c.phase + c.offset);
      source.others.push_back(c.satellite);
    }
    drn::AcqSnapshot samples = drn::acq_synthesize(source, start, drn::ACQ_HALF_BIN_WORD, 2 * drn::ACQ_PHASES + LANES);
    for (const auto &c : cases) {
      Search s = a.search(c.prn, 1, (c.phase - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES, 1);
      s.request.handover = true;
      auto capture = [&](uint32_t, int, bool) {
        drn::AcqCapture served;
        served.samples = &samples;
        served.start_count = start;
        return served;
      };
      auto raw = [&](const drn::AcqCapture &served, drn::AcqRaw &table, int first, int count, int partials) {
        drn::acq_raw_direct(served, s.request.chips, table, first, count, partials);
      };
      drn::AcqSearchOptions options;
      drn::AcqResult model = drn::acq_search(s.request, settings, capture, raw, options);
      if (!check.expect(model.outcome == drn::ACQ_FOUND && model.handover,
                        format("prn %d offset %.3f: outcome %d", c.prn, c.offset, model.outcome)))
        continue;
      double error = epoch_error(c.satellite, model.capture_count, model.code_phase, model.code_fine);
      double plain = epoch_error(c.satellite, model.capture_count, model.code_phase);
      start_error.values.push_back((0.5 - error) / 6.0);
      unrefined.values.push_back((0.5 - plain) / 6.0);
      steps[model.code_fine]++;
      // the record names the first sample of chip 0 to within one sample
      if (std::fabs(std::floor(error)) > 1.0) outside++;
    }
  }
  std::string spread;
  for (const auto &step : steps) spread += format(" %+d: %d", step.first, step.second);
  std::printf("  start error over %zu model records with code_fine: mean %+.4f chip, standard deviation %.4f, largest "
              "%.4f; without it: mean %+.4f, standard deviation %.4f, largest %.4f; code_fine%s\n",
              start_error.values.size(), start_error.mean(), start_error.spread(), start_error.worst(),
              unrefined.mean(), unrefined.spread(), unrefined.worst(), spread.c_str());
  check.expect(start_error.values.size() == size_t(total),
               format("%zu of %d records", start_error.values.size(), total));
  check.expect(std::fabs(start_error.mean()) <= 0.03, format("mean start error %+.4f chip", start_error.mean()));
  check.expect(outside == 0, format("%d records more than one sample from the first sample of chip 0", outside));
  results.check("handover_start", check.ok(), check.why());
}

// chip 0 placed 1.3 samples after and before the start that a cell names, with the cell at address 4 and at L - 5 of
// its pass, four satellites on one capture
void code_fine_edges(Acq &a, drn::Results &results) {
  const uint64_t start = a.env.count + 20000;
  struct Case {
    int prn;
    int phase;
    int address;
    double late;
    const char *name;
  };
  const Case cases[] = {{45, 3100, 4, 1.3, "code_fine_low_late"},
                        {46, 8200, 4, -1.3, "code_fine_low_early"},
                        {47, 13300, LANES - 5, 1.3, "code_fine_high_late"},
                        {48, 18400, LANES - 5, -1.3, "code_fine_high_early"}};
  std::vector<drn::Satellite> satellites;
  auto &source = a.env.signals[0];
  source.present = false;
  source.noise_seed = 1401;
  source.others.clear();
  for (const auto &c : cases) {
    // phase p names input sample capture_count + 3 p + 2 as the first sample of chip 0, so its epoch lies half a
    // sample before that sample, at start + 3 p + 1/2
    double epoch = double(start) + 3.0 * c.phase + 0.5 + c.late;
    satellites.push_back(place_epoch(a.code(c.prn), 55.0, 700.0 - 350.0 * double(&c - cases), epoch));
    source.others.push_back(satellites.back());
  }
  a.env.plan_start = [start](int) { return start; };
  for (const auto &c : cases) {
    drn::Checker check;
    Search s = a.search(c.prn, 1, (c.phase - c.address + drn::ACQ_PHASES) % drn::ACQ_PHASES, 1);
    s.request.fresh = &c == cases;
    s.request.handover = true;
    s.request.channel = 11;
    s.request.gen = a.gens[11];
    drn::AcqResult model;
    Seen seen;
    if (run_search(a, s, check, model, seen)) {
      int expected = c.late > 0 ? 1 : -1;
      check.expect(&c == cases || model.reused, "search did not reuse the capture");
      check.expect(model.outcome == drn::ACQ_FOUND && model.code_phase == c.phase && model.code_fine == expected,
                   format("model: outcome %d, phase %d, code_fine %d, expected FOUND at %d with %+d", model.outcome,
                          model.code_phase, model.code_fine, c.phase, expected));
      std::printf("  %s: phase %d, code_fine %d (model %d)\n", c.name, seen.phase, int32_t(seen.fine), model.code_fine);
    }
    results.check(c.name, check.ok(), check.why());
  }
  a.env.plan_start = nullptr;
  source.others.clear();
}

// model records at high Doppler with N = 10 against the synthesizer: verified searches and re-searches at +/-8,000 and
// +/-9,800 Hz and host searches at the centres of bins 15 and -16, chip 0 placed 0.75 samples before and after the
// epoch of a cell at the record's capture
void code_fine_doppler(Acq &a, drn::Results &results) {
  enum Kind { VERIFIED, RESEARCH, HOST };
  struct Case {
    Kind kind;
    double hz;
    const char *name;
  };
  const Case cases[] = {{VERIFIED, 8000.0, "verified +8000"},  {VERIFIED, -8000.0, "verified -8000"},
                        {VERIFIED, 9800.0, "verified +9800"},  {VERIFIED, -9800.0, "verified -9800"},
                        {RESEARCH, 8000.0, "research +8000"},  {RESEARCH, -8000.0, "research -8000"},
                        {RESEARCH, 9800.0, "research +9800"},  {RESEARCH, -9800.0, "research -9800"},
                        {HOST, 9687.5, "host bin 15"},         {HOST, -9687.5, "host bin -16"}};
  const double offsets[] = {-0.75, 0.75};
  const int noncoh = 10;
  const int length = (noncoh + 1) * drn::ACQ_PHASES + LANES;
  const double bound = 0.25;
  drn::AcqSettings settings = a.settings;
  settings.edge_noncoh = noncoh;
  drn::Checker check;
  int index = 0;
  for (const auto &c : cases) {
    std::string line;
    for (double late : offsets) {
      index++;
      const int prn = 1 + (index * 13) % 63;
      const int phase = 1500 + 577 * index;
      const uint64_t first = 3'000'000 + 2'000'000 * uint64_t(index);
      const uint64_t second = first + 1'000'000;
      // the record comes from the dwell's capture on a verified search and from the first one otherwise
      const double epoch = double(c.kind == VERIFIED ? second : first) + 3.0 * phase + 0.5 + late;
      drn::Satellite sat = place_epoch(a.code(prn), 60.0, c.hz, epoch);
      drn::AcqSignal source;
      source.present = false;
      source.noise_seed = 1500 + uint32_t(index);
      source.others.push_back(sat);

      // phase of the signal at a reference count, from its epochs one code period apart
      auto phase_at = [&](uint64_t count) {
        double chips = drn::SignalSynth::CHIP_RATE * (1.0 + c.hz / drn::SignalSynth::CARRIER_HZ);
        double period = double(drn::ACQ_CODE_LENGTH) * drn::SignalSynth::SAMPLE_RATE / chips;
        double ahead = std::fmod(epoch + 0.5 - double(count + drn::ACQ_EPOCH_OFFSET), period);
        if (ahead < 0) ahead += period;
        return int(std::lround(ahead / 3.0)) % drn::ACQ_PHASES;
      };
      int searched = phase_at(first - 1);
      Search s = a.search(prn, noncoh, (searched - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES, 1);
      s.request.handover = true;
      s.request.fresh = true;
      s.request.verify = c.kind == VERIFIED;
      if (c.kind == RESEARCH) {
        // the channel's phase is given one capture length before the new capture and propagated over it
        s.request.research = true;
        s.request.nco_offset = acq::hz_word(c.hz);
        s.request.alpha = 0x0800;
        s.request.beta = 0x0180;
        s.request.phase_count = first - 1 - 3 * uint64_t(length);
        s.request.centre_phase = phase_at(s.request.phase_count);
      }
      std::vector<std::unique_ptr<drn::AcqSnapshot>> snapshots;
      auto capture = [&](uint32_t nco, int, bool) {
        uint64_t start = snapshots.empty() ? first : second + 1'000'000 * uint64_t(snapshots.size() - 1);
        snapshots.push_back(std::make_unique<drn::AcqSnapshot>(drn::acq_synthesize(source, start, nco, length)));
        drn::AcqCapture served;
        served.samples = snapshots.back().get();
        served.start_count = start;
        return served;
      };
      auto raw = [&](const drn::AcqCapture &served, drn::AcqRaw &table, int from, int count, int partials) {
        drn::acq_raw_direct(served, s.request.chips, table, from, count, partials);
      };
      drn::AcqSearchOptions options;
      drn::AcqResult model = drn::acq_search(s.request, settings, capture, raw, options);
      int expected = c.kind == VERIFIED ? drn::ACQ_VERIFIED : drn::ACQ_FOUND;
      if (!check.expect(model.outcome == expected && model.handover,
                        format("%s, chip 0 %+.2f samples: outcome %d", c.name, late, model.outcome)))
        continue;
      double error = epoch_error(sat, model.capture_count, model.code_phase, model.code_fine);
      double start_error = (0.5 - error) / 6.0;
      line += format("  %+.2f: code_fine %+d, start error %+.3f chip", late, model.code_fine, start_error);
      check.expect(std::fabs(start_error) <= bound,
                   format("%s, chip 0 %+.2f samples from the cell: start error %+.3f chip (code_phase %d, code_fine "
                          "%+d)",
                          c.name, late, start_error, model.code_phase, model.code_fine));
    }
    std::printf("  %s:%s\n", c.name, line.c_str());
  }
  results.check("code_fine_doppler", check.ok(), check.why());
}

// host searches in bins 15 and -16 with N = 5 on the design, whose later windows shift by one address, against the
// model cell for cell and against the synthesizer's start of chip 0
void code_fine_doppler_rtl(Acq &a, drn::Results &results) {
  const uint64_t start = a.env.count + 20000;
  struct Case {
    int prn;
    int phase;
    double hz;
    double late;
    const char *name;
  };
  const Case cases[] = {{51, 4100, 9687.5, 0.75, "code_fine_doppler_rtl_bin15"},
                        {52, 14300, -9687.5, -0.75, "code_fine_doppler_rtl_bin_m16"}};
  std::vector<drn::Satellite> satellites;
  auto &source = a.env.signals[0];
  source.present = false;
  source.noise_seed = 1601;
  source.others.clear();
  for (const auto &c : cases) {
    satellites.push_back(place_epoch(a.code(c.prn), 55.0, c.hz, double(start) + 3.0 * c.phase + 0.5 + c.late));
    source.others.push_back(satellites.back());
  }
  a.env.plan_start = [start](int) { return start; };
  for (size_t n = 0; n < std::size(cases); n++) {
    const auto &c = cases[n];
    drn::Checker check;
    Search s = a.search(c.prn, 5, (c.phase - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES, 1);
    s.request.fresh = n == 0;
    s.request.handover = true;
    s.request.channel = 12;
    s.request.gen = a.gens[12];
    drn::AcqResult model;
    Seen seen;
    if (run_search(a, s, check, model, seen)) {
      check.expect(n == 0 || model.reused, "search did not reuse the capture");
      acq::compare_cells(model.passes.back(), LANES, check);
      if (check.expect(model.outcome == drn::ACQ_FOUND && a.env.handovers.size() == 1,
                       format("outcome %d, %zu handovers", model.outcome, a.env.handovers.size()))) {
        const auto &h = acq::handover_layout();
        const Bits &record = a.env.handovers[0];
        double error = epoch_error(satellites[n], h.get(record, "capture_count"), int(h.get(record, "code_phase")),
                                   acq::code_fine(record));
        double start_error = (0.5 - error) / 6.0;
        std::printf("  %s: phase %d, code_fine %+d, start error %+.3f chip\n", c.name, int(h.get(record, "code_phase")),
                    acq::code_fine(record), start_error);
        check.expect(std::fabs(start_error) <= 0.25, format("start error %+.3f chip", start_error));
        // RESULT_FINE carries the drift correction too
        const drn::AcqPass &pass = model.passes.back();
        int64_t rate = drn::acq_rate(pass.offset + uint32_t(drn::acq_bin_index(pass.peak.bin)) * drn::ACQ_BIN_WORD);
        int correction = drn::acq_drift_correction(rate, pass.noncoh, pass.drift,
                                                   pass.tau0 + pass.peak.address >= drn::ACQ_PHASES);
        std::printf("  %s: drift correction %+d, RESULT_FINE %d\n", c.name, correction, int32_t(seen.fine));
        check.expect(correction != 0, "drift correction 0, a case with a correction expected");
        check.expect(int32_t(seen.fine) == acq::code_fine(record),
                     format("RESULT_FINE %d, record code_fine %d", int32_t(seen.fine), acq::code_fine(record)));
      }
    }
    check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    results.check(c.name, check.ok(), check.why());
  }
  a.env.plan_start = nullptr;
  source.others.clear();
}

// One model record against the synthesizer, with the satellite's chip 0 placed late samples after the start that the
// record's phase names. A verified record comes from the dwell's capture, a re-search's from its own capture, whose
// centre is propagated over one capture length.
enum RecordKind { RECORD_VERIFIED, RECORD_RESEARCH };

struct RecordCase {
  RecordKind kind = RECORD_VERIFIED;
  double hz = 0.0;
  // F0 of the search
  double search_hz = 0.0;
  int search_noncoh = 1;
  int noncoh = 1;
  int phase = 0;
  double late = 0.0;
  int prn = 1;
  uint32_t seed = 1;
  uint64_t first = 0;
};

struct RecordRun {
  bool found = false;
  drn::AcqResult model;
  drn::Satellite sat;
  // winning pass and cell of the record
  const drn::AcqPass *pass = nullptr;
  drn::AcqCell cell;
  int64_t rate = 0;
  double start_error = 0.0;
  // start error with the drift correction of an unwrapped cell
  int unwrapped_fine = 0;
  double unwrapped_error = 0.0;
};

RecordRun model_record(Acq &a, const RecordCase &c, const drn::AcqSettings &settings) {
  RecordRun run;
  const int noncoh = std::max(c.search_noncoh, c.noncoh);
  const int length = (noncoh + 1) * drn::ACQ_PHASES + LANES;
  const uint64_t second = c.first + 1'000'000;
  const double epoch = double(c.kind == RECORD_VERIFIED ? second : c.first) + 3.0 * c.phase + 0.5 + c.late;
  run.sat = place_epoch(a.code(c.prn), 60.0, c.hz, epoch);
  drn::AcqSignal source;
  source.present = false;
  source.noise_seed = c.seed;
  source.others.push_back(run.sat);

  auto phase_at = [&](uint64_t count) {
    double chips = drn::SignalSynth::CHIP_RATE * (1.0 + c.hz / drn::SignalSynth::CARRIER_HZ);
    double period = double(drn::ACQ_CODE_LENGTH) * drn::SignalSynth::SAMPLE_RATE / chips;
    double ahead = std::fmod(epoch + 0.5 - double(count + drn::ACQ_EPOCH_OFFSET), period);
    if (ahead < 0) ahead += period;
    return int(std::lround(ahead / 3.0)) % drn::ACQ_PHASES;
  };
  Search s = a.search(c.prn, c.search_noncoh, (phase_at(c.first - 1) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES,
                      1);
  s.request.handover = true;
  s.request.fresh = true;
  s.request.verify = c.kind == RECORD_VERIFIED;
  s.request.nco_offset = acq::hz_word(c.search_hz);
  if (c.kind == RECORD_RESEARCH) {
    s.request.research = true;
    s.request.noncoh = c.noncoh;
    s.request.nco_offset = acq::hz_word(c.hz);
    s.request.alpha = 0x0800;
    s.request.beta = 0x0180;
    s.request.phase_count = c.first - 1 - 3 * uint64_t(length);
    s.request.centre_phase = phase_at(s.request.phase_count);
  }
  std::vector<std::unique_ptr<drn::AcqSnapshot>> snapshots;
  auto capture = [&](uint32_t nco, int, bool) {
    uint64_t start = snapshots.empty() ? c.first : second + 1'000'000 * uint64_t(snapshots.size() - 1);
    snapshots.push_back(std::make_unique<drn::AcqSnapshot>(drn::acq_synthesize(source, start, nco, length)));
    drn::AcqCapture served;
    served.samples = snapshots.back().get();
    served.start_count = start;
    return served;
  };
  auto raw = [&](const drn::AcqCapture &served, drn::AcqRaw &table, int from, int count, int partials) {
    drn::acq_raw_direct(served, s.request.chips, table, from, count, partials);
  };
  drn::AcqSearchOptions options;
  options.keep_passes = true;
  run.model = drn::acq_search(s.request, settings, capture, raw, options);
  int expected = c.kind == RECORD_VERIFIED ? drn::ACQ_VERIFIED : drn::ACQ_FOUND;
  if (run.model.outcome != expected || !run.model.handover) return run;
  run.found = true;
  if (c.kind == RECORD_VERIFIED) {
    const auto &won = run.model.dwells[run.model.edge_alias ? 1 : 0];
    run.pass = &won.pass;
    run.cell = won.pass.box;
  } else {
    run.pass = &run.model.passes.back();
    run.cell = run.pass->peak;
  }
  run.rate = drn::acq_rate(run.pass->offset + uint32_t(drn::acq_bin_index(run.cell.bin)) * drn::ACQ_BIN_WORD);
  run.unwrapped_fine = drn::acq_fine_round(drn::acq_code_half_step(*run.pass, run.cell),
                                           drn::acq_drift_remainder(run.rate, run.pass->noncoh, run.pass->drift),
                                           run.pass->noncoh);
  auto start_error = [&](int fine) {
    return (0.5 - epoch_error(run.sat, run.model.capture_count, run.model.code_phase, fine)) / 6.0;
  };
  run.start_error = start_error(run.model.code_fine);
  run.unwrapped_error = start_error(run.unwrapped_fine);
  return run;
}

// VERSION of the rescaled DRIFT, and model dwells at 9,800 Hz with N = 10 against the synthesizer at the reset value
// of DRIFT, at half of it and at the reset value of the earlier map, which leaves records beyond the bound
void drift_scale(Acq &a, drn::Results &results) {
  drn::Checker check;
  auto version = a.regs.read(DRN_VERSION);
  check.expect(version.done && !version.error && version.data == 0x00010002u,
               format("VERSION %08x, 0x00010002 expected", version.data));
  const double offsets[] = {-1.0, -0.5, 0.0, 0.5, 1.0};
  const uint32_t drifts[] = {20460, 10230, 5554};
  for (uint32_t drift : drifts) {
    drn::AcqSettings settings = a.settings;
    settings.drift = drift;
    // 9,800 Hz falls in bin 15 of the search, so its dwells are edge dwells
    settings.edge_noncoh = 10;
    int over = 0;
    double worst = 0.0;
    int index = 0;
    for (double late : offsets) {
      index++;
      RecordCase c;
      c.kind = RECORD_VERIFIED;
      c.hz = 9800.0;
      c.search_noncoh = 10;
      c.noncoh = 10;
      c.phase = 2300 + 1711 * index;
      c.late = late;
      c.prn = 3 + 7 * index;
      c.seed = 1700 + uint32_t(index);
      c.first = 4'000'000 + 3'000'000 * uint64_t(index);
      RecordRun run = model_record(a, c, settings);
      if (!check.expect(run.found, format("DRIFT %u, chip 0 %+.2f samples: outcome %d", drift, late,
                                          run.model.outcome)))
        continue;
      worst = std::max(worst, std::fabs(run.start_error));
      if (std::fabs(run.start_error) > 0.25) over++;
      if (drift == 20460)
        check.expect(std::fabs(run.start_error) <= 0.25,
                     format("DRIFT %u, chip 0 %+.2f samples: start error %+.3f chip (code_fine %+d)", drift, late,
                            run.start_error, run.model.code_fine));
    }
    std::printf("  DRIFT %u: %d of %zu records beyond 1/4 chip, largest start error %.3f chip\n", drift, over,
                std::size(offsets), worst);
    if (drift == 5554) check.expect(over > 0, "DRIFT 5554 kept every record within the bound");
  }
  results.check("drift_scale", check.ok(), check.why());
}

// Edge candidate in bin -16 of a search at F0 = 0, satellite at -9,800 Hz: the first dwell at -9,687.5 Hz wins, and
// its record meets the start bound with EDGE.NONCOH at 5 and 10 on the model
void edge_first_dwell_wins(Acq &a, drn::Results &results) {
  drn::Checker check;
  const double offsets[] = {-0.75, 0.0, 0.75};
  const int edge_windows[] = {5, 10};
  int index = 0;
  for (int windows : edge_windows) {
    drn::AcqSettings settings = a.settings;
    settings.edge_noncoh = windows;
    std::string line;
    for (double late : offsets) {
      index++;
      RecordCase c;
      c.kind = RECORD_VERIFIED;
      c.hz = -9800.0;
      c.search_noncoh = 2;
      c.noncoh = windows;
      c.phase = 1900 + 1303 * index;
      c.late = late;
      c.prn = 5 + 5 * index;
      c.seed = 1800 + uint32_t(index);
      c.first = 5'000'000 + 3'000'000 * uint64_t(index);
      RecordRun run = model_record(a, c, settings);
      if (!check.expect(run.found, format("EDGE.NONCOH %d, chip 0 %+.2f samples: outcome %d", windows, late,
                                          run.model.outcome)))
        continue;
      int correction = drn::acq_drift_correction(run.rate, windows, settings.drift);
      check.expect(run.model.candidate_bin == 16 && !run.model.edge_alias && run.model.dwells.size() == 2,
                   format("EDGE.NONCOH %d: bin %d, alias %d, %zu dwells", windows,
                          drn::acq_bin_index(run.model.candidate_bin), run.model.edge_alias,
                          run.model.dwells.size()));
      if (windows == 5)
        check.expect(correction == -1, format("EDGE.NONCOH 5: drift correction %+d, -1 expected", correction));
      check.expect(std::fabs(run.start_error) <= 0.25,
                   format("EDGE.NONCOH %d, chip 0 %+.2f samples: start error %+.3f chip (code_fine %+d)", windows,
                          late, run.start_error, run.model.code_fine));
      line += format("  %+.2f: c %+d, code_fine %+d, start error %+.3f chip", late, correction, run.model.code_fine,
                     run.start_error);
    }
    std::printf("  EDGE.NONCOH %d:%s\n", windows, line.c_str());
  }
  results.check("edge_first_dwell_wins", check.ok(), check.why());
}

// Records whose cell lies past the wrap of its pass (phase below L/2 at the capture), dwells and re-searches at
// +/-10,000 Hz with N = 4 on the model, and one re-search on the design
void code_fine_wrap(Acq &a, drn::Results &results) {
  {
    drn::Checker check;
    drn::AcqSettings settings = a.settings;
    settings.edge_noncoh = 4;
    const RecordKind kinds[] = {RECORD_VERIFIED, RECORD_RESEARCH};
    const double dopplers[] = {10000.0, -10000.0};
    const double offsets[] = {-0.75, 0.0, 0.75};
    // chip 0 lies at most 3/4 sample from a whole sample, so an exact record is within 1/8 chip
    const double tight = 0.125 + 1e-6;
    int index = 0;
    int wrapped = 0;
    int before_over = 0;
    for (RecordKind kind : kinds) {
      for (double hz : dopplers) {
        std::string line;
        for (double late : offsets) {
          index++;
          RecordCase c;
          c.kind = kind;
          c.hz = hz;
          // bins 14 and -15 of the search, so that a dwell is no edge dwell
          c.search_hz = hz > 0 ? 937.5 : -937.5;
          c.search_noncoh = 4;
          c.noncoh = 4;
          c.phase = 10 + 9 * index;
          c.late = late;
          c.prn = 2 + 5 * index;
          c.seed = 1900 + uint32_t(index);
          c.first = 6'000'000 + 3'000'000 * uint64_t(index);
          RecordRun run = model_record(a, c, settings);
          if (!check.expect(run.found, format("%+.0f Hz, chip 0 %+.2f samples: outcome %d", hz, late,
                                              run.model.outcome)))
            continue;
          bool wrap = run.pass->tau0 + run.cell.address >= drn::ACQ_PHASES;
          wrapped += wrap;
          if (std::fabs(run.unwrapped_error) > tight) before_over++;
          check.expect(std::fabs(run.start_error) <= tight,
                       format("%s %+.0f Hz, chip 0 %+.2f samples: start error %+.3f chip (phase %d, code_fine %+d)",
                              kind == RECORD_VERIFIED ? "dwell" : "re-search", hz, late, run.start_error,
                              run.model.code_phase, run.model.code_fine));
          line += format("\n    %+.2f: phase %d, tau0 %d, address %d, alias %d, code_fine %+d (%+d unwrapped), start "
                         "error %+.3f (%+.3f) chip",
                         late, run.model.code_phase, run.pass->tau0, run.cell.address, run.model.edge_alias,
                         run.model.code_fine, run.unwrapped_fine, run.start_error, run.unwrapped_error);
        }
        std::printf("  %s %+.0f Hz:%s\n", kind == RECORD_VERIFIED ? "dwell" : "re-search", hz, line.c_str());
      }
    }
    std::printf("  %d of %d records from wrapped cells, %d beyond 1/8 chip with the correction of an unwrapped cell\n",
                wrapped, index, before_over);
    check.expect(wrapped == index, format("%d of %d records from wrapped cells", wrapped, index));
    results.check("code_fine_wrap", check.ok(), check.why());
  }

  // re-search at -10,000 Hz with N = 4 whose propagated centre is 100
  {
    drn::Checker check;
    const uint64_t start = a.env.count + 20000;
    const double hz = -10000.0;
    const int phase = 100;
    const double epoch = double(start) + 3.0 * phase + 0.5;
    drn::Satellite sat = place_epoch(a.code(57), 55.0, hz, epoch);
    auto &source = a.env.signals[0];
    source.present = false;
    source.noise_seed = 1913;
    source.others.assign(1, sat);
    a.env.plan_start = [start](int) { return start; };
    a.set_gen(14, 2);
    Search s = research_search(a, 57, 14, hz);
    s.request.noncoh = 4;
    s.request.phase_count = start - 1 - 600'000;
    double chips = drn::SignalSynth::CHIP_RATE * (1.0 + hz / drn::SignalSynth::CARRIER_HZ);
    double period = double(drn::ACQ_CODE_LENGTH) * drn::SignalSynth::SAMPLE_RATE / chips;
    double ahead = std::fmod(epoch + 0.5 - double(s.request.phase_count + drn::ACQ_EPOCH_OFFSET), period);
    s.request.centre_phase = int(std::lround(ahead / 3.0)) % drn::ACQ_PHASES;
    drn::AcqResult model;
    Seen seen;
    if (run_research(a, s, check, model, seen)) {
      if (check.expect(model.outcome == drn::ACQ_FOUND && a.env.handovers.size() == 1,
                       format("outcome %d, %zu handovers", model.outcome, a.env.handovers.size()))) {
        const auto &h = acq::handover_layout();
        const Bits &record = a.env.handovers[0];
        int code_phase = int(h.get(record, "code_phase"));
        double error = epoch_error(sat, h.get(record, "capture_count"), code_phase, acq::code_fine(record));
        double start_error = (0.5 - error) / 6.0;
        std::printf("  design re-search: phase %d, code_fine %+d, start error %+.3f chip\n", code_phase,
                    acq::code_fine(record), start_error);
        check.expect(code_phase < LANES / 2, format("phase %d, a cell past the wrap expected", code_phase));
        check.expect(std::fabs(start_error) <= 0.125 + 1e-6, format("start error %+.3f chip", start_error));
      }
    }
    check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
    results.check("code_fine_wrap_rtl", check.ok(), check.why());
    a.env.plan_start = nullptr;
    source.others.clear();
  }
}

// Re-searches at (-8,000 Hz, N = 3), (+9,800 Hz, N = 10) and (-10,000 Hz, N = 4) on the model, with chip 0 at 12
// offsets spread evenly over one input sample around the start that the cell names. The mean start error of each set
// is within 0.03 chip. The same records with the step and the drift each rounded to whole samples are printed beside.
void code_fine_round(Acq &a, drn::Results &results) {
  drn::Checker check;
  struct Set {
    double hz;
    int noncoh;
  };
  const Set sets[] = {{-8000.0, 3}, {9800.0, 10}, {-10000.0, 4}};
  const int offsets = 12;
  int index = 0;
  for (const auto &set : sets) {
    ErrorStats once;
    ErrorStats separate;
    for (int i = 0; i < offsets; i++) {
      index++;
      RecordCase c;
      c.kind = RECORD_RESEARCH;
      c.hz = set.hz;
      c.noncoh = set.noncoh;
      c.phase = 700 + 1531 * index;
      c.late = -0.5 + (i + 0.5) / offsets;
      c.prn = 1 + (index * 17) % 63;
      c.seed = 2000 + uint32_t(index);
      c.first = 7'000'000 + 3'000'000 * uint64_t(index);
      RecordRun run = model_record(a, c, a.settings);
      if (!check.expect(run.found, format("%+.0f Hz, chip 0 %+.3f samples: outcome %d", set.hz, c.late,
                                          run.model.outcome)))
        continue;
      once.values.push_back(run.start_error);

      // whole-sample step at 14 / 64 and 57 / 64 plus the drift rounded alone
      const auto &pass = *run.pass;
      const int lanes = int(pass.cells.size() / drn::ACQ_BINS);
      auto above = [&](int address) {
        uint32_t value = address < 0 || address >= lanes ? pass.floor
                                                          : pass.cells[size_t(address) * drn::ACQ_BINS + run.cell.bin];
        return int64_t(value > pass.floor ? value - pass.floor : 0);
      };
      int64_t early = above(run.cell.address - 1);
      int64_t late = above(run.cell.address + 1);
      int64_t centre = above(run.cell.address);
      int64_t difference = std::abs(late - early);
      int step = 64 * difference > 57 * centre ? 2 : 64 * difference > 14 * centre ? 1 : 0;
      if (late <= early) step = -step;
      bool wrapped = pass.tau0 + run.cell.address >= drn::ACQ_PHASES;
      int fine = std::clamp(step + drn::acq_drift_correction(run.rate, pass.noncoh, pass.drift, wrapped), -2, 2);
      separate.values.push_back(
          (0.5 - epoch_error(run.sat, run.model.capture_count, run.model.code_phase, fine)) / 6.0);
    }
    std::printf("  %+.0f Hz, N = %d: mean start error %+.4f chip, largest %.4f (rounded separately: mean %+.4f, "
                "largest %.4f)\n",
                set.hz, set.noncoh, once.mean(), once.worst(), separate.mean(), separate.worst());
    check.expect(once.values.size() == size_t(offsets), format("%zu of %d records", once.values.size(), offsets));
    check.expect(std::fabs(once.mean()) <= 0.03,
                 format("%+.0f Hz, N = %d: mean start error %+.4f chip", set.hz, set.noncoh, once.mean()));
  }
  results.check("code_fine_round", check.ok(), check.why());
}

// abort written in every cycle near the end of a search, and once while the handover record waits
struct EndMarks {
  uint64_t offer = 0;
  uint64_t done = 0;
};

struct EndSlot {
  bool filled = false;
  int outcome = 0;
  int handovers = 0;
  int evt_dones = 0;
  int evt_handovers = 0;
  int errors = 0;
  uint64_t done = 0;
  uint64_t submitted = 0;
  uint64_t written = 0;
  bool same = false;
  bool checked = false;
  bool next_ok = false;
  char why[200] = {};
};

void watch_end(Acq &a, EndMarks &marks) {
  marks = EndMarks{};
  a.bench.at_edge = [&a, &marks] {
    if (a.bench.top.handover_valid && !marks.offer) marks.offer = a.bench.cycle;
    if (a.bench.top.evt_done && !marks.done) marks.done = a.bench.cycle;
  };
}

bool same_result(const Seen &x, const Seen &y) {
  return x.result == y.result && x.phase == y.phase && x.doppler == y.doppler && x.peak == y.peak &&
         x.second == y.second && x.floor == y.floor && x.count == y.count && x.age == y.age && x.fine == y.fine;
}

// the result of the ended search, and the next request submitted in the first cycle after its evt_done
void run_next(Acq &a, const Search &next, bool submit, EndSlot &slot, Seen &ended, EndMarks &marks) {
  drn::Checker check;
  slot.submitted = a.bench.cycle;
  if (submit) {
    auto submitted = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
    check.expect(submitted.done && !submitted.error, "next submit refused");
    // an abort written after evt_done has nothing to wait for, so its submit follows the write
    check.expect(slot.submitted == slot.done + 1 || slot.done + 1 < slot.written, format("next submit in cycle %llu, evt_done in %llu",
                                                          (unsigned long long)slot.submitted,
                                                          (unsigned long long)slot.done));
  } else {
    a.bench.step(4);
  }
  slot.handovers = int(a.env.handovers.size());
  slot.evt_handovers = a.env.evt_handovers;
  slot.evt_dones = a.env.evt_dones;
  a.env.clear_log();
  ended = a.read_result();
  slot.outcome = ended.outcome();
  slot.next_ok = !submit;
  if (!submit) return;
  marks.done = 0;
  if (check.expect(a.wait_done(1, 8'000'000), "next search never finished")) {
    a.bench.step(4);
    Seen seen = a.read_result();
    try {
      drn::AcqResult model = run_model(a, next, check, false);
      compare_result(a, next, model, seen, check);
    } catch (const std::exception &error) {
      check.fail(error.what());
    }
  }
  slot.next_ok = check.ok();
  if (!check.ok()) std::snprintf(slot.why, sizeof slot.why, "%s", check.why().c_str());
}

void abort_end_case(Acq &a, drn::Results &results, bool verify, const char *name, int &latency) {
  drn::Checker check;
  a.signal(0, 9, 48, verify ? -2600 : 1500, verify ? 4321.5 : 2222.5, verify ? 83 : 82);
  Search s = a.search(9, 1, 0, 1);
  s.request.start_phase = (a.predicted_phase(0) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
  s.request.fresh = true;
  s.request.verify = verify;
  s.request.handover = true;
  s.request.channel = 4;
  s.request.gen = a.gens[4];
  // another PRN on the last capture, so that drn_snap serves the next request by reuse
  Search next = a.search(10, 1, 0, 1);

  // the search runs to its last cap_done here, and every branch starts from that state
  a.env.clear_log();
  check.expect(!a.submit(s).error, "submit refused");
  int captures = verify ? 2 : 1;
  bool captured = check.expect(a.bench.wait_for([&] { return a.env.done_pulses >= captures; }, 8'000'000),
                               "no cap_done");
  if (!captured) {
    results.check(name, false, check.why());
    return;
  }
  uint64_t cap_done = a.bench.cycle;

  const int span = 64;
  const int slots = span + 8;
  auto *shared = static_cast<EndSlot *>(
      mmap(nullptr, sizeof(EndSlot) * (slots + 2), PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0));
  if (shared == MAP_FAILED) {
    results.check(name, false, "no shared memory for the branches");
    return;
  }
  for (int i = 0; i < slots + 2; i++) new (&shared[i]) EndSlot();
  EndSlot &base = shared[slots];
  Seen *base_seen = static_cast<Seen *>(
      mmap(nullptr, sizeof(Seen), PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0));
  uint64_t *base_offer = static_cast<uint64_t *>(
      mmap(nullptr, sizeof(uint64_t), PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0));
  EndMarks marks;
  drn::Branches branches;

  // unaborted run, against the model
  branches.fork(format("%s_base", name), [&](drn::Results &) {
    drn::Checker run;
    watch_end(a, marks);
    run.expect(a.wait_done(1, 8'000'000), "no evt_done");
    a.bench.step(4);
    Seen seen = a.read_result();
    try {
      drn::AcqResult model = run_model(a, s, run, false);
      compare_result(a, s, model, seen, run);
      run.expect(model.outcome == (verify ? drn::ACQ_VERIFIED : drn::ACQ_FOUND) && model.handover,
                 format("model outcome %d handover %d, a handed-over find expected", model.outcome, model.handover));
    } catch (const std::exception &error) {
      run.fail(error.what());
    }
    base.errors = a.bench.new_errors();
    base.done = marks.done;
    *base_offer = marks.offer;
    *base_seen = seen;
    base.filled = run.ok() && base.errors == 0 && marks.offer && marks.done > marks.offer;
    if (!run.ok()) std::snprintf(base.why, sizeof base.why, "%s", run.why().c_str());
  });
  branches.collect(results);
  if (!check.expect(base.filled, format("unaborted run: %s, %d assertions", base.why, base.errors))) {
    results.check(name, false, check.why());
    return;
  }
  uint64_t offer = *base_offer;
  uint64_t result = base.done;

  // every branch stages the next request, then writes CMD.ABORT in its own cycle
  uint64_t first = std::min(offer, result - span);
  a.bench.step(first - 20 - a.bench.cycle);
  int count = int(result + 2 - first) + 1;
  if (count > slots) count = slots;
  for (int k = 0; k <= count; k++) {
    bool waiting = k == count;
    branches.fork(waiting ? format("%s_waiting", name) : format("%s_%d", name, k), [&, k, waiting](drn::Results &) {
      EndSlot &slot = shared[waiting ? slots + 1 : k];
      // The capture's NCO word lies half a bin above the request's, so the next request names the word below it to
      // be served by reuse. The first branch keeps the capture's own word and so asks for a new capture.
      Search reuse = next;
      if (!a.env.captures.empty())
        reuse.request.nco_offset = a.env.captures.back().nco - (k == 0 && !waiting ? 0 : drn::ACQ_HALF_BIN_WORD);
      a.stage(reuse);
      watch_end(a, marks);
      if (waiting) {
        a.env.handover_hold = true;
        a.bench.step(offer + 3 - a.bench.cycle);
      } else {
        a.bench.step(first + k - a.bench.cycle);
      }
      auto abort = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT);
      slot.written = a.bench.cycle;
      if (waiting) {
        a.bench.step(10);
        a.env.handover_hold = false;
      }
      bool finished = abort.done && !abort.error && a.wait_done(1, 200'000);
      slot.done = marks.done;
      Seen ended;
      // the next request runs around the end of the window and in every eighth branch, to bound the run time
      uint64_t written = first + k;
      bool submit = waiting || k % 8 == 0 || (written + 12 >= offer && written <= offer + 4);
      slot.checked = submit;
      if (finished)
        run_next(a, reuse, submit, slot, ended, marks);
      else
        std::snprintf(slot.why, sizeof slot.why, "abort refused or no evt_done");
      slot.same = same_result(ended, *base_seen);
      slot.errors = a.bench.new_errors();
      slot.filled = finished;
    });
    // two branches at a time
    if (k % 2 == 1 || k == count) branches.collect(results);
  }

  // an abort seen before the offer ends the search, one seen at or after it is ignored
  int boundary = -1;
  drn::Checker sweep;
  for (int k = 0; k < count; k++) {
    const EndSlot &slot = shared[k];
    if (!slot.filled) {
      sweep.fail(format("abort %d cycles before the offer: %s", int(offer - first) - k, slot.why));
      continue;
    }
    bool aborted = slot.outcome == drn::ACQ_ABORTED;
    if (!aborted && boundary < 0) boundary = k;
    if (boundary >= 0 && aborted) sweep.fail(format("aborted again %d cycles before the offer", int(offer - first) - k));
    if (aborted)
      sweep.expect(slot.handovers == 0 && slot.evt_handovers == 0 && slot.evt_dones == 1,
                   format("abort %d cycles before the offer: %d handovers, %d evt_handover, %d evt_done",
                          int(offer - first) - k, slot.handovers, slot.evt_handovers, slot.evt_dones));
    else
      sweep.expect(slot.same && slot.handovers == 1 && slot.evt_handovers == 1 && slot.evt_dones == 1,
                   format("ignored abort %d cycles before the offer: outcome %d, same result %d, %d handovers, "
                          "%d evt_handover, %d evt_done",
                          int(offer - first) - k, slot.outcome, slot.same, slot.handovers, slot.evt_handovers,
                          slot.evt_dones));
    sweep.expect(slot.next_ok, format("next request after the abort %d cycles before the offer: %s",
                                      int(offer - first) - k, slot.why));
    sweep.expect(slot.errors == 0, format("%d assertions with the abort %d cycles before the offer", slot.errors,
                                          int(offer - first) - k));
  }
  if (sweep.expect(boundary >= 0, "every abort up to the result ended the search")) {
    latency = int(offer - first) - boundary;
    sweep.expect(latency >= 0 && latency <= 3, format("last abort that ends the search is written %d cycles before "
                                                      "the offer", latency + 1));
  }
  if (std::getenv("DRN_VERBOSE"))
    std::printf("  %s: offer %llu cycles after cap_done, result %llu cycles after the offer, CMD write %d cycles ahead\n",
                name, (unsigned long long)(offer - cap_done), (unsigned long long)(result - offer), latency);
  results.check(format("%s_sweep", name), sweep.ok(), sweep.why());
  // the write takes effect in the cycle it is presented, so the last one that aborts is presented just before the offer
  results.check(format("%s_cmd_cycle", name), latency == 0,
                format("the last abort that ends the search is presented %d cycles before the offer", latency + 1));

  const EndSlot &held = shared[slots + 1];
  drn::Checker waiting;
  waiting.expect(held.filled && held.outcome == base_seen->outcome() && held.same && held.handovers == 1 &&
                     held.evt_dones == 1 && held.next_ok && held.errors == 0,
                 format("abort while the record waits: outcome %d, same result %d, %d handovers, %d evt_done, "
                        "%d assertions, %s",
                        held.outcome, held.same, held.handovers, held.evt_dones, held.errors, held.why));
  results.check(format("%s_waiting", name), waiting.ok(), waiting.why());
  munmap(shared, sizeof(EndSlot) * (slots + 2));
  munmap(base_seen, sizeof(Seen));
  munmap(base_offer, sizeof(uint64_t));
  a.bench.at_edge = nullptr;
  a.bench.step(offer + 200 - a.bench.cycle);
}

// a pass from 128 phases below 20,460 across the wrap, with the satellite past it
void pass_wrap(Acq &a, drn::Results &results) {
  drn::Checker check;
  a.signal(0, 31, 48, -1400.0, 0.0, 1901);
  int phase = a.predicted_phase(0);
  a.env.signals[0].chip_at_zero = std::fmod(double(phase - 40) / 2.0 + 10230.0, 10230.0);
  Search s = a.search(31, 1, drn::ACQ_PHASES - 128, 1);
  s.request.fresh = true;
  s.request.alpha = 0x0400;
  s.request.beta = 0x0180;
  drn::AcqResult model;
  Seen seen;
  if (run_search(a, s, check, model, seen)) {
    double truth = drn::acq_true_phase(a.env.signals[0], seen.count);
    check.expect(seen.outcome() == drn::ACQ_FOUND && seen.phase < 128,
                 format("outcome %d phase %u, a find past the wrap expected", seen.outcome(), seen.phase));
    check.expect(std::fabs(std::remainder(double(seen.phase) - truth, double(drn::ACQ_PHASES))) <= 2.0,
                 format("phase %u, true %.2f", seen.phase, truth));
  }
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("pass_wrap", check.ok(), check.why());
}

// SCALE.PARTIAL_SHIFT of 0: every partial and cell against the model
void partial_shift_zero(Acq &a, drn::Results &results) {
  a.settings.partial_shift = 0;
  setup_settings(a);
  a.signal(0, 32, 46, 900.0, 4000.5, 1911);
  Search s = a.search(32, 1, 0, 1);
  s.request.start_phase = (a.predicted_phase(0) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
  s.request.fresh = true;
  for (auto &ram : acq::probe().rams) ram.logging = true;
  drn::Checker check;
  drn::AcqResult model;
  Seen seen;
  if (run_search(a, s, check, model, seen, true)) {
    acq::compare_partials(model, LANES, check);
    acq::compare_cells(model.passes.back(), LANES, check);
  }
  for (auto &ram : acq::probe().rams) ram.logging = false;
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("partial_shift_zero", check.ok(), check.why());
  a.settings.partial_shift = drn::AcqSettings{}.partial_shift;
  setup_settings(a);
}

// RESEARCH and RESEARCH_THRESH written, then rewritten while the re-search waits behind a host search
void research_registers(Acq &a, drn::Results &results) {
  drn::Checker check;
  const uint32_t thresh = 0x0200 << 16 | 0x0600;
  check.expect(!a.regs.write(DRN_ACQ_RESEARCH, 3).error && !a.regs.write(DRN_ACQ_RESEARCH_THRESH, thresh).error,
               "write refused");
  uint32_t noncoh = a.regs.read(DRN_ACQ_RESEARCH).data;
  uint32_t read = a.regs.read(DRN_ACQ_RESEARCH_THRESH).data;
  check.expect(noncoh == 3 && read == thresh, format("RESEARCH %08x RESEARCH_THRESH %08x", noncoh, read));

  a.signal(0, 34, 47, -3300.0, 6543.2, 1921);
  Search host = a.search(35, 1, 0, 1);
  host.request.fresh = true;
  a.set_gen(14, 2);
  Search s = research_search(a, 34, 14, -3300.0);
  s.request.noncoh = 3;
  s.request.alpha = 0x0600;
  s.request.beta = 0x0200;
  a.env.clear_log();
  check.expect(!a.submit(host).error, "host submit refused");
  drive_research(a, s, s.request.nco_offset);
  a.regs.write(DRN_ACQ_RESEARCH, 1);
  a.regs.write(DRN_ACQ_RESEARCH_THRESH, 0x01000100);
  if (check.expect(a.wait_done(1, 4'000'000), "host search never finished")) {
    a.env.clear_log();
    a.bench.step(2);
    if (check.expect(a.wait_done(1, 10'000'000), "no evt_done")) {
      a.bench.step(4);
      Seen seen = a.read_result();
      try {
        drn::AcqResult model = run_model(a, s, check, false);
        compare_result(a, s, model, seen, check);
        check.expect(seen.outcome() == drn::ACQ_FOUND, format("outcome %d", seen.outcome()));
      } catch (const std::exception &error) {
        check.fail(error.what());
      }
    }
  }
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("research_registers", check.ok(), check.why());
}

// a re-search whose phase count lies 2^32 samples before its capture ends REJECTED without a pass
void research_old(Acq &a, drn::Results &results) {
  drn::Checker check;
  a.signal(0, 36, 47, 1200.0, 222.2, 1931);
  a.set_gen(15, 8);
  // one window, because the re-search ends before its pass
  a.regs.write(DRN_ACQ_RESEARCH, 1);
  Search s = research_search(a, 36, 15, 1200.0);
  s.request.noncoh = 1;
  a.env.plan_start = [&s](int) { return s.request.phase_count + (uint64_t(1) << 32) + 1; };
  drn::AcqResult model;
  Seen seen;
  if (run_research(a, s, check, model, seen)) {
    check.expect(seen.outcome() == drn::ACQ_REJECTED && a.env.replays.empty(),
                 format("outcome %d, %zu replays", seen.outcome(), a.env.replays.size()));
    check.expect(!a.env.captures.empty() && a.env.captures[0].start_count == s.request.phase_count + (1ull << 32) + 1,
                 "capture not at the planned count");
  }
  a.env.plan_start = nullptr;
  a.regs.write(DRN_ACQ_RESEARCH, 4);
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("research_old", check.ok(), check.why());
}

// dwells 2^32 - 1 and 2^32 samples after the search capture: the first is propagated, the second fails without a pass
void dwell_old(Acq &a, drn::Results &results) {
  // bin 4 centre, so that the phase is still in the box after 70 s
  a.signal(0, 38, 48, 4.5 * 625.0, 3210.5, 1941);
  Search s = a.search(38, 1, 0, 1);
  s.request.start_phase = (a.predicted_phase(0) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
  s.request.fresh = true;
  s.request.verify = true;
  s.request.alpha = 0x0400;
  s.request.beta = 0x0180;
  uint64_t first = 0;
  uint64_t dt = 0;
  a.env.plan_start = [&a, &first, &dt](int) {
    if (!first) {
      first = a.env.count + 40;
      return first;
    }
    return first + dt;
  };

  // both dwells follow the same search capture, so the runs part at its cap_done
  drn::Checker setup;
  a.env.clear_log();
  acq::probe().clear_logs();
  auto submitted = a.submit(s);
  setup.expect(submitted.done && !submitted.error, "submit refused");
  setup.expect(a.bench.wait_for([&] { return a.env.done_pulses > 0; }, 6'000'000), "no cap_done");
  const struct {
    uint64_t dt;
    const char *name;
  } cases[] = {{(uint64_t(1) << 32) - 1, "dwell_old_propagated"}, {uint64_t(1) << 32, "dwell_old_rejected"}};
  drn::Branches branches;
  for (const auto &c : cases) {
    branches.fork(c.name, [&](drn::Results &own) {
      drn::Checker check = setup;
      dt = c.dt;
      if (check.expect(a.wait_done(1, 40'000'000), "no evt_done")) {
        a.bench.step(4);
        Seen seen = a.read_result();
        try {
          drn::AcqResult model = run_model(a, s, check, false);
          compare_result(a, s, model, seen, check);
        } catch (const std::exception &error) {
          check.fail(error.what());
        }
        bool old = dt >= (uint64_t(1) << 32);
        check.expect(a.env.captures.size() == 2 && a.env.captures[1].start_count - a.env.captures[0].start_count == dt,
                     "captures not at the planned counts");
        check.expect(old ? seen.outcome() == drn::ACQ_REJECTED && a.env.replays.size() == 1
                         : seen.outcome() == drn::ACQ_VERIFIED && a.env.replays.size() == 2,
                     format("outcome %d, %zu replays", seen.outcome(), a.env.replays.size()));
      }
      check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
      own.check(c.name, check.ok(), check.why());
    });
    branches.collect(results);
  }
  a.env.plan_start = nullptr;
}

// a count 2^32 ahead from the dwell's replay on saturates the age of the record
void age_saturation(Acq &a, drn::Results &results) {
  drn::Checker check;
  a.signal(0, 39, 48, -700.0, 765.4, 1951);
  Search s = a.search(39, 1, 0, 1);
  s.request.start_phase = (a.predicted_phase(0) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
  s.request.fresh = true;
  s.request.verify = true;
  s.request.handover = true;
  s.request.channel = 16;
  s.request.gen = a.gens[16];
  s.request.alpha = 0x0400;
  s.request.beta = 0x0180;
  a.env.clear_log();
  acq::probe().clear_logs();
  check.expect(!a.submit(s).error, "submit refused");
  bool jumped = a.bench.wait_for([&] { return a.env.replays.size() >= 2; }, 6'000'000);
  check.expect(jumped, "no dwell replay");
  a.env.jump(uint64_t(1) << 32);
  if (check.expect(a.wait_done(1, 4'000'000), "no evt_done")) {
    a.bench.step(4);
    Seen seen = a.read_result();
    try {
      drn::AcqResult model = run_model(a, s, check, false);
      compare_result(a, s, model, seen, check);
    } catch (const std::exception &error) {
      check.fail(error.what());
    }
    check.expect(seen.outcome() == drn::ACQ_VERIFIED && seen.age == 0xffffffffu,
                 format("outcome %d, AGE %08x", seen.outcome(), seen.age));
    check.expect(a.env.handovers.size() == 1 &&
                     acq::handover_layout().get(a.env.handovers[0], "age") == 0xffffffffull,
                 "record age not saturated");
  }
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("age_saturation", check.ok(), check.why());
}

// handover_ready or replay_req_ready held low in one branch and not in the other
struct HoldSlot {
  bool filled = false;
  bool ok = false;
  bool stable = true;
  Seen seen;
  uint32_t record[24] = {};
  int records = 0;
  int errors = 0;
  char why[200] = {};
};

void hold_case(Acq &a, drn::Results &results, bool replay, const char *name) {
  const int hold = 3000;
  a.signal(0, 42, 48, replay ? 3900.0 : -4700.0, replay ? 1500.5 : 2600.5, replay ? 1961 : 1962);
  Search s = a.search(42, 1, 0, 2);
  s.request.start_phase = (a.predicted_phase(0) - LANES + drn::ACQ_PHASES) % drn::ACQ_PHASES;
  s.request.fresh = true;
  s.request.handover = true;
  s.request.channel = 17;
  s.request.gen = a.gens[17];
  s.request.alpha = 0x0400;
  s.request.beta = 0x0180;
  auto *slots = static_cast<HoldSlot *>(
      mmap(nullptr, 2 * sizeof(HoldSlot), PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0));
  if (slots == MAP_FAILED) {
    results.check(name, false, "no shared memory for the branches");
    return;
  }
  for (int i = 0; i < 2; i++) new (&slots[i]) HoldSlot();
  a.env.clear_log();
  a.submit(s);
  // both runs share the capture, and each holds only what comes after it
  a.bench.wait_for([&] { return a.env.done_pulses > 0; }, 6'000'000);
  drn::Branches branches;
  for (int held = 0; held < 2; held++) {
    branches.fork(format("%s_%s", name, held ? "held" : "free"), [&, held](drn::Results &) {
      HoldSlot &slot = slots[held];
      drn::Checker run;
      Bits offered;
      bool seen_offer = false;
      a.bench.at_edge = [&] {
        if (!a.bench.top.handover_valid) return;
        Bits now = drn::from_port(a.bench.top.handover, acq::handover_layout().width());
        if (!seen_offer) offered = now;
        for (int w = 0; seen_offer && w * 32 < now.width(); w++) slot.stable = slot.stable && now.word(w) == offered.word(w);
        seen_offer = true;
      };
      if (held && replay) {
        // the second pass's request waits
        run.expect(a.bench.wait_for([&] { return a.env.replays.size() == 1 && a.bench.top.replay_req_valid; }, 6'000'000),
                   "no second replay request");
        a.bench.top.replay_hold = 1;
        a.bench.step(hold);
        a.bench.top.replay_hold = 0;
      } else if (held) {
        a.env.handover_hold = true;
        run.expect(a.bench.wait_for([&] { return a.bench.top.handover_valid != 0; }, 6'000'000), "no record offered");
        a.bench.step(hold);
        run.expect(a.env.evt_dones == 0 && a.env.evt_handovers == 0, "evt_done or evt_handover while the record waits");
        a.env.handover_hold = false;
      }
      if (run.expect(a.wait_done(1, 6'000'000), "no evt_done")) {
        a.bench.step(4);
        slot.seen = a.read_result();
        slot.seen.cycles = a.regs.read(DRN_ACQ_CYCLES).data;
        try {
          drn::AcqResult model = run_model(a, s, run, false);
          compare_result(a, s, model, slot.seen, run);
        } catch (const std::exception &error) {
          run.fail(error.what());
        }
      }
      slot.records = int(a.env.handovers.size());
      if (slot.records == 1)
        for (int w = 0; w * 32 < a.env.handovers[0].width() && w < 24; w++) slot.record[w] = a.env.handovers[0].word(w);
      slot.errors = a.bench.new_errors();
      slot.ok = run.ok();
      if (!run.ok()) std::snprintf(slot.why, sizeof slot.why, "%s", run.why().c_str());
      slot.filled = true;
      a.bench.at_edge = nullptr;
    });
    branches.collect(results);
  }
  drn::Checker check;
  const HoldSlot &free = slots[0];
  const HoldSlot &held = slots[1];
  for (const auto *slot : {&free, &held})
    check.expect(slot->filled && slot->ok && slot->errors == 0 && slot->stable && slot->records == 1,
                 format("%s run: %s, %d assertions, record stable %d, %d records", slot == &free ? "free" : "held",
                        slot->why, slot->errors, slot->stable, slot->records));
  // the wait for handover_ready is not counted, and a replay request that waits shifts the 32-cycle grid
  int extra = int(held.seen.cycles) - int(free.seen.cycles);
  check.expect(replay ? extra >= hold && extra < hold + 32 : extra == 0,
               format("CYCLES %u held, %u free", held.seen.cycles, free.seen.cycles));
  // a record that waits keeps the age taken when it was offered, and a later record is older
  bool same_record = true;
  for (int w = 0; w < 24; w++) same_record = same_record && held.record[w] == free.record[w];
  check.expect(replay || same_record, "the held record differs from the free one");
  check.expect(held.seen.outcome() == free.seen.outcome() && held.seen.phase == free.seen.phase &&
                   held.seen.doppler == free.seen.doppler && held.seen.peak == free.seen.peak,
               "results differ");
  results.check(name, check.ok(), check.why());
  munmap(slots, 2 * sizeof(HoldSlot));
}

// CMD.ABORT while the capture request waits for cap_req_ready, then a submit in the first cycle after evt_done
void abort_cap_waiting(Acq &a, drn::Results &results) {
  drn::Checker check;
  a.signal(0, 43, 47, 1700.0, 999.5, 1971);
  Search s = a.search(43, 1, 0, 1);
  s.request.fresh = true;
  s.request.handover = true;
  s.request.channel = 18;
  s.request.gen = a.gens[18];
  Search next = a.search(44, 1, 3000, 1);
  next.request.fresh = true;
  a.env.clear_log();
  a.bench.top.cap_hold = 1;
  check.expect(!a.submit(s).error, "submit refused");
  bool waiting = a.bench.wait_for([&] { return a.bench.top.cap_req_valid != 0; }, 100'000);
  check.expect(waiting, "no capture request");
  a.bench.step(50);
  a.stage(next);
  auto abort = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT);
  check.expect(abort.done && !abort.error, "abort refused");
  a.bench.step(100);
  check.expect(a.bench.top.cap_req_valid != 0 && a.env.evt_dones == 0, "capture request withdrawn or search ended before it was accepted");
  a.bench.top.cap_hold = 0;
  if (check.expect(a.bench.wait_for([&] { return a.bench.top.evt_done != 0; }, 1'000'000), "no evt_done after abort")) {
    a.bench.step();
    auto submitted = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
    check.expect(submitted.done && !submitted.error, "submit after the abort refused");
    check.expect(a.env.captures.size() == 1 && a.env.abort_pulses == 1 && a.env.handovers.empty(),
                 format("%zu captures accepted, %d cap_abort cycles, %zu records", a.env.captures.size(),
                        a.env.abort_pulses, a.env.handovers.size()));
    Seen ended = a.read_result();
    check.expect(ended.outcome() == drn::ACQ_ABORTED, format("outcome %d after abort", ended.outcome()));
    a.env.clear_log();
    if (check.expect(a.wait_done(1, 4'000'000), "next search never finished")) {
      a.bench.step(4);
      Seen seen = a.read_result();
      try {
        drn::AcqResult model = run_model(a, next, check, false);
        compare_result(a, next, model, seen, check);
      } catch (const std::exception &error) {
        check.fail(error.what());
      }
    }
  }
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  results.check("abort_cap_waiting", check.ok(), check.why());
}

// CMD.ABORT presented in cycle t against the chapter's rule, each branch followed by a request in the first cycle
// after its evt_done
enum SweepEvent { AT_CAP_DONE, AT_REPLAY, AT_OFFER, AT_DONE };

struct SweepMarks {
  uint64_t cap_done[2] = {0, 0};
  uint64_t replay = 0;
  uint64_t offer = 0;
  uint64_t done = 0;
  int cap_dones = 0;
};

struct SweepBranch {
  SweepEvent event;
  int offset;
  // cycles the replay request waits, counted from the event
  int hold;
};

struct SweepSlot {
  bool filled = false;
  uint64_t written = 0;
  int outcome = 0;
  int records = 0;
  int status = -1;
  bool zero = true;
  int cap_aborts = 0;
  uint64_t cap_abort = 0;
  bool replays_whole = true;
  bool next_ok = false;
  int errors = 0;
  char why[200] = {};
};

void watch_sweep(Acq &a, SweepMarks &marks, SweepSlot *slot) {
  marks = SweepMarks{};
  a.bench.at_edge = [&a, &marks, slot] {
    auto &top = a.bench.top;
    if (top.cap_done && marks.cap_dones < 2) marks.cap_done[marks.cap_dones++] = a.bench.cycle;
    if (top.replay_req_valid && !marks.replay && marks.cap_dones > 0) marks.replay = a.bench.cycle;
    if (top.handover_valid && !marks.offer) marks.offer = a.bench.cycle;
    if (top.evt_done && !marks.done) marks.done = a.bench.cycle;
    if (slot && top.cap_abort) {
      slot->cap_aborts++;
      slot->cap_abort = a.bench.cycle;
    }
  };
}

uint64_t sweep_cycle(const SweepMarks &marks, SweepEvent event, int capture) {
  switch (event) {
    case AT_CAP_DONE: return marks.cap_done[capture];
    case AT_REPLAY: return marks.replay;
    case AT_OFFER: return marks.offer;
    default: return marks.done;
  }
}

void abort_sweep(Acq &a, drn::Results &results, const char *name, const std::function<void()> &launch,
                 const Search &next, const std::vector<SweepBranch> &plan, int capture, bool research = false) {
  const int count = int(plan.size());
  auto *slots = static_cast<SweepSlot *>(
      mmap(nullptr, sizeof(SweepSlot) * (count + 1), PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0));
  auto *base_marks = static_cast<SweepMarks *>(
      mmap(nullptr, sizeof(SweepMarks), PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0));
  if (slots == MAP_FAILED || base_marks == MAP_FAILED) {
    results.check(name, false, "no shared memory for the branches");
    return;
  }
  for (int i = 0; i <= count; i++) new (&slots[i]) SweepSlot();
  a.env.clear_log();
  launch();
  SweepMarks marks;
  drn::Branches branches;

  // The unaborted run and the branches share the run up to 100 snapshot samples (30 cycles each) before the end of
  // the capture that every event of the plan follows.
  watch_sweep(a, marks, nullptr);
  if (a.bench.wait_for([&] { return a.env.starts > capture && !a.env.captures.empty(); }, 8'000'000)) {
    int noncoh = std::min(a.env.captures.back().noncoh, 10);
    int samples = (noncoh + 1) * drn::ACQ_PHASES + drn::ACQ_PARTIAL_SAMPLES;
    a.bench.step(uint64_t(samples - 100) * 30);
  }

  // unaborted run for the event cycles and the result
  branches.fork(format("%s_base", name), [&](drn::Results &) {
    SweepSlot &base = slots[count];
    base.filled = a.wait_done(1, 8'000'000);
    a.bench.step(4);
    base.outcome = a.read_result().outcome();
    base.records = int(a.env.handovers.size());
    *base_marks = marks;
  });
  branches.collect(results);
  a.bench.at_edge = nullptr;
  const SweepSlot &base = slots[count];
  drn::Checker check;
  if (!check.expect(base.filled && base.outcome != drn::ACQ_ABORTED, "unaborted run did not finish")) {
    results.check(name, false, check.why());
    return;
  }

  // branches in order of their write, the parent stepped to just before each
  std::vector<int> order(count);
  for (int i = 0; i < count; i++) order[i] = i;
  auto when = [&](int i) { return sweep_cycle(*base_marks, plan[i].event, capture) + plan[i].offset; };
  std::sort(order.begin(), order.end(), [&](int x, int y) { return when(x) < when(y); });
  for (int n = 0; n < count; n++) {
    int i = order[n];
    uint64_t t = when(i);
    // staging the next request takes 16 cycles, and a branch that holds the replay request starts before the
    // request is made
    uint64_t fork_at = std::min(t, sweep_cycle(*base_marks, plan[i].event, capture)) - 24;
    if (a.bench.cycle < fork_at) a.bench.step(fork_at - a.bench.cycle);
    branches.fork(format("%s_%d", name, i), [&, i, t](drn::Results &) {
      SweepSlot &slot = slots[i];
      const SweepBranch &branch = plan[i];
      Search reuse = next;
      if (!a.env.captures.empty()) reuse.request.nco_offset = a.env.captures.back().nco - drn::ACQ_HALF_BIN_WORD;
      a.stage(reuse);
      watch_sweep(a, marks, &slot);
      uint64_t release = sweep_cycle(*base_marks, branch.event, capture) + branch.hold;
      if (branch.hold) a.bench.top.replay_hold = 1;
      if (a.bench.cycle > t) {
        std::snprintf(slot.why, sizeof slot.why, "branch started after its write cycle");
        return;
      }
      a.bench.step(t - a.bench.cycle);
      slot.written = a.bench.cycle;
      auto abort = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT);
      if (branch.hold) {
        if (a.bench.cycle < release) a.bench.step(release - a.bench.cycle);
        a.bench.top.replay_hold = 0;
      }
      bool finished = abort.done && !abort.error && a.wait_done(1, 2'000'000);
      if (!finished) {
        std::snprintf(slot.why, sizeof slot.why, "abort refused or no evt_done");
        return;
      }
      drn::Checker run;
      auto submitted = a.regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
      run.expect(submitted.done && !submitted.error, "next submit refused");
      slot.records = int(a.env.handovers.size());
      if (!a.env.handovers.empty()) {
        const auto &h = acq::handover_layout();
        const Bits &bits = a.env.handovers[0];
        slot.status = int(h.get(bits, "status"));
        for (const char *field : {"code_phase", "code_fine", "doppler", "capture_count", "age", "peak", "second", "floor"})
          slot.zero = slot.zero && h.get(bits, field) == 0;
      }
      for (const auto &replay : a.env.replays) slot.replays_whole = slot.replays_whole && replay.samples == uint64_t(replay.length);
      a.env.clear_log();
      slot.outcome = a.read_result().outcome();
      if (run.expect(a.wait_done(1, 4'000'000), "next search never finished")) {
        a.bench.step(4);
        Seen seen = a.read_result();
        try {
          drn::AcqResult model = run_model(a, reuse, run, false);
          compare_result(a, reuse, model, seen, run);
        } catch (const std::exception &error) {
          run.fail(error.what());
        }
      }
      slot.next_ok = run.ok();
      if (!run.ok()) std::snprintf(slot.why, sizeof slot.why, "%s", run.why().c_str());
      slot.errors = a.bench.new_errors();
      slot.filled = true;
      a.bench.at_edge = nullptr;
    });
    if (n % 2 == 1 || n == count - 1) branches.collect(results);
  }

  // the rule of the chapter for each write cycle t
  uint64_t cap_done = base_marks->cap_done[capture];
  for (int i = 0; i < count; i++) {
    const SweepSlot &slot = slots[i];
    uint64_t t = when(i);
    std::string where = format("abort at %+d from the event", plan[i].offset);
    if (!check.expect(slot.filled, format("%s: %s", where.c_str(), slot.why))) continue;
    bool ignored = (base_marks->offer && t >= base_marks->offer) || t >= base_marks->done;
    if (ignored) {
      check.expect(slot.outcome == base.outcome && slot.records == base.records,
                   format("%s: outcome %d with %d records, the unaborted run gives %d with %d", where.c_str(),
                          slot.outcome, slot.records, base.outcome, base.records));
    } else if (research) {
      check.expect(slot.outcome == drn::ACQ_ABORTED && slot.records == 1 && slot.status == drn::ACQ_HO_ABORTED &&
                       slot.zero,
                   format("%s: outcome %d with %d records, status %d, other fields zero %d", where.c_str(),
                          slot.outcome, slot.records, slot.status, slot.zero));
    } else {
      check.expect(slot.outcome == drn::ACQ_ABORTED && slot.records == 0,
                   format("%s: outcome %d with %d records", where.c_str(), slot.outcome, slot.records));
    }
    // a capture that ends in t or t + 1 ends normally, one that waits or runs on gets cap_abort in t + 2
    if (plan[i].event == AT_CAP_DONE && !ignored) {
      bool sent = t + 2 <= cap_done;
      check.expect(slot.cap_aborts == (sent ? 1 : 0) && (!sent || slot.cap_abort == t + 2),
                   format("%s: %d cap_abort cycles, last %+lld from t", where.c_str(), slot.cap_aborts,
                          (long long)(slot.cap_abort - t)));
    }
    check.expect(slot.replays_whole, format("%s: a requested replay was not read to its end", where.c_str()));
    check.expect(slot.next_ok, format("%s, next request: %s", where.c_str(), slot.why));
    check.expect(slot.errors == 0, format("%s: %d assertions", where.c_str(), slot.errors));
  }
  results.check(name, check.ok(), check.why());
  a.bench.at_edge = nullptr;
  a.wait_done(1, 8'000'000);
  a.bench.step(4);
  munmap(slots, sizeof(SweepSlot) * (count + 1));
  munmap(base_marks, sizeof(SweepMarks));
}

void abort_cmd(Acq &a, drn::Results &results) {
  // a search without handover: around its cap_done, while its replay request waits, and at its end
  {
    a.signal(0, 45, 48, 2100.0, 3456.5, 1981);
    Search s = a.search(45, 1, 0, 1);
    s.request.start_phase = (a.predicted_phase(0) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
    s.request.fresh = true;
    s.request.alpha = 0x0400;
    s.request.beta = 0x0180;
    Search next = a.search(46, 1, 5000, 1);
    std::vector<SweepBranch> plan;
    for (int offset = -2; offset <= 1; offset++) plan.push_back({AT_CAP_DONE, offset, 0});
    plan.push_back({AT_REPLAY, 10, 200});
    for (int offset = -2; offset <= 0; offset++) plan.push_back({AT_DONE, offset, 0});
    abort_sweep(a, results, "abort_cmd_search", [&] { a.submit(s); }, next, plan, 0);
  }

  // a verified search: in the dwell's cap_done cycle, during propagation and setup of the dwell pass
  {
    a.signal(0, 47, 48, -3900.0, 1212.5, 1982);
    Search s = a.search(47, 1, 0, 1);
    s.request.start_phase = (a.predicted_phase(0) - LANES / 2 + drn::ACQ_PHASES) % drn::ACQ_PHASES;
    s.request.fresh = true;
    s.request.verify = true;
    s.request.alpha = 0x0400;
    s.request.beta = 0x0180;
    Search next = a.search(48, 1, 5000, 1);
    std::vector<SweepBranch> plan;
    for (int offset : {-1, 0, 1, 2, 4, 8, 16, 32}) plan.push_back({AT_CAP_DONE, offset, 0});
    abort_sweep(a, results, "abort_cmd_dwell", [&] { a.submit(s); }, next, plan, 1);
  }

  // a re-search: up to its record
  {
    a.signal(0, 49, 48, 2600.0, 888.5, 1983);
    a.set_gen(19, 3);
    Search s = research_search(a, 49, 19, 2600.0);
    s.request.noncoh = 1;
    a.regs.write(DRN_ACQ_RESEARCH, 1);
    Search next = a.search(50, 1, 5000, 1);
    std::vector<SweepBranch> plan;
    for (int offset = -2; offset <= 0; offset++) plan.push_back({AT_OFFER, offset, 0});
    abort_sweep(a, results, "abort_cmd_research", [&] { drive_research(a, s, s.request.nco_offset); }, next, plan, 0,
                true);
    a.regs.write(DRN_ACQ_RESEARCH, 4);
  }
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Acq a;
  a.bench.arm_watchdog(600'000'000);
  std::string only = argc > 1 && argv[argc - 1][0] != '+' ? argv[argc - 1] : "";
  auto want = [&](const char *name) { return only.empty() || only == name; };

  // every group, and every case that runs alone, starts from its own reset and tick count
  auto begin = [&](const std::string &name) {
    a.restart(name);
    // dwells at alpha 4.0, above the reset values, so that the noise-only searches keep a margin from a false dwell
    a.settings = drn::AcqSettings{};
    a.settings.lanes = LANES;
    a.settings.verify_alpha = 0x0400;
    a.settings.edge_alpha = 0x0400;
    setup_settings(a);
    a.bench.new_errors();
  };
  auto group = [&](const char *name) {
    if (!want(name)) return false;
    begin(name);
    return true;
  };

  try {
    a.reset();
    a.bench.step(200);
    results.check("reset_quiet", a.bench.new_errors() == 0, "assertion failed in the design after reset");
    registers(a, results);
    if (group("bit_exact")) bit_exact(a, results);
    const struct {
      double hz;
      const char *name;
    } dopplers[] = {{-10000.0, "doppler_m10000"}, {-9800.0, "doppler_m9800"}, {0.0, "doppler_0"},
                    {9800.0, "doppler_p9800"},    {10000.0, "doppler_p10000"}};
    for (size_t i = 0; i < std::size(dopplers); i++) {
      if (!want("doppler") && !want(dopplers[i].name)) continue;
      begin(dopplers[i].name);
      doppler(a, results, dopplers[i].hz, dopplers[i].name, uint32_t(i + 1));
    }
    if (group("reuse")) {
      reuse(a, results);
      reuse_if_change(a, results);
    }
    if (group("abort")) {
      abort_case(a, results, false, "abort_capture");
      abort_case(a, results, true, "abort_replay");
    }
    if (group("noise")) noise_only(a, results);
    if (group("queue")) queue_full(a, results);
    if (want("queue_refused")) queue_refused(a, results, begin);
    if (group("research")) research(a, results);
    if (want("research_centre") || want("research_centre_on_bin") || want("research_centre_quarter"))
      research_centre(a, results, begin, only);
    if (group("research_length")) research_length(a, results);
    if (group("research_newer_gen")) research_generation(a, results);
    if (group("research_flush")) research_flush(a, results);
    if (group("research_duplicate_full")) research_duplicate_full(a, results);
    if (group("research_duplicate_host_submit")) research_duplicate_host_submit(a, results);
    if (group("research_flush_offer")) flush_offer(a, results);
    if (group("research_leave_stale")) leave_stale(a, results);
    if (group("research_host_submit_arrival")) host_submit_arrival(a, results);
    if (want("research_leave_run")) leave_running(a, results, begin);
    if (group("research_abort")) research_abort(a, results);
    if (group("research_max_age")) research_max_age(a, results);
    if (group("window_clamp")) window_clamp(a, results);
    if (group("research_not_found")) research_not_found(a, results);
    const char *strong_names[] = {"strong_found", "strong_verified", "strong_research"};
    for (int kind = 0; kind < 3; kind++) {
      if (!want("strong") && !want(strong_names[kind])) continue;
      begin(strong_names[kind]);
      strong(a, results, kind, strong_names[kind]);
    }
    if (group("stale")) stale_capture(a, results);
    if (group("reset")) reset_mid_search(a, results);
    if (group("phase")) phase_accuracy(a, results);
    if (group("handover_start")) handover_start(a, results);
    if (group("code_fine_edges")) code_fine_edges(a, results);
    if (group("code_fine_doppler")) code_fine_doppler(a, results);
    if (group("code_fine_doppler_rtl")) code_fine_doppler_rtl(a, results);
    if (group("code_fine_wrap")) code_fine_wrap(a, results);
    if (group("drift_scale")) drift_scale(a, results);
    if (group("edge_first_dwell_wins")) edge_first_dwell_wins(a, results);
    if (group("code_fine_round")) code_fine_round(a, results);
    if (group("pass_wrap")) pass_wrap(a, results);
    if (group("partial_shift_zero")) partial_shift_zero(a, results);
    if (group("research_registers")) research_registers(a, results);
    if (group("research_old")) research_old(a, results);
    if (group("dwell_old")) dwell_old(a, results);
    if (group("age_saturation")) age_saturation(a, results);
    if (group("handover_wait")) hold_case(a, results, false, "handover_wait");
    if (group("replay_wait")) hold_case(a, results, true, "replay_wait");
    if (group("abort_cap_waiting")) abort_cap_waiting(a, results);
    if (group("abort_cmd")) abort_cmd(a, results);
    if (group("abort_end")) {
      int plain = -1;
      int dwell = -1;
      abort_end_case(a, results, false, "abort_end_found", plain);
      abort_end_case(a, results, true, "abort_end_verified", dwell);
      results.check("abort_end_latency", plain >= 0 && plain == dwell,
                    format("abort window ends %d and %d cycles before the offer", plain, dwell));
    }
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  a.bench.top.final();
  return 0;
}
