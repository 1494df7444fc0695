#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vdrn_top_small.h"
#include "drn_apb.h"
#include "drn_axi.h"
#include "drn_bench.h"
#include "drn_code.h"
#include "drn_regs.h"
#include "drn_samples.h"
#include "drn_signal.h"
#include "verilated.h"

namespace {

using Top = Vdrn_top_small;
using drn::format;

constexpr double FS = drn::SignalSynth::SAMPLE_RATE;
constexpr uint64_t SAMPLES_PER_MS = 61380;
constexpr uint64_t CYCLES_PER_MS = 10 * SAMPLES_PER_MS;
constexpr int CODE_LENGTH = 10230;
constexpr int HALF_CHIPS = 20460;
constexpr int SNAP_GROUP_DELAY = 2;
constexpr int NUM_CHANNELS = 20;

// region bases
constexpr uint16_t TIME = DRN_TIME_BASE;
constexpr uint16_t FE0 = DRN_FE_BASE(0);
constexpr uint16_t ACQ = DRN_ACQ_BASE;
constexpr uint16_t TRK = DRN_TRK_BASE;
constexpr uint16_t LDPC = DRN_LDPC_BASE;
constexpr uint16_t MSG_RING = DRN_HOST_MSG_RING;
constexpr uint16_t MEAS_RING = DRN_HOST_MEAS_RING;

constexpr uint64_t MEAS_BASE = 0x100000;
constexpr int MEAS_SIZE_LOG2 = 6;
constexpr uint64_t MSG_BASE = 0x200000;
constexpr int MSG_SIZE_LOG2 = 4;

// acquisition settings
constexpr int SEARCH_N = 1;
constexpr uint32_t SEARCH_ALPHA = 0x0C00;
constexpr uint32_t SEARCH_BETA = 0x0180;
constexpr uint32_t HALF_BIN = 21866;
constexpr uint32_t BIN = 43733;

// channels and satellites
constexpr int HANDOVER_CHANNEL = 3;
constexpr int HOST_CHANNEL = 12;
constexpr int SPACING = 3;
constexpr uint32_t HANDOVER_MARGIN = SAMPLES_PER_MS / 2;

// Noise alone saturates about 82 samples of a 1 ms window (1.33e-3 of them at a quantizer step of half a
// deviation), and the 307 railed samples put at least 154 into one window even when they straddle two.
constexpr uint32_t SAT_LIMIT = 150;

// checks
constexpr int PHASE_TOLERANCE_HALF_CHIPS = 2;
constexpr double CODE_TOLERANCE_CHIPS = 0.25;
constexpr double DOPPLER_TOLERANCE_HZ = 25.0;
constexpr double CN0_TOLERANCE_DB = 4.0;

// length of the run
constexpr uint64_t RUN_SAMPLES = 50 * SAMPLES_PER_MS;

// time adjustments
constexpr int64_t STEP_FORWARD = 61380000;
constexpr int64_t STEP_BACK = -30690000;

uint32_t doppler_word(double hz) { return uint32_t(int64_t(std::llround(hz / FS * 4294967296.0))); }

double word_hz(uint32_t word) { return double(int32_t(word)) * FS / 4294967296.0; }

double wrap(double value, double period) {
  value = std::fmod(value, period);
  if (value >= period / 2) value -= period;
  if (value < -period / 2) value += period;
  return value;
}

struct MeasEntry {
  uint64_t index = 0;
  int marker = 0;
  int channel = 0;
  int gen = 0;
  int cn0 = 0;
  int lock = 0;
  int chip = 0;
  uint64_t count = 0;
  int64_t offset = 0;
  uint32_t epoch = 0;
  uint32_t code_fraction = 0;
  uint32_t carrier_cycles = 0;
  uint32_t carrier_fraction = 0;
  uint32_t carrier_word = 0;
  bool zero_tail = true;
};

struct EndToEnd {
  drn::Bench<Top> bench;
  drn::ApbDriver<Top> apb{bench};
  drn::SampleDriver<Top, 1> samples{bench};
  drn::AxiSlave<Top> axi{bench, drn::AxiConfig{}};
  drn::SignalSynth synth{11};
  std::vector<drn::CodeParams> codes;
  drn::Checker setup;

  // saturation window in driver sample indices
  uint64_t saturate_from = ~0ull;
  uint64_t saturate_to = 0;
  std::mt19937 rail_rng{5};

  // driver sample index of sample count 0
  uint64_t count_origin = 0;

  std::chrono::steady_clock::time_point wall_start = std::chrono::steady_clock::now();

  EndToEnd() {
    bench.settle_falling_edge = false;
    bench.add(samples);
    bench.add(axi);
    bench.top.event_in = 0;
    samples.source = [this](int, uint64_t index) {
      drn::IqCode code = synth.next();
      if (index >= saturate_from && index < saturate_to) {
        code.i = (rail_rng() & 1) ? 7 : -8;
        code.q = (rail_rng() & 1) ? 7 : -8;
      }
      return drn::IqSample{code.i, code.q};
    };
    drn::AxiConfig config;
    config.aw_ready_percent = 70;
    config.w_ready_percent = 80;
    config.b_delay_min = 0;
    config.b_delay_max = 24;
    config.seed = 3;
    axi.configure(config);
  }

  drn::Satellite &sat(int n) { return synth.satellites[size_t(n)]; }

  uint32_t read(uint16_t addr) {
    auto result = apb.read(addr);
    if (!result.done || result.error)
      setup.fail(format("read %04x: done %d error %d", addr, result.done, result.error));
    return result.data;
  }

  void write(uint16_t addr, uint32_t data) {
    auto result = apb.write(addr, data);
    if (!result.done || result.error)
      setup.fail(format("write %04x = %08x: done %d error %d", addr, data, result.done, result.error));
  }

  uint64_t count() {
    uint32_t low = read(TIME + DRN_TIME_COUNT_LO);
    uint32_t high = read(TIME + DRN_TIME_COUNT_HI);
    return (uint64_t(high) << 32) | low;
  }

  uint64_t driver_index(uint64_t sample_count) const { return sample_count + count_origin; }

  // true code phase in chips of satellite n at a sample count
  double code_phase(int n, uint64_t sample_count) const {
    double t = double(driver_index(sample_count)) / FS;
    return drn::SignalSynth::code_phase(synth.satellites[size_t(n)], t);
  }

  // runs with samples until pred holds, polling every poll cycles
  bool run_until(const std::function<bool()> &pred, uint64_t max_cycles, uint64_t poll = 4000) {
    uint64_t end = bench.cycle + max_cycles;
    while (bench.cycle < end) {
      if (pred()) return true;
      bench.step(poll);
    }
    return pred();
  }

  void run_ms(double ms) { bench.step(uint64_t(ms * CYCLES_PER_MS)); }

  void progress(const char *what) {
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
    std::printf("  %s at %.2f ms of samples, cycle %llu, %.0f s\n", what, double(samples.index[0]) / SAMPLES_PER_MS,
                (unsigned long long)bench.cycle, seconds);
    std::fflush(stdout);
  }

  void stage_code(uint16_t base, const drn::CodeParams &code) {
    write(base + 0x0, uint32_t(code.taps1) | uint32_t(code.taps2) << 16);
    write(base + 0x4, uint32_t(code.init1) | uint32_t(code.init2) << 16);
    write(base + 0x8, uint32_t(code.out1) | uint32_t(code.out2) << 16);
    write(base + 0xC, uint32_t(code.trunc1) | uint32_t(code.length) << 16);
  }

  void configure_ring(uint16_t block, uint64_t base, int size_log2) {
    write(block + DRN_RING_CTRL, 0);
    write(block + DRN_RING_BASE_LO, uint32_t(base));
    write(block + DRN_RING_BASE_HI, uint32_t(base >> 32));
    write(block + DRN_RING_SIZE, uint32_t(size_log2));
    write(block + DRN_RING_WMARK, 0);
    write(block + DRN_RING_READ, 0);
    write(block + DRN_RING_CTRL, DRN_RING_CTRL_ENABLE);
  }

  MeasEntry meas_entry(uint64_t index, uint64_t base, int size_log2) {
    MeasEntry entry;
    entry.index = index;
    uint64_t addr = base + (index % (1ull << size_log2)) * DRN_MEAS_ENTRY_BYTES;
    uint64_t beat[8];
    for (int k = 0; k < 8; k++) {
      auto found = axi.memory.find(addr + 8 * k);
      beat[k] = found == axi.memory.end() ? 0xdeadbeefdeadbeefull : found->second;
    }
    entry.marker = int(beat[0] & 0xffff);
    entry.channel = int((beat[0] >> 16) & 0xff);
    entry.gen = int((beat[0] >> 24) & 0xff);
    entry.cn0 = int((beat[0] >> 32) & 0xff);
    entry.lock = int((beat[0] >> 40) & 0x3);
    entry.chip = int((beat[0] >> 48) & 0x3fff);
    entry.count = beat[1];
    entry.offset = int64_t(beat[2]);
    entry.epoch = uint32_t(beat[3]);
    entry.code_fraction = uint32_t(beat[3] >> 32);
    entry.carrier_fraction = uint32_t(beat[4]);
    entry.carrier_cycles = uint32_t(beat[4] >> 32);
    entry.carrier_word = uint32_t(beat[5]);
    uint64_t unused = (beat[0] & 0xc000fc0000000000ull) | (beat[5] >> 32) | beat[6] | beat[7];
    entry.zero_tail = unused == 0;
    return entry;
  }

  std::vector<MeasEntry> meas_entries() {
    uint32_t written = read(MEAS_RING + DRN_RING_WRITE) & DRN_RING_INDEX_MASK;
    std::vector<MeasEntry> entries;
    for (uint32_t n = 0; n < written; n++) entries.push_back(meas_entry(n, MEAS_BASE, MEAS_SIZE_LOG2));
    return entries;
  }

  uint32_t chan_status(int channel) { return read(uint16_t(TRK + DRN_TRK_CHAN_STATUS(channel))); }
};

// scenario state shared by the steps
struct Scenario {
  uint64_t submit_count = 0;
  uint64_t capture_count = 0;
  uint64_t adjust_forward_at = 0;
  uint64_t adjust_back_at = 0;
  uint64_t epoch_first = 0;
  uint64_t epoch_period = 2 * SAMPLES_PER_MS;
  uint64_t saturated_at = 0;
  uint32_t raw_before_saturation = 0;
  uint64_t host_start_count = 0;
  bool handover_started = false;
  bool host_started = false;
};

void setup(EndToEnd &e, drn::Results &results) {
  drn::Checker check;
  e.codes = drn::load_codes("dv/tests/cases/codes.txt");
  check.expect(e.codes.size() >= 11, format("%zu codes in the table", e.codes.size()));

  // two satellites, one for the handover and one for the host start
  drn::Satellite a;
  a.code = e.codes[4];
  a.cn0_dbhz = 48.0;
  a.doppler_hz = 2.5 * 625.0;
  a.code_phase_chips = 3456.7;
  a.carrier_phase_cycles = 0.3;
  drn::Satellite b;
  b.code = e.codes[10];
  b.cn0_dbhz = 48.0;
  b.doppler_hz = -2340.0;
  b.code_phase_chips = 7777.3;
  b.carrier_phase_cycles = 0.8;
  std::mt19937 bits(9);
  for (auto *satellite : {&a, &b}) {
    satellite->symbols.resize(1000);
    for (auto &symbol : satellite->symbols) symbol = uint8_t(bits() & 1);
  }
  e.synth.satellites = {a, b};
  e.synth.if_hz = 0.0;

  e.bench.reset(8);
  e.bench.step(20);
  e.samples.running = true;
  e.count_origin = e.samples.index[0];
  int reset_errors = e.bench.new_errors();
  results.check("reset_clean", reset_errors == 0, format("%d assertion failures in the first 20 cycles after reset", reset_errors));

  // lock detectors and handover margin shortened so that both channels lock within 22 ms
  e.write(TRK + DRN_TRK_FILTER, DRN_TRK_FILTER_WORD(2u, 2u, 6u));
  e.write(TRK + DRN_TRK_PL_CONFIRM, 6);
  e.write(TRK + DRN_TRK_HO_MARGIN, HANDOVER_MARGIN);
  e.write(TRK + DRN_TRK_IF(0), 0);
  e.write(FE0 + DRN_FE_IF_WORD, 0);

  // parity-check table, loaded while the decoder is disabled
  FILE *file = std::fopen("dv/tests/cases/ldpc_h.txt", "r");
  int entries = 0;
  if (!file) {
    check.fail("dv/tests/cases/ldpc_h.txt not found");
  } else {
    char line[256];
    while (std::fgets(line, sizeof line, file)) {
      if (line[0] == '#' || line[0] == '\n') continue;
      int values[8];
      if (std::sscanf(line, "%d %d %d %d %d %d %d %d", &values[0], &values[1], &values[2], &values[3], &values[4],
                      &values[5], &values[6], &values[7]) != 8) {
        check.fail(format("unparsed table line: %s", line));
        continue;
      }
      for (int k = 0; k < 4; k++) {
        e.write(uint16_t(LDPC + DRN_LDPC_TABLE(entries)), DRN_LDPC_TABLE_WORD(uint32_t(values[2 * k]), uint32_t(values[2 * k + 1])));
        entries++;
      }
    }
    std::fclose(file);
  }
  check.expect(entries == 324, format("%d table entries", entries));
  e.write(LDPC + DRN_LDPC_CTRL, DRN_LDPC_CTRL_ENABLE);
  bool ready = e.run_until([&] { return (e.read(LDPC + DRN_LDPC_STATUS) & (DRN_LDPC_STATUS_TABLE_READY | DRN_LDPC_STATUS_TABLE_ERROR)) != 0; }, 200000, 200);
  uint32_t status = e.read(LDPC + DRN_LDPC_STATUS);
  check.expect(ready && (status & DRN_LDPC_STATUS_TABLE_READY) && !(status & DRN_LDPC_STATUS_TABLE_ERROR), format("decoder table status %08x", status));

  e.configure_ring(MEAS_RING, MEAS_BASE, MEAS_SIZE_LOG2);
  e.configure_ring(MSG_RING, MSG_BASE, MSG_SIZE_LOG2);
  e.write(DRN_HOST_IRQ_ENABLE, 0x3ffff);

  // the sample count must start with the first strobe after reset
  uint64_t before = e.samples.index[0];
  uint64_t now = e.count();
  uint64_t after = e.samples.index[0];
  check.expect(now + e.count_origin + 2 >= before && now + e.count_origin <= after,
               format("sample count %llu against driver samples %llu to %llu", (unsigned long long)now,
                      (unsigned long long)(before - e.count_origin), (unsigned long long)(after - e.count_origin)));

  for (const auto &why : e.setup.reasons) check.fail(why);
  e.setup = drn::Checker();
  check.expect(e.bench.new_errors() == 0, "assertion failed in the design");
  results.check("setup", check.ok(), check.why());
}

// ranged search around the predicted phase, handed over to a channel
void search_handover(EndToEnd &e, Scenario &s, drn::Results &results) {
  drn::Checker check;
  const auto &code = e.sat(0).code;

  // predict the capture start from the code fill time
  uint64_t now = e.count();
  uint64_t predicted = now + 1100;
  double chips = e.code_phase(0, predicted);
  double to_epoch = std::fmod(CODE_LENGTH - std::fmod(chips, CODE_LENGTH), CODE_LENGTH) * 6.0;
  int expected_phase = int(std::lround((to_epoch - SNAP_GROUP_DELAY) / 3.0)) % HALF_CHIPS;
  int start = (expected_phase - 128 + HALF_CHIPS) % HALF_CHIPS;

  e.write(ACQ + DRN_ACQ_REQ_CTRL, DRN_ACQ_REQ_CTRL_WORD(0u, uint32_t(code.prn), uint32_t(SEARCH_N)) | DRN_ACQ_REQ_FRESH | DRN_ACQ_REQ_HANDOVER |
                                       DRN_ACQ_REQ_CHANNEL(uint32_t(HANDOVER_CHANNEL)));
  e.write(ACQ + DRN_ACQ_REQ_RANGE, DRN_ACQ_REQ_RANGE_WORD(uint32_t(start), 1u));
  e.write(ACQ + DRN_ACQ_REQ_NCO, 0);
  e.write(ACQ + DRN_ACQ_REQ_THRESH, DRN_ACQ_REQ_THRESH_WORD(SEARCH_ALPHA, SEARCH_BETA));
  e.stage_code(ACQ + DRN_ACQ_REQ_TAPS, code);
  s.submit_count = e.count();
  e.write(ACQ + DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);

  // forward step of receiver time while the capture runs
  s.adjust_forward_at = s.submit_count + 2 * SAMPLES_PER_MS;
  e.write(TIME + DRN_TIME_ADJ_AT_LO, uint32_t(s.adjust_forward_at));
  e.write(TIME + DRN_TIME_ADJ_AT_HI, uint32_t(s.adjust_forward_at >> 32));
  e.write(TIME + DRN_TIME_ADJ_OFFSET_LO, uint32_t(STEP_FORWARD));
  e.write(TIME + DRN_TIME_ADJ_OFFSET_HI, uint32_t(uint64_t(STEP_FORWARD) >> 32));
  e.write(TIME + DRN_TIME_ADJ_CTRL, DRN_TIME_ADJ_CTRL_ARM);

  bool done = e.run_until([&] { return e.read(DRN_HOST_IRQ_RAW) & (1u << DRN_IRQ_ACQ_DONE); }, 8 * CYCLES_PER_MS);
  e.progress("search done");
  check.expect(done, "no search-done interrupt within 8 ms");

  uint32_t result = e.read(ACQ + DRN_ACQ_RESULT);
  uint32_t phase = e.read(ACQ + DRN_ACQ_RESULT_PHASE) & 0x7fff;
  uint32_t doppler = e.read(ACQ + DRN_ACQ_RESULT_DOPPLER);
  uint32_t peak = e.read(ACQ + DRN_ACQ_RESULT_PEAK);
  uint32_t floor = e.read(ACQ + DRN_ACQ_RESULT_FLOOR);
  s.capture_count = uint64_t(e.read(ACQ + DRN_ACQ_RESULT_COUNT_HI)) << 32 | e.read(ACQ + DRN_ACQ_RESULT_COUNT_LO);
  uint32_t raw = e.read(DRN_HOST_IRQ_RAW);

  // expected phase from the recorded capture count
  chips = e.code_phase(0, s.capture_count);
  to_epoch = std::fmod(CODE_LENGTH - std::fmod(chips, CODE_LENGTH), CODE_LENGTH) * 6.0;
  double truth = std::fmod((to_epoch - SNAP_GROUP_DELAY) / 3.0 + HALF_CHIPS, HALF_CHIPS);
  double phase_error = wrap(double(phase) - truth, HALF_CHIPS);
  uint32_t expected_doppler = HALF_BIN + 2 * BIN;
  std::printf("  search: outcome %u phase %u (truth %.1f) doppler %u peak %u floor %u capture %llu\n", result & 7,
              phase, truth, doppler, peak, floor, (unsigned long long)s.capture_count);

  check.expect(DRN_ACQ_OUTCOME(result) == DRN_ACQ_OUTCOME_FOUND, format("outcome %u, FOUND expected", DRN_ACQ_OUTCOME(result)));
  check.expect(result & DRN_ACQ_RESULT_HANDED_OVER, "HANDED_OVER not set");
  check.expect(DRN_ACQ_RESULT_PRN(result) == uint32_t(code.prn), format("result prn %u", DRN_ACQ_RESULT_PRN(result)));
  check.expect(DRN_ACQ_RESULT_CHANNEL(result) == HANDOVER_CHANNEL, format("result channel %u", DRN_ACQ_RESULT_CHANNEL(result)));
  check.expect(std::fabs(phase_error) <= PHASE_TOLERANCE_HALF_CHIPS,
               format("phase %u, truth %.1f half-chips", phase, truth));
  // the pass is refined in quarter bins, 0 or one step for a satellite on its bin centre
  int32_t step = int32_t(doppler - expected_doppler);
  check.expect(step == 0 || std::abs(step) == 10933,
               format("doppler word %u, bin centre %u or a quarter bin from it expected", doppler, expected_doppler));
  check.expect(s.capture_count >= s.submit_count && s.capture_count < s.submit_count + 5000,
               format("capture count %llu after submit at %llu", (unsigned long long)s.capture_count,
                      (unsigned long long)s.submit_count));
  check.expect(raw & (1u << DRN_IRQ_ACQ_HANDOVER), format("handover interrupt not raised, IRQ_RAW %05x", raw));

  for (const auto &why : e.setup.reasons) check.fail(why);
  e.setup = drn::Checker();
  check.expect(e.bench.new_errors() == 0, "assertion failed in the design");
  results.check("search_handover", check.ok(), check.why());
}

// the handover arms the channel and it starts within the margin
void handover_start(EndToEnd &e, Scenario &s, drn::Results &results) {
  drn::Checker check;
  bool active = e.run_until([&] { return e.chan_status(HANDOVER_CHANNEL) & DRN_TRK_CHAN_ACTIVE; }, 2 * CYCLES_PER_MS);
  e.run_ms(1.0);
  uint32_t status = e.chan_status(HANDOVER_CHANNEL);
  uint32_t raw = e.read(DRN_HOST_IRQ_RAW);
  uint32_t discarded = e.read(TRK + DRN_TRK_HO_DISCARDED);
  uint32_t too_old = e.read(TRK + DRN_TRK_HO_TOO_OLD);
  uint32_t losses = e.read(TRK + DRN_TRK_LOSSES);
  e.progress("handover start checked");

  check.expect(active && (status & DRN_TRK_CHAN_ACTIVE), format("channel %d not active, status %08x", HANDOVER_CHANNEL, status));
  check.expect(!(raw & (1u << DRN_IRQ_START_FAIL)), "armed start failed");
  check.expect(discarded == 0 && too_old == 0, format("handovers discarded %u, too old %u", discarded, too_old));
  check.expect(losses == 0, format("%u losses", losses));
  s.handover_started = active;

  for (const auto &why : e.setup.reasons) check.fail(why);
  e.setup = drn::Checker();
  check.expect(e.bench.new_errors() == 0, "assertion failed in the design");
  results.check("handover_start", check.ok(), check.why());
}

void wait_command(EndToEnd &e) {
  e.run_until([&] { return !(e.read(DRN_HOST_CMD_STATUS) & DRN_HOST_CMD_STATUS_BUSY); }, CYCLES_PER_MS, 50);
}

// host start of the second satellite with its prompt on the signal
void host_start(EndToEnd &e, Scenario &s, drn::Results &results) {
  drn::Checker check;
  const auto &satellite = e.sat(1);
  uint64_t from = e.count() + SAMPLES_PER_MS / 4;
  uint64_t start = from;
  double early = 0.0;
  for (uint64_t n = from; n < from + SAMPLES_PER_MS + 10; n++) {
    early = std::fmod(e.code_phase(1, n) + SPACING / 6.0, CODE_LENGTH);
    if (early < 1.0) {
      start = n;
      break;
    }
  }
  s.host_start_count = start;
  uint32_t fraction = uint32_t(early * 4294967296.0);
  uint32_t code_word = uint32_t(std::llround(4294967296.0 / 6.0 * (1.0 + satellite.doppler_hz / drn::SignalSynth::CARRIER_HZ)));

  e.write(DRN_HOST_STG_SELECT, DRN_HOST_STG_SELECT_WORD(0u, uint32_t(satellite.code.prn), uint32_t(SPACING)));
  e.stage_code(DRN_HOST_STG_TAPS, satellite.code);
  e.write(DRN_HOST_STG_CARRIER, doppler_word(satellite.doppler_hz));
  e.write(DRN_HOST_STG_CODE, code_word);
  e.write(DRN_HOST_STG_FRACTION, fraction);
  e.write(DRN_HOST_STG_START_LO, uint32_t(start));
  e.write(DRN_HOST_STG_START_HI, uint32_t(start >> 32));
  e.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_START, uint32_t(HOST_CHANNEL)));
  wait_command(e);
  uint32_t status = e.read(DRN_HOST_CMD_STATUS);
  uint32_t channel = e.chan_status(HOST_CHANNEL);

  check.expect(!(status & DRN_HOST_CMD_STATUS_BUSY) && (status & DRN_HOST_CMD_STATUS_DONE),
               format("command status %08x", status));
  check.expect(DRN_HOST_CMD_STATUS_CODE(status) == DRN_CMD_OK, format("start status %u", DRN_HOST_CMD_STATUS_CODE(status)));
  check.expect(DRN_HOST_CMD_STATUS_CHANNEL(status) == HOST_CHANNEL,
               format("completion for channel %u", DRN_HOST_CMD_STATUS_CHANNEL(status)));
  check.expect(channel & DRN_TRK_CHAN_ACTIVE, format("channel %d not active, status %08x", HOST_CHANNEL, channel));
  s.host_started = channel & DRN_TRK_CHAN_ACTIVE;

  for (const auto &why : e.setup.reasons) check.fail(why);
  e.setup = drn::Checker();
  check.expect(e.bench.new_errors() == 0, "assertion failed in the design");
  results.check("host_start", check.ok(), check.why());
}

// epochs every 2 ms, with a backward time step landing on an epoch
void start_epochs(EndToEnd &e, Scenario &s) {
  uint64_t now = e.count();
  s.epoch_first = now + SAMPLES_PER_MS / 2;
  e.write(TIME + DRN_TIME_EPOCH_CTRL, 0);
  e.write(TIME + DRN_TIME_EPOCH_PERIOD, uint32_t(s.epoch_period));
  e.write(TIME + DRN_TIME_EPOCH_NEXT_LO, uint32_t(s.epoch_first));
  e.write(TIME + DRN_TIME_EPOCH_NEXT_HI, uint32_t(s.epoch_first >> 32));
  e.write(TIME + DRN_TIME_EPOCH_CTRL, DRN_TIME_EPOCH_EN);

  e.run_until([&] { return (e.read(TIME + DRN_TIME_ADJ_CTRL) & (DRN_TIME_ADJ_CTRL_ARMED | DRN_TIME_ADJ_CTRL_BUSY)) == 0; }, CYCLES_PER_MS, 200);
  s.adjust_back_at = s.epoch_first + 3 * s.epoch_period;
  e.write(TIME + DRN_TIME_ADJ_AT_LO, uint32_t(s.adjust_back_at));
  e.write(TIME + DRN_TIME_ADJ_AT_HI, uint32_t(s.adjust_back_at >> 32));
  e.write(TIME + DRN_TIME_ADJ_OFFSET_LO, uint32_t(STEP_BACK));
  e.write(TIME + DRN_TIME_ADJ_OFFSET_HI, uint32_t(uint64_t(STEP_BACK) >> 32));
  e.write(TIME + DRN_TIME_ADJ_CTRL, DRN_TIME_ADJ_CTRL_ARM);
}

// an update while tracking, then updates to a stopped and a missing channel
void host_update(EndToEnd &e, Scenario &s, drn::Results &results) {
  drn::Checker check;
  e.write(DRN_HOST_STG_CARRIER, doppler_word(e.sat(1).doppler_hz));
  e.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_UPDATE, uint32_t(HOST_CHANNEL)));
  wait_command(e);
  uint32_t status = e.read(DRN_HOST_CMD_STATUS);
  check.expect(!(status & DRN_HOST_CMD_STATUS_BUSY) && (status & DRN_HOST_CMD_STATUS_DONE),
               format("update: command status %08x", status));
  check.expect(DRN_HOST_CMD_STATUS_CODE(status) == DRN_CMD_OK,
               format("update while tracking: status %u", DRN_HOST_CMD_STATUS_CODE(status)));
  e.run_ms(2.0);
  check.expect(e.chan_status(HOST_CHANNEL) & DRN_TRK_CHAN_ACTIVE, "channel stopped after the update");

  for (const auto &why : e.setup.reasons) check.fail(why);
  e.setup = drn::Checker();
  check.expect(e.bench.new_errors() == 0, "assertion failed in the design");
  results.check("host_update", check.ok(), check.why());
}

void update_stopped(EndToEnd &e, drn::Results &results) {
  drn::Checker check;
  const int stopped = 7;
  e.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_UPDATE, uint32_t(stopped)));
  wait_command(e);
  uint32_t status = e.read(DRN_HOST_CMD_STATUS);
  check.expect(!(status & DRN_HOST_CMD_STATUS_BUSY) && (status & DRN_HOST_CMD_STATUS_DONE),
               format("stopped channel: command status %08x", status));
  check.expect(DRN_HOST_CMD_STATUS_CODE(status) == DRN_CMD_NOT_RUNNING,
               format("stopped channel: status %u", DRN_HOST_CMD_STATUS_CODE(status)));
  check.expect(DRN_HOST_CMD_STATUS_CHANNEL(status) == uint32_t(stopped),
               format("stopped channel: completion for %u", DRN_HOST_CMD_STATUS_CHANNEL(status)));

  e.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_UPDATE, uint32_t(NUM_CHANNELS + 5)));
  wait_command(e);
  status = e.read(DRN_HOST_CMD_STATUS);
  check.expect(!(status & DRN_HOST_CMD_STATUS_BUSY), format("missing channel: command status %08x", status));
  check.expect(DRN_HOST_CMD_STATUS_CODE(status) == DRN_CMD_BAD_CHANNEL,
               format("missing channel: status %u", DRN_HOST_CMD_STATUS_CODE(status)));

  // a stop needs the slot, so a second command right after it meets busy
  e.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_STOP, uint32_t(stopped)));
  bool busy = e.read(DRN_HOST_CMD_STATUS) & DRN_HOST_CMD_STATUS_BUSY;
  if (busy) {
    auto refused = e.apb.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_UPDATE, uint32_t(stopped)));
    check.expect(refused.done && refused.error, "command accepted while busy");
  }
  wait_command(e);
  status = e.read(DRN_HOST_CMD_STATUS);
  check.expect(DRN_HOST_CMD_STATUS_CODE(status) == DRN_CMD_OK && !(status & DRN_HOST_CMD_STATUS_BUSY),
               format("stop of a stopped channel: command status %08x", status));
  check.expect((e.read(DRN_HOST_CMD) & 3) == DRN_CMD_STOP, "CMD does not read the last command sent");

  for (const auto &why : e.setup.reasons) check.fail(why);
  e.setup = drn::Checker();
  check.expect(e.bench.new_errors() == 0, "assertion failed in the design");
  results.check("update_stopped_channel", check.ok(), check.why());
}

std::string lock_report(EndToEnd &e, int channel, uint32_t status) {
  return format("channel %d status %08x (code lock %u, phase lock %u, cn0 %.2f dB-Hz)", channel, status,
                (status >> 9) & 1, (status >> 10) & 1, ((status >> 16) & 0xff) / 4.0);
}

void track_to_lock(EndToEnd &e, Scenario &s, drn::Results &results) {
  drn::Checker check;
  for (int channel : {HANDOVER_CHANNEL, HOST_CHANNEL}) {
    uint32_t status = e.chan_status(channel);
    double cn0 = ((status >> 16) & 0xff) / 4.0;
    std::printf("  %s\n", lock_report(e, channel, status).c_str());
    bool ok = (status & DRN_TRK_CHAN_ACTIVE) && (status & DRN_TRK_CHAN_CODE_LOCK) && (status & DRN_TRK_CHAN_PHASE_LOCK) &&
              std::fabs(cn0 - 48.0) <= CN0_TOLERANCE_DB;
    check.expect(ok, lock_report(e, channel, status));
  }
  check.expect(e.read(TRK + DRN_TRK_LOSSES) == 0, "a channel lost lock");

  for (const auto &why : e.setup.reasons) check.fail(why);
  e.setup = drn::Checker();
  check.expect(e.bench.new_errors() == 0, "assertion failed in the design");
  results.check("track_to_lock", check.ok(), check.why());
}

// rails on both components for 5 us while both channels are in lock
void saturation(EndToEnd &e, Scenario &s) {
  e.write(FE0 + DRN_FE_SAT_LIMIT, SAT_LIMIT);
  e.write(DRN_HOST_IRQ_RAW, 1u << DRN_IRQ_FE_SAT);
  s.raw_before_saturation = e.read(DRN_HOST_IRQ_RAW);
  s.saturated_at = e.count() + 100;
  e.saturate_from = e.driver_index(s.saturated_at);
  e.saturate_to = e.saturate_from + 307;
}

void saturation_in_lock(EndToEnd &e, Scenario &s, drn::Results &results) {
  drn::Checker check;
  for (int channel : {HANDOVER_CHANNEL, HOST_CHANNEL}) {
    uint32_t status = e.chan_status(channel);
    check.expect((status & DRN_TRK_CHAN_ACTIVE) && (status & DRN_TRK_CHAN_CODE_LOCK) && (status & DRN_TRK_CHAN_PHASE_LOCK),
                 "after saturation " + lock_report(e, channel, status));
  }
  check.expect(e.read(TRK + DRN_TRK_LOSSES) == 0, "loss of lock after the saturation");
  uint32_t saturated = e.read(FE0 + DRN_FE_STAT_SAT);
  std::printf("  saturation count of the last window %u\n", saturated);

  // the window holding the burst ends within 1 ms, so the event has been raised by now
  const uint32_t sat_bit = 1u << DRN_IRQ_FE_SAT;
  uint32_t raw = e.read(DRN_HOST_IRQ_RAW);
  check.expect(!(s.raw_before_saturation & sat_bit),
               format("saturation interrupt set before the burst, IRQ_RAW %05x", s.raw_before_saturation));
  check.expect(raw & sat_bit, format("saturation interrupt not raised, IRQ_RAW %05x", raw));
  check.expect(saturated <= SAT_LIMIT, format("%u saturated samples in a window of noise", saturated));
  e.write(DRN_HOST_IRQ_RAW, sat_bit);

  for (const auto &why : e.setup.reasons) check.fail(why);
  e.setup = drn::Checker();
  check.expect(e.bench.new_errors() == 0, "assertion failed in the design");
  results.check("saturation_in_lock", check.ok(), check.why());
}

int64_t expected_offset(const Scenario &s, uint64_t count) {
  if (count >= s.adjust_back_at) return STEP_BACK;
  if (count >= s.adjust_forward_at) return STEP_FORWARD;
  return 0;
}

void measurement_entries(EndToEnd &e, Scenario &s, drn::Results &results) {
  drn::Checker check;
  drn::Checker time_check;
  auto entries = e.meas_entries();
  uint32_t published = e.read(MEAS_RING + DRN_RING_PUBLISHED);
  uint32_t dropped = e.read(MEAS_RING + DRN_RING_DROPPED);
  uint32_t offered = e.read(MEAS_RING + DRN_RING_OFFERED);
  uint32_t skipped = e.read(TIME + DRN_TIME_EPOCH_SKIP);
  std::printf("  %zu measurement entries, offered %u published %u dropped %u\n", entries.size(), offered, published,
              dropped);

  check.expect(entries.size() >= 12, format("%zu measurement entries", entries.size()));
  check.expect(published == entries.size() && dropped == 0,
               format("published %u dropped %u for %zu entries", published, dropped, entries.size()));

  // one entry per active channel per epoch, epochs in order and none skipped
  std::map<uint64_t, std::set<int>> epochs;
  uint64_t last_count = 0;
  for (const auto &entry : entries) {
    check.expect(entry.marker == DRN_MEAS_MARKER && entry.zero_tail,
                 format("entry %llu marker %04x or unused bits set", (unsigned long long)entry.index, entry.marker));
    check.expect(entry.count >= last_count, format("entry %llu count %llu out of order", (unsigned long long)entry.index,
                                                   (unsigned long long)entry.count));
    last_count = entry.count;
    check.expect(entry.count >= s.epoch_first && (entry.count - s.epoch_first) % s.epoch_period == 0,
                 format("entry %llu count %llu off the epoch grid", (unsigned long long)entry.index,
                        (unsigned long long)entry.count));
    check.expect(epochs[entry.count].insert(entry.channel).second,
                 format("channel %d twice in epoch %llu", entry.channel, (unsigned long long)entry.count));
    time_check.expect(entry.offset == expected_offset(s, entry.count),
                      format("epoch %llu offset %lld, %lld expected", (unsigned long long)entry.count,
                             (long long)entry.offset, (long long)expected_offset(s, entry.count)));
  }
  if (!epochs.empty()) {
    uint64_t first = epochs.begin()->first;
    uint64_t last = epochs.rbegin()->first;
    uint64_t spanned = (last - first) / s.epoch_period + 1;
    time_check.expect(spanned == epochs.size(), format("%zu epochs over a span of %llu", epochs.size(),
                                                       (unsigned long long)spanned));
    time_check.expect(first == s.epoch_first, format("first epoch %llu, %llu expected", (unsigned long long)first,
                                                     (unsigned long long)s.epoch_first));
  }
  time_check.expect(skipped == 0, format("%u epochs skipped", skipped));

  // every epoch holds every channel that ran through it
  for (const auto &[count, channels] : epochs) {
    if (s.handover_started) check.expect(channels.count(HANDOVER_CHANNEL), format("epoch %llu misses channel %d",
                                                                                   (unsigned long long)count,
                                                                                   HANDOVER_CHANNEL));
    if (s.host_started && count > s.host_start_count)
      check.expect(channels.count(HOST_CHANNEL),
                   format("epoch %llu misses channel %d", (unsigned long long)count, HOST_CHANNEL));
  }

  // code phase and doppler against the synthesizer, from 10 ms after each start
  int compared = 0;
  for (const auto &entry : entries) {
    int satellite = entry.channel == HANDOVER_CHANNEL ? 0 : entry.channel == HOST_CHANNEL ? 1 : -1;
    if (satellite < 0) {
      check.fail(format("entry for unexpected channel %d", entry.channel));
      continue;
    }
    uint64_t started = satellite == 0 ? s.capture_count : s.host_start_count;
    double early = entry.chip + entry.code_fraction / 4294967296.0;
    double prompt = early - SPACING / 6.0;
    double truth = std::fmod(e.code_phase(satellite, entry.count), CODE_LENGTH);
    double code_error = wrap(prompt - truth, CODE_LENGTH);
    double doppler_error = word_hz(entry.carrier_word) - e.sat(satellite).doppler_hz;
    if (std::getenv("DRN_VERBOSE"))
      std::printf("  ch %d count %llu chip %d code error %.3f chips doppler error %.1f Hz cn0 %d lock %d\n",
                  entry.channel, (unsigned long long)entry.count, entry.chip, code_error, doppler_error, entry.cn0,
                  entry.lock);
    if (entry.count < started + 10 * SAMPLES_PER_MS) continue;
    compared++;
    check.expect(std::fabs(code_error) <= CODE_TOLERANCE_CHIPS,
                 format("channel %d epoch %llu code phase off by %.3f chips", entry.channel,
                        (unsigned long long)entry.count, code_error));
    check.expect(std::fabs(doppler_error) <= DOPPLER_TOLERANCE_HZ,
                 format("channel %d epoch %llu doppler off by %.1f Hz", entry.channel, (unsigned long long)entry.count,
                        doppler_error));
  }
  check.expect(compared >= 4, format("%d entries old enough to compare", compared));
  check.expect(e.axi.errors.empty(), e.axi.errors.empty() ? "" : e.axi.errors.front());

  for (const auto &why : e.setup.reasons) check.fail(why);
  e.setup = drn::Checker();
  check.expect(e.bench.new_errors() == 0, "assertion failed in the design");
  results.check("measurement_entries", check.ok(), check.why());
  results.check("time_steps", time_check.ok(), time_check.why());
}

// reset with a burst on the bus, then an access in the first cycle after it
void reset_mid_traffic(EndToEnd &e, drn::Results &results) {
  drn::Checker check;
  auto &top = e.bench.top;
  bool busy = e.bench.wait_for([&] { return top.wvalid || top.awvalid; }, 8 * CYCLES_PER_MS);
  check.expect(busy, "no burst on the bus to reset into");
  e.bench.assert_reset();
  for (int cycle = 0; cycle < 6; cycle++) {
    top.eval();
    check.expect(!top.awvalid && !top.wvalid && !top.bready && !top.pready && !top.irq,
                 format("cycle %d of reset: bus active", cycle));
    e.bench.step();
  }
  top.rst_n = 1;
  top.eval();
  check.expect(!top.awvalid && !top.wvalid && !top.bready && !top.pready,
               "bus active in the first cycle of rst_n high");

  auto id = e.apb.read(DRN_HOST_BASE + DRN_ID);
  check.expect(id.done && !id.error && id.data == DRN_ID_VALUE(0), format("first-cycle read %08x", id.data));
  check.expect(!top.awvalid && !top.wvalid, "burst issued with no ring enabled after reset");
  uint32_t issue = e.read(MEAS_RING + DRN_RING_ISSUE);
  uint32_t written = e.read(MEAS_RING + DRN_RING_WRITE);
  uint32_t status = e.read(MEAS_RING + DRN_RING_STATUS);
  check.expect(issue == 0 && written == 0 && (status & DRN_RING_STATUS_IDLE) && !(status & DRN_RING_STATUS_RUNNING),
               format("after reset: issue %u write %u status %08x", issue, written, status));
  for (int channel : {HANDOVER_CHANNEL, HOST_CHANNEL})
    check.expect(!(e.chan_status(channel) & DRN_TRK_CHAN_ACTIVE), format("channel %d active after reset", channel));
  check.expect(e.axi.errors.empty(), e.axi.errors.empty() ? "" : e.axi.errors.front());

  for (const auto &why : e.setup.reasons) check.fail(why);
  e.setup = drn::Checker();
  check.expect(e.bench.new_errors() == 0, "assertion failed in the design");
  results.check("reset_mid_traffic", check.ok(), check.why());
}

// a two-entry ring that software never reads, under epochs every 50 us
void full_ring(EndToEnd &e, drn::Results &results) {
  drn::Checker check;
  const uint64_t base = 0x300000;
  size_t log_before = e.axi.log.size();
  e.configure_ring(MEAS_RING, base, 1);

  // a running channel so that every epoch offers an entry
  const auto &satellite = e.sat(0);
  uint64_t start = e.count() + SAMPLES_PER_MS / 4;
  e.write(DRN_HOST_STG_SELECT, DRN_HOST_STG_SELECT_WORD(0u, uint32_t(satellite.code.prn), uint32_t(SPACING)));
  e.stage_code(DRN_HOST_STG_TAPS, satellite.code);
  e.write(DRN_HOST_STG_CARRIER, doppler_word(satellite.doppler_hz));
  e.write(DRN_HOST_STG_CODE, 715827883u);
  e.write(DRN_HOST_STG_FRACTION, 0);
  e.write(DRN_HOST_STG_START_LO, uint32_t(start));
  e.write(DRN_HOST_STG_START_HI, uint32_t(start >> 32));
  e.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_START, 0u));
  wait_command(e);
  check.expect(DRN_HOST_CMD_STATUS_CODE(e.read(DRN_HOST_CMD_STATUS)) == DRN_CMD_OK, "start after reset failed");

  const uint64_t period = SAMPLES_PER_MS / 20;
  uint64_t first = e.count() + SAMPLES_PER_MS / 10;
  e.write(TIME + DRN_TIME_EPOCH_PERIOD, uint32_t(period));
  e.write(TIME + DRN_TIME_EPOCH_NEXT_LO, uint32_t(first));
  e.write(TIME + DRN_TIME_EPOCH_NEXT_HI, uint32_t(first >> 32));
  e.write(TIME + DRN_TIME_EPOCH_CTRL, DRN_TIME_EPOCH_EN);
  e.run_ms(1.2);
  e.write(TIME + DRN_TIME_EPOCH_CTRL, 0);
  e.run_until([&] { return (e.read(MEAS_RING + DRN_RING_STATUS) & 0x7704) == DRN_RING_STATUS_IDLE; }, CYCLES_PER_MS,
              100);
  e.bench.step(4);

  uint32_t offered = e.read(MEAS_RING + DRN_RING_OFFERED);
  uint32_t published = e.read(MEAS_RING + DRN_RING_PUBLISHED);
  uint32_t dropped = e.read(MEAS_RING + DRN_RING_DROPPED);
  uint32_t full = e.read(MEAS_RING + DRN_RING_DROP_FULL);
  uint32_t reasons = full + e.read(MEAS_RING + DRN_RING_DROP_OFF) + e.read(MEAS_RING + DRN_RING_DROP_FIFO) +
                     e.read(MEAS_RING + DRN_RING_DROP_BUS) + e.read(MEAS_RING + DRN_RING_DROP_OVERRUN);
  uint32_t written = e.read(MEAS_RING + DRN_RING_WRITE);
  std::printf("  full ring: offered %u published %u dropped %u (full %u)\n", offered, published, dropped, full);

  check.expect(offered >= 10, format("%u entries offered", offered));
  check.expect(published == 2 && written == 2, format("published %u, write index %u, 2 expected", published, written));
  check.expect(offered == published + dropped && dropped == reasons,
               format("offered %u published %u dropped %u reasons %u", offered, published, dropped, reasons));
  check.expect(full == offered - 2, format("%u dropped on a full ring of %u offered", full, offered));
  std::map<uint64_t, int> writes;
  for (size_t n = log_before; n < e.axi.log.size(); n++) writes[e.axi.log[n].addr]++;
  for (const auto &[addr, times] : writes)
    check.expect(times == 1 && addr >= base && addr < base + 2 * DRN_MEAS_ENTRY_BYTES,
                 format("address %llx written %d times", (unsigned long long)addr, times));
  check.expect(writes.size() == 2, format("%zu ring slots written", writes.size()));
  check.expect(e.axi.errors.empty(), e.axi.errors.empty() ? "" : e.axi.errors.front());

  for (const auto &why : e.setup.reasons) check.fail(why);
  e.setup = drn::Checker();
  check.expect(e.bench.new_errors() == 0, "assertion failed in the design");
  results.check("full_ring", check.ok(), check.why());
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  drn::Branches branches;
  EndToEnd e;
  Scenario s;
  e.bench.arm_watchdog(36 * 1000 * 1000);
  try {
    setup(e, results);
    search_handover(e, s, results);
    handover_start(e, s, results);
    host_start(e, s, results);
    start_epochs(e, s);
    update_stopped(e, results);
    e.run_ms(3.0);
    host_update(e, s, results);

    // track until both channels are in phase lock, at most 32 code periods after the host start, because the
    // host channel's start phase error can delay its declaration to update 30
    auto locked = [&] {
      uint32_t lock_bits = DRN_TRK_CHAN_CODE_LOCK | DRN_TRK_CHAN_PHASE_LOCK;
      return (e.chan_status(HANDOVER_CHANNEL) & lock_bits) == lock_bits &&
             (e.chan_status(HOST_CHANNEL) & lock_bits) == lock_bits;
    };
    uint64_t lock_deadline = e.driver_index(s.host_start_count + 32 * SAMPLES_PER_MS);
    while (e.samples.index[0] < lock_deadline && !locked()) e.run_ms(0.5);
    e.progress("lock check");
    track_to_lock(e, s, results);
    saturation(e, s);
    e.run_ms(4.0);
    e.progress("saturation check");
    saturation_in_lock(e, s, results);

    // the reset and the full ring run in a forked copy while the parent tracks on to the end of the run
    branches.fork("reset", [&](drn::Results &tail) {
      e.bench.arm_watchdog(8 * 1000 * 1000);
      reset_mid_traffic(e, tail);
      full_ring(e, tail);
      e.progress("reset branch end");
      e.bench.top.final();
    });
    while (e.samples.index[0] < RUN_SAMPLES) e.bench.step(10 * (RUN_SAMPLES - e.samples.index[0]));
    e.progress("end of run");
    measurement_entries(e, s, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  }
  branches.collect(results);
  e.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
