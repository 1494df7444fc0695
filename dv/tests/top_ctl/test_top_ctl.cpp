#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "Vdrn_top_small.h"
#include "drn_top_env.h"
#include "verilated.h"

namespace {

using Top = Vdrn_top_small;
using drn::format;

constexpr uint64_t SECOND = 61380000;
constexpr int CODE_LENGTH = 511;
constexpr uint64_t SYMBOL_CYCLES = 60 * CODE_LENGTH;
constexpr int SPACING = 3;
// port strobe to tick: 14 cycles to sample_valid, one more to tick.valid
constexpr uint64_t TICK_LATENCY = 15;
constexpr uint64_t PPS_LATENCY = 3;
constexpr int EVENT_DEPTH = 4;

constexpr uint64_t MEAS_BASE = 0x100000;
constexpr int MEAS_SIZE_LOG2 = 4;

constexpr int TRACK_CHANNEL = 3;
constexpr int NOISE_CHANNEL = 14;

struct ControlBench {
  drn::TopEnv<Top, 1> env;
  std::vector<drn::CodeParams> codes = drn::load_codes("dv/tests/cases/codes.txt");

  // cycle of every input 0 strobe since the start, and the rises and falls of pps_out
  std::vector<uint64_t> strobes;
  std::vector<uint64_t> pps_rises;
  std::vector<uint64_t> pps_falls;
  bool pps_level = false;

  ControlBench() {
    env.bench.at_edge = [this] {
      auto &top = env.bench.top;
      if (!top.rst_n) {
        strobes.clear();
        pps_level = false;
        return;
      }
      if (top.in_valid & 1) strobes.push_back(env.bench.cycle);
      if (top.pps_out && !pps_level) pps_rises.push_back(env.bench.cycle);
      if (!top.pps_out && pps_level) pps_falls.push_back(env.bench.cycle);
      pps_level = top.pps_out;
    };
  }

  uint64_t tick_cycle(uint64_t count) const { return strobes.at(count) + TICK_LATENCY; }

  // count and phase of an edge seen high at the close of `cycle`
  void stamp_for(uint64_t cycle, uint64_t &count, int &phase) const {
    count = 0;
    phase = 15;
    for (uint64_t n = 0; n < strobes.size(); n++) {
      if (strobes[n] + TICK_LATENCY > cycle) break;
      count = n;
      uint64_t since = cycle - (strobes[n] + TICK_LATENCY);
      phase = since > 15 ? 15 : int(since);
    }
  }

  void edge_at(uint64_t cycle) {
    auto &top = env.bench.top;
    while (env.bench.cycle < cycle) env.bench.step();
    top.event_in = 1;
    env.bench.step(3);
    top.event_in = 0;
    env.bench.step(3);
  }

  void adjust(uint64_t at, int64_t offset) {
    env.write(DRN_TIME_BASE + DRN_TIME_ADJ_AT_LO, uint32_t(at));
    env.write(DRN_TIME_BASE + DRN_TIME_ADJ_AT_HI, uint32_t(at >> 32));
    env.write(DRN_TIME_BASE + DRN_TIME_ADJ_OFFSET_LO, uint32_t(offset));
    env.write(DRN_TIME_BASE + DRN_TIME_ADJ_OFFSET_HI, uint32_t(uint64_t(offset) >> 32));
    env.write(DRN_TIME_BASE + DRN_TIME_ADJ_CTRL, DRN_TIME_ADJ_CTRL_ARM);
  }

  uint32_t raw() { return env.read(DRN_HOST_IRQ_RAW); }
};

void pps_after_adjustments(ControlBench &c, drn::Results &results) {
  drn::Checker check;
  auto &env = c.env;
  const uint32_t delay = 7;
  const uint32_t width = 150;
  env.write(DRN_TIME_BASE + DRN_TIME_PPS_DELAY, delay);
  env.write(DRN_TIME_BASE + DRN_TIME_PPS_WIDTH, width);
  env.write(DRN_TIME_BASE + DRN_TIME_PPS_CTRL, DRN_TIME_PPS_EN);
  c.env.write(DRN_HOST_IRQ_RAW, (1u << DRN_NUM_IRQ) - 1);

  // the first whole second of receiver time 300 samples after the adjustment
  uint64_t at = env.count() + 100;
  uint64_t first = at + 300;
  int64_t offset = int64_t(SECOND) - int64_t(first);
  c.adjust(at, offset);

  // a second adjustment moves the next whole second 800 samples after the first
  env.run_until([&] { return env.count() > first + 50; }, 600 * 10, 100);
  uint64_t second = first + 800;
  c.adjust(first + 500, int64_t(SECOND) - int64_t(second));
  env.run_until([&] { return env.count() > second + 100; }, 1200 * 10, 100);

  std::vector<uint64_t> expected = {c.tick_cycle(first) + delay + PPS_LATENCY, c.tick_cycle(second) + delay + PPS_LATENCY};
  check.expect(c.pps_rises.size() == 2 && c.pps_falls.size() == 2,
               format("%zu rises and %zu falls of pps_out", c.pps_rises.size(), c.pps_falls.size()));
  for (size_t n = 0; n < c.pps_rises.size() && n < 2; n++) {
    int64_t error = int64_t(c.pps_rises[n]) - int64_t(expected[n]);
    std::printf("  pps %zu: rise at cycle %llu, %lld cycles from the expected one\n", n,
                (unsigned long long)c.pps_rises[n], (long long)error);
    check.expect(error == 0, format("pps %zu rises %lld cycles off", n, (long long)error));
    if (n < c.pps_falls.size())
      check.expect(c.pps_falls[n] - c.pps_rises[n] == width,
                   format("pps %zu high for %llu cycles", n, (unsigned long long)(c.pps_falls[n] - c.pps_rises[n])));
  }
  uint32_t low = env.read(DRN_TIME_BASE + DRN_TIME_OFFSET_LO);
  uint32_t high = env.read(DRN_TIME_BASE + DRN_TIME_OFFSET_HI);
  int64_t in_force = int64_t(uint64_t(high) << 32 | low);
  check.expect(in_force == int64_t(SECOND) - int64_t(second), format("offset in force %lld", (long long)in_force));
  c.env.irq_path(check, DRN_IRQ_PPS);
  env.write(DRN_TIME_BASE + DRN_TIME_PPS_CTRL, 0);
  env.finish(check, results, "pps_after_adjustments");
}

void event_capture(ControlBench &c, drn::Results &results) {
  drn::Checker check;
  auto &env = c.env;
  auto stamp = [&](uint64_t &count, int &phase) {
    uint32_t low = env.read(DRN_TIME_BASE + DRN_TIME_EVT_COUNT_LO);
    uint32_t high = env.read(DRN_TIME_BASE + DRN_TIME_EVT_COUNT_HI);
    count = uint64_t(high) << 32 | low;
    phase = int(env.read(DRN_TIME_BASE + DRN_TIME_EVT_PHASE) & 0xf);
  };
  auto expect_stamp = [&](uint64_t edge_cycle, const char *what) {
    uint64_t count = 0, want_count = 0;
    int phase = 0, want_phase = 0;
    stamp(count, phase);
    c.stamp_for(edge_cycle, want_count, want_phase);
    check.expect(count == want_count && phase == want_phase,
                 format("%s: stamp %llu/%d, expected %llu/%d", what, (unsigned long long)count, phase,
                        (unsigned long long)want_count, want_phase));
  };

  // two edges before the first capture is read, at different phases
  uint64_t first = env.bench.cycle + 200;
  uint64_t second = first + 37;
  c.edge_at(first);
  c.edge_at(second);
  env.bench.step(10);
  check.expect(env.read(DRN_TIME_BASE + DRN_TIME_EVT_STATUS) == 2, "two stamps expected in the FIFO");
  expect_stamp(first, "first edge");
  env.write(DRN_TIME_BASE + DRN_TIME_EVT_POP, 0);
  expect_stamp(second, "second edge");
  env.write(DRN_TIME_BASE + DRN_TIME_EVT_POP, 0);
  check.expect(env.read(DRN_TIME_BASE + DRN_TIME_EVT_STATUS) == 0, "FIFO not empty after two pops");
  auto refused = env.apb.write(DRN_TIME_BASE + DRN_TIME_EVT_POP, 0);
  check.expect(refused.done && refused.error, "pop of an empty FIFO not refused");

  // five edges: the fifth is dropped and counted
  std::vector<uint64_t> edges;
  for (int n = 0; n < EVENT_DEPTH + 1; n++) {
    edges.push_back(env.bench.cycle + 13 + uint64_t(n));
    c.edge_at(edges.back());
  }
  env.bench.step(10);
  check.expect(env.read(DRN_TIME_BASE + DRN_TIME_EVT_STATUS) == EVENT_DEPTH, "FIFO not full after five edges");
  check.expect(env.read(DRN_TIME_BASE + DRN_TIME_EVT_OVERFLOW) == 1, "overflow not counted once");
  for (int n = 0; n < EVENT_DEPTH; n++) {
    expect_stamp(edges[size_t(n)], format("edge %d of five", n).c_str());
    env.write(DRN_TIME_BASE + DRN_TIME_EVT_POP, 0);
  }
  env.write(DRN_TIME_BASE + DRN_TIME_EVT_OVERFLOW, 0);
  c.env.irq_path(check, DRN_IRQ_EVENT);
  env.finish(check, results, "event_capture");
}

// a command done and a late start, then the last enabled source clears irq
void command_sources(ControlBench &c, drn::Results &results) {
  drn::Checker check;
  auto &env = c.env;
  auto &top = env.bench.top;
  env.write(DRN_HOST_IRQ_RAW, (1u << DRN_NUM_IRQ) - 1);
  env.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_UPDATE, 7u));
  env.wait_command();
  c.env.irq_path(check, DRN_IRQ_CMD_DONE);

  drn::Satellite sat;
  sat.code = drn::short_code(c.codes[8], CODE_LENGTH);
  env.write(DRN_HOST_STG_SELECT, DRN_HOST_STG_SELECT_WORD(0u, uint32_t(sat.code.prn), uint32_t(SPACING)));
  env.stage_code(DRN_HOST_STG_TAPS, sat.code);
  env.write(DRN_HOST_STG_CARRIER, 0);
  env.write(DRN_HOST_STG_CODE, drn::code_word(0.0));
  env.write(DRN_HOST_STG_FRACTION, 0);
  uint64_t past = env.count() - 100;
  env.write(DRN_HOST_STG_START_LO, uint32_t(past));
  env.write(DRN_HOST_STG_START_HI, uint32_t(past >> 32));
  env.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_START, 9u));
  env.wait_command();
  env.bench.step(200);
  uint32_t status = env.chan_status(9);
  check.expect(!(status & DRN_TRK_CHAN_ACTIVE), format("late start left channel 9 active, status %08x", status));
  c.env.irq_path(check, DRN_IRQ_START_FAIL);

  // two enabled sources: irq stays up until the last one is cleared
  env.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_UPDATE, 7u));
  env.wait_command();
  c.edge_at(env.bench.cycle + 5);
  uint32_t both = (1u << DRN_IRQ_CMD_DONE) | (1u << DRN_IRQ_EVENT);
  env.write(DRN_HOST_IRQ_ENABLE, both);
  env.bench.step(2);
  check.expect(top.irq, "irq low with two sources raised");
  env.write(DRN_HOST_IRQ_RAW, 1u << DRN_IRQ_CMD_DONE);
  env.bench.step(2);
  check.expect(top.irq, "irq fell with one enabled source still raised");
  env.write(DRN_HOST_IRQ_RAW, 1u << DRN_IRQ_EVENT);
  env.bench.step(2);
  check.expect(!top.irq, "irq high after the last enabled source was cleared");
  env.write(DRN_HOST_IRQ_ENABLE, 0);
  env.write(DRN_TIME_BASE + DRN_TIME_EVT_POP, 0);
  env.finish(check, results, "command_sources");
}

// saturated samples over the statistics limit and a blank run over the cap
void front_end_sources(ControlBench &c, drn::Results &results) {
  drn::Checker check;
  auto &env = c.env;
  const uint16_t fe = DRN_FE_BASE(0);
  env.write(fe + DRN_FE_STAT_LEN, 1000);
  env.write(fe + DRN_FE_SAT_LIMIT, 20);
  env.write(fe + DRN_FE_BLANK_CAP, 16);
  env.write(fe + DRN_FE_BLANK_SETTLE, 64);
  env.write(fe + DRN_FE_CLEAN_CTRL, DRN_FE_CLEAN_EN | DRN_FE_BLANK_EN);
  env.bench.step(20000);
  uint64_t from = env.samples.index[0] + 10;
  env.override_sample = [from](int, uint64_t index, drn::IqCode &code) {
    if (index >= from && index < from + 100) {
      code.i = 7;
      code.q = -8;
    }
  };
  env.bench.step(20000);
  env.override_sample = nullptr;
  uint32_t caps = env.read(fe + DRN_FE_BLANK_CAPS);
  check.expect(caps >= 1, format("BLANK_CAPS %u after a 100-sample burst", caps));
  c.env.irq_path(check, DRN_IRQ_FE_SAT);
  c.env.irq_path(check, DRN_IRQ_FE_BLANK_CAP);
  env.write(fe + DRN_FE_CLEAN_CTRL, 0);
  env.write(fe + DRN_FE_SAT_LIMIT, 0xfffff);
  env.write(fe + DRN_FE_STAT_LEN, drn::SAMPLES_PER_MS);
  env.finish(check, results, "front_end_sources");
}

// a tracked channel with an epoch on every symbol, a bus error on the measurement ring, then a ring reset and a stop
void measurement_sources(ControlBench &c, drn::Results &results) {
  drn::Checker check;
  auto &env = c.env;
  const uint16_t ring = DRN_HOST_MEAS_RING;
  env.configure_ring(ring, MEAS_BASE, MEAS_SIZE_LOG2);
  auto &sat = env.synths[0].satellites[0];
  auto started = env.host_start(TRACK_CHANNEL, 0, sat, SPACING, env.count() + 2000);
  check.expect(DRN_HOST_CMD_STATUS_CODE(started.status) == DRN_CMD_OK, format("start status %08x", started.status));

  uint64_t first = started.start + 3000;
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_PERIOD, 6 * CODE_LENGTH);
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_LO, uint32_t(first));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_HI, uint32_t(first >> 32));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, DRN_TIME_EPOCH_EN);
  bool entries = env.run_until([&] { return (env.read(ring + DRN_RING_WRITE) & DRN_RING_INDEX_MASK) >= 2; },
                               8 * SYMBOL_CYCLES, 2000);
  check.expect(entries, "no measurement entries");
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, 0);
  env.bench.step(2000);
  c.env.irq_path(check, DRN_IRQ_MEAS_RING);

  // the next burst answered SLVERR halts the ring
  size_t errors_before = env.axi.log.size();
  env.axi.response_for = [errors_before, &env](const drn::AxiBurst &) {
    return env.axi.log.size() == errors_before ? uint8_t(drn::AXI_SLVERR) : uint8_t(drn::AXI_OKAY);
  };
  first = env.count() + 300;
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_LO, uint32_t(first));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_HI, uint32_t(first >> 32));
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, DRN_TIME_EPOCH_EN);
  bool halted = env.run_until([&] { return env.read(ring + DRN_RING_STATUS) & DRN_RING_STATUS_HALTED; }, 4 * SYMBOL_CYCLES, 500);
  env.axi.response_for = nullptr;
  check.expect(halted, "ring not halted by SLVERR");
  uint32_t bus = env.read(ring + DRN_RING_DROP_BUS);
  check.expect(bus >= 1, format("DROP_BUS %u after the error", bus));
  c.env.irq_path(check, DRN_IRQ_MEAS_HALT);
  env.write(ring + DRN_RING_CTRL, DRN_RING_CTRL_ENABLE | DRN_RING_CTRL_RESUME);
  env.finish(check, results, "measurement_sources");

  // ring reset with bursts outstanding, then an access in the next cycle
  drn::Checker reset_check;
  drn::AxiConfig slow;
  slow.b_delay_min = 40;
  slow.b_delay_max = 80;
  slow.seed = 8;
  env.axi.configure(slow);
  bool open = env.run_until([&] { return env.axi.outstanding() > 0; }, 4 * SYMBOL_CYCLES, 20);
  reset_check.expect(open, "no burst outstanding to reset into");
  auto request = env.apb.write(ring + DRN_RING_CTRL, DRN_RING_CTRL_ENABLE | DRN_RING_CTRL_RESET);
  auto next = env.apb.read(ring + DRN_RING_STATUS);
  reset_check.expect(request.done && !request.error && next.done && !next.error, "ring reset or next access failed");
  reset_check.expect(DRN_RING_STATUS_OUTSTANDING(next.data) > 0 || (next.data & DRN_RING_STATUS_RESET_PENDING),
                     format("status %08x right after the reset request", next.data));
  bool idle = env.run_until(
      [&] {
        uint32_t status = env.read(ring + DRN_RING_STATUS);
        return (status & DRN_RING_STATUS_IDLE) && !(status & DRN_RING_STATUS_RESET_PENDING);
      },
      2 * SYMBOL_CYCLES, 20);
  uint32_t issue = env.read(ring + DRN_RING_ISSUE);
  uint32_t written = env.read(ring + DRN_RING_WRITE);
  uint32_t read = env.read(ring + DRN_RING_READ);
  reset_check.expect(idle, "ring reset never completed");
  std::printf("  after the ring reset: issue %u write %u read %u\n", issue, written, read);
  reset_check.expect((issue & DRN_RING_INDEX_MASK) <= 1 && (written & DRN_RING_INDEX_MASK) <= 1 && read == 0,
                     format("issue %u write %u read %u after the ring reset", issue, written, read));
  env.axi.configure(drn::AxiConfig{});
  env.bench.step(8 * SYMBOL_CYCLES);
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, 0);
  env.bench.step(4000);
  uint32_t offered = env.read(ring + DRN_RING_OFFERED);
  uint32_t published = env.read(ring + DRN_RING_PUBLISHED);
  uint32_t dropped = env.read(ring + DRN_RING_DROPPED);
  reset_check.expect(offered == published + dropped,
                     format("offered %u published %u dropped %u", offered, published, dropped));
  written = env.read(ring + DRN_RING_WRITE) & DRN_RING_INDEX_MASK;
  reset_check.expect(written >= 2, format("%u entries after the ring reset", written));
  env.finish(reset_check, results, "ring_reset_mid_traffic");

  // pulse pairs at 5 % duty, blanked, with the channel in lock
  drn::Checker pulse_check;
  const uint16_t fe = DRN_FE_BASE(0);
  const uint32_t lock = DRN_TRK_CHAN_CODE_LOCK | DRN_TRK_CHAN_PHASE_LOCK;
  bool locked = env.run_until([&] { return (env.chan_status(TRACK_CHANNEL) & lock) == lock; }, 40 * SYMBOL_CYCLES, 4000);
  pulse_check.expect(locked, format("channel %d not in lock before the pulses, status %08x", TRACK_CHANNEL,
                                    env.chan_status(TRACK_CHANNEL)));
  env.write(fe + DRN_FE_BLANK_CAP, 1024);
  env.write(fe + DRN_FE_BLANK_SETTLE, 4096);
  env.write(fe + DRN_FE_STAT_LEN, 30000);
  env.write(fe + DRN_FE_CLEAN_CTRL, DRN_FE_CLEAN_EN | DRN_FE_BLANK_EN);
  env.bench.step(50000);
  uint32_t losses = env.read(DRN_TRK_BASE + DRN_TRK_LOSSES);
  uint32_t caps = env.read(fe + DRN_FE_BLANK_CAPS);
  double now = double(env.samples.index[0]) / drn::SignalSynth::SAMPLE_RATE;
  for (int n = 0; n < 6; n++) {
    drn::PulsePair pair;
    pair.time_s = now + 20e-6 + 140e-6 * n;
    pair.amplitude = 12.0;
    pair.frequency_hz = 150e3;
    env.synths[0].pulses.push_back(pair);
  }
  env.bench.step(uint64_t(900e-6 * drn::SignalSynth::SAMPLE_RATE) * 10);
  uint32_t pulsed = env.chan_status(TRACK_CHANNEL);
  uint32_t blanked = env.read(fe + DRN_FE_STAT_BLANK);
  std::printf("  pulses: status %08x, blanked %u in the last window\n", pulsed, blanked);
  pulse_check.expect((pulsed & lock) == lock && (pulsed & DRN_TRK_CHAN_ACTIVE),
                     format("channel %d status %08x after the pulses", TRACK_CHANNEL, pulsed));
  pulse_check.expect(env.read(DRN_TRK_BASE + DRN_TRK_LOSSES) == losses, "loss of lock under pulses");
  pulse_check.expect(blanked > 0 && env.read(fe + DRN_FE_BLANK_CAPS) == caps,
                     format("blanked %u, BLANK_CAPS %u after %u", blanked, env.read(fe + DRN_FE_BLANK_CAPS), caps));
  env.synths[0].pulses.clear();
  env.write(fe + DRN_FE_CLEAN_CTRL, 0);
  env.write(fe + DRN_FE_STAT_LEN, drn::SAMPLES_PER_MS);
  env.finish(pulse_check, results, "pulses_in_lock");

  // channel stop while tracking, then an access in the next cycle
  drn::Checker stop_check;
  uint32_t before = env.chan_status(TRACK_CHANNEL);
  stop_check.expect(before & DRN_TRK_CHAN_ACTIVE, format("channel %d not running before the stop", TRACK_CHANNEL));
  auto stop = env.apb.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_STOP, uint32_t(TRACK_CHANNEL)));
  auto after = env.apb.read(DRN_HOST_CMD_STATUS);
  stop_check.expect(stop.done && !stop.error && after.done && !after.error, "stop or next access failed");
  env.wait_command();
  env.bench.step(2 * SYMBOL_CYCLES);
  uint32_t status = env.chan_status(TRACK_CHANNEL);
  uint32_t code = DRN_HOST_CMD_STATUS_CODE(env.read(DRN_HOST_CMD_STATUS));
  stop_check.expect(code == DRN_CMD_OK && !(status & DRN_TRK_CHAN_ACTIVE) &&
                        DRN_TRK_CHAN_GEN(status) == ((DRN_TRK_CHAN_GEN(before) + 1) & 0xff),
                    format("after the stop: status %08x before %08x code %u", status, before, code));
  env.finish(stop_check, results, "channel_stop_mid_traffic");
}

// a channel on a PRN that is not in the signal loses code lock and, with no attempts left, is released
void loss_sources(ControlBench &c, drn::Results &results) {
  drn::Checker check;
  auto &env = c.env;
  env.write(DRN_TRK_BASE + DRN_TRK_CL_THRESH, 255);
  env.write(DRN_TRK_BASE + DRN_TRK_CL_LIMIT, 4);
  env.write(DRN_TRK_BASE + DRN_TRK_FILTER, DRN_TRK_FILTER_WORD(1u, 2u, 2u));
  env.write(DRN_TRK_BASE + DRN_TRK_MAX_ATTEMPTS, 0);
  drn::Satellite absent;
  absent.code = drn::short_code(c.codes[30], CODE_LENGTH);
  auto started = env.host_start(NOISE_CHANNEL, 0, absent, SPACING, env.count() + 2000);
  check.expect(DRN_HOST_CMD_STATUS_CODE(started.status) == DRN_CMD_OK, format("start status %08x", started.status));
  bool lost = env.run_until([&] { return c.raw() & (1u << DRN_IRQ_CHAN_RELEASED); }, 40 * SYMBOL_CYCLES, 4000);
  uint32_t losses = env.read(DRN_TRK_BASE + DRN_TRK_LOSSES);
  uint32_t releases = env.read(DRN_TRK_BASE + DRN_TRK_RELEASES);
  std::printf("  loss after %.2f ms: losses %u releases %u\n",
              double(env.count() - started.start) / drn::SAMPLES_PER_MS, losses, releases);
  check.expect(lost && losses == 1 && releases == 1, format("losses %u releases %u", losses, releases));
  check.expect(!(env.chan_status(NOISE_CHANNEL) & DRN_TRK_CHAN_ACTIVE), "released channel still active");
  c.env.irq_path(check, DRN_IRQ_LOCK_LOST);
  c.env.irq_path(check, DRN_IRQ_CHAN_RELEASED);
  env.finish(check, results, "loss_sources");
}

void search_abort(ControlBench &c, drn::Results &results) {
  drn::Checker check;
  auto &env = c.env;
  const auto &code = c.codes[4];
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_CTRL, DRN_ACQ_REQ_CTRL_WORD(0u, uint32_t(code.prn), 1u) | DRN_ACQ_REQ_FRESH);
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_RANGE, DRN_ACQ_REQ_RANGE_WORD(0u, 1u));
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_NCO, 0);
  env.write(DRN_ACQ_BASE + DRN_ACQ_REQ_THRESH, DRN_ACQ_REQ_THRESH_WORD(0x0C00u, 0x0180u));
  env.stage_code(DRN_ACQ_BASE + DRN_ACQ_REQ_TAPS, code);
  env.write(DRN_ACQ_BASE + DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
  bool busy = env.run_until([&] { return env.read(DRN_ACQ_BASE + DRN_ACQ_STATUS) & DRN_ACQ_STATUS_BUSY; }, 40000, 100);
  check.expect(busy, "search never started");
  env.bench.step(100000);
  auto abort = env.apb.write(DRN_ACQ_BASE + DRN_ACQ_CMD, DRN_ACQ_CMD_ABORT);
  auto next = env.apb.read(DRN_ACQ_BASE + DRN_ACQ_STATUS);
  check.expect(abort.done && !abort.error && next.done && !next.error, "abort or next access failed");
  bool idle = env.run_until([&] { return !(env.read(DRN_ACQ_BASE + DRN_ACQ_STATUS) & DRN_ACQ_STATUS_BUSY); }, 200000, 100);
  uint32_t result = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT);
  uint32_t raw = c.raw();
  std::printf("  abort: result %08x, IRQ_RAW %05x\n", result, raw);
  check.expect(idle, "search still busy after the abort");
  check.expect(DRN_ACQ_OUTCOME(result) != DRN_ACQ_OUTCOME_FOUND && !(result & DRN_ACQ_RESULT_HANDED_OVER),
               format("aborted search reports %08x", result));
  check.expect(!(raw & (1u << DRN_IRQ_ACQ_HANDOVER)), "handover after an abort");
  env.finish(check, results, "search_abort");
}

void decoder_flush(ControlBench &c, drn::Results &results) {
  drn::Checker check;
  auto &env = c.env;
  auto flush = env.apb.write(DRN_LDPC_BASE + DRN_LDPC_COMMAND, DRN_LDPC_COMMAND_FLUSH);
  auto next = env.apb.read(DRN_LDPC_BASE + DRN_LDPC_STATUS);
  check.expect(flush.done && !flush.error && next.done && !next.error, "flush or next access failed");
  check.expect(!(next.data & DRN_LDPC_STATUS_BUSY), format("decoder busy after a flush of an empty queue, STATUS %08x", next.data));
  env.finish(check, results, "decoder_flush_idle");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  ControlBench c;
  c.env.bench.settle_falling_edge = false;
  auto &env = c.env;
  env.bench.arm_watchdog(4000000);

  drn::Satellite sat;
  sat.code = drn::short_code(c.codes[2], CODE_LENGTH);
  sat.cn0_dbhz = 54.0;
  sat.code_doppler = false;
  sat.code_phase_chips = 321.6;
  sat.carrier_phase_cycles = 1.0 / 32.0;
  env.synths[0].satellites.push_back(sat);

  try {
    drn::Checker check;
    env.start();
    check.expect(env.bench.new_errors() == 0, "assertion failed in reset");
    for (uint16_t reg : {DRN_TRK_FLL_W0, DRN_TRK_FLL_A0, DRN_TRK_FLL_W1, DRN_TRK_FLL_A1})
      env.write(uint16_t(DRN_TRK_BASE + reg), 0);
    env.write(DRN_TRK_BASE + DRN_TRK_CL_THRESH, 0);
    env.write(DRN_TRK_BASE + DRN_TRK_FILTER, DRN_TRK_FILTER_WORD(2u, 2u, 6u));
    env.write(DRN_TRK_BASE + DRN_TRK_PL_CONFIRM, 6);
    env.finish(check, results, "setup");

    pps_after_adjustments(c, results);
    event_capture(c, results);
    command_sources(c, results);
    front_end_sources(c, results);
    measurement_sources(c, results);
    loss_sources(c, results);
    search_abort(c, results);
    decoder_flush(c, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  }
  env.progress("end");
  env.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
