#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "drn_refused_writes.h"
#include "drn_reset_ports.h"
#include "Vdrn_top_large.h"
#include "drn_top_env.h"
#include "verilated.h"

namespace {

using Top = Vdrn_top_large;
using drn::format;

constexpr int PORTS = 3;
constexpr int NUM_CHANNELS = 80;
constexpr int NUM_REGIONS = 16;
constexpr int CODE_LENGTH = 10230;
constexpr int SHORT_LENGTH = 1023;
constexpr int HALF_CHIPS = 20460;
constexpr int SNAP_GROUP_DELAY = 2;
constexpr int SPACING = 3;

// search on input 2, one pass of 1,024 lanes
constexpr int SEARCH_INPUT = 2;
constexpr int SEARCH_LANES = 1024;
constexpr uint32_t SEARCH_ALPHA = 0x0C00;
constexpr uint32_t SEARCH_BETA = 0x0180;
constexpr uint32_t HALF_BIN = 21866;
constexpr uint32_t BIN = 43733;
constexpr int HANDOVER_CHANNEL = 41;
constexpr uint32_t HANDOVER_MARGIN = drn::SAMPLES_PER_MS / 2;

// the last channel of the last engine tracks on input 1
constexpr int TRACK_INPUT = 1;
constexpr int TRACK_CHANNEL = NUM_CHANNELS - 1;
constexpr int SKEW_1 = 3;
constexpr int SKEW_2 = 8;

constexpr uint64_t MEAS_BASE = 0x100000;
constexpr int MEAS_SIZE_LOG2 = 6;
constexpr uint64_t EPOCH_PERIOD = 6 * SHORT_LENGTH;

constexpr double CODE_TOLERANCE_CHIPS = 0.25;
constexpr double DOPPLER_TOLERANCE_HZ = 25.0;

struct LargeBench {
  drn::TopEnv<Top, PORTS> env;
  std::vector<drn::CodeParams> codes = drn::load_codes("dv/tests/cases/codes.txt");
};

void id_registers(LargeBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  env.bench.reset(8);
  env.bench.step(4);
  env.bench.new_errors();
  for (int region = 0; region < NUM_REGIONS; region++) {
    uint16_t base = uint16_t(DRN_REGION_BASE(uint32_t(region)));
    auto id = env.apb.read(base + DRN_ID);
    auto version = env.apb.read(base + DRN_VERSION);
    auto unmapped = env.apb.read(base + 0xFFC);
    if (!id.done || !version.done || !unmapped.done) {
      check.fail(format("region %d: no pready within the wait-state limit", region));
      continue;
    }
    if (region < int(DRN_NUM_REGIONS)) {
      check.expect(!id.error && id.data == DRN_ID_VALUE(uint32_t(region)),
                   format("region %d id %08x err %d", region, id.data, id.error));
      check.expect(!version.error && version.data == DRN_REGION_VERSION(uint32_t(region)),
                   format("region %d version %08x err %d", region, version.data, version.error));
      check.expect(id.waits >= 1 && id.waits <= 8, format("region %d id took %d wait states", region, id.waits));
    } else {
      check.expect(id.error && version.error, format("absent region %d answered without pslverr", region));
    }
    check.expect(unmapped.error, format("region %d offset 0xFFC answered without pslverr", region));
  }
  auto config = env.apb.read(DRN_HOST_HW_CONFIG);
  check.expect(config.done && DRN_HOST_HW_CONFIG_CHANNELS(config.data) == NUM_CHANNELS &&
                   DRN_HOST_HW_CONFIG_INPUTS(config.data) == PORTS && DRN_HOST_HW_CONFIG_ENGINES(config.data) == 8,
               format("HW_CONFIG %08x", config.data));
  env.finish(check, results, "id_registers");
}

// reset in the access phase of an APB read with all three inputs running
void reset_mid_traffic(LargeBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  auto &top = env.bench.top;
  env.samples.running = true;
  env.bench.step(300);
  for (int round = 0; round < 3; round++) {
    top.psel = 1;
    top.penable = 0;
    top.pwrite = 0;
    top.paddr = DRN_FSYNC_BASE;
    env.bench.step();
    top.penable = 1;
    env.bench.assert_reset();
    env.bench.step(uint64_t(1 + round));
    env.apb.idle();
    for (int cycle = 0; cycle < 6; cycle++) {
      std::string bad = drn::quiet_outputs(top);
      check.expect(bad.empty(), format("round %d: active in reset:%s", round, bad.c_str()));
      env.bench.step();
    }
    top.rst_n = 1;
    std::string bad = drn::quiet_outputs(top);
    check.expect(bad.empty(), format("round %d: active in the first cycle of rst_n high:%s", round, bad.c_str()));
    env.bench.step(uint64_t(5 + 7 * round));
    for (uint32_t region : {DRN_REGION_HOST, DRN_REGION_FE1, DRN_REGION_FE2, DRN_REGION_LDPC}) {
      auto id = env.apb.read(uint16_t(DRN_REGION_BASE(region)));
      check.expect(id.done && !id.error && id.data == DRN_ID_VALUE(region),
                   format("round %d: region %u id after reset %08x done %d", round, region, id.data, id.done));
    }
  }
  env.samples.running = false;
  env.finish(check, results, "reset_mid_traffic");
}

// ports around the release cycle, and a read set up in it
void release_cycle(LargeBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  env.samples.running = true;
  drn::check_release_cycle(env.bench, env.apb, check);
  env.samples.running = false;
  env.finish(check, results, "release_cycle");
}

void first_cycle_access(LargeBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  for (uint32_t region : {DRN_REGION_HOST, DRN_REGION_FE2, DRN_REGION_MSG, DRN_REGION_CORR}) {
    env.bench.assert_reset();
    env.samples.running = true;
    env.bench.step(6);
    env.bench.top.rst_n = 1;
    auto id = env.apb.read(uint16_t(DRN_REGION_BASE(region)));
    check.expect(id.done && !id.error && id.data == DRN_ID_VALUE(region),
                 format("region %u first-cycle read %08x done %d err %d", region, id.data, id.done, id.error));
  }
  env.bench.assert_reset();
  env.bench.step(6);
  env.bench.top.rst_n = 1;
  auto write = env.apb.write(DRN_ID, 0);
  check.expect(write.done && write.error, "first-cycle write to the id register not refused");
  env.samples.running = false;
  env.finish(check, results, "first_cycle_access");
}

// all ones into every read-only register of the three inputs and 80 channels, samples stopped
void refused_writes(LargeBench &b, drn::Results &results) {
  auto &env = b.env;
  env.bench.reset(8);
  env.bench.step(4);
  env.bench.new_errors();
  drn::RefusedWrites<Top> refused(env.apb, NUM_CHANNELS, PORTS);
  refused.each([&](const char *region, drn::Checker &check) {
    env.finish(check, results, format("refused_writes_%s", region).c_str());
  });
}

struct Scenario {
  uint64_t submit = 0;
  uint64_t capture = 0;
  uint64_t epoch_first = 0;
  drn::HostStart track;
};

// true phase in half-chips of the search's satellite at a capture count
double search_truth(LargeBench &b, uint64_t count) {
  const auto &sat = b.env.synths[SEARCH_INPUT].satellites[0];
  double chips = drn::SignalSynth::code_phase(sat, double(count) / drn::SignalSynth::SAMPLE_RATE);
  double to_epoch = std::fmod(CODE_LENGTH - std::fmod(chips, CODE_LENGTH), CODE_LENGTH) * 6.0;
  return std::fmod((to_epoch - SNAP_GROUP_DELAY) / 3.0 + HALF_CHIPS, HALF_CHIPS);
}

void setup(LargeBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;

  // input 2: the searched satellite; input 1: the tracked one on a short code; input 0: noise
  drn::Satellite searched;
  searched.code = b.codes[4];
  searched.cn0_dbhz = 48.0;
  searched.doppler_hz = 2.5 * 625.0;
  searched.code_phase_chips = 3456.7;
  searched.carrier_phase_cycles = 0.3;
  drn::Satellite tracked;
  tracked.code = drn::short_code(b.codes[10], SHORT_LENGTH);
  tracked.cn0_dbhz = 54.0;
  tracked.doppler_hz = -2340.0;
  tracked.code_phase_chips = 777.3;
  tracked.carrier_phase_cycles = 0.8;
  std::mt19937 bits(9);
  for (auto *sat : {&searched, &tracked}) {
    sat->symbols.resize(1000);
    for (auto &symbol : sat->symbols) symbol = uint8_t(bits() & 1);
  }
  env.synths[SEARCH_INPUT].satellites = {searched};
  env.synths[TRACK_INPUT].satellites = {tracked};
  env.samples.skew[1] = SKEW_1;
  env.samples.skew[2] = SKEW_2;

  drn::AxiConfig axi;
  axi.aw_ready_percent = 70;
  axi.w_ready_percent = 80;
  axi.b_delay_max = 24;
  axi.seed = 5;
  env.axi.configure(axi);

  // the driver starts on input 0's phase, so no strobe of the skewed inputs comes before the first window
  env.start(10);
  check.expect(env.bench.new_errors() == 0, "assertion failed in reset");

  // lock detectors shortened as in the small-build run; the FLL is off because the short code has no
  // half-period prompts, and C/N0 reads 10 dB low on 0.1 ms integrations
  env.write(DRN_TRK_BASE + DRN_TRK_FILTER, DRN_TRK_FILTER_WORD(2u, 2u, 6u));
  env.write(DRN_TRK_BASE + DRN_TRK_PL_CONFIRM, 6);
  env.write(DRN_TRK_BASE + DRN_TRK_HO_MARGIN, HANDOVER_MARGIN);
  env.write(DRN_TRK_BASE + DRN_TRK_CL_THRESH, 0);
  for (uint16_t reg : {DRN_TRK_FLL_W0, DRN_TRK_FLL_A0, DRN_TRK_FLL_W1, DRN_TRK_FLL_A1})
    env.write(uint16_t(DRN_TRK_BASE + reg), 0);
  env.configure_ring(DRN_HOST_MEAS_RING, MEAS_BASE, MEAS_SIZE_LOG2);
  env.write(DRN_HOST_IRQ_ENABLE, (1u << DRN_NUM_IRQ) - 1);
  env.finish(check, results, "setup");
}

void start_search(LargeBench &b, Scenario &s) {
  auto &env = b.env;
  const auto &code = env.synths[SEARCH_INPUT].satellites[0].code;
  uint64_t predicted = env.count() + 1100;
  int expected = int(std::lround(search_truth(b, predicted))) % HALF_CHIPS;
  int start = (expected - SEARCH_LANES / 2 + HALF_CHIPS) % HALF_CHIPS;
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_CTRL, DRN_ACQ_REQ_CTRL_WORD(uint32_t(SEARCH_INPUT), uint32_t(code.prn), 1u) |
                                                 DRN_ACQ_REQ_FRESH | DRN_ACQ_REQ_HANDOVER |
                                                 DRN_ACQ_REQ_CHANNEL(uint32_t(HANDOVER_CHANNEL)));
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_RANGE, DRN_ACQ_REQ_RANGE_WORD(uint32_t(start), 1u));
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_NCO, 0);
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_THRESH, DRN_ACQ_REQ_THRESH_WORD(SEARCH_ALPHA, SEARCH_BETA));
  env.stage_code(DRN_ACQ_BASE + DRN_ACQ_REQ_TAPS, code);
  s.submit = env.count();
  env.write(DRN_ACQ_BASE + DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
}

void start_tracking(LargeBench &b, Scenario &s, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  const auto &sat = env.synths[TRACK_INPUT].satellites[0];
  s.track = env.host_start(TRACK_CHANNEL, TRACK_INPUT, sat, SPACING, env.count() + 2000);
  check.expect(DRN_HOST_CMD_STATUS_CODE(s.track.status) == DRN_CMD_OK &&
                   DRN_HOST_CMD_STATUS_CHANNEL(s.track.status) == TRACK_CHANNEL,
               format("start of channel %d: status %08x", TRACK_CHANNEL, s.track.status));
  s.epoch_first = s.track.start + EPOCH_PERIOD / 2;
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_PERIOD, uint32_t(EPOCH_PERIOD));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_LO, uint32_t(s.epoch_first));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_HI, uint32_t(s.epoch_first >> 32));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, DRN_TIME_EPOCH_EN);
  env.bench.step(1000);
  check.expect(env.chan_status(TRACK_CHANNEL) & DRN_TRK_CHAN_ACTIVE, "tracking channel not active");
  env.finish(check, results, "host_start_last_channel");
}

void search_handover(LargeBench &b, Scenario &s, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  const auto &code = env.synths[SEARCH_INPUT].satellites[0].code;
  bool done = env.run_until([&] { return env.read(DRN_HOST_IRQ_RAW) & (1u << DRN_IRQ_ACQ_DONE); },
                            8 * drn::CYCLES_PER_MS, 4000);
  env.progress("search done");
  uint32_t result = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT);
  uint32_t phase = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_PHASE) & 0x7fff;
  uint32_t doppler = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_DOPPLER);
  s.capture = uint64_t(env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_HI)) << 32 |
              env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_LO);
  double truth = search_truth(b, s.capture);
  double error = drn::wrap(double(phase) - truth, HALF_CHIPS);
  std::printf("  search: result %08x phase %u (truth %.1f) doppler %u capture %llu\n", result, phase, truth, doppler,
              (unsigned long long)s.capture);
  check.expect(done, "no search-done interrupt within 8 ms");
  check.expect(DRN_ACQ_OUTCOME(result) == DRN_ACQ_OUTCOME_FOUND && (result & DRN_ACQ_RESULT_HANDED_OVER),
               format("result %08x, FOUND and HANDED_OVER expected", result));
  check.expect(DRN_ACQ_RESULT_PRN(result) == uint32_t(code.prn) && DRN_ACQ_RESULT_CHANNEL(result) == HANDOVER_CHANNEL,
               format("result prn %u channel %u", DRN_ACQ_RESULT_PRN(result), DRN_ACQ_RESULT_CHANNEL(result)));
  check.expect(std::fabs(error) <= 2, format("phase %u, truth %.1f half-chips", phase, truth));
  // the pass is refined in quarter bins, 0 or one step for a satellite on its bin centre
  int32_t step = int32_t(doppler - (HALF_BIN + 2 * BIN));
  check.expect(step == 0 || std::abs(step) == 10933, format("doppler word %u", doppler));
  bool active = env.run_until([&] { return env.chan_status(HANDOVER_CHANNEL) & DRN_TRK_CHAN_ACTIVE; },
                              2 * drn::CYCLES_PER_MS, 4000);
  uint32_t raw = env.read(DRN_HOST_IRQ_RAW);
  check.expect(active, format("channel %d not active after the handover", HANDOVER_CHANNEL));
  check.expect(!(raw & (1u << DRN_IRQ_START_FAIL)), format("IRQ_RAW %05x after the handover", raw));
  env.irq_path(check, DRN_IRQ_ACQ_DONE);
  env.irq_path(check, DRN_IRQ_ACQ_HANDOVER);
  env.finish(check, results, "search_handover_input2");
}

void track_to_lock(LargeBench &b, Scenario &s, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  uint32_t lock = DRN_TRK_CHAN_CODE_LOCK | DRN_TRK_CHAN_PHASE_LOCK;
  bool locked = env.run_until([&] { return (env.chan_status(TRACK_CHANNEL) & lock) == lock; },
                              4 * drn::CYCLES_PER_MS, 4000);
  env.progress("lock check");
  uint32_t status = env.chan_status(TRACK_CHANNEL);
  check.expect(locked && (status & DRN_TRK_CHAN_ACTIVE), format("channel %d status %08x", TRACK_CHANNEL, status));
  check.expect(env.read(DRN_TRK_BASE + DRN_TRK_LOSSES) == 0, "a channel lost lock");
  env.finish(check, results, "track_to_lock_channel79");
}

void measurement_entries(LargeBench &b, Scenario &s, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  env.run_ms(0.3);
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, 0);
  env.bench.step(20000);
  uint32_t written = env.read(DRN_HOST_MEAS_RING + DRN_RING_WRITE) & DRN_RING_INDEX_MASK;
  uint32_t dropped = env.read(DRN_HOST_MEAS_RING + DRN_RING_DROPPED);
  const auto &sat = env.synths[TRACK_INPUT].satellites[0];
  std::map<uint64_t, std::set<int>> epochs;
  int compared = 0;
  uint64_t last = 0;
  for (uint32_t n = 0; n < written && n < (1u << MEAS_SIZE_LOG2); n++) {
    uint64_t addr = MEAS_BASE + uint64_t(n) * DRN_MEAS_ENTRY_BYTES;
    uint64_t beat[6];
    for (int k = 0; k < 6; k++) {
      auto found = env.axi.memory.find(addr + 8 * uint64_t(k));
      beat[k] = found == env.axi.memory.end() ? 0 : found->second;
    }
    int marker = int(beat[0] & 0xffff);
    int channel = int((beat[0] >> 16) & 0xff);
    int chip = int((beat[0] >> 48) & 0x3fff);
    uint64_t count = beat[1];
    uint32_t fraction = uint32_t(beat[3] >> 32);
    uint32_t word = uint32_t(beat[5]);
    check.expect(marker == DRN_MEAS_MARKER, format("entry %u marker %04x", n, marker));
    check.expect(count >= last && count >= s.epoch_first && (count - s.epoch_first) % EPOCH_PERIOD == 0,
                 format("entry %u count %llu off the grid or out of order", n, (unsigned long long)count));
    last = count;
    check.expect(epochs[count].insert(channel).second, format("channel %d twice in epoch %llu", channel,
                                                              (unsigned long long)count));
    if (channel != TRACK_CHANNEL) continue;
    double prompt = chip + fraction / 4294967296.0 - SPACING / 6.0;
    double truth = std::fmod(drn::SignalSynth::code_phase(sat, double(count) / drn::SignalSynth::SAMPLE_RATE),
                             SHORT_LENGTH);
    double code_error = drn::wrap(prompt - truth, SHORT_LENGTH);
    double doppler_error = double(int32_t(word)) * drn::SignalSynth::SAMPLE_RATE / 4294967296.0 - sat.doppler_hz;
    if (count < s.track.start + drn::SAMPLES_PER_MS) continue;
    compared++;
    check.expect(std::fabs(code_error) <= CODE_TOLERANCE_CHIPS,
                 format("epoch %llu code phase off by %.3f chips", (unsigned long long)count, code_error));
    check.expect(std::fabs(doppler_error) <= DOPPLER_TOLERANCE_HZ,
                 format("epoch %llu doppler off by %.1f Hz", (unsigned long long)count, doppler_error));
  }
  for (const auto &[count, channels] : epochs)
    check.expect(channels.count(TRACK_CHANNEL), format("epoch %llu misses channel %d", (unsigned long long)count,
                                                       TRACK_CHANNEL));
  std::printf("  %u measurement entries, %u dropped, %d compared\n", written, dropped, compared);
  check.expect(written >= 10 && dropped == 0, format("%u entries, %u dropped", written, dropped));
  check.expect(compared >= 4, format("%d entries compared", compared));
  env.finish(check, results, "measurement_entries_channel79");
}

void skewed_inputs(LargeBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  for (int input = 0; input < PORTS; input++) {
    uint16_t fe = uint16_t(DRN_FE_BASE(uint32_t(input)));
    uint32_t early = env.read(fe + DRN_FE_EARLY);
    uint32_t stale = env.read(fe + DRN_FE_STALE);
    uint32_t underrun = env.read(fe + DRN_FE_UNDERRUN);
    check.expect(early == 0 && stale == 0 && underrun == 0,
                 format("input %d: EARLY %u STALE %u UNDERRUN %u", input, early, stale, underrun));
  }
  env.finish(check, results, "skewed_inputs");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  LargeBench b;
  Scenario s;
  b.env.bench.arm_watchdog(12000000);
  try {
    id_registers(b, results);
    reset_mid_traffic(b, results);
    release_cycle(b, results);
    first_cycle_access(b, results);
    refused_writes(b, results);
    setup(b, results);
    start_search(b, s);
    start_tracking(b, s, results);
    search_handover(b, s, results);
    track_to_lock(b, s, results);
    measurement_entries(b, s, results);
    skewed_inputs(b, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  }
  b.env.progress("end");
  b.env.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
