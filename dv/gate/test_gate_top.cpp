#include <cmath>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "drn_refused_writes.h"
#include "Vdrn_top_gate.h"
#include "drn_top_env.h"
#include "verilated.h"

namespace {

using Top = Vdrn_top_gate;
using drn::format;

// configuration of drn_top_gate
constexpr uint32_t CHANNELS = 10;
constexpr uint32_t ENGINES = 1;
constexpr uint32_t INPUTS = 1;
constexpr int LANES = 64;
// strobe to the last register update of a sample, with margin
constexpr uint64_t SAMPLE_DRAIN_CYCLES = 100;

constexpr double FS = drn::SignalSynth::SAMPLE_RATE;
constexpr int CODE_LENGTH = 10230;
constexpr int HALF_CHIPS = 20460;
constexpr int SNAP_GROUP_DELAY = 2;

// host-started channel on a PRN cut to 511 chips, one loop update every 50 us
constexpr int SHORT_LENGTH = 511;
constexpr uint64_t SHORT_PERIOD_CYCLES = 60 * SHORT_LENGTH;
constexpr int TRACK_CHANNEL = 3;
constexpr int SPACING = 3;
// 54 dB-Hz over 50 us reads 41 dB-Hz on the 1 ms scale of the estimate (cn0 164), noise alone about 0
constexpr uint32_t CODE_LOCK_THRESH = 140;
constexpr uint32_t CN0_K = 2;

// one pass of 64 lanes with N = 1, handed over to its own channel
constexpr int SEARCH_CHANNEL = 6;
constexpr uint32_t ALPHA = 0x0C00;
constexpr uint32_t BETA = 0x0180;
constexpr uint32_t HALF_BIN = 21866;
constexpr uint32_t BIN = 43733;
constexpr uint32_t QUARTER_BIN = 10933;
constexpr uint64_t SEARCH_CYCLES = 3000000;
constexpr uint32_t HANDOVER_MARGIN = 15345;

struct GateBench {
  drn::TopEnv<Top, 1> env;
  std::vector<drn::CodeParams> codes = drn::load_codes("dv/tests/cases/codes.txt");

  drn::Satellite &sat(int n) { return env.synths[0].satellites[size_t(n)]; }

  // true phase in half-chips at a capture count, in the snapshot convention of the handover
  static double truth_phase(const drn::Satellite &s, uint64_t count) {
    double chips = drn::SignalSynth::code_phase(s, double(count) / FS);
    double to_epoch = std::fmod(CODE_LENGTH - std::fmod(chips, CODE_LENGTH), CODE_LENGTH) * 6.0;
    return std::fmod((to_epoch - SNAP_GROUP_DELAY) / 3.0 + HALF_CHIPS, HALF_CHIPS);
  }
};

// identification, the build's own configuration and a read-write register, then all ones into
// every read-only register with one verdict per region
void registers(GateBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  for (uint32_t region : {uint32_t(DRN_REGION_HOST), uint32_t(DRN_REGION_TRK), uint32_t(DRN_REGION_ACQ)}) {
    uint32_t id = env.read(uint16_t(DRN_REGION_BASE(region) + DRN_ID));
    check.expect(id == DRN_ID_VALUE(region), format("region %u id %08x", region, id));
  }
  uint32_t config = env.read(DRN_HOST_BASE + DRN_HOST_HW_CONFIG);
  check.expect(DRN_HOST_HW_CONFIG_CHANNELS(config) == CHANNELS && DRN_HOST_HW_CONFIG_INPUTS(config) == INPUTS &&
                   DRN_HOST_HW_CONFIG_ENGINES(config) == ENGINES,
               format("HW_CONFIG %08x", config));
  env.write(DRN_TRK_BASE + DRN_TRK_HO_MARGIN, HANDOVER_MARGIN);
  uint32_t margin = env.read(DRN_TRK_BASE + DRN_TRK_HO_MARGIN);
  check.expect(margin == HANDOVER_MARGIN, format("HO_MARGIN reads %u", margin));
  auto absent = env.apb.read(uint16_t(DRN_REGION_BASE(DRN_REGION_FE1) + DRN_ID));
  check.expect(absent.done && absent.error, "absent front end 1 answered without pslverr");
  env.finish(check, results, "registers");

  // samples paused, so that counters and estimates hold between the reads
  env.samples.running = false;
  env.bench.step(SAMPLE_DRAIN_CYCLES);
  drn::RefusedWrites<Top> refused(env.apb, int(CHANNELS), int(INPUTS));
  refused.each([&](const char *region, drn::Checker &region_check) {
    env.finish(region_check, results, format("refused_writes_%s", region).c_str());
  });
  env.samples.running = true;
}

// a host start on the short code, tracked until the code lock bit is set
void code_lock(GateBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  for (uint16_t reg : {DRN_TRK_FLL_W0, DRN_TRK_FLL_A0, DRN_TRK_FLL_W1, DRN_TRK_FLL_A1})
    env.write(uint16_t(DRN_TRK_BASE + reg), 0);
  env.write(DRN_TRK_BASE + DRN_TRK_CL_THRESH, CODE_LOCK_THRESH);
  env.write(DRN_TRK_BASE + DRN_TRK_FILTER, DRN_TRK_FILTER_WORD(CN0_K, 2u, 6u));
  auto started = env.host_start(TRACK_CHANNEL, 0, b.sat(0), SPACING, env.count() + 2000);
  check.expect(DRN_HOST_CMD_STATUS_CODE(started.status) == DRN_CMD_OK, format("start status %08x", started.status));

  // u reaches 2^(CN0_K + 1) after that many updates, and the first update follows the start by about a period
  const uint64_t updates = (1u << (CN0_K + 1)) + 4;
  bool locked = env.run_until([&] { return env.chan_status(TRACK_CHANNEL) & DRN_TRK_CHAN_CODE_LOCK; },
                              (updates + 2) * SHORT_PERIOD_CYCLES, 2000);
  uint32_t status = env.chan_status(TRACK_CHANNEL);
  env.progress("code lock");
  check.expect(locked && (status & DRN_TRK_CHAN_ACTIVE), format("channel %d status %08x", TRACK_CHANNEL, status));
  env.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_STOP, uint32_t(TRACK_CHANNEL)));
  env.wait_command();
  env.finish(check, results, "code_lock");
}

// a fresh capture, one pass centred on the satellite, and the handover to a channel
void search_handover(GateBench &b, drn::Results &results) {
  drn::Checker check;
  auto &env = b.env;
  const auto &s = b.sat(1);
  uint64_t at = env.count() + 1100;
  int start = (int(std::lround(b.truth_phase(s, at))) - LANES / 2 + HALF_CHIPS) % HALF_CHIPS;
  uint32_t flags = DRN_ACQ_REQ_HANDOVER | DRN_ACQ_REQ_FRESH | DRN_ACQ_REQ_CHANNEL(uint32_t(SEARCH_CHANNEL));
  env.write(DRN_HOST_IRQ_RAW, (1u << DRN_IRQ_ACQ_DONE) | (1u << DRN_IRQ_ACQ_HANDOVER));
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_CTRL, DRN_ACQ_REQ_CTRL_WORD(0u, uint32_t(s.code.prn), 1u) | flags);
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_RANGE, DRN_ACQ_REQ_RANGE_WORD(uint32_t(start), 1u));
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_NCO, 0);
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_THRESH, DRN_ACQ_REQ_THRESH_WORD(ALPHA, BETA));
  env.stage_code(DRN_ACQ_BASE + DRN_ACQ_REQ_TAPS, s.code);
  env.write(DRN_ACQ_BASE + DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);

  bool done = env.run_until([&] { return env.read(DRN_HOST_IRQ_RAW) & (1u << DRN_IRQ_ACQ_DONE); }, SEARCH_CYCLES, 2000);
  uint32_t result = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT);
  uint32_t phase = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_PHASE) & 0x7fff;
  uint32_t doppler = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_DOPPLER);
  uint64_t capture = uint64_t(env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_HI)) << 32 |
                     env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_LO);
  env.progress("search done");
  double error = drn::wrap(double(phase) - b.truth_phase(s, capture), HALF_CHIPS);
  int bin = int(std::floor(s.doppler_hz / 625.0));
  uint32_t word = HALF_BIN + uint32_t(bin) * BIN;
  int32_t step = int32_t(doppler - word);
  std::printf("  prn %d: result %08x phase %u (%.2f half-chips off) doppler %u capture %llu\n", s.code.prn, result,
              phase, error, doppler, (unsigned long long)capture);
  check.expect(done, "no search-done interrupt");
  check.expect(DRN_ACQ_OUTCOME(result) == DRN_ACQ_OUTCOME_FOUND && (result & DRN_ACQ_RESULT_HANDED_OVER) &&
                   DRN_ACQ_RESULT_CHANNEL(result) == uint32_t(SEARCH_CHANNEL),
               format("result %08x, FOUND and handed over to channel %d expected", result, SEARCH_CHANNEL));
  check.expect(std::fabs(error) <= 2, format("phase %u, %.1f half-chips off", phase, error));
  check.expect(step == 0 || std::abs(step) == int32_t(QUARTER_BIN),
               format("doppler word %u, %u or a quarter bin from it expected", doppler, word));

  // the armed start lies within HO_MARGIN plus a code period of the search's end
  env.run_ms(1.5);
  uint32_t status = env.chan_status(SEARCH_CHANNEL);
  check.expect((status & DRN_TRK_CHAN_ACTIVE) && DRN_TRK_CHAN_GEN(status) == 1,
               format("channel %d: status %08x, active in generation 1 expected", SEARCH_CHANNEL, status));
  uint32_t raw = env.read(DRN_HOST_IRQ_RAW);
  check.expect(!(raw & (1u << DRN_IRQ_START_FAIL)), format("armed start failed, IRQ_RAW %05x", raw));
  check.expect(env.read(DRN_TRK_BASE + DRN_TRK_HO_DISCARDED) == 0 && env.read(DRN_TRK_BASE + DRN_TRK_HO_TOO_OLD) == 0,
               "handover discarded");
  env.finish(check, results, "search_handover");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  GateBench b;
  auto &env = b.env;
  env.bench.arm_watchdog(6000000);

  drn::Satellite tracked;
  tracked.code = drn::short_code(b.codes[2], SHORT_LENGTH);
  tracked.cn0_dbhz = 54.0;
  tracked.code_doppler = false;
  tracked.code_phase_chips = 321.6;
  tracked.carrier_phase_cycles = 1.0 / 32.0;
  env.synths[0].satellites.push_back(tracked);

  drn::Satellite searched;
  searched.code = b.codes[5];
  searched.cn0_dbhz = 50.0;
  searched.doppler_hz = 2.5 * 625.0 + 15.0;
  searched.code_phase_chips = 2345.3;
  searched.carrier_phase_cycles = 0.21;
  searched.symbols.assign(1000, 0);
  env.synths[0].satellites.push_back(searched);
  env.synths[0].if_hz = 0.0;

  try {
    drn::Checker check;
    env.start();
    env.write(DRN_TRK_BASE + DRN_TRK_IF(0), 0);
    env.write(DRN_FE_BASE(0) + DRN_FE_IF_WORD, 0);
    env.finish(check, results, "setup");
    env.progress("setup");

    registers(b, results);
    code_lock(b, results);
    search_handover(b, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  }
  env.progress("end");
  env.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
