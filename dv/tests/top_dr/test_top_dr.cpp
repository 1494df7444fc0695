#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vdrn_top_small.h"
#include "drn_time_model.h"
#include "drn_top_env.h"
#include "verilated.h"

namespace {

using Top = Vdrn_top_small;
using drn::format;

constexpr double FS = drn::SignalSynth::SAMPLE_RATE;
constexpr int64_t SECOND = 61380000;
constexpr int CODE_LENGTH = 10230;
constexpr int HALF_CHIPS = 20460;
constexpr int SNAP_GROUP_DELAY = 2;
constexpr int SPACING = 3;
// input 0 strobe to the time base's sample_valid
constexpr uint64_t SAMPLE_VALID_LATENCY = 14;

// one pass of 256 lanes with N = 1, so a capture is 2 ms plus 1,023 snapshot samples
constexpr int LANES = 256;
constexpr uint32_t ALPHA = 0x0C00;
constexpr uint32_t BETA = 0x0180;
constexpr uint32_t HALF_BIN = 21866;
constexpr uint32_t BIN = 43733;
constexpr uint32_t QUARTER_BIN = 10933;
constexpr uint64_t CAPTURE_SAMPLES = 3 * (2 * 20460 + 1023);
constexpr uint32_t ACQ_MAX_AGE = 127000;
constexpr uint32_t HANDOVER_MARGIN = 15345;
constexpr uint64_t SEARCH_CYCLES = 3000000;


constexpr int HOST_CHANNEL = 14;
constexpr int LATE_CHANNEL = 9;
constexpr int STALE_CHANNEL = 5;

constexpr uint64_t MEAS_BASE = 0x100000;
constexpr int MEAS_SIZE_LOG2 = 8;
constexpr uint64_t EPOCH_PERIOD = 12276;

constexpr uint32_t PPS_DELAY = 5;
constexpr uint32_t PPS_WIDTH = 200;

constexpr double CODE_TOLERANCE_CHIPS = 0.25;
constexpr double DOPPLER_TOLERANCE_HZ = 25.0;
// a handover is placed from a whole-cell phase and starts up to a cell off, so the late channel is compared with the
// placement that its record gives
constexpr double PLACEMENT_TOLERANCE_CHIPS = 0.1;
constexpr double HANDOVER_TOLERANCE_CHIPS = 0.5;
// a record names the first input sample of chip 0 within one sample either way, without bias
constexpr int64_t RECORD_TOLERANCE_SAMPLES = 1;
constexpr double BIAS_TOLERANCE_SAMPLES = 0.5;
constexpr double START_TOLERANCE_CHIPS = 0.25;
constexpr uint32_t LOCK = DRN_TRK_CHAN_CODE_LOCK | DRN_TRK_CHAN_PHASE_LOCK;

// satellites of input 0: the host-started one, which is also searched first, and those of the later searches
enum { SAT_HOST, SAT_REUSED, SAT_STALE, SAT_LATE };

struct Entry {
  int marker = 0;
  int channel = 0;
  int lock = 0;
  int chip = 0;
  uint64_t count = 0;
  int64_t offset = 0;
  uint32_t fraction = 0;
  uint32_t word = 0;
  bool zero_tail = true;
};

struct Search {
  uint64_t submit = 0;
  uint64_t finished = 0;
  bool done = false;
  uint32_t result = 0;
  uint32_t phase = 0;
  int fine = 0;
  uint32_t doppler = 0;
  uint32_t peak = 0;
  uint32_t floor = 0;
  uint32_t age = 0;
  uint64_t capture = 0;
};

struct Adjustment {
  uint64_t at = 0;
  int64_t offset = 0;
};

struct DrBench {
  drn::TopEnv<Top, 1> env;
  std::vector<drn::CodeParams> codes = drn::load_codes("dv/tests/cases/codes.txt");

  // drn_time_model in lockstep with the block, fed with input 0's strobes
  drn::TimeModel time;
  std::deque<bool> valid_line;
  std::vector<std::pair<uint64_t, int64_t>> model_epochs;
  std::vector<uint64_t> model_rises;
  std::vector<uint64_t> pps_rises;
  std::vector<uint64_t> pps_falls;
  bool pps_level = false;

  // scenario
  drn::HostStart host;
  uint64_t epoch_first = 0;
  uint64_t capture = 0;
  Search late;
  uint64_t late_active = 0;
  uint64_t host_lock = 0;
  uint64_t late_lock = 0;
  std::vector<Adjustment> adjustments;
  // samples from the first sample of chip 0 to the one that each found search's record names, by PRN
  std::vector<std::pair<int, int64_t>> record_offsets;

  DrBench() {
    env.bench.at_edge = [this] { edge(); };
  }

  void edge() {
    auto &top = env.bench.top;
    if (!top.rst_n) {
      time.reset();
      valid_line.assign(SAMPLE_VALID_LATENCY, false);
      pps_level = false;
      return;
    }
    valid_line.push_back(top.in_valid & 1);
    bool sample_valid = valid_line.front();
    valid_line.pop_front();
    time.cycle(sample_valid, false);
    if (time.epoch_valid) model_epochs.push_back({time.epoch_count, time.epoch_offset});
    if (time.pps_event) model_rises.push_back(env.bench.cycle);
    if (top.pps_out && !pps_level) pps_rises.push_back(env.bench.cycle);
    if (!top.pps_out && pps_level) pps_falls.push_back(env.bench.cycle);
    pps_level = top.pps_out;
  }

  drn::Satellite &sat(int n) { return env.synths[0].satellites[size_t(n)]; }

  uint64_t next_epoch(uint64_t after) const {
    if (after <= epoch_first) return epoch_first;
    return epoch_first + (after - epoch_first + EPOCH_PERIOD - 1) / EPOCH_PERIOD * EPOCH_PERIOD;
  }

  void wait_adjust_idle() {
    uint32_t pending = DRN_TIME_ADJ_CTRL_ARMED | DRN_TIME_ADJ_CTRL_BUSY;
    env.run_until([&] { return (env.read(DRN_TIME_BASE + DRN_TIME_ADJ_CTRL) & pending) == 0; }, 4 * drn::CYCLES_PER_MS,
                  500);
  }

  // the offset that applies from sample `at`, mirrored into the model when the arming write completes
  void adjust(uint64_t at, int64_t offset) {
    wait_adjust_idle();
    env.write(DRN_TIME_BASE + DRN_TIME_ADJ_AT_LO, uint32_t(at));
    env.write(DRN_TIME_BASE + DRN_TIME_ADJ_AT_HI, uint32_t(at >> 32));
    env.write(DRN_TIME_BASE + DRN_TIME_ADJ_OFFSET_LO, uint32_t(offset));
    env.write(DRN_TIME_BASE + DRN_TIME_ADJ_OFFSET_HI, uint32_t(uint64_t(offset) >> 32));
    env.write(DRN_TIME_BASE + DRN_TIME_ADJ_CTRL, DRN_TIME_ADJ_CTRL_ARM);
    time.arm(at, offset, time.now - 1);
    adjustments.push_back({at, offset});
  }

  // true phase in half-chips of a satellite at a capture count, in the snapshot convention of the handover
  double truth_phase(const drn::Satellite &sat, uint64_t count) const {
    double chips = drn::SignalSynth::code_phase(sat, double(count) / FS);
    double to_epoch = std::fmod(CODE_LENGTH - std::fmod(chips, CODE_LENGTH), CODE_LENGTH) * 6.0;
    return std::fmod((to_epoch - SNAP_GROUP_DELAY) / 3.0 + HALF_CHIPS, HALF_CHIPS);
  }

  // one ranged pass centred on `centre` (or starting at 0 when centre is negative), N = 1
  Search search(const drn::CodeParams &code, uint32_t flags, double centre) {
    Search s;
    int start = centre < 0 ? 0 : (int(std::lround(centre)) - LANES / 2 + HALF_CHIPS) % HALF_CHIPS;
    env.write(DRN_HOST_IRQ_RAW, (1u << DRN_IRQ_ACQ_DONE) | (1u << DRN_IRQ_ACQ_HANDOVER));
    env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_CTRL, DRN_ACQ_REQ_CTRL_WORD(0u, uint32_t(code.prn), 1u) | flags);
    env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_RANGE, DRN_ACQ_REQ_RANGE_WORD(uint32_t(start), 1u));
    env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_NCO, 0);
    env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_THRESH, DRN_ACQ_REQ_THRESH_WORD(ALPHA, BETA));
    env.stage_code(DRN_ACQ_BASE + DRN_ACQ_REQ_TAPS, code);
    s.submit = env.count();
    env.write(DRN_ACQ_BASE + DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
    return s;
  }

  void finish_search(Search &s) {
    s.done = env.run_until([&] { return env.read(DRN_HOST_IRQ_RAW) & (1u << DRN_IRQ_ACQ_DONE); }, SEARCH_CYCLES, 2000);
    s.finished = env.count();
    s.result = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT);
    s.phase = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_PHASE) & 0x7fff;
    s.fine = int32_t(env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_FINE));
    s.doppler = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_DOPPLER);
    s.peak = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_PEAK);
    s.floor = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_FLOOR);
    s.age = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_AGE);
    s.capture = uint64_t(env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_HI)) << 32 |
                env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_LO);
    std::printf("  search prn %u: result %08x phase %u doppler %u peak %u floor %u capture %llu age %u\n",
                DRN_ACQ_RESULT_PRN(s.result), s.result, s.phase, s.doppler, s.peak, s.floor,
                (unsigned long long)s.capture, s.age);
  }

  static int64_t record_sample(const Search &s) { return int64_t(s.capture) + 3 * int64_t(s.phase) + s.fine + SNAP_GROUP_DELAY; }

  int64_t record_offset(const drn::Satellite &sat, const Search &s) const {
    int64_t sample = record_sample(s);
    return sample - drn::epoch_near(sat, sample).first;
  }

  // phase within 2 half-chips of the truth at the reported capture, Doppler word of the satellite's bin
  void expect_found(drn::Checker &check, const Search &s, const drn::Satellite &sat, const char *what) {
    double error = drn::wrap(double(s.phase) - truth_phase(sat, s.capture), HALF_CHIPS);
    int64_t offset = record_offset(sat, s);
    std::printf("  phase error %.2f half-chips, record %lld samples from the first sample of chip 0\n", error,
                (long long)offset);
    record_offsets.push_back({sat.code.prn, offset});
    int bin = int(std::floor(sat.doppler_hz / 625.0));
    uint32_t word = HALF_BIN + uint32_t(bin) * BIN;
    check.expect(s.done, format("%s: no search-done interrupt", what));
    check.expect(DRN_ACQ_RESULT_PRN(s.result) == uint32_t(sat.code.prn),
                 format("%s: result prn %u", what, DRN_ACQ_RESULT_PRN(s.result)));
    check.expect(std::fabs(error) <= 2, format("%s: phase %u, %.1f half-chips off", what, s.phase, error));
    // the best pass is refined in quarter bins, 0 or one step for a satellite on its bin centre
    int32_t step = int32_t(s.doppler - word);
    check.expect(step == 0 || std::abs(step) == int32_t(QUARTER_BIN),
                 format("%s: doppler word %u, %u or a quarter bin from it expected", what, s.doppler, word));
  }

  uint32_t snap(uint16_t offset) { return env.read(uint16_t(DRN_SNAP_BASE + offset)); }

  std::vector<Entry> entries() {
    uint32_t written = env.read(DRN_HOST_MEAS_RING + DRN_RING_WRITE) & DRN_RING_INDEX_MASK;
    std::vector<Entry> list;
    for (uint32_t n = 0; n < written && n < (1u << MEAS_SIZE_LOG2); n++) {
      uint64_t addr = MEAS_BASE + uint64_t(n) * DRN_MEAS_ENTRY_BYTES;
      uint64_t beat[8];
      for (int k = 0; k < 8; k++) {
        auto found = env.axi.memory.find(addr + 8 * uint64_t(k));
        beat[k] = found == env.axi.memory.end() ? 0xdeadbeefdeadbeefull : found->second;
      }
      Entry entry;
      entry.marker = int(beat[0] & 0xffff);
      entry.channel = int((beat[0] >> 16) & 0xff);
      entry.lock = int((beat[0] >> 40) & 0x3);
      entry.chip = int((beat[0] >> 48) & 0x3fff);
      entry.count = beat[1];
      entry.offset = int64_t(beat[2]);
      entry.fraction = uint32_t(beat[3] >> 32);
      entry.word = uint32_t(beat[5]);
      entry.zero_tail = ((beat[0] & 0xc000fc0000000000ull) | (beat[5] >> 32) | beat[6] | beat[7]) == 0;
      list.push_back(entry);
    }
    return list;
  }
};

void setup(DrBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  check.expect(b.codes.size() >= 31, format("%zu codes in the table", b.codes.size()));

  // four satellites on the full 10,230-chip codes, because a search is refused for any other length
  struct Placement {
    int code;
    double doppler;
    double phase;
    double carrier;
  };
  const Placement placements[] = {
      {4, -1562.5, 3456.7, 0.3}, {10, 4062.5, 7777.3, 0.8}, {16, -5312.5, 1234.5, 0.1}, {22, 1562.5, 9012.3, 0.6}};
  std::mt19937 bits(9);
  for (const auto &placement : placements) {
    drn::Satellite sat;
    sat.code = b.codes[size_t(placement.code)];
    sat.cn0_dbhz = 50.0;
    sat.doppler_hz = placement.doppler;
    sat.code_phase_chips = placement.phase;
    sat.carrier_phase_cycles = placement.carrier;
    sat.symbols.resize(1000);
    for (auto &symbol : sat.symbols) symbol = uint8_t(bits() & 1);
    env.synths[0].satellites.push_back(sat);
  }
  env.synths[0].if_hz = 0.0;

  drn::AxiConfig axi;
  axi.aw_ready_percent = 70;
  axi.w_ready_percent = 80;
  axi.b_delay_max = 24;
  axi.seed = 7;
  env.axi.configure(axi);

  env.start();
  check.expect(env.bench.new_errors() == 0, "assertion failed in reset");

  // lock detectors primed after 4 updates, so that the late channel locks within the run
  env.write(DRN_TRK_BASE + DRN_TRK_FILTER, DRN_TRK_FILTER_WORD(1u, 1u, 6u));
  env.write(DRN_TRK_BASE + DRN_TRK_PL_CONFIRM, 2);
  env.write(DRN_TRK_BASE + DRN_TRK_HO_MARGIN, HANDOVER_MARGIN);
  env.write(DRN_TRK_BASE + DRN_TRK_IF(0), 0);
  env.write(DRN_FE_BASE(0) + DRN_FE_IF_WORD, 0);
  env.write(DRN_ACQ_BASE + DRN_ACQ_MAX_AGE, ACQ_MAX_AGE);
  env.configure_ring(DRN_HOST_MEAS_RING, MEAS_BASE, MEAS_SIZE_LOG2);

  env.write(DRN_TIME_BASE + DRN_TIME_PPS_DELAY, PPS_DELAY);
  env.write(DRN_TIME_BASE + DRN_TIME_PPS_WIDTH, PPS_WIDTH);
  env.write(DRN_TIME_BASE + DRN_TIME_PPS_CTRL, DRN_TIME_PPS_EN);
  b.time.set_pps(true, PPS_DELAY, PPS_WIDTH);

  // a channel tracking through the whole scenario, so that every epoch has an entry
  b.host = env.host_start(HOST_CHANNEL, 0, b.sat(SAT_HOST), SPACING, env.count() + 2000);
  check.expect(DRN_HOST_CMD_STATUS_CODE(b.host.status) == DRN_CMD_OK, format("host start status %08x", b.host.status));

  // costas error of the host channel's first sample, from the synthesizer's carrier against the replica's first
  // oscillator entry at 1/32 cycle. A start a fifth of a cycle off keeps phase lock back for more than 16 updates at
  // these settings (trk/start_phase_error).
  double offset = drn::SignalSynth::carrier_cycles(b.sat(SAT_HOST), double(b.host.start) / drn::SignalSynth::SAMPLE_RATE) -
                  1.0 / 32.0;
  std::printf("  host channel %d starts %.3f cycle off in carrier phase, modulo half a cycle\n", HOST_CHANNEL,
              offset - std::nearbyint(offset * 2.0) / 2.0);

  b.epoch_first = b.host.start + 1000;
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_PERIOD, uint32_t(EPOCH_PERIOD));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_LO, uint32_t(b.epoch_first));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_HI, uint32_t(b.epoch_first >> 32));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, DRN_TIME_EPOCH_EN);
  b.time.set_epochs(true, b.epoch_first, EPOCH_PERIOD);
  env.finish(check, results, "setup");
}

// a fresh capture for the first PRN, with receiver time stepped forwards inside it
void fresh_capture(DrBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  const auto &sat = b.sat(SAT_HOST);
  uint64_t predicted = env.count() + 1100;
  Search s = b.search(sat.code, DRN_ACQ_REQ_FRESH, b.truth_phase(sat, predicted));

  // whole second of receiver time 3,000 samples after the step
  uint64_t at = s.submit + drn::SAMPLES_PER_MS;
  b.adjust(at, SECOND - int64_t(at + 3000));
  b.finish_search(s);
  env.progress("fresh search done");
  b.capture = s.capture;

  b.expect_found(check, s, sat, "fresh search");
  check.expect(DRN_ACQ_OUTCOME(s.result) == DRN_ACQ_OUTCOME_FOUND && !(s.result & DRN_ACQ_RESULT_REUSED),
               format("fresh search result %08x", s.result));
  check.expect(s.capture >= s.submit && s.capture < at && at < s.capture + CAPTURE_SAMPLES,
               format("step at %llu not inside the capture from %llu", (unsigned long long)at,
                      (unsigned long long)s.capture));
  check.expect(b.snap(DRN_SNAP_CAPTURES) == 1 && b.snap(DRN_SNAP_REUSES) == 0,
               format("CAPTURES %u REUSES %u", b.snap(DRN_SNAP_CAPTURES), b.snap(DRN_SNAP_REUSES)));
  env.finish(check, results, "fresh_capture_with_step");
}

// two more PRNs on the same capture, one present and one absent
void reused_searches(DrBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  const auto &present = b.sat(SAT_REUSED);
  Search found = b.search(present.code, 0, b.truth_phase(present, b.capture));
  b.finish_search(found);
  b.expect_found(check, found, present, "reused search");
  check.expect(DRN_ACQ_OUTCOME(found.result) == DRN_ACQ_OUTCOME_FOUND && (found.result & DRN_ACQ_RESULT_REUSED),
               format("reused search result %08x", found.result));
  check.expect(found.capture == b.capture, format("reused search capture %llu", (unsigned long long)found.capture));

  const auto &absent = b.codes[30];
  Search missing = b.search(absent, 0, -1);
  b.finish_search(missing);
  check.expect(missing.done && DRN_ACQ_OUTCOME(missing.result) == DRN_ACQ_OUTCOME_NOT_FOUND && (missing.result & DRN_ACQ_RESULT_REUSED),
               format("absent prn result %08x", missing.result));

  uint32_t captures = b.snap(DRN_SNAP_CAPTURES);
  uint32_t reuses = b.snap(DRN_SNAP_REUSES);
  uint64_t prns = uint64_t(b.snap(DRN_SNAP_PRN_HI)) << 32 | b.snap(DRN_SNAP_PRN_LO);
  uint64_t want = 1ull << b.sat(SAT_HOST).code.prn | 1ull << present.code.prn | 1ull << absent.prn;
  std::printf("  capture %llu: CAPTURES %u REUSES %u PRN map %016llx\n", (unsigned long long)b.capture, captures,
              reuses, (unsigned long long)prns);
  check.expect(captures == 1 && reuses == 2, format("CAPTURES %u REUSES %u", captures, reuses));
  check.expect(prns == want, format("PRN map %016llx, %016llx expected", (unsigned long long)prns,
                                    (unsigned long long)want));
  env.finish(check, results, "searches_on_one_capture");
}

// a found PRN on a capture older than MAX_AGE, with a handover asked and no verification
void stale_handover(DrBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  const auto &sat = b.sat(SAT_STALE);
  uint32_t discarded = env.read(DRN_TRK_BASE + DRN_TRK_HO_DISCARDED);
  uint32_t too_old = env.read(DRN_TRK_BASE + DRN_TRK_HO_TOO_OLD);
  Search s = b.search(sat.code, DRN_ACQ_REQ_HANDOVER | DRN_ACQ_REQ_CHANNEL(uint32_t(STALE_CHANNEL)),
                      b.truth_phase(sat, b.capture));
  b.finish_search(s);
  uint32_t raw = env.read(DRN_HOST_IRQ_RAW);
  uint32_t status = env.chan_status(STALE_CHANNEL);

  b.expect_found(check, s, sat, "stale search");
  check.expect(DRN_ACQ_OUTCOME(s.result) == DRN_ACQ_OUTCOME_STALE && !(s.result & DRN_ACQ_RESULT_HANDED_OVER) &&
                   (s.result & DRN_ACQ_RESULT_REUSED),
               format("stale search result %08x, STALE without handover expected", s.result));
  check.expect(s.capture == b.capture && s.age > ACQ_MAX_AGE && s.age <= s.finished - b.capture,
               format("capture %llu age %u against MAX_AGE %u", (unsigned long long)s.capture, s.age, ACQ_MAX_AGE));
  check.expect(!(raw & (1u << DRN_IRQ_ACQ_HANDOVER)), format("handover interrupt raised, IRQ_RAW %05x", raw));
  check.expect(!(status & DRN_TRK_CHAN_ACTIVE), format("channel %d started, status %08x", STALE_CHANNEL, status));
  check.expect(env.read(DRN_TRK_BASE + DRN_TRK_HO_DISCARDED) == discarded &&
                   env.read(DRN_TRK_BASE + DRN_TRK_HO_TOO_OLD) == too_old,
               "a handover reached the loop processor");
  env.finish(check, results, "stale_capture_no_handover");
}

// the late PRN on the old capture, verified on a fresh one, with receiver time stepped back before the handover
void late_handover(DrBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  const auto &sat = b.sat(SAT_LATE);
  uint32_t captures = b.snap(DRN_SNAP_CAPTURES);
  uint32_t reuses = b.snap(DRN_SNAP_REUSES);
  Search &s = b.late;
  s = b.search(sat.code, DRN_ACQ_REQ_VERIFY | DRN_ACQ_REQ_HANDOVER | DRN_ACQ_REQ_CHANNEL(uint32_t(LATE_CHANNEL)),
               b.truth_phase(sat, b.capture));

  // the next whole second 2,000 samples after the step, which is earlier in receiver time than the last one
  uint64_t at = s.submit + drn::SAMPLES_PER_MS;
  b.adjust(at, SECOND - int64_t(at + 2000));
  b.finish_search(s);
  env.progress("late search done");

  double error = drn::wrap(double(s.phase) - b.truth_phase(sat, s.capture), HALF_CHIPS);
  b.record_offsets.push_back({sat.code.prn, b.record_offset(sat, s)});
  int64_t doppler_error = int64_t(int32_t(s.doppler - drn::carrier_word(sat.doppler_hz)));
  std::printf("  phase error %.2f half-chips, doppler word error %lld\n", error, (long long)doppler_error);
  check.expect(s.done && DRN_ACQ_OUTCOME(s.result) == DRN_ACQ_OUTCOME_VERIFIED && (s.result & DRN_ACQ_RESULT_HANDED_OVER),
               format("late search result %08x, VERIFIED with handover expected", s.result));
  check.expect(DRN_ACQ_RESULT_CHANNEL(s.result) == LATE_CHANNEL &&
                   DRN_ACQ_RESULT_PRN(s.result) == uint32_t(sat.code.prn),
               format("late search result %08x", s.result));
  check.expect(std::fabs(error) <= 2, format("phase %u, %.1f half-chips off at the record's capture", s.phase, error));
  check.expect(std::llabs(doppler_error) <= QUARTER_BIN,
               format("doppler word %u, %lld from the truth", s.doppler, (long long)doppler_error));
  check.expect(b.snap(DRN_SNAP_CAPTURES) == captures + 1 && b.snap(DRN_SNAP_REUSES) == reuses + 1,
               format("CAPTURES %u REUSES %u after the late search", b.snap(DRN_SNAP_CAPTURES),
                      b.snap(DRN_SNAP_REUSES)));

  // the record comes from the verification capture and carries its own age
  check.expect(s.capture > s.submit && s.capture > b.capture + CAPTURE_SAMPLES,
               format("record capture %llu, old capture %llu", (unsigned long long)s.capture,
                      (unsigned long long)b.capture));
  check.expect(s.age >= CAPTURE_SAMPLES && s.age <= s.finished - s.capture,
               format("record age %u for capture %llu read at %llu", s.age, (unsigned long long)s.capture,
                      (unsigned long long)s.finished));
  check.expect(s.capture < at && at < s.capture + CAPTURE_SAMPLES,
               format("step at %llu not inside the verification capture from %llu", (unsigned long long)at,
                      (unsigned long long)s.capture));

  bool active = env.run_until([&] { return env.chan_status(LATE_CHANNEL) & DRN_TRK_CHAN_ACTIVE; },
                              2 * drn::CYCLES_PER_MS, 1000);
  b.late_active = env.count();
  uint32_t raw = env.read(DRN_HOST_IRQ_RAW);
  check.expect(active, format("channel %d not active after the handover", LATE_CHANNEL));
  check.expect(!(raw & (1u << DRN_IRQ_START_FAIL)), format("armed start failed, IRQ_RAW %05x", raw));
  check.expect(env.read(DRN_TRK_BASE + DRN_TRK_HO_DISCARDED) == 0 && env.read(DRN_TRK_BASE + DRN_TRK_HO_TOO_OLD) == 0,
               "handover discarded");
  env.finish(check, results, "late_prn_verified_handover");
}

// the found searches against the synthesizer in the record's convention, each and on average
void search_phases_centred(DrBench &b, drn::Results &results) {
  drn::Checker check;
  double sum = 0.0;
  for (const auto &[prn, offset] : b.record_offsets) {
    sum += double(offset);
    check.expect(std::llabs(offset) <= RECORD_TOLERANCE_SAMPLES,
                 format("prn %d: record %lld samples from the first sample of chip 0", prn, (long long)offset));
  }
  double mean = b.record_offsets.empty() ? 0.0 : sum / double(b.record_offsets.size());
  std::printf("  mean record offset of %zu searches %.2f samples\n", b.record_offsets.size(), mean);
  check.expect(b.record_offsets.size() == 4, format("%zu found searches, 4 expected", b.record_offsets.size()));
  check.expect(std::fabs(mean) <= BIAS_TOLERANCE_SAMPLES, format("mean record offset %.2f samples", mean));
  b.env.finish(check, results, "search_phases_centred");
}

// steps while both channels track: on an epoch, one sample after one, one sample before one
void steps_in_tracking(DrBench &b) {
  auto &env = b.env;
  int64_t before = b.adjustments.back().offset;
  uint64_t on = b.next_epoch(env.count() + 3000);
  b.adjust(on, before + 2 * SECOND + 777);
  b.wait_adjust_idle();

  uint64_t after = b.next_epoch(env.count() + 3000) + 1;
  b.adjust(after, 3 * SECOND - int64_t(after + 1500));
  b.wait_adjust_idle();

  uint64_t ahead = b.next_epoch(env.count() + 3000) - 1;
  b.adjust(ahead, b.adjustments.back().offset + 5);
  b.wait_adjust_idle();
}

// the late channel must reach code and phase lock, the host channel must keep code lock
void lock_after_steps(DrBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  bool locked = env.run_until(
      [&] {
        uint64_t now = env.count();
        if (!b.host_lock && (env.chan_status(HOST_CHANNEL) & DRN_TRK_CHAN_CODE_LOCK)) b.host_lock = now;
        if (!b.late_lock && (env.chan_status(LATE_CHANNEL) & LOCK) == LOCK) b.late_lock = now;
        return b.host_lock && b.late_lock;
      },
      10 * drn::CYCLES_PER_MS, 4000);
  env.progress("lock check");
  std::printf("  code lock of the host channel at %llu, lock of the late channel at %llu"
              " (%.2f ms after it was active)\n",
              (unsigned long long)b.host_lock, (unsigned long long)b.late_lock,
              b.late_lock ? double(b.late_lock - b.late_active) / drn::SAMPLES_PER_MS : -1.0);
  check.expect(locked, format("host channel %08x, late channel %08x", env.chan_status(HOST_CHANNEL),
                              env.chan_status(LATE_CHANNEL)));
  env.run_ms(1.0);
  uint32_t host = env.chan_status(HOST_CHANNEL);
  uint32_t late = env.chan_status(LATE_CHANNEL);
  std::printf("  status 1 ms later: host channel %08x, late channel %08x\n", host, late);
  check.expect((late & LOCK) == LOCK && (late & DRN_TRK_CHAN_ACTIVE), format("late channel status %08x", late));
  check.expect((host & DRN_TRK_CHAN_CODE_LOCK) && (host & DRN_TRK_CHAN_ACTIVE),
               format("host channel status %08x", host));
  check.expect(env.read(DRN_TRK_BASE + DRN_TRK_LOSSES) == 0, "loss of lock");
  env.finish(check, results, "late_channel_locks");
}

void epochs_and_offsets(DrBench &b, drn::Results &results) {
  drn::Checker check;
  drn::Checker phase_check;
  auto &env = b.env;
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, 0);
  b.time.set_epochs(false, b.time.epoch_next, EPOCH_PERIOD);
  env.run_until([&] { return (env.read(DRN_HOST_MEAS_RING + DRN_RING_STATUS) & 0x7704) == DRN_RING_STATUS_IDLE; },
                drn::CYCLES_PER_MS, 200);

  auto list = b.entries();
  uint32_t published = env.read(DRN_HOST_MEAS_RING + DRN_RING_PUBLISHED);
  uint32_t dropped = env.read(DRN_HOST_MEAS_RING + DRN_RING_DROPPED);
  uint32_t skipped = env.read(DRN_TIME_BASE + DRN_TIME_EPOCH_SKIP);
  std::printf("  %zu entries, %zu model epochs, published %u dropped %u skipped %u\n", list.size(),
              b.model_epochs.size(), published, dropped, skipped);
  check.expect(list.size() < (1u << MEAS_SIZE_LOG2), format("%zu entries fill the ring", list.size()));
  check.expect(published == list.size() && dropped == 0, format("published %u dropped %u", published, dropped));
  check.expect(skipped == 0 && b.time.epoch_skips == 0,
               format("EPOCH_SKIP %u, model skips %u", skipped, b.time.epoch_skips));

  // the model's grid: contiguous from the first epoch, each with the offset in force
  std::map<uint64_t, int64_t> grid;
  for (const auto &[count, offset] : b.model_epochs) {
    check.expect(grid.emplace(count, offset).second, format("model epoch %llu twice", (unsigned long long)count));
  }
  check.expect(!grid.empty() && grid.begin()->first == b.epoch_first &&
                   grid.rbegin()->first == b.epoch_first + (grid.size() - 1) * EPOCH_PERIOD,
               format("model grid of %zu epochs not contiguous", grid.size()));

  // every entry on the grid with the model's offset, once per channel, in order
  std::map<int, std::set<uint64_t>> seen;
  uint64_t last = 0;
  for (const auto &entry : list) {
    auto epoch = grid.find(entry.count);
    check.expect(entry.marker == DRN_MEAS_MARKER && entry.zero_tail,
                 format("entry at %llu: marker %04x or unused bits set", (unsigned long long)entry.count,
                        entry.marker));
    check.expect(entry.channel == HOST_CHANNEL || entry.channel == LATE_CHANNEL,
                 format("entry for channel %d", entry.channel));
    check.expect(epoch != grid.end(), format("entry count %llu not a model epoch", (unsigned long long)entry.count));
    check.expect(entry.count >= last, format("entry count %llu out of order", (unsigned long long)entry.count));
    last = entry.count;
    check.expect(seen[entry.channel].insert(entry.count).second,
                 format("channel %d twice at %llu", entry.channel, (unsigned long long)entry.count));
    if (epoch != grid.end())
      check.expect(entry.offset == epoch->second,
                   format("epoch %llu offset %lld, model %lld", (unsigned long long)entry.count,
                          (long long)entry.offset, (long long)epoch->second));
  }

  // the host channel in every epoch, the late one in every epoch from its start
  for (const auto &[count, offset] : grid)
    check.expect(seen[HOST_CHANNEL].count(count), format("epoch %llu misses channel %d", (unsigned long long)count,
                                                         HOST_CHANNEL));
  const auto &late = seen[LATE_CHANNEL];
  uint64_t earliest = b.late.capture + CAPTURE_SAMPLES + HANDOVER_MARGIN - SPACING;
  uint64_t latest = b.late_active + HANDOVER_MARGIN + 61400;
  check.expect(!late.empty() && *late.begin() >= earliest && *late.begin() <= b.next_epoch(latest),
               format("first late-channel epoch %llu, start expected from %llu to %llu",
                      late.empty() ? 0ull : (unsigned long long)*late.begin(), (unsigned long long)earliest,
                      (unsigned long long)latest));
  if (!late.empty())
    for (auto epoch = grid.find(*late.begin()); epoch != grid.end(); ++epoch)
      check.expect(late.count(epoch->first), format("epoch %llu misses channel %d", (unsigned long long)epoch->first,
                                                    LATE_CHANNEL));

  // the steps landed where the scenario put them
  for (size_t n = 2; n < b.adjustments.size(); n++) {
    uint64_t at = b.adjustments[n].at;
    uint64_t epoch = n == 2 ? at : n == 3 ? at - 1 : at + 1;
    auto found = grid.find(epoch);
    int64_t want = n == 3 ? b.adjustments[n - 1].offset : b.adjustments[n].offset;
    check.expect(found != grid.end() && found->second == want,
                 format("step %zu at %llu: epoch %llu missing or with the wrong offset", n, (unsigned long long)at,
                        (unsigned long long)epoch));
  }

  // the handover places the prompt where the record's phase puts the code epoch, so the late channel starts off by
  // the record's own phase error and its 1 Hz DLL removes little of it within the run
  const auto &late_sat = b.sat(SAT_LATE);
  double placement = drn::record_start_error(late_sat, DrBench::record_sample(b.late));
  std::printf("  late channel placement from its record: %.3f chips\n", placement);

  // code phase at the prompt tap and Doppler against the synthesizer, from the host channel's code lock and the
  // late channel's lock on
  int compared = 0;
  for (const auto &entry : list) {
    bool host = entry.channel == HOST_CHANNEL;
    const auto &sat = b.sat(host ? SAT_HOST : SAT_LATE);
    uint64_t from = host ? b.host_lock : b.late_lock;
    double prompt = entry.chip + entry.fraction / 4294967296.0 - SPACING / 6.0;
    double truth = std::fmod(drn::SignalSynth::code_phase(sat, double(entry.count) / FS), CODE_LENGTH);
    double code_error = drn::wrap(prompt - truth, CODE_LENGTH);
    double doppler_error = double(int32_t(entry.word)) * FS / 4294967296.0 - sat.doppler_hz;
    if (std::getenv("DRN_VERBOSE"))
      std::printf("  channel %d epoch %llu: lock %d code %.3f chips doppler %.1f Hz offset %lld\n", entry.channel,
                  (unsigned long long)entry.count, entry.lock, code_error, doppler_error, (long long)entry.offset);
    if (!from || entry.count < from) continue;
    compared++;
    double expected = host ? 0.0 : placement;
    double tolerance = host ? CODE_TOLERANCE_CHIPS : PLACEMENT_TOLERANCE_CHIPS;
    phase_check.expect(std::fabs(code_error - expected) <= tolerance &&
                           std::fabs(code_error) <= HANDOVER_TOLERANCE_CHIPS &&
                           std::fabs(doppler_error) <= DOPPLER_TOLERANCE_HZ,
                       format("channel %d epoch %llu: code %.3f chips (%.3f expected), doppler %.1f Hz off",
                              entry.channel, (unsigned long long)entry.count, code_error, expected, doppler_error));
    int want_lock = host ? 1 : 3;
    phase_check.expect((entry.lock & want_lock) == want_lock, format("channel %d epoch %llu lock %d", entry.channel,
                                                                     (unsigned long long)entry.count, entry.lock));
  }
  phase_check.expect(compared >= 8, format("%d entries after lock", compared));
  env.finish(check, results, "epochs_against_model");
  env.finish(phase_check, results, "tracking_across_steps");
}

// the late channel's first entry after its handover start, against the synthesizer
void late_start_phase(DrBench &b, drn::Results &results) {
  drn::Checker check;
  const auto &sat = b.sat(SAT_LATE);
  bool found = false;
  for (const auto &entry : b.entries()) {
    if (entry.channel != LATE_CHANNEL) continue;
    double error = drn::replica_error(sat, entry.chip, entry.fraction, entry.count, SPACING);
    std::printf("  first entry of channel %d at %llu: start error %+.3f chip, %+.3f from the record\n", LATE_CHANNEL,
                (unsigned long long)entry.count, error, drn::record_start_error(sat, DrBench::record_sample(b.late)));
    check.expect(std::fabs(error) <= START_TOLERANCE_CHIPS,
                 format("first entry at %llu: start error %+.3f chip", (unsigned long long)entry.count, error));
    found = true;
    break;
  }
  check.expect(found, format("no entry of channel %d", LATE_CHANNEL));
  b.env.finish(check, results, "late_start_on_truth");
}

void pps_moves(DrBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  env.bench.step(PPS_WIDTH + 20);
  check.expect(b.model_rises.size() == 3, format("%zu whole seconds in the model, 3 planned", b.model_rises.size()));
  check.expect(b.pps_rises == b.model_rises,
               format("%zu rises of pps_out against %zu in the model", b.pps_rises.size(), b.model_rises.size()));
  for (size_t n = 0; n < b.pps_rises.size() && n < b.model_rises.size(); n++) {
    int64_t error = int64_t(b.pps_rises[n]) - int64_t(b.model_rises[n]);
    std::printf("  pps %zu: cycle %llu, %lld from the model\n", n, (unsigned long long)b.pps_rises[n],
                (long long)error);
    check.expect(error == 0, format("pps %zu %lld cycles off", n, (long long)error));
    if (n < b.pps_falls.size())
      check.expect(b.pps_falls[n] - b.pps_rises[n] == PPS_WIDTH,
                   format("pps %zu high for %llu cycles", n, (unsigned long long)(b.pps_falls[n] - b.pps_rises[n])));
  }
  uint32_t low = env.read(DRN_TIME_BASE + DRN_TIME_OFFSET_LO);
  uint32_t high = env.read(DRN_TIME_BASE + DRN_TIME_OFFSET_HI);
  int64_t offset = int64_t(uint64_t(high) << 32 | low);
  check.expect(offset == b.time.offset && b.time.adjustments_applied == b.adjustments.size(),
               format("OFFSET %lld, model %lld after %llu adjustments", (long long)offset, (long long)b.time.offset,
                      (unsigned long long)b.time.adjustments_applied));
  env.finish(check, results, "pps_follows_steps");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  DrBench b;
  b.env.bench.settle_falling_edge = false;
  b.env.bench.arm_watchdog(12000000);
  try {
    setup(b, results);
    fresh_capture(b, results);
    reused_searches(b, results);
    stale_handover(b, results);
    late_handover(b, results);
    search_phases_centred(b, results);
    steps_in_tracking(b);
    lock_after_steps(b, results);
    epochs_and_offsets(b, results);
    pps_moves(b, results);
    late_start_phase(b, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  }
  b.env.progress("end");
  b.env.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
