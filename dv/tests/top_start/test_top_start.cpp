#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "Vdrn_top_small.h"
#include "drn_top_env.h"
#include "verilated.h"

namespace {

using Top = Vdrn_top_small;
using drn::format;

constexpr double FS = drn::SignalSynth::SAMPLE_RATE;
constexpr int CODE_LENGTH = 10230;
constexpr int HALF_CHIPS = 20460;
constexpr int SNAP_GROUP_DELAY = 2;
constexpr int HO_SPACING = 3;
constexpr int HANDOVERS = 16;
constexpr int FIRST_CHANNEL = 2;

// one pass of 256 lanes with N = 1 on one shared capture
constexpr int LANES = 256;
constexpr uint32_t ALPHA = 0x0C00;
constexpr uint32_t BETA = 0x0180;
constexpr uint32_t HALF_BIN = 21866;
constexpr uint32_t BIN = 43733;
constexpr uint32_t QUARTER_BIN = 10933;
constexpr uint64_t SEARCH_CYCLES = 3000000;
constexpr uint32_t HANDOVER_MARGIN = 15345;

// entries every 0.1 ms, so that each start is seen long before its first loop update
constexpr uint64_t MEAS_BASE = 0x100000;
constexpr int MEAS_SIZE_LOG2 = 12;
constexpr uint64_t EPOCH_PERIOD = 6138;

// the specification's start accuracy over the handovers
constexpr double MEAN_LIMIT_CHIPS = 0.08;
constexpr double START_LIMIT_CHIPS = 0.35;
// the replica runs on the record's Doppler word, which is at most half a bin from the satellite
constexpr double CONVENTION_TOLERANCE_CHIPS = 0.02;

struct Entry {
  int channel = 0;
  int gen = 0;
  int chip = 0;
  uint64_t count = 0;
  uint32_t fraction = 0;
};

struct Handover {
  int channel = 0;
  bool done = false;
  uint32_t result = 0;
  uint32_t phase = 0;
  int fine = 0;
  uint32_t doppler = 0;
  uint64_t capture = 0;
  uint64_t finished = 0;
  int gen = -1;
};

struct StartBench {
  drn::TopEnv<Top, 1> env;
  std::vector<drn::CodeParams> codes = drn::load_codes("dv/tests/cases/codes.txt");
  std::vector<Handover> handovers;

  drn::Satellite &sat(int n) { return env.synths[0].satellites[size_t(n)]; }

  // true phase in half-chips of a satellite at a capture count, in the snapshot convention of the handover
  double truth_phase(const drn::Satellite &s, uint64_t count) const {
    double chips = drn::SignalSynth::code_phase(s, double(count) / FS);
    double to_epoch = std::fmod(CODE_LENGTH - std::fmod(chips, CODE_LENGTH), CODE_LENGTH) * 6.0;
    return std::fmod((to_epoch - SNAP_GROUP_DELAY) / 3.0 + HALF_CHIPS, HALF_CHIPS);
  }

  void search(int n, double centre, bool fresh) {
    const auto &code = sat(n).code;
    int start = (int(std::lround(centre)) - LANES / 2 + HALF_CHIPS) % HALF_CHIPS;
    uint32_t flags = DRN_ACQ_REQ_HANDOVER | DRN_ACQ_REQ_CHANNEL(uint32_t(handovers[size_t(n)].channel));
    if (fresh) flags |= DRN_ACQ_REQ_FRESH;
    env.write(DRN_HOST_IRQ_RAW, (1u << DRN_IRQ_ACQ_DONE) | (1u << DRN_IRQ_ACQ_HANDOVER));
    env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_CTRL, DRN_ACQ_REQ_CTRL_WORD(0u, uint32_t(code.prn), 1u) | flags);
    env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_RANGE, DRN_ACQ_REQ_RANGE_WORD(uint32_t(start), 1u));
    env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_NCO, 0);
    env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_THRESH, DRN_ACQ_REQ_THRESH_WORD(ALPHA, BETA));
    env.stage_code(DRN_ACQ_BASE + DRN_ACQ_REQ_TAPS, code);
    env.write(DRN_ACQ_BASE + DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
  }

  void finish_search(Handover &h) {
    h.done = env.run_until([&] { return env.read(DRN_HOST_IRQ_RAW) & (1u << DRN_IRQ_ACQ_DONE); }, SEARCH_CYCLES, 2000);
    h.finished = env.count();
    h.result = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT);
    h.phase = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_PHASE) & 0x7fff;
    h.fine = int32_t(env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_FINE));
    h.doppler = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_DOPPLER);
    h.capture = uint64_t(env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_HI)) << 32 |
                env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_LO);
  }

  std::vector<Entry> entries() {
    uint32_t written = env.read(DRN_HOST_MEAS_RING + DRN_RING_WRITE) & DRN_RING_INDEX_MASK;
    std::vector<Entry> list;
    for (uint32_t n = 0; n < written && n < (1u << MEAS_SIZE_LOG2); n++) {
      uint64_t addr = MEAS_BASE + uint64_t(n) * DRN_MEAS_ENTRY_BYTES;
      uint64_t beat[4];
      for (int k = 0; k < 4; k++) {
        auto found = env.axi.memory.find(addr + 8 * uint64_t(k));
        beat[k] = found == env.axi.memory.end() ? 0 : found->second;
      }
      Entry entry;
      entry.channel = int((beat[0] >> 16) & 0xff);
      entry.gen = int((beat[0] >> 24) & 0xff);
      entry.chip = int((beat[0] >> 48) & 0x3fff);
      entry.count = beat[1];
      entry.fraction = uint32_t(beat[3] >> 32);
      list.push_back(entry);
    }
    return list;
  }
};

void setup(StartBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  check.expect(b.codes.size() >= size_t(HANDOVERS), format("%zu codes in the table", b.codes.size()));

  // chip 0 of satellite k sits (k + 0.5) / 16 of a search cell past a cell boundary at sample 0, so the starts
  // sample the whole cell, and the Dopplers lie near bin centres on both sides of zero
  std::mt19937 bits(21);
  for (int k = 0; k < HANDOVERS; k++) {
    drn::Satellite s;
    s.code = b.codes[size_t(k + 1)];
    s.cn0_dbhz = 50.0;
    s.doppler_hz = (k - 8 + 0.5) * 625.0 + ((k % 5) - 2) * 15.0;
    s.code_phase_chips = 400.0 + 611.0 * k + (k + 0.5) / HANDOVERS * 0.5;
    s.carrier_phase_cycles = 0.07 * k;
    s.symbols.resize(1000);
    for (auto &symbol : s.symbols) symbol = uint8_t(bits() & 1);
    env.synths[0].satellites.push_back(s);
    Handover h;
    h.channel = FIRST_CHANNEL + k;
    b.handovers.push_back(h);
  }
  env.synths[0].if_hz = 0.0;

  drn::AxiConfig axi;
  axi.aw_ready_percent = 80;
  axi.w_ready_percent = 80;
  axi.b_delay_max = 16;
  axi.seed = 12;
  env.axi.configure(axi);

  env.start();
  check.expect(env.bench.new_errors() == 0, "assertion failed in reset");
  env.write(DRN_TRK_BASE + DRN_TRK_HO_MARGIN, HANDOVER_MARGIN);
  env.write(DRN_TRK_BASE + DRN_TRK_IF(0), 0);
  env.write(DRN_FE_BASE(0) + DRN_FE_IF_WORD, 0);
  env.configure_ring(DRN_HOST_MEAS_RING, MEAS_BASE, MEAS_SIZE_LOG2);
  uint64_t first = env.count() + 2000;
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_PERIOD, uint32_t(EPOCH_PERIOD));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_LO, uint32_t(first));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_HI, uint32_t(first >> 32));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, DRN_TIME_EPOCH_EN);
  env.finish(check, results, "setup");
}

// one fresh capture, then a ranged search with a handover for every satellite on it
void handovers(StartBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  for (int k = 0; k < HANDOVERS; k++) {
    auto &h = b.handovers[size_t(k)];
    const auto &s = b.sat(k);
    uint64_t at = k == 0 ? env.count() + 1100 : b.handovers[0].capture;
    b.search(k, b.truth_phase(s, at), k == 0);
    b.finish_search(h);
    double error = drn::wrap(double(h.phase) - b.truth_phase(s, h.capture), HALF_CHIPS);
    // the best pass is refined by a whole number of quarter bins, 0 or one step for a satellite near a bin centre
    int bin = int(std::floor(s.doppler_hz / 625.0));
    uint32_t word = HALF_BIN + uint32_t(bin) * BIN;
    int32_t step = int32_t(h.doppler - word);
    std::printf("  prn %d channel %d: result %08x phase %u (%.2f half-chips off) code_fine %+d doppler %u capture "
                "%llu\n",
                s.code.prn, h.channel, h.result, h.phase, error, h.fine, h.doppler, (unsigned long long)h.capture);
    check.expect(h.fine >= -2 && h.fine <= 2, format("prn %d: RESULT_FINE %d", s.code.prn, h.fine));
    check.expect(h.done, format("prn %d: no search-done interrupt", s.code.prn));
    check.expect(DRN_ACQ_OUTCOME(h.result) == DRN_ACQ_OUTCOME_FOUND && (h.result & DRN_ACQ_RESULT_HANDED_OVER) &&
                     DRN_ACQ_RESULT_CHANNEL(h.result) == uint32_t(h.channel),
                 format("prn %d: result %08x, FOUND and handed over to channel %d expected", s.code.prn, h.result,
                        h.channel));
    check.expect(h.capture == b.handovers[0].capture,
                 format("prn %d: capture %llu, not the first one", s.code.prn, (unsigned long long)h.capture));
    check.expect(std::fabs(error) <= 2, format("prn %d: phase %u, %.1f half-chips off", s.code.prn, h.phase, error));
    check.expect(step == 0 || std::abs(step) == int32_t(QUARTER_BIN),
                 format("prn %d: doppler word %u, %u or a quarter bin from it expected", s.code.prn, h.doppler, word));
  }
  env.progress("searches done");

  // every start lies within HO_MARGIN plus a code period of its search's end
  env.run_ms(1.5);
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, 0);
  for (auto &h : b.handovers) {
    uint32_t status = env.chan_status(h.channel);
    h.gen = int(DRN_TRK_CHAN_GEN(status));
    check.expect((status & DRN_TRK_CHAN_ACTIVE) && h.gen == 1,
                 format("channel %d: status %08x, active in generation 1 expected", h.channel, status));
  }
  uint32_t raw = env.read(DRN_HOST_IRQ_RAW);
  check.expect(!(raw & (1u << DRN_IRQ_START_FAIL)), format("armed start failed, IRQ_RAW %05x", raw));
  check.expect(env.read(DRN_TRK_BASE + DRN_TRK_HO_DISCARDED) == 0 && env.read(DRN_TRK_BASE + DRN_TRK_HO_TOO_OLD) == 0,
               "handover discarded");
  env.finish(check, results, "handovers_found");
}

// the first entry of each started channel: its replica against the record's sample (the tracking chapter's start)
// and against the satellite (the start accuracy)
void start_checks(StartBench &b, drn::Results &results) {
  drn::Checker convention;
  drn::Checker accuracy;
  auto list = b.entries();
  double sum = 0.0, worst = 0.0;
  int measured = 0;
  for (int k = 0; k < HANDOVERS; k++) {
    const auto &h = b.handovers[size_t(k)];
    const auto &s = b.sat(k);
    auto first = std::find_if(list.begin(), list.end(), [&](const Entry &entry) {
      return entry.channel == h.channel && entry.gen == h.gen;
    });
    if (!accuracy.expect(first != list.end(), format("no entry of channel %d", h.channel))) continue;
    int64_t e0 = int64_t(h.capture) + 3 * int64_t(h.phase) + h.fine + SNAP_GROUP_DELAY;
    double error = drn::replica_error(s, first->chip, first->fraction, first->count, HO_SPACING);
    double expected = drn::record_start_error(s, e0);
    std::printf("  channel %d: first entry at %llu, replica %+.3f chip from the satellite, %+.3f from the record\n",
                h.channel, (unsigned long long)first->count, error, expected);
    convention.expect(std::fabs(error - expected) <= CONVENTION_TOLERANCE_CHIPS,
                      format("channel %d: replica %+.3f chip from the satellite, the record gives %+.3f", h.channel,
                             error, expected));
    accuracy.expect(std::fabs(error) <= START_LIMIT_CHIPS,
                    format("channel %d: start %+.3f chip from the satellite", h.channel, error));
    sum += error;
    worst = std::max(worst, std::fabs(error));
    measured++;
  }
  double mean = measured ? sum / measured : 0.0;
  std::printf("  %d starts: mean %+.3f chip, largest %.3f chip\n", measured, mean, worst);
  accuracy.expect(measured == HANDOVERS, format("%d starts measured", measured));
  accuracy.expect(std::fabs(mean) <= MEAN_LIMIT_CHIPS, format("mean start error %+.3f chip", mean));
  b.env.finish(convention, results, "start_on_record");
  b.env.finish(accuracy, results, "start_accuracy");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  StartBench b;
  b.env.bench.settle_falling_edge = false;
  b.env.bench.arm_watchdog(12000000);
  try {
    setup(b, results);
    handovers(b, results);
    start_checks(b, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  }
  b.env.progress("end");
  b.env.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
