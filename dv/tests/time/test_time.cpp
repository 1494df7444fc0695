#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vdrn_time.h"
#include "drn_bench.h"
#include "drn_pack.h"
#include "drn_regbus.h"
#include "drn_time_model.h"
#include "verilated.h"

namespace {

using Top = Vdrn_time;
using drn::format;

constexpr uint64_t SECOND = 61380000;

enum TimeReg : uint16_t {
  ID = 0x000,
  VERSION = 0x004,
  COUNT_LO = 0x008,
  COUNT_HI = 0x00C,
  OFFSET_LO = 0x010,
  OFFSET_HI = 0x014,
  ADJ_AT_LO = 0x018,
  ADJ_AT_HI = 0x01C,
  ADJ_OFFSET_LO = 0x020,
  ADJ_OFFSET_HI = 0x024,
  ADJ_CTRL = 0x028,
  EPOCH_CTRL = 0x030,
  EPOCH_PERIOD = 0x034,
  EPOCH_NEXT_LO = 0x038,
  EPOCH_NEXT_HI = 0x03C,
  EPOCH_SKIP = 0x040,
  PPS_CTRL = 0x050,
  PPS_DELAY = 0x054,
  PPS_WIDTH = 0x058,
  EVT_STATUS = 0x060,
  EVT_COUNT_LO = 0x064,
  EVT_COUNT_HI = 0x068,
  EVT_PHASE = 0x06C,
  EVT_POP = 0x070,
  EVT_OVERFLOW = 0x074,
};

const drn::Layout &tick_layout() {
  static const drn::Layout layout{{"valid", 1}, {"count", 64}};
  return layout;
}

const drn::Layout &epoch_layout() {
  static const drn::Layout layout{{"valid", 1}, {"count", 64}, {"offset", 64}};
  return layout;
}

class Time {
 public:
  Time() : regs(bench) {
    bench.before_edge = [this] { drive(); };
    bench.at_edge = [this] { compare(); };
    bench.top.sample_valid = 0;
    bench.top.event_in = 0;
  }

  void reset() {
    sampling = false;
    event_level = false;
    event_changes.clear();
    bench.reset();
    model.reset();
    model.now = bench.cycle;
    bench.new_errors();
    event_pulses = 0;
    event_cycles.clear();
    pps_rises.clear();
    pps_falls.clear();
    pps_level = false;
  }

  void drive() {
    auto &top = bench.top;
    top.sample_valid = top.rst_n && sampling && bench.cycle >= next_sample;
    if (top.sample_valid) next_sample = bench.cycle + (gap ? gap() : 10);
    auto change = event_changes.find(bench.cycle);
    if (change != event_changes.end()) event_level = change->second;
    top.event_in = event_level;
  }

  void compare() {
    auto &top = bench.top;
    if (!top.rst_n) return;
    model.cycle(top.sample_valid, top.event_in);
    drn::Bits tick = drn::from_port(top.tick, tick_layout().width());
    drn::Bits epoch = drn::from_port(top.epoch, epoch_layout().width());
    bool tick_valid = tick_layout().get(tick, "valid");
    uint64_t tick_count = tick_layout().get(tick, "count");
    bool epoch_valid = epoch_layout().get(epoch, "valid");
    uint64_t cycle = bench.cycle;
    check.expect(tick_valid == model.tick_valid && (!tick_valid || tick_count == model.tick_count),
                 format("cycle %llu: tick %d count %llu, expected %d %llu", (unsigned long long)cycle, tick_valid,
                        (unsigned long long)tick_count, model.tick_valid, (unsigned long long)model.tick_count));
    if (epoch_valid || model.epoch_valid) {
      uint64_t count = epoch_layout().get(epoch, "count");
      int64_t offset = int64_t(epoch_layout().get(epoch, "offset"));
      check.expect(epoch_valid == model.epoch_valid && count == model.epoch_count && offset == model.epoch_offset,
                   format("cycle %llu: epoch %d count %llu offset %lld, expected %d %llu %lld",
                          (unsigned long long)cycle, epoch_valid, (unsigned long long)count, (long long)offset,
                          model.epoch_valid, (unsigned long long)model.epoch_count, (long long)model.epoch_offset));
      if (epoch_valid) epochs_seen.push_back({count, offset});
    }
    // the chapter does not say whether a rise while high pulses evt_pps again
    bool event_open = loose_pps_event && model.pps_event && previous_pps;
    previous_pps = model.pps_out;
    check.expect(bool(top.pps_out) == model.pps_out && (event_open || bool(top.evt_pps) == model.pps_event),
                 format("cycle %llu: pps %d evt_pps %d, expected %d %d", (unsigned long long)cycle, top.pps_out,
                        top.evt_pps, model.pps_out, model.pps_event));
    if (top.evt_pps) pps_seen.push_back(cycle);
    if (top.pps_out && !pps_level) pps_rises.push_back(cycle);
    if (!top.pps_out && pps_level) pps_falls.push_back(cycle);
    pps_level = top.pps_out;
    if (top.evt_event) {
      event_pulses++;
      event_cycles.push_back(cycle);
    }
    if (tick_valid) last_tick = cycle;
  }

  void start_samples(uint64_t delay = 1) {
    sampling = true;
    next_sample = bench.cycle + delay;
  }

  // stop the samples and let the last tick pass, so a write cannot meet a tick
  void pause() {
    sampling = false;
    bench.step(4);
  }

  uint32_t read(uint16_t offset) {
    drn::RegResult r = regs.read(offset);
    check.expect(r.done && !r.error && r.cycles == 1,
                 format("read 0x%03x: done %d error %d after %d cycles", offset, r.done, r.error, r.cycles));
    return r.data;
  }

  uint64_t read64(uint16_t low) {
    uint64_t value = read(low);
    return value | (uint64_t(read(uint16_t(low + 4))) << 32);
  }

  void write(uint16_t offset, uint32_t data) {
    drn::RegResult r = regs.write(offset, data);
    check.expect(r.done && !r.error && r.cycles == 1,
                 format("write 0x%03x: done %d error %d after %d cycles", offset, r.done, r.error, r.cycles));
  }

  void refused(uint16_t offset, uint32_t data, bool write_access = true) {
    drn::RegResult r = write_access ? regs.write(offset, data) : regs.read(offset);
    check.expect(r.done && r.error && r.cycles == 1,
                 format("%s 0x%03x not refused (done %d error %d)", write_access ? "write" : "read", offset, r.done,
                        r.error));
  }

  void write64(uint16_t low, uint64_t value) {
    write(low, uint32_t(value));
    write(uint16_t(low + 4), uint32_t(value >> 32));
  }

  // adjustment armed by register writes, the model told the cycle of the arming answer
  void arm(uint64_t at, int64_t new_offset) {
    write64(ADJ_AT_LO, at);
    write64(ADJ_OFFSET_LO, uint64_t(new_offset));
    write(ADJ_CTRL, 1);
    model.arm(at, new_offset, bench.cycle - 1);
  }

  void set_epochs(uint64_t next, uint32_t period) {
    pause();
    write(EPOCH_CTRL, 0);
    write64(EPOCH_NEXT_LO, next);
    write(EPOCH_PERIOD, period);
    write(EPOCH_CTRL, 1);
    model.set_epochs(true, next, period);
  }

  void set_pps(bool enable, uint32_t delay, uint32_t width) {
    pause();
    write(PPS_DELAY, delay);
    write(PPS_WIDTH, width);
    write(PPS_CTRL, enable);
    model.set_pps(enable, delay, width);
  }

  void finish(drn::Results &results, const std::string &name) {
    int errors = bench.new_errors();
    if (errors) check.fail(format("%d assertion failures", errors));
    results.check(name, check.ok(), check.why());
    check = drn::Checker();
  }

  drn::Bench<Top> bench;
  drn::RegBus<Top> regs;
  drn::TimeModel model;
  drn::Checker check;
  bool sampling = false;
  uint64_t next_sample = 0;
  std::function<uint64_t()> gap;
  bool event_level = false;
  std::map<uint64_t, bool> event_changes;
  std::vector<std::pair<uint64_t, int64_t>> epochs_seen;
  std::vector<uint64_t> pps_seen;
  uint64_t event_pulses = 0;
  std::vector<uint64_t> event_cycles;
  std::vector<uint64_t> pps_rises;
  std::vector<uint64_t> pps_falls;
  bool pps_level = false;
  uint64_t last_tick = 0;
  bool loose_pps_event = false;
  bool previous_pps = false;
};

void registers(Time &t, drn::Results &results) {
  t.reset();
  t.check.expect(t.read(ID) == 0xD7A00001u, "ID");
  t.check.expect(t.read(VERSION) == 0x00010000u, "VERSION");
  t.check.expect(t.read64(COUNT_LO) == 0, "COUNT reset value");
  t.check.expect(t.read64(OFFSET_LO) == 0, "OFFSET reset value");
  t.check.expect(t.read(ADJ_CTRL) == 0, "ADJ_CTRL reset value");
  t.check.expect(t.read(EPOCH_CTRL) == 0, "EPOCH_CTRL reset value");
  t.check.expect(t.read(EPOCH_PERIOD) == 6138000, "EPOCH_PERIOD reset value");
  t.check.expect(t.read64(EPOCH_NEXT_LO) == 0, "EPOCH_NEXT reset value");
  t.check.expect(t.read(PPS_CTRL) == 0, "PPS_CTRL reset value");
  t.check.expect(t.read(PPS_DELAY) == 0, "PPS_DELAY reset value");
  t.check.expect(t.read(PPS_WIDTH) == 61380000, "PPS_WIDTH reset value");
  t.check.expect(t.read(EVT_STATUS) == 0, "EVT_STATUS reset value");
  t.check.expect(t.read(EVT_OVERFLOW) == 0, "EVT_OVERFLOW reset value");

  // unlisted bits, refused accesses
  t.write(PPS_DELAY, 0xffffffffu);
  t.check.expect(t.read(PPS_DELAY) == 0x00ffffffu, "PPS_DELAY keeps bits 23:0 only");
  t.write(PPS_WIDTH, 0xffffffffu);
  t.check.expect(t.read(PPS_WIDTH) == 0x3fffffffu, "PPS_WIDTH keeps bits 29:0 only");
  t.refused(ID, 1);
  t.refused(COUNT_LO, 1);
  t.refused(EVT_STATUS, 1);
  t.refused(0x044, 0, false);
  t.refused(0x07C, 0, false);
  t.refused(EVT_POP, 0, false);
  t.refused(EVT_POP, 1);
  t.refused(EPOCH_PERIOD, 0);
  t.check.expect(t.read(EPOCH_PERIOD) == 6138000, "EPOCH_PERIOD changed by a refused write");
  t.write(EPOCH_NEXT_LO, 1234);
  t.write(EPOCH_CTRL, 1);
  t.refused(EPOCH_NEXT_LO, 99);
  t.check.expect(t.read(EPOCH_NEXT_LO) == 1234, "EPOCH_NEXT changed while enabled");
  t.write(EPOCH_CTRL, 0);
  t.finish(results, "registers");
}

void sample_count(Time &t, drn::Results &results) {
  t.reset();
  std::mt19937 rng(5);
  t.gap = [&rng] { return uint64_t(10 + (rng() % 4 == 0 ? rng() % 40 : 0)); };
  t.start_samples(3);
  t.bench.step(60000);
  t.pause();
  uint64_t count = t.read64(COUNT_LO);
  t.check.expect(count == t.model.tick_count, format("COUNT %llu, last tick %llu", (unsigned long long)count,
                                                     (unsigned long long)t.model.tick_count));
  t.check.expect(t.model.samples > 2000, "too few samples");
  t.gap = nullptr;
  t.finish(results, "sample_count");
}

// announcements two ticks ahead, one per period, with periods of 1, 7 and 50 samples
void epoch_schedule(Time &t, drn::Results &results) {
  t.reset();
  t.start_samples(2);
  t.bench.step(200);
  for (uint32_t period : {1u, 7u, 50u}) {
    t.epochs_seen.clear();
    uint64_t first = t.model.samples + 10;
    t.set_epochs(first, period);
    t.start_samples(5);
    t.bench.step(10 * 400);
    t.pause();
    size_t expected = 0;
    for (size_t k = 0; k < t.epochs_seen.size(); k++) {
      t.check.expect(t.epochs_seen[k].first == first + k * period,
                     format("period %u: epoch %zu at %llu", period, k, (unsigned long long)t.epochs_seen[k].first));
    }
    expected = (t.model.samples + 1 - first) / period;
    t.check.expect(t.epochs_seen.size() + 1 >= expected && t.epochs_seen.size() <= expected + 1,
                   format("period %u: %zu epochs, about %zu expected", period, t.epochs_seen.size(), expected));
  }
  t.check.expect(t.read(EPOCH_SKIP) == 0, "epochs skipped on a schedule set ahead");
  t.finish(results, "epoch_schedule");
}

// a first epoch in the past is skipped one period per sample until the schedule is ahead
void epoch_skip(Time &t, drn::Results &results) {
  t.reset();
  t.start_samples(2);
  t.bench.step(3000);
  uint64_t now = t.model.samples;
  t.set_epochs(now - 100, 10);
  t.start_samples(5);
  t.bench.step(10 * 100);
  t.pause();
  uint32_t skips = t.read(EPOCH_SKIP);
  t.check.expect(skips == t.model.epoch_skips && skips >= 10,
                 format("EPOCH_SKIP %u, expected %u", skips, t.model.epoch_skips));
  t.write(EPOCH_SKIP, 0);
  t.check.expect(t.read(EPOCH_SKIP) == 0, "EPOCH_SKIP not cleared by a write");
  t.write(EPOCH_CTRL, 0);
  t.model.epoch_enable = false;
  uint64_t next = t.read64(EPOCH_NEXT_LO);
  t.check.expect(next == t.model.epoch_next,
                 format("EPOCH_NEXT %llu, expected %llu", (unsigned long long)next,
                        (unsigned long long)t.model.epoch_next));
  t.start_samples(5);
  t.bench.step(500);
  t.check.expect(t.read64(EPOCH_NEXT_LO) == next, "EPOCH_NEXT moved while disabled");
  t.finish(results, "epoch_skip");
}

// busy, armed, refused writes, exact application and a late one, cancel
void adjust_rules(Time &t, drn::Results &results) {
  t.reset();
  t.set_pps(true, 0, 4);
  t.start_samples(2);
  t.bench.step(500);

  // applies exactly at ADJ_AT, shown by a pps on that very sample
  uint64_t at = t.model.samples + 30;
  int64_t offset = int64_t(5 * SECOND) - int64_t(at);
  t.arm(at, offset);
  uint32_t ctrl = t.read(ADJ_CTRL);
  t.check.expect(ctrl == 2, format("ADJ_CTRL %u right after arming, BUSY expected", ctrl));
  drn::RegResult r = t.regs.write(ADJ_AT_LO, 5);
  t.check.expect(r.error, "ADJ_AT written while BUSY");
  t.bench.step(80);
  ctrl = t.read(ADJ_CTRL);
  t.check.expect(ctrl == 1, format("ADJ_CTRL %u after the busy time, ARMED expected", ctrl));
  r = t.regs.write(ADJ_CTRL, 1);
  t.check.expect(r.error, "ARM accepted while ARMED");
  r = t.regs.write(ADJ_OFFSET_LO, 5);
  t.check.expect(r.error, "ADJ_OFFSET written while ARMED");
  t.bench.step(400);
  t.check.expect(t.read(ADJ_CTRL) == 0, "ARMED still set after ADJ_AT");
  t.check.expect(int64_t(t.read64(OFFSET_LO)) == offset, "OFFSET does not show the new offset");
  t.check.expect(t.pps_seen.size() == 2, format("%zu pps pulses, 2 expected (sample 0 and ADJ_AT)", t.pps_seen.size()));

  // ADJ_AT already passed: applies at the first tick after the busy time
  at = t.model.samples - 50;
  uint64_t second_sample = t.model.samples + 9;
  offset = int64_t(6 * SECOND) - int64_t(second_sample);
  t.arm(at, offset);
  t.bench.step(300);
  t.check.expect(int64_t(t.read64(OFFSET_LO)) == offset, "late adjustment not applied");

  // cancel while armed keeps the offset
  t.arm(t.model.samples + 1000, -12345);
  t.bench.step(100);
  t.write(ADJ_CTRL, 2);
  t.model.cancel();
  t.check.expect(t.read(ADJ_CTRL) == 0, "cancel left BUSY or ARMED");
  t.bench.step(10 * 1100);
  t.check.expect(int64_t(t.read64(OFFSET_LO)) == offset, "cancelled adjustment applied");

  // cancel while busy
  t.arm(t.model.samples + 3, 777);
  t.write(ADJ_CTRL, 2);
  t.model.cancel();
  t.bench.step(300);
  t.check.expect(int64_t(t.read64(OFFSET_LO)) == offset, "adjustment cancelled while busy was applied");
  t.check.expect(t.model.adjustments_applied == 2, "model applied a cancelled adjustment");
  t.finish(results, "adjust_rules");
}

// arming answered 66 and 65 cycles before the tick of ADJ_AT: the first applies on it, the second one sample later
void adjust_boundary(Time &t, drn::Results &results) {
  t.reset();
  t.set_pps(true, 0, 3);
  for (int lead : {66, 65, 80, 10}) {
    t.pause();
    uint64_t base = t.model.samples;
    uint64_t first_tick = t.bench.cycle + 5 + 1;
    t.start_samples(5);
    uint64_t at = base + 30;
    uint64_t tick_at = first_tick + 10 * (at - base);
    int64_t offset = int64_t(2 * SECOND) - int64_t(at);
    t.write64(ADJ_AT_LO, at);
    t.write64(ADJ_OFFSET_LO, uint64_t(offset));
    uint64_t w = tick_at - uint64_t(lead);
    t.bench.step(w - 1 - t.bench.cycle);
    t.write(ADJ_CTRL, 1);
    t.check.expect(t.bench.cycle - 1 == w, "arming write not answered at the planned cycle");
    t.model.arm(at, offset, w);
    t.pps_seen.clear();
    t.bench.step(10 * 50);
    // a pps shows the adjustment landed exactly on ADJ_AT
    size_t expected = lead >= 66 ? 1 : 0;
    t.check.expect(t.pps_seen.size() == expected,
                   format("lead %d: %zu pps pulses, expected %zu", lead, t.pps_seen.size(), expected));
    t.check.expect(int64_t(t.read64(OFFSET_LO)) == offset, format("lead %d: offset not applied", lead));
  }
  t.finish(results, "adjust_boundary");
}

// forward and backward steps around epochs: no epoch skipped or repeated, records carry the offset at S
void adjust_epochs(Time &t, drn::Results &results) {
  t.reset();
  t.epochs_seen.clear();
  t.start_samples(2);
  t.bench.step(300);
  const uint32_t period = 60;
  uint64_t first = t.model.samples + 20;
  t.set_epochs(first, period);
  t.start_samples(3);
  std::mt19937 rng(7);
  int64_t offset = 0;
  for (int round = 0; round < 24; round++) {
    // the next epoch not yet announced
    uint64_t next = t.model.epoch_next;
    while (next < t.model.samples + 12) next += period;
    int choice = round % 4;
    uint64_t at = choice == 0 ? next - 1 : choice == 1 ? next : choice == 2 ? next + 1 : next - 30;
    int64_t step = (rng() % 2 ? 1 : -1) * int64_t(1 + rng() % 5000000);
    offset += step;
    if (at <= t.model.samples + 9) at = t.model.samples + 9;
    t.arm(at, offset);
    t.bench.step(10 * (at - t.model.samples + 15));
  }

  // an adjustment armed after the announcement of S for a sample at S
  uint64_t next = t.model.epoch_next;
  t.bench.step(10 * (next - t.model.samples) - 5);
  uint64_t announced = next;
  offset += 1000;
  t.arm(announced, offset);
  t.bench.step(10 * 3 * period);
  t.pause();

  size_t repeats = 0;
  for (size_t k = 1; k < t.epochs_seen.size(); k++)
    if (t.epochs_seen[k].first != t.epochs_seen[k - 1].first + period) repeats++;
  t.check.expect(repeats == 0 && t.epochs_seen.size() > 20,
                 format("%zu breaks in %zu epochs", repeats, t.epochs_seen.size()));
  t.check.expect(t.read(EPOCH_SKIP) == 0, "epochs skipped across time steps");
  t.finish(results, "adjust_epochs");
}

// pps at whole seconds of receiver time, stepped forwards and backwards, with a fine delay
void pps_seconds(Time &t, drn::Results &results) {
  t.reset();
  t.set_pps(true, 17, 53);
  t.start_samples(2);
  t.bench.step(300);
  t.pps_seen.clear();
  int64_t seconds[] = {3, 4, 4, 2, 1000, 999, 604800};
  for (int64_t second : seconds) {
    uint64_t at = t.model.samples + 20;
    int64_t offset = second * int64_t(SECOND) - int64_t(at) - 40;
    t.arm(at, offset);
    t.bench.step(10 * 80);
  }
  t.check.expect(t.pps_seen.size() == 7, format("%zu pps pulses, 7 expected", t.pps_seen.size()));

  // width 0 gives the event only, a long fine delay crosses several samples
  t.set_pps(true, 1234, 0);
  t.start_samples(2);
  uint64_t at = t.model.samples + 20;
  t.arm(at, int64_t(7 * SECOND) - int64_t(at) - 30);
  t.bench.step(10 * 200);
  t.set_pps(false, 5, 5);
  t.start_samples(2);
  at = t.model.samples + 20;
  t.arm(at, int64_t(8 * SECOND) - int64_t(at) - 30);
  t.bench.step(10 * 100);
  t.check.expect(t.pps_seen.size() == 8, format("%zu pps pulses, 8 expected", t.pps_seen.size()));
  t.finish(results, "pps_seconds");
}

// a second found while the delay runs restarts the delay, a rise while high restarts the width
void pps_restart(Time &t, drn::Results &results) {
  t.reset();
  struct Case {
    uint32_t delay;
    uint32_t width;
    size_t pulses;
  };
  for (Case c : {Case{200, 20, 1}, Case{3, 1000, 2}}) {
    t.set_pps(true, c.delay, c.width);
    t.start_samples(2);
    t.bench.step(1500);
    t.pps_seen.clear();
    t.loose_pps_event = true;
    uint64_t at = t.model.samples + 20;
    uint64_t applied = t.model.adjustments_applied;
    t.arm(at, int64_t(9 * SECOND) - int64_t(at));
    t.bench.wait_for([&t, applied] { return t.model.adjustments_applied > applied; }, 1000);
    // the chapter does not give the cycle in which ARMED clears, so leave a few
    t.bench.step(4);
    uint64_t again = at + 10;
    t.arm(again, int64_t(10 * SECOND) - int64_t(again));
    t.bench.step(10 * 20 + c.width + c.delay);
    t.loose_pps_event = false;
    t.check.expect(t.model.adjustments_applied == applied + 2, "second adjustment not applied");
    t.check.expect(t.pps_seen.size() >= 1 && t.pps_seen.size() <= c.pulses,
                   format("delay %u width %u: %zu pps events", c.delay, c.width, t.pps_seen.size()));
  }
  t.finish(results, "pps_restart");
}

// stamps of edges at every phase, before the first tick, fifo overflow, pop
void event_stamps(Time &t, drn::Results &results) {
  t.reset();
  std::mt19937 rng(9);

  // an edge before any sample
  t.event_changes[t.bench.cycle + 3] = true;
  t.event_changes[t.bench.cycle + 6] = false;
  t.bench.step(10);
  t.start_samples(2);
  t.bench.step(55);

  uint64_t checked = 0;
  for (int round = 0; round < 40; round++) {
    int edges = round % 10 == 9 ? 7 : 1 + int(rng() % 3);
    uint64_t when = t.bench.cycle + 3;
    for (int e = 0; e < edges; e++) {
      when += rng() % 17;
      t.event_changes[when] = true;
      when += 2 + rng() % 4;
      t.event_changes[when] = false;
      when += 2 + rng() % 3;
    }
    if (round % 13 == 5) t.sampling = false;
    t.bench.step(when - t.bench.cycle + 10);
    if (round % 13 == 5) t.start_samples(2);

    // drain through the registers
    uint32_t fill = t.read(EVT_STATUS);
    t.check.expect(fill == t.model.events.size(), format("EVT_STATUS %u, expected %zu", fill, t.model.events.size()));
    while (!t.model.events.empty()) {
      uint64_t count = t.read64(EVT_COUNT_LO);
      uint32_t phase = t.read(EVT_PHASE);
      const drn::EventStamp &stamp = t.model.events.front();
      t.check.expect(count == stamp.count && int(phase) == stamp.phase,
                     format("stamp %llu phase %u, expected %llu %d", (unsigned long long)count, phase,
                            (unsigned long long)stamp.count, stamp.phase));
      t.write(EVT_POP, 1);
      t.model.pop_event();
      checked++;
    }
  }
  uint32_t overflow = t.read(EVT_OVERFLOW);
  t.check.expect(overflow == t.model.event_overflows && overflow > 0,
                 format("EVT_OVERFLOW %u, expected %u", overflow, t.model.event_overflows));
  t.write(EVT_OVERFLOW, 0);
  t.check.expect(t.read(EVT_OVERFLOW) == 0, "EVT_OVERFLOW not cleared");
  t.check.expect(t.event_pulses == checked, format("%llu evt_event pulses for %llu stamps",
                                                   (unsigned long long)t.event_pulses, (unsigned long long)checked));
  t.finish(results, "event_stamps");
}

// reset with samples, epochs, an armed adjustment, a pps running and stamps queued
void reset_mid_traffic(Time &t, drn::Results &results) {
  t.reset();
  t.set_pps(true, 3, 200);
  t.start_samples(2);
  t.bench.step(100);
  t.set_epochs(t.model.samples + 5, 3);
  t.start_samples(2);
  uint64_t at = t.model.samples + 10;
  t.arm(at, int64_t(SECOND) - int64_t(at));
  for (int e = 0; e < 3; e++) {
    t.event_changes[t.bench.cycle + 20 + 10 * e] = true;
    t.event_changes[t.bench.cycle + 25 + 10 * e] = false;
  }
  t.bench.step(10 * 50 + 4);

  t.sampling = false;
  t.bench.assert_reset();
  t.bench.step(3);
  t.bench.top.rst_n = 1;
  t.model.reset();
  t.model.now = t.bench.cycle;
  t.event_level = false;
  t.event_changes.clear();
  t.bench.top.event_in = 0;

  // first cycle after reset
  t.check.expect(t.read(ID) == 0xD7A00001u, "ID in the first cycle after reset");
  t.check.expect(t.read(EVT_STATUS) == 0, "event fifo kept over reset");
  t.check.expect(t.read(ADJ_CTRL) == 0, "adjustment kept over reset");
  t.check.expect(t.read(EPOCH_CTRL) == 0, "epochs enabled after reset");
  t.check.expect(t.read(PPS_CTRL) == 0, "pps enabled after reset");
  t.check.expect(t.read64(OFFSET_LO) == 0, "offset kept over reset");
  t.check.expect(!t.bench.top.pps_out, "pps_out high after reset");
  t.start_samples(1);
  t.bench.step(200);
  t.finish(results, "reset_mid_traffic");
}

// whole seconds of a negative receiver time and offsets within a second of the 64-bit limits: the reduction of
// ADJ_OFFSET modulo 61,380,000 for every sign, seen as a pps exactly on the planned sample and nowhere else
void pps_offset_extremes(Time &t, drn::Results &results) {
  t.reset();
  t.set_pps(true, 5, 9);
  t.start_samples(2);
  t.bench.step(400);
  t.pps_seen.clear();

  // offsets that put a whole second on the planned sample c0, as -c0 + k seconds
  const __int128 second = SECOND;
  const __int128 lowest = -(__int128(1) << 63);
  const __int128 highest = (__int128(1) << 63) - 1;
  enum Kind { ZERO, MINUS_ONE, MINUS_MANY, BOTTOM, TOP, PLUS_MANY };
  int planned = 0;
  for (Kind kind : {ZERO, MINUS_ONE, MINUS_MANY, BOTTOM, TOP, PLUS_MANY, MINUS_ONE}) {
    uint64_t at = t.model.samples + 20;
    __int128 target = at + 7;
    __int128 k = 0;
    if (kind == MINUS_ONE) k = -1;
    if (kind == MINUS_MANY) k = -123456789;
    if (kind == PLUS_MANY) k = 98765432109LL;
    // the most negative and most positive multiples that keep the offset within 64 bits
    if (kind == BOTTOM) {
      k = (lowest + target) / second;
      if (-target + k * second < lowest) k++;
    }
    if (kind == TOP) k = (highest + target) / second;
    __int128 offset = -target + k * second;
    t.check.expect(offset >= lowest && offset <= highest, format("case %d: offset outside 64 bits", int(kind)));
    size_t before = t.pps_seen.size();
    t.arm(at, int64_t(offset));
    t.bench.step(10 * 60);
    planned++;
    t.check.expect(t.pps_seen.size() == before + 1,
                   format("case %d (offset %lld): %zu pps pulses, 1 expected", int(kind), (long long)int64_t(offset),
                          t.pps_seen.size() - before));
    t.check.expect(int64_t(t.read64(OFFSET_LO)) == int64_t(offset), format("case %d: OFFSET not applied", int(kind)));
  }

  // an offset one sample short of the whole second: the pulse moves one sample later
  uint64_t at = t.model.samples + 20;
  int64_t offset = -int64_t(at + 7) - int64_t(SECOND) * 5 - 1;
  size_t before = t.pps_seen.size();
  t.arm(at, offset);
  t.bench.step(10 * 60);
  t.check.expect(t.pps_seen.size() == before + 1, "offset a sample short: no pps");
  t.check.expect(t.pps_seen.size() == size_t(planned) + 1, format("%zu pps pulses in all, %d expected",
                                                                   t.pps_seen.size(), planned + 1));
  t.finish(results, "pps_offset_extremes");
}

// CANCEL answered from two cycles before to four cycles after the tick of ADJ_AT: until the adjustment is committed,
// two cycles after the tick, the offset in force is kept, after it the cancel finds nothing to drop
void cancel_at_apply(Time &t, drn::Results &results) {
  t.reset();
  t.set_pps(true, 0, 3);
  int applied = 0;
  for (int shift = -2; shift <= 4; shift++) {
    t.pause();
    int64_t kept = int64_t(t.read64(OFFSET_LO));
    uint64_t base = t.model.samples;
    uint64_t first_tick = t.bench.cycle + 5 + 1;
    t.start_samples(5);
    uint64_t at = base + 30;
    uint64_t tick_at = first_tick + 10 * (at - base);
    int64_t offset = int64_t(3 * SECOND) - int64_t(at);
    t.arm(at, offset);
    uint64_t w = tick_at + uint64_t(int64_t(shift));
    t.pps_seen.clear();
    // the model learns of the cancel before the tick, because it decides at the tick
    t.model.cancel_at(w);
    t.bench.step(w - 1 - t.bench.cycle);
    t.write(ADJ_CTRL, 2);
    t.check.expect(t.bench.cycle - 1 == w, "cancel not answered at the planned cycle");
    t.bench.step(10 * 20);
    bool expect_applied = shift > 2;
    applied += expect_applied;
    int64_t now = int64_t(t.read64(OFFSET_LO));
    t.check.expect(now == (expect_applied ? offset : kept),
                   format("cancel %+d cycles from the tick: OFFSET %lld, expected %lld", shift, (long long)now,
                          (long long)(expect_applied ? offset : kept)));
    t.check.expect(t.pps_seen.size() == size_t(expect_applied),
                   format("cancel %+d cycles from the tick: %zu pps pulses", shift, t.pps_seen.size()));
    t.check.expect(t.read(ADJ_CTRL) == 0, format("cancel %+d cycles from the tick: ADJ_CTRL not 0", shift));
  }
  t.check.expect(t.model.adjustments_applied == uint64_t(applied), "model applied a cancelled adjustment");
  t.finish(results, "cancel_at_apply");
}


// a write of EPOCH_SKIP or EVT_OVERFLOW in the cycle of the event it counts leaves 1. For every request cycle of a
// window, a read shows whether the event has counted yet, and a write in the same cycle must leave 1 exactly when
// that read did not show it
void counter_write_same_cycle(Time &t, drn::Results &results) {
  t.reset();
  t.start_samples(2);
  t.bench.step(500);

  // one skip: the schedule behind, a single sample, the access k cycles after its tick
  auto skip_once = [&t](int k, bool writing, uint32_t &before) {
    t.set_epochs(0, 1);
    before = t.read(EPOCH_SKIP);
    t.start_samples(5);
    uint64_t tick = t.bench.cycle + 6;
    t.bench.step(uint64_t(int64_t(tick) + k) - t.bench.cycle);
    uint32_t seen = 0;
    if (writing) {
      t.write(EPOCH_SKIP, 0);
    } else {
      seen = t.read(EPOCH_SKIP);
    }
    t.sampling = false;
    t.bench.step(20);
    t.write(EPOCH_CTRL, 0);
    t.model.epoch_enable = false;
    return seen;
  };

  // one overflow: four stamps fill the fifo, the fifth edge is dropped, the access k cycles after that edge
  auto overflow_once = [&t](int k, bool writing, uint32_t &before) {
    before = t.read(EVT_OVERFLOW);
    uint64_t edge = t.bench.cycle + 3;
    for (int e = 0; e < 5; e++) {
      t.event_changes[edge + 6 * e] = true;
      t.event_changes[edge + 6 * e + 3] = false;
    }
    uint64_t fifth = edge + 24;
    t.bench.step(fifth + uint64_t(k) - t.bench.cycle);
    uint32_t seen = 0;
    if (writing) {
      t.write(EVT_OVERFLOW, 0);
    } else {
      seen = t.read(EVT_OVERFLOW);
    }
    t.bench.step(20);
    while (!t.model.events.empty()) {
      t.write(EVT_POP, 1);
      t.model.pop_event();
    }
    return seen;
  };

  struct Probe {
    const char *name;
    uint16_t offset;
    std::function<uint32_t(int, bool, uint32_t &)> once;
    int first;
    int last;
  };
  const Probe probes[] = {{"EPOCH_SKIP", EPOCH_SKIP, skip_once, -2, 3}, {"EVT_OVERFLOW", EVT_OVERFLOW, overflow_once, 0, 6}};
  for (const Probe &probe : probes) {
    bool zero = false;
    bool one = false;
    for (int k = probe.first; k <= probe.last; k++) {
      uint32_t before = 0;
      uint32_t seen = probe.once(k, false, before);
      uint32_t now = t.read(probe.offset);
      t.check.expect(now == before + 1, format("%s: %u after one event from %u", probe.name, now, before));
      bool counted = seen != before;
      probe.once(k, true, before);
      uint32_t after = t.read(probe.offset);
      uint32_t expect = counted ? 0 : 1;
      (expect ? one : zero) = true;
      t.check.expect(after == expect, format("%s written %d cycles from the event reads %u, expected %u", probe.name,
                                             k, after, expect));
    }
    t.check.expect(zero && one, format("%s: the counting edge lies outside the window", probe.name));
  }
  t.finish(results, "counter_write_same_cycle");
}


// an adjustment cancelled at several points of its reduction, or cut by a reset, and a new one armed at once:
// the new offset is reduced from scratch, shown by its pps on the planned sample and by OFFSET
void adjust_restart_busy(Time &t, drn::Results &results) {
  t.reset();
  t.set_pps(true, 2, 5);
  t.start_samples(2);
  t.bench.step(300);
  std::mt19937_64 rng(77);
  for (int wait : {1, 20, 40, 65, 66}) {
    t.pps_seen.clear();
    int64_t first = int64_t(rng() >> 1) * (wait % 2 ? 1 : -1);
    t.arm(t.model.samples + 500, first);
    t.bench.step(uint64_t(wait - 1));
    t.write(ADJ_CTRL, 2);
    t.model.cancel();
    uint64_t at = t.model.samples + 20;
    int64_t offset = -int64_t(at + 5) + int64_t(SECOND) * (wait - 40);
    t.arm(at, offset);
    t.bench.step(10 * 60);
    t.check.expect(int64_t(t.read64(OFFSET_LO)) == offset, format("cancel after %d busy cycles: OFFSET", wait));
    t.check.expect(t.pps_seen.size() == 1, format("cancel after %d busy cycles: %zu pps pulses", wait,
                                                  t.pps_seen.size()));
  }

  // reset in the middle of a reduction
  t.arm(t.model.samples + 500, -int64_t(rng() >> 2));
  t.bench.step(30);
  t.sampling = false;
  t.bench.assert_reset();
  t.bench.step(3);
  t.bench.top.rst_n = 1;
  t.model.reset();
  t.model.now = t.bench.cycle;
  t.check.expect(t.read(ADJ_CTRL) == 0 && t.read64(OFFSET_LO) == 0, "adjustment kept over a reset while busy");
  t.set_pps(true, 2, 5);
  t.start_samples(2);
  t.bench.step(200);
  t.pps_seen.clear();
  uint64_t at = t.model.samples + 20;
  int64_t offset = -int64_t(at + 5) - int64_t(SECOND) * 3;
  t.arm(at, offset);
  t.bench.step(10 * 60);
  t.check.expect(int64_t(t.read64(OFFSET_LO)) == offset, "after reset: OFFSET");
  t.check.expect(t.pps_seen.size() == 1, format("after reset: %zu pps pulses", t.pps_seen.size()));
  t.finish(results, "adjust_restart_busy");
}


// a whole second of receiver time on a sample lead samples ahead, with the cycle of that sample's tick
uint64_t plan_second(Time &t, uint64_t lead, int64_t seconds) {
  t.pause();
  uint64_t base = t.model.samples;
  uint64_t first_tick = t.bench.cycle + 5 + 1;
  t.start_samples(5);
  uint64_t at = base + lead;
  t.arm(at, seconds * int64_t(SECOND) - int64_t(at));
  return first_tick + 10 * lead;
}

// steps until the write that starts next is answered in cycle w
void answer_at(Time &t, uint64_t w) {
  if (w < t.bench.cycle + 1) throw std::runtime_error("answer cycle already passed");
  t.bench.step(w - 1 - t.bench.cycle);
}

// pulses of the last plan: rise, width and the evt_pps cycle against the chapter's cycles
void expect_pulse(Time &t, size_t before, uint64_t rise, uint64_t width, const std::string &label) {
  bool one = t.pps_rises.size() == before + 1 && t.pps_falls.size() == before + 1;
  t.check.expect(one, format("%s: %zu pulses, 1 expected", label.c_str(), t.pps_rises.size() - before));
  if (!one) return;
  uint64_t seen_rise = t.pps_rises.back();
  uint64_t seen_width = t.pps_falls.back() - seen_rise;
  t.check.expect(seen_rise == rise && seen_width == width,
                 format("%s: pulse at cycle %llu for %llu cycles, expected %llu for %llu", label.c_str(),
                        (unsigned long long)seen_rise, (unsigned long long)seen_width, (unsigned long long)rise,
                        (unsigned long long)width));
  bool event = !t.pps_seen.empty() && t.pps_seen.back() == rise;
  t.check.expect(event, format("%s: no evt_pps in the rise cycle", label.c_str()));
}

// ADJ_CTRL written as 3 with nothing pending, while BUSY and while ARMED: a cancel only, never refused
void adjust_ctrl_three(Time &t, drn::Results &results) {
  t.reset();
  t.set_pps(true, 0, 3);
  t.start_samples(2);
  t.bench.step(300);
  size_t pulses = t.pps_seen.size();

  uint64_t at = t.model.samples + 30;
  t.write64(ADJ_AT_LO, at);
  t.write64(ADJ_OFFSET_LO, uint64_t(int64_t(2 * SECOND) - int64_t(at)));
  t.write(ADJ_CTRL, 3);
  t.check.expect(t.read(ADJ_CTRL) == 0, "3 with nothing pending armed an adjustment");
  t.bench.step(10 * 60);
  t.check.expect(t.read(ADJ_CTRL) == 0 && t.read64(OFFSET_LO) == 0, "3 with nothing pending applied an offset");

  at = t.model.samples + 40;
  t.arm(at, int64_t(3 * SECOND) - int64_t(at));
  t.bench.step(10);
  t.write(ADJ_CTRL, 3);
  t.model.cancel();
  t.check.expect(t.read(ADJ_CTRL) == 0, "3 while BUSY left BUSY or ARMED");
  t.bench.step(10 * 60);
  t.check.expect(t.read64(OFFSET_LO) == 0, "adjustment applied after a 3 while BUSY");

  at = t.model.samples + 40;
  t.arm(at, int64_t(4 * SECOND) - int64_t(at));
  t.bench.step(100);
  t.check.expect(t.read(ADJ_CTRL) == 1, "adjustment not ARMED");
  t.write(ADJ_CTRL, 3);
  t.model.cancel();
  t.check.expect(t.read(ADJ_CTRL) == 0, "3 while ARMED left ARMED");
  t.bench.step(10 * 60);
  t.check.expect(t.read64(OFFSET_LO) == 0, "adjustment applied after a 3 while ARMED");
  t.check.expect(t.pps_seen.size() == pulses, format("%zu pps pulses after the cancels", t.pps_seen.size() - pulses));

  // a plain arm still works afterwards
  at = t.model.samples + 20;
  int64_t offset = int64_t(5 * SECOND) - int64_t(at);
  t.arm(at, offset);
  t.bench.step(10 * 60);
  t.check.expect(int64_t(t.read64(OFFSET_LO)) == offset, "arm after the cancels not applied");
  t.finish(results, "adjust_ctrl_three");
}

// EPOCH_PERIOD written while enabled, answered mid-period: the epoch already scheduled keeps its count, and the
// step made when it is announced uses the new period
void epoch_period_enabled(Time &t, drn::Results &results) {
  t.reset();
  t.start_samples(2);
  t.bench.step(200);
  uint64_t first = t.model.samples + 10;
  t.set_epochs(first, 7);
  t.start_samples(5);
  t.epochs_seen.clear();

  // epochs seen before each write, and the period written
  std::vector<std::pair<size_t, uint32_t>> writes;
  for (uint32_t period : {13u, 1u, 9u}) {
    t.bench.step(10 * 40);
    while (t.bench.cycle - t.last_tick != 4) t.bench.step();
    writes.push_back({t.epochs_seen.size(), period});
    t.write(EPOCH_PERIOD, period);
    t.check.expect(t.bench.cycle - 1 - t.last_tick == 5, "EPOCH_PERIOD write not answered mid-period");
    t.model.epoch_period = period;
  }
  t.bench.step(10 * 40);
  t.pause();
  t.write(EPOCH_CTRL, 0);
  t.model.epoch_enable = false;

  uint64_t expected = first;
  for (size_t k = 0; k < t.epochs_seen.size(); k++) {
    t.check.expect(t.epochs_seen[k].first == expected,
                   format("epoch %zu at sample %llu, expected %llu", k, (unsigned long long)t.epochs_seen[k].first,
                          (unsigned long long)expected));
    uint32_t period = 7;
    for (const auto &write : writes)
      if (write.first <= k) period = write.second;
    expected += period;
  }
  t.check.expect(t.epochs_seen.size() > 40, format("%zu epochs", t.epochs_seen.size()));
  t.check.expect(t.read64(EPOCH_NEXT_LO) == expected, "EPOCH_NEXT after the period writes");
  t.check.expect(t.read(EPOCH_SKIP) == 0, "epochs skipped after a period write");
  t.finish(results, "epoch_period_enabled");
}

// PPS_CTRL.EN cleared while a pulse waits for its delay and while it is high: the pulse completes on time, and a
// whole second found while EN is 0 gives no pulse
void pps_disable_pulse(Time &t, drn::Results &results) {
  t.reset();
  const uint32_t delay = 150;
  const uint32_t width = 60;
  t.set_pps(true, delay, width);
  t.start_samples(2);
  t.bench.step(400);

  for (int high : {0, 1}) {
    size_t before = t.pps_rises.size();
    uint64_t tick = plan_second(t, 30, 11 + high);
    uint64_t rise = tick + delay + 3;
    answer_at(t, high ? rise + 20 : tick + 50);
    t.write(PPS_CTRL, 0);
    t.model.set_pps(false, delay, width);
    t.bench.step(rise + width + 20 - t.bench.cycle);
    expect_pulse(t, before, rise, width, high ? "EN cleared while high" : "EN cleared in the delay");
    t.write(PPS_CTRL, 1);
    t.model.set_pps(true, delay, width);
  }

  t.pause();
  t.write(PPS_CTRL, 0);
  t.model.set_pps(false, delay, width);
  size_t before = t.pps_rises.size();
  uint64_t tick = plan_second(t, 30, 20);
  t.bench.step(tick + delay + width + 50 - t.bench.cycle);
  t.check.expect(t.pps_rises.size() == before, "pulse started while PPS_CTRL.EN is 0");
  t.finish(results, "pps_disable_pulse");
}

// PPS_DELAY and PPS_WIDTH written in the delay: the delay of the second already found stays, the new width shapes
// this pulse. A width written while high leaves the pulse alone and shapes the next one
void pps_width_in_delay(Time &t, drn::Results &results) {
  t.reset();
  t.set_pps(true, 200, 80);
  t.start_samples(2);
  t.bench.step(400);

  size_t before = t.pps_rises.size();
  uint64_t tick = plan_second(t, 30, 7);
  uint64_t rise = tick + 200 + 3;
  answer_at(t, tick + 40);
  t.write(PPS_WIDTH, 25);
  t.model.set_pps(true, 200, 25);
  answer_at(t, tick + 60);
  t.write(PPS_DELAY, 5);
  t.model.set_pps(true, 5, 25);
  answer_at(t, rise + 10);
  t.write(PPS_WIDTH, 200);
  t.model.set_pps(true, 5, 200);
  t.bench.step(rise + 300 - t.bench.cycle);
  expect_pulse(t, before, rise, 25, "width written in the delay");

  before = t.pps_rises.size();
  tick = plan_second(t, 30, 8);
  t.bench.step(tick + 400 - t.bench.cycle);
  expect_pulse(t, before, tick + 5 + 3, 200, "next second");
  t.finish(results, "pps_width_in_delay");
}

// pps_out rises D + 18 cycles after the in_valid of input 0 that carries the whole second. drn_fe presents that
// sample 14 cycles after its in_valid, so here the rise is D + 4 cycles after sample_valid
void pps_delay_18(Time &t, drn::Results &results) {
  constexpr uint64_t FE_SAMPLE_DELAY = 14;
  t.reset();
  t.start_samples(2);
  t.bench.step(300);
  int64_t second = 30;
  for (uint32_t delay : {0u, 1u, 2u, 9u, 10u, 37u, 1000u}) {
    t.set_pps(true, delay, 7);
    size_t before = t.pps_rises.size();
    uint64_t tick = plan_second(t, 30, second++);
    uint64_t in_valid = tick - 1 - FE_SAMPLE_DELAY;
    t.bench.step(tick + delay + 40 - t.bench.cycle);
    expect_pulse(t, before, in_valid + delay + 18, 7, format("PPS_DELAY %u", delay));
  }
  t.finish(results, "pps_delay_18");
}

// EVT_POP on a full fifo, its setup phase ending k edges after the first edge that samples event_in high (k <= 0
// makes room). The unit sees a request one cycle after its setup phase, so the pop is answered in cycle edge + 2 + k
void event_pop_full(Time &t, drn::Results &results) {
  t.reset();
  t.start_samples(2);
  t.bench.step(100);
  uint64_t latency = 0;
  for (int k = -3; k <= 2; k++) {
    uint32_t overflow = t.read(EVT_OVERFLOW);
    t.event_cycles.clear();
    std::vector<uint64_t> edges;
    uint64_t edge = t.bench.cycle + 4;
    // the fifth edge well after the fourth has entered
    for (int e = 0; e < 5; e++) {
      uint64_t at = edge + 13 * e + (e == 4 ? 40 : 0);
      edges.push_back(at);
      t.event_changes[at] = true;
      t.event_changes[at + 4] = false;
    }
    t.bench.step(edges[3] + 20 - t.bench.cycle);
    bool four = t.event_cycles.size() == 4;
    t.check.expect(four, format("%zu evt_event pulses for four edges", t.event_cycles.size()));
    if (!four) break;
    uint64_t entry_latency = t.event_cycles[3] - 1 - edges[3];
    if (latency == 0) latency = entry_latency;
    t.check.expect(entry_latency == latency, "entry latency changes between edges");
    std::vector<drn::EventStamp> stamps(t.model.events.begin(), t.model.events.end());

    answer_at(t, uint64_t(int64_t(edges[4]) + 2 + k));
    t.write(EVT_POP, 1);
    t.bench.step(30);
    uint32_t fill = t.read(EVT_STATUS);
    uint32_t dropped = t.read(EVT_OVERFLOW) - overflow;
    bool entered = k <= 0;
    std::string pop = format("pop set up %+d edges after event_in sampled high", k);
    t.check.expect(fill == (entered ? 4u : 3u) && dropped == (entered ? 0u : 1u),
                   format("%s: EVT_STATUS %u, %u dropped, expected %d %d", pop.c_str(), fill, dropped,
                          entered ? 4 : 3, entered ? 0 : 1));
    t.check.expect(t.event_cycles.size() == (entered ? 5u : 4u),
                   format("%s: %zu evt_event pulses", pop.c_str(), t.event_cycles.size()));
    uint64_t count = t.read64(EVT_COUNT_LO);
    uint32_t phase = t.read(EVT_PHASE);
    t.check.expect(stamps.size() == 4 && count == stamps[1].count && int(phase) == stamps[1].phase,
                   format("%s: oldest stamp %llu phase %u is not the second", pop.c_str(), (unsigned long long)count,
                          phase));
    while (t.read(EVT_STATUS) != 0) t.write(EVT_POP, 1);
    t.model.events.clear();
  }
  t.finish(results, "event_pop_full");
}

// event_in high while reset is released, before any sample: one stamp of count 0 and phase 15
void event_high_at_reset(Time &t, drn::Results &results) {
  t.reset();
  t.start_samples(2);
  t.bench.step(100);
  t.sampling = false;
  t.bench.assert_reset();
  t.event_changes.clear();
  t.event_level = true;
  t.bench.step(4);
  t.bench.top.rst_n = 1;
  t.model.reset();
  t.model.now = t.bench.cycle;
  t.event_pulses = 0;
  t.bench.step(20);
  t.check.expect(t.read(EVT_STATUS) == 1, "no stamp for event_in high at reset release");
  t.check.expect(t.read64(EVT_COUNT_LO) == 0 && t.read(EVT_PHASE) == 15, "stamp not count 0 phase 15");
  t.check.expect(t.event_pulses == 1, format("%llu evt_event pulses", (unsigned long long)t.event_pulses));

  // the level held gives no second stamp, a later edge is stamped as usual
  t.start_samples(2);
  t.bench.step(100);
  t.check.expect(t.read(EVT_STATUS) == 1 && t.read(EVT_OVERFLOW) == 0, "held level stamped again");
  t.write(EVT_POP, 1);
  t.model.pop_event();
  t.event_changes[t.bench.cycle + 3] = false;
  t.event_changes[t.bench.cycle + 9] = true;
  t.bench.step(30);
  t.check.expect(t.read(EVT_STATUS) == 1, "edge after reset not stamped");
  const drn::EventStamp &stamp = t.model.events.front();
  t.check.expect(t.read64(EVT_COUNT_LO) == stamp.count && int(t.read(EVT_PHASE)) == stamp.phase,
                 "stamp after reset");
  t.finish(results, "event_high_at_reset");
}

// EVT_OVERFLOW written around the cycle in which a fifth edge finds the fifo full, one cycle before the evt_event
// that the fourth edge's latency gives it. A write answered in that cycle or before leaves 1 and one answered two
// cycles after leaves 0. A write answered one cycle after is seen in the edge's cycle, and the page does not say
// which of its two cycles meets the event, so it may leave either
void overflow_write_at_edge(Time &t, drn::Results &results) {
  t.reset();
  t.start_samples(2);
  uint64_t latency = 0;
  for (int k = -1; k <= 2; k++) {
    t.event_cycles.clear();
    std::vector<uint64_t> edges;
    uint64_t edge = t.bench.cycle + 4;
    for (int e = 0; e < 5; e++) {
      uint64_t at = edge + 13 * e + (e == 4 ? 40 : 0);
      edges.push_back(at);
      t.event_changes[at] = true;
      t.event_changes[at + 4] = false;
    }
    t.bench.step(edges[3] + 20 - t.bench.cycle);
    bool four = t.event_cycles.size() == 4;
    t.check.expect(four, format("%zu evt_event pulses for four edges", t.event_cycles.size()));
    if (!four) break;
    if (latency == 0) latency = t.event_cycles[3] - 1 - edges[3];
    answer_at(t, uint64_t(int64_t(edges[4] + latency) + k));
    t.write(EVT_OVERFLOW, 0);
    t.bench.step(20);
    uint32_t left = t.read(EVT_OVERFLOW);
    t.check.expect((k == 1 && left <= 1) || left == (k <= 0 ? 1u : 0u),
                   format("EVT_OVERFLOW written %+d cycles from the dropped edge reads %u", k, left));
    t.check.expect(t.event_cycles.size() == 4, "the fifth edge entered a full fifo");
    while (t.read(EVT_STATUS) != 0) t.write(EVT_POP, 1);
    t.model.events.clear();
  }
  t.finish(results, "overflow_write_at_edge");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Time time;
  time.bench.arm_watchdog(50'000'000);
  try {
    registers(time, results);
    sample_count(time, results);
    epoch_schedule(time, results);
    epoch_skip(time, results);
    adjust_rules(time, results);
    adjust_boundary(time, results);
    adjust_epochs(time, results);
    pps_seconds(time, results);
    pps_restart(time, results);
    event_stamps(time, results);
    reset_mid_traffic(time, results);
    pps_offset_extremes(time, results);
    cancel_at_apply(time, results);
    counter_write_same_cycle(time, results);
    adjust_restart_busy(time, results);
    adjust_ctrl_three(time, results);
    epoch_period_enabled(time, results);
    pps_disable_pulse(time, results);
    pps_width_in_delay(time, results);
    pps_delay_18(time, results);
    event_pop_full(time, results);
    event_high_at_reset(time, results);
    overflow_write_at_edge(time, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  time.bench.top.final();
  return 0;
}
