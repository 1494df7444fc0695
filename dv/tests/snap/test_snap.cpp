#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <initializer_list>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vdrn_snap.h"
#include "drn_bench.h"
#include "drn_pack.h"
#include "drn_regbus.h"
#include "drn_regs.h"
#include "drn_snap_model.h"
#include "verilated.h"

namespace {

using Top = Vdrn_snap;
using drn::format;
using drn::SnapModel;
using drn::SnapRequest;

constexpr int INPUTS = 3;
constexpr uint64_t COUNT_BASE = 0xfffe'0000ull;
constexpr uint64_t SNAP_DELAY = 12;
constexpr uint64_t DENSE_SPACING = 3;
// pulses after the last sample of a dense capture, which the unit must not store
constexpr uint32_t DENSE_EXTRA = 5;

enum SnapReg : uint16_t {
  ID = DRN_ID,
  VERSION = DRN_VERSION,
  CTRL = DRN_SNAP_CTRL,
  MAX_AGE = DRN_SNAP_MAX_AGE,
  STATUS = DRN_SNAP_STATUS,
  START_LO = DRN_SNAP_START_LO,
  START_HI = DRN_SNAP_START_HI,
  NCO = DRN_SNAP_NCO,
  LENGTH = DRN_SNAP_LENGTH,
  AGE = DRN_SNAP_AGE,
  PRN_LO = DRN_SNAP_PRN_LO,
  PRN_HI = DRN_SNAP_PRN_HI,
  CAPTURES = DRN_SNAP_CAPTURES,
  REUSES = DRN_SNAP_REUSES,
  ABORTS = DRN_SNAP_ABORTS,
};

const drn::Layout &tick_layout() {
  static const drn::Layout layout{{"valid", 1}, {"count", 64}};
  return layout;
}
const drn::Layout &cap_req_layout() {
  static const drn::Layout layout{{"input_sel", 2}, {"prn", 6}, {"noncoh", 4}, {"nco_offset", 32}, {"fresh", 1}};
  return layout;
}
const drn::Layout &cap_rsp_layout() {
  static const drn::Layout layout{{"reused", 1}, {"start_count", 64}};
  return layout;
}

// the front end's snapshot sample formed at input sample count, as a 4-bit code
int snap_value(int input, uint64_t count) {
  uint64_t x = count * 0x9e3779b97f4a7c15ull + uint64_t(input) * 0xbf58476d1ce4e5b9ull;
  x ^= x >> 29;
  x *= 0x94d049bb133111ebull;
  return int((x >> 40) & 15);
}

struct Completion {
  bool done = false;
  bool reused = false;
  uint64_t start = 0;
  uint64_t accept_cycle = 0;
  uint64_t done_cycle = 0;
};

class Snap {
 public:
  Snap() : regs(bench) {
    bench.before_edge = [this] { drive(); };
    bench.at_edge = [this] { observe(); };
    idle();
  }

  void idle() {
    auto &top = bench.top;
    top.snap_valid = 0;
    top.snap_sample = 0;
    top.cap_req_valid = 0;
    top.cap_req = 0;
    top.cap_abort = 0;
    top.if_write = 0;
    top.replay_req_valid = 0;
    top.replay_req = 0;
    drn::to_port(top.tick, tick_layout().make());
  }

  void reset() {
    idle();
    cap_pending = false;
    cap_from = 0;
    replay_pending = false;
    abort_at = ~0ull;
    dense_input = -1;
    dense_left = 0;
    if_writes.clear();
    last_if_write.fill(~0ull);
    bench.reset();
    model = SnapModel(INPUTS);
    pending_outputs.clear();
    next_output = {};
    ticks = 0;
    next_tick = bench.cycle + 3;
    bench.new_errors();
  }

  void drive() {
    auto &top = bench.top;
    drn::Bits tick = tick_layout().make();
    tick_on = bench.cycle >= next_tick;
    if (tick_on) {
      tick_count = COUNT_BASE + ticks;
      ticks++;
      next_tick = bench.cycle + 10;
    }
    tick_layout().put(tick, "valid", tick_on);
    tick_layout().put(tick, "count", tick_count);
    drn::to_port(top.tick, tick);
    if (!top.rst_n) return;

    uint32_t valid = 0;
    uint32_t samples = 0;
    while (!pending_outputs.empty() && pending_outputs.front().cycle < bench.cycle) pending_outputs.pop_front();
    for (const auto &out : pending_outputs) {
      if (out.cycle != bench.cycle) continue;
      valid |= 1u << out.input;
      samples |= uint32_t(out.value) << (4 * out.input);
    }
    if (dense_input >= 0) {
      for (int input = 0; input < INPUTS; input++) {
        if (input == dense_input) continue;
        valid |= 1u << input;
        samples = (samples & ~(15u << (4 * input))) | uint32_t(snap_value(input, bench.cycle)) << (4 * input);
      }
      if (dense_left && bench.cycle == dense_next) {
        valid |= 1u << dense_input;
        samples = (samples & ~(15u << (4 * dense_input))) |
                  uint32_t(snap_value(dense_input, 7 * dense_index + 1)) << (4 * dense_input);
      }
    }
    top.snap_valid = valid;
    top.snap_sample = samples;

    top.cap_req_valid = cap_pending && bench.cycle >= cap_from;
    drn::Bits request = cap_req_layout().make();
    cap_req_layout().put(request, "input_sel", cap_request.input);
    cap_req_layout().put(request, "prn", cap_request.prn);
    cap_req_layout().put(request, "noncoh", cap_request.noncoh);
    cap_req_layout().put(request, "nco_offset", cap_request.nco_offset);
    cap_req_layout().put(request, "fresh", cap_request.fresh);
    drn::to_port(top.cap_req, request);
    top.replay_req_valid = replay_pending;
    top.replay_req = (uint64_t(replay_start) << 18) | replay_length;
    top.cap_abort = bench.cycle == abort_at;
    auto write = if_writes.find(bench.cycle);
    top.if_write = write == if_writes.end() ? 0 : write->second;
  }

  void observe() {
    auto &top = bench.top;
    if (!top.rst_n) return;
    uint64_t cycle = bench.cycle;

    // the emulated front ends form an output every third sample, restarted by cap_ctl
    uint64_t cap_ctl = top.cap_ctl;
    bool start = (cap_ctl >> 34) & 1;
    if (start) {
      int input = int((cap_ctl >> 32) & 3);
      uint32_t offset = uint32_t(cap_ctl);
      check.expect(tick_on, format("cycle %llu: cap_ctl.start outside a tick cycle", (unsigned long long)cycle));
      check.expect(capture_input == -2 && input == wanted.input && offset == wanted.nco_offset,
                   format("cycle %llu: cap_ctl.start input %d offset %08x unexpected", (unsigned long long)cycle,
                          input, offset));
      capture_input = input;
      capture_start = tick_count;
      model.capture_start(tick_count);
      for (auto it = pending_outputs.begin(); it != pending_outputs.end();)
        it = it->input == input && it->count + 1 == tick_count ? pending_outputs.erase(it) : it + 1;
      next_output[input] = tick_count + 4;
      if (input == dense_input) {
        for (auto it = pending_outputs.begin(); it != pending_outputs.end();)
          it = it->input == input ? pending_outputs.erase(it) : it + 1;
        dense_next = cycle + SNAP_DELAY;
        dense_left = model.capture_length(wanted.noncoh) + DENSE_EXTRA;
        dense_index = 0;
      }
    }
    if (dense_left && cycle == dense_next) {
      dense_next += DENSE_SPACING;
      dense_left--;
      dense_index++;
    }
    if (tick_on) {
      for (int input = 0; input < INPUTS; input++) {
        if (input == dense_input) continue;
        if (next_output[input] == 0 || next_output[input] < tick_count) next_output[input] = tick_count + 1;
        if (next_output[input] == tick_count) {
          pending_outputs.push_back({cycle + SNAP_DELAY, input, tick_count, snap_value(input, tick_count)});
          next_output[input] += 3;
        }
      }
    }
    if (capture_input >= 0 && ((top.snap_valid >> capture_input) & 1)) {
      int value = int((top.snap_sample >> (4 * capture_input)) & 15);
      if (captured < model.capture_length(wanted.noncoh)) {
        model.capture_sample(value);
        captured++;
        if (captured == model.capture_length(wanted.noncoh)) done_expected = cycle + 3;
      }
    }

    // an IF_WORD write acts before the decision of its own cycle
    for (int input = 0; input < INPUTS; input++) {
      if (!((top.if_write >> input) & 1)) continue;
      model.if_write(input);
      last_if_write[input] = cycle;
    }

    // decision two cycles after acceptance, a new capture when the input's IF_WORD was written since acceptance
    if (cycle == decision_at) {
      decision_at = ~0ull;
      SnapRequest decided = wanted;
      uint64_t written = last_if_write[wanted.input];
      if (written != ~0ull && written + 2 >= cycle) decided.fresh = true;
      bool reuse = model.decide(decided, tick_count);
      if (reuse) {
        done_expected = cycle + 1;
        expect_reused = true;
        expect_start = model.description.start;
      } else {
        expect_reused = false;
        capture_input = -2;
        captured = 0;
        done_expected = ~0ull;
      }
    }

    if (top.cap_done || cycle == done_expected) {
      drn::Bits rsp = drn::from_port(top.cap_rsp, cap_rsp_layout().width());
      bool reused = cap_rsp_layout().get(rsp, "reused");
      uint64_t start_count = cap_rsp_layout().get(rsp, "start_count");
      if (!expect_reused && capture_input >= 0) expect_start = capture_start;
      check.expect(top.cap_done && cycle == done_expected && reused == expect_reused && start_count == expect_start,
                   format("cycle %llu: cap_done %d reused %d start %llu, expected at %llu reused %d start %llu",
                          (unsigned long long)cycle, top.cap_done, reused, (unsigned long long)start_count,
                          (unsigned long long)done_expected, expect_reused, (unsigned long long)expect_start));
      if (top.cap_done) {
        completion.done = true;
        completion.reused = reused;
        completion.start = start_count;
        completion.done_cycle = cycle;
        if (!expect_reused && capture_input >= 0) model.capture_end();
        capture_input = -1;
      }
      done_expected = ~0ull;
    }

    // handshakes
    if (cap_pending && top.cap_req_valid && top.cap_req_ready) {
      cap_pending = false;
      completion = Completion();
      completion.accept_cycle = cycle;
      wanted = model.normalize(cap_request);
      decision_at = cycle + 2;
      check.expect(!top.cap_abort, "capture request accepted in an abort cycle");
    }
    if (replay_pending && top.replay_req_ready) {
      replay_pending = false;
      replay_expect = model.replay(replay_start, replay_length);
      uint32_t first_word = replay_start / 64;
      uint32_t last_word = ((replay_start + replay_length - 1) % SnapModel::STORE) / 64;
      replay_first = cycle + (first_word == last_word ? 4 : 5);
      replay_index = 0;
      replay_accept = cycle;
      check.expect(!top.cap_abort, "replay request accepted in an abort cycle");
    }

    // replay stream
    if (top.replay_valid) {
      uint64_t want = replay_first + replay_index;
      bool in_stream = replay_index < replay_expect.size() && cycle == want;
      int value = int(top.replay_sample & 15);
      int expect = in_stream ? replay_expect[replay_index] : -1;
      check.expect(in_stream && (expect < 0 || value == expect),
                   format("cycle %llu: replay sample %zu = %d, expected %d at cycle %llu", (unsigned long long)cycle,
                          replay_index, value, expect, (unsigned long long)want));
      replay_index++;
      replay_seen++;
    } else if (replay_index < replay_expect.size() && cycle >= replay_first) {
      check.fail(format("cycle %llu: replay_valid low at sample %zu of %zu", (unsigned long long)cycle, replay_index,
                        replay_expect.size()));
      replay_expect.clear();
    }

    // an abort ends everything after its own cycle
    if (top.cap_abort) {
      aborts++;
      if (model.capturing) model.abort();
      else model.clear();
      decision_at = ~0ull;
      done_expected = ~0ull;
      replay_expect.resize(replay_index);
      capture_input = -1;
    }
  }

  Completion capture(SnapRequest request, uint64_t limit = 8'000'000) {
    cap_request = request;
    cap_pending = true;
    completion = Completion();
    bool ok = bench.wait_for([this] { return completion.done; }, limit);
    check.expect(ok, format("capture request prn %d got no cap_done", request.prn));
    bench.step(2);
    return completion;
  }

  void replay(uint32_t start, uint32_t length) {
    replay_start = start;
    replay_length = length;
    replay_pending = true;
    replay_seen = 0;
    bench.wait_for([this] { return !replay_pending; }, 1000);
    bench.step(length + 12);
    check.expect(replay_index == length && replay_seen == length,
                 format("replay %u+%u: %zu samples", start, length, replay_seen));
    replay_expect.clear();
  }

  uint32_t read(uint16_t offset) {
    drn::RegResult r = regs.read(offset);
    check.expect(r.done && !r.error && r.cycles == 1, format("read 0x%03x: done %d error %d", offset, r.done,
                                                             r.error));
    return r.data;
  }

  void write(uint16_t offset, uint32_t data) {
    drn::RegResult r = regs.write(offset, data);
    check.expect(r.done && !r.error && r.cycles == 1, format("write 0x%03x: done %d error %d", offset, r.done,
                                                             r.error));
  }

  void check_description() {
    const drn::SnapDescription &d = model.description;
    uint32_t status = read(STATUS);
    check.expect((status & 1) == uint32_t(d.valid), format("STATUS valid %u, expected %d", status & 1, d.valid));
    if (d.valid) {
      check.expect(((status >> 4) & 3) == uint32_t(d.input) && ((status >> 8) & 15) == uint32_t(d.noncoh),
                   format("STATUS input %u N %u, expected %d %d", (status >> 4) & 3, (status >> 8) & 15, d.input,
                          d.noncoh));
      uint64_t start = read(START_LO) | uint64_t(read(START_HI)) << 32;
      check.expect(start == d.start, format("START %llx, expected %llx", (unsigned long long)start,
                                            (unsigned long long)d.start));
      check.expect(read(NCO) == d.nco_offset, "NCO");
      check.expect(read(LENGTH) == d.length, format("LENGTH, expected %u", d.length));
    }
    uint64_t map = read(PRN_LO) | uint64_t(read(PRN_HI)) << 32;
    check.expect(map == model.prn_map, format("PRN map %llx, expected %llx", (unsigned long long)map,
                                              (unsigned long long)model.prn_map));
  }

  void finish(drn::Results &results, const std::string &name) {
    int errors = bench.new_errors();
    if (errors) check.fail(format("%d assertion failures", errors));
    results.check(name, check.ok(), check.why());
    check = drn::Checker();
  }

  struct Output {
    uint64_t cycle;
    int input;
    uint64_t count;
    int value;
  };

  drn::Bench<Top> bench;
  drn::RegBus<Top> regs;
  SnapModel model{INPUTS};
  drn::Checker check;

  bool tick_on = false;
  uint64_t tick_count = 0;
  uint64_t ticks = 0;
  uint64_t next_tick = 0;
  std::deque<Output> pending_outputs;
  std::array<uint64_t, INPUTS> next_output{};

  bool cap_pending = false;
  // first cycle in which a pending capture request is presented
  uint64_t cap_from = 0;
  SnapRequest cap_request;
  SnapRequest wanted;
  Completion completion;
  uint64_t decision_at = ~0ull;
  uint64_t done_expected = ~0ull;
  bool expect_reused = false;
  uint64_t expect_start = 0;
  int capture_input = -1;
  uint64_t capture_start = 0;
  uint32_t captured = 0;
  uint64_t abort_at = ~0ull;
  uint32_t aborts = 0;
  // input whose snapshot samples come at the minimum spacing, the others pulsing in every cycle
  int dense_input = -1;
  uint64_t dense_next = 0;
  uint32_t dense_left = 0;
  uint32_t dense_index = 0;
  // if_write bits by cycle, and the last cycle each input's bit was seen
  std::map<uint64_t, uint32_t> if_writes;
  std::array<uint64_t, INPUTS> last_if_write{};

  bool replay_pending = false;
  uint32_t replay_start = 0;
  uint32_t replay_length = 0;
  std::vector<int> replay_expect;
  uint64_t replay_first = 0;
  uint64_t replay_accept = 0;
  size_t replay_index = 0;
  size_t replay_seen = 0;
};

SnapRequest request(int input, int prn, int noncoh, uint32_t offset, bool fresh = false) {
  SnapRequest r;
  r.input = input;
  r.prn = prn;
  r.noncoh = noncoh;
  r.nco_offset = offset;
  r.fresh = fresh;
  return r;
}

void registers(Snap &s, drn::Results &results) {
  s.reset();
  s.check.expect(s.read(ID) == DRN_ID_VALUE(DRN_REGION_SNAP), "ID");
  s.check.expect(s.read(VERSION) == DRN_VERSION_VALUE, "VERSION");
  s.check.expect(s.read(MAX_AGE) == 30690000u, "MAX_AGE reset value");
  for (uint16_t offset : {STATUS, START_LO, START_HI, NCO, LENGTH, PRN_LO, PRN_HI, CAPTURES, REUSES, ABORTS})
    s.check.expect(s.read(offset) == 0, format("offset 0x%03x not 0 after reset", offset));
  for (uint16_t offset : {ID, STATUS, START_LO, LENGTH, AGE, PRN_HI}) {
    drn::RegResult r = s.regs.write(offset, 1);
    s.check.expect(r.done && r.error, format("write 0x%03x not refused", offset));
  }
  for (uint16_t offset : std::initializer_list<uint16_t>{CTRL, 0x03C, 0x100}) {
    drn::RegResult r = s.regs.read(offset);
    s.check.expect(r.done && r.error, format("read 0x%03x not refused", offset));
  }
  s.write(MAX_AGE, 12345);
  s.check.expect(s.read(MAX_AGE) == 12345, "MAX_AGE write");
  s.write(MAX_AGE, 30690000);
  s.write(CTRL, 1);
  s.finish(results, "registers");
}

// capture of (N + 1) ms + 1,023 samples, replayed from several offsets
void capture_replay(Snap &s, drn::Results &results) {
  s.reset();
  s.bench.step(100);
  Completion c = s.capture(request(1, 7, 1, 0x1234'5678u));
  s.check.expect(c.done && !c.reused, "first capture reused");
  s.check_description();
  s.check.expect(s.read(CAPTURES) == 1, "CAPTURES");
  uint32_t length = SnapModel::capture_length(1);
  struct Span {
    uint32_t start;
    uint32_t length;
  };
  for (Span span : {Span{0, 3000}, Span{1, 64}, Span{63, 2}, Span{64, 64}, Span{100, 20}, Span{5000, 1},
                    Span{20460, 20460 + 1023}, Span{length - 700, 700}, Span{777, 0}, Span{12345, 4000}}) {
    s.replay(span.start, span.length);
  }
  s.check.expect(s.read(STATUS) == (1u | 1u << 4 | 1u << 8), "STATUS after replays");
  s.finish(results, "capture_replay");
}

// reuse only when the description covers the request
void reuse_rules(Snap &s, drn::Results &results) {
  s.reset();
  s.bench.step(50);
  Completion c = s.capture(request(0, 1, 1, 0xabc));
  uint64_t first_start = c.start;
  c = s.capture(request(0, 2, 1, 0xabc));
  s.check.expect(c.reused && c.start == first_start && c.done_cycle == c.accept_cycle + 3,
                 format("same input, offset and N not reused in 3 cycles (%d, %llu cycles)", c.reused,
                        (unsigned long long)(c.done_cycle - c.accept_cycle)));
  c = s.capture(request(0, 3, 0, 0xabc));
  s.check.expect(c.reused, "smaller N not reused");
  s.check_description();
  c = s.capture(request(0, 2, 1, 0xabc));
  s.check.expect(!c.reused, "PRN already served was reused");
  c = s.capture(request(0, 4, 1, 0xabc));
  s.check.expect(c.reused, "fresh capture not reused");
  c = s.capture(request(0, 5, 2, 0xabc));
  s.check.expect(!c.reused, "larger N reused");
  c = s.capture(request(1, 6, 1, 0xabc));
  s.check.expect(!c.reused, "other input reused");
  c = s.capture(request(1, 7, 1, 0xabd));
  s.check.expect(!c.reused, "other NCO word reused");
  c = s.capture(request(1, 8, 0, 0xabd, true));
  s.check.expect(!c.reused, "fresh request reused");
  c = s.capture(request(1, 9, 0, 0xabd));
  s.check.expect(c.reused, "valid reuse refused");

  // age limit, in input samples since the capture's first sample
  uint32_t limit = uint32_t(s.model.age(s.tick_count)) + 25000;
  s.write(MAX_AGE, limit);
  s.model.max_age = limit;
  s.bench.step(10 * 20000);
  c = s.capture(request(1, 10, 0, 0xabd));
  s.check.expect(c.reused, "capture younger than MAX_AGE not reused");
  s.bench.step(10 * 12000);
  c = s.capture(request(1, 11, 0, 0xabd));
  s.check.expect(!c.reused, "capture older than MAX_AGE reused");
  s.write(MAX_AGE, 30690000);
  s.model.max_age = 30690000;
  uint32_t age = s.read(AGE);
  s.check.expect(age <= 1 + s.model.age(s.tick_count) && age + 1 >= s.model.age(s.tick_count),
                 format("AGE %u, about %llu expected", age, (unsigned long long)s.model.age(s.tick_count)));

  // out-of-range N and input are taken as 10 and input 0
  c = s.capture(request(3, 12, 0, 0xabd));
  s.check.expect(!c.reused, "input 3 taken as input 1");
  s.check_description();
  s.replay(100, 2000);
  s.check.expect(s.read(CAPTURES) == s.model.captures && s.read(REUSES) == s.model.reuses,
                 format("CAPTURES or REUSES differ, expected %u %u", s.model.captures, s.model.reuses));
  s.finish(results, "reuse_rules");
}

// abort in each phase, a request in the abort cycle and in the first cycle after it
void abort_cases(Snap &s, drn::Results &results) {
  s.reset();
  s.bench.step(40);
  s.capture(request(2, 1, 0, 5));

  // abort while recording: no cap_done, description cleared
  s.cap_request = request(2, 2, 0, 6);
  s.cap_pending = true;
  s.bench.step(30000);
  s.abort_at = s.bench.cycle + 1;
  s.bench.step(3);
  s.bench.step(2000);
  s.check.expect(!s.completion.done, "cap_done after an abort");
  s.check_description();

  // whole words of the aborted capture were stored, the word being filled was not
  s.replay(0, 1500);

  // a request in the abort cycle is refused, one in the next cycle accepted
  s.cap_request = request(2, 3, 0, 6);
  s.completion = Completion();
  s.abort_at = s.bench.cycle;
  s.cap_pending = true;
  s.bench.step(1);
  s.check.expect(s.cap_pending, "request accepted in the abort cycle");
  s.bench.step(1);
  s.check.expect(!s.cap_pending && s.completion.accept_cycle == s.bench.cycle - 1,
                 "request in the first cycle after an abort not accepted");
  s.bench.wait_for([&s] { return s.completion.done; }, 1'000'000);
  s.check.expect(s.completion.done && !s.completion.reused, "capture after an abort");

  // abort during the decision and during the wait for the tick
  for (int delay : {1, 2, 3}) {
    s.cap_request = request(2, 20 + delay, 0, 6);
    s.cap_pending = true;
    s.bench.wait_for([&s] { return !s.cap_pending; }, 100);
    s.abort_at = s.bench.cycle + delay - 1;
    s.bench.step(200);
    s.check.expect(!s.completion.done, format("cap_done after an abort %d cycles after acceptance", delay));
  }
  s.check_description();

  // abort during a replay
  s.capture(request(0, 30, 0, 1));
  s.replay_start = 0;
  s.replay_length = 5000;
  s.replay_pending = true;
  s.bench.wait_for([&s] { return !s.replay_pending; }, 100);
  s.bench.step(500);
  s.abort_at = s.bench.cycle;
  s.bench.step(1);
  s.bench.top.clk = 0;
  s.bench.top.eval();
  s.check.expect(!s.bench.top.replay_valid, "replay_valid high after the abort cycle");
  s.replay_expect.clear();
  s.bench.step(100);
  s.check_description();
  uint32_t aborts = s.read(ABORTS);
  s.check.expect(aborts == s.aborts, format("ABORTS %u, expected %u", aborts, s.aborts));
  s.write(ABORTS, 0);
  s.check.expect(s.read(ABORTS) == 0, "ABORTS not cleared");
  s.finish(results, "abort_cases");
}

// invalidate rules and requests that meet
void invalidate_and_order(Snap &s, drn::Results &results) {
  s.reset();
  s.bench.step(20);
  s.capture(request(0, 1, 0, 0));
  s.write(CTRL, 1);
  s.model.clear();
  s.check_description();
  Completion c = s.capture(request(0, 2, 0, 0));
  s.check.expect(!c.reused, "reuse after INVALIDATE");

  // INVALIDATE refused while a capture is in progress
  s.cap_request = request(0, 3, 0, 9);
  s.cap_pending = true;
  s.bench.step(200);
  drn::RegResult r = s.regs.write(CTRL, 1);
  s.check.expect(r.done && r.error, "INVALIDATE accepted during a capture");

  // a replay request during the capture waits for it
  s.replay_start = 10;
  s.replay_length = 300;
  s.replay_pending = true;
  s.bench.wait_for([&s] { return s.completion.done; }, 1'000'000);
  s.bench.wait_for([&s] { return !s.replay_pending; }, 100);
  s.check.expect(s.replay_accept >= s.completion.done_cycle, "replay accepted during a capture");
  s.bench.wait_for([&s] { return !s.replay_pending; }, 100);
  s.bench.step(320);

  // both valid in an idle cycle: the capture goes first
  s.cap_request = request(0, 3, 0, 9);
  s.cap_pending = true;
  s.replay_start = 50;
  s.replay_length = 100;
  s.replay_pending = true;
  s.bench.step(2);
  s.check.expect(!s.cap_pending && s.replay_pending, "capture request not preferred over replay");
  s.bench.wait_for([&s] { return s.completion.done; }, 1'000'000);
  s.bench.wait_for([&s] { return !s.replay_pending; }, 100);
  s.check.expect(!s.replay_pending, "replay request still waiting after the capture");
  s.bench.step(120);

  // INVALIDATE accepted during a replay
  s.replay_start = 0;
  s.replay_length = 1000;
  s.replay_pending = true;
  s.bench.wait_for([&s] { return !s.replay_pending; }, 100);
  s.bench.step(20);
  r = s.regs.write(CTRL, 1);
  s.check.expect(r.done && !r.error, "INVALIDATE refused during a replay");
  if (!r.error) s.model.clear();
  s.bench.step(1000);
  s.check_description();
  s.finish(results, "invalidate_and_order");
}

// reset in mid-capture: ready low in the first cycle after, nothing kept
void reset_mid_capture(Snap &s, drn::Results &results) {
  s.reset();
  s.bench.step(30);
  s.capture(request(1, 1, 0, 3));
  s.cap_request = request(1, 2, 0, 4);
  s.cap_pending = true;
  s.bench.step(300000);
  s.bench.assert_reset();
  s.idle();
  s.bench.step(3);
  s.bench.top.rst_n = 1;
  s.bench.top.clk = 0;
  s.bench.top.eval();
  s.check.expect(!s.bench.top.cap_req_ready && !s.bench.top.replay_req_ready,
                 "ready high in the first cycle after reset");
  s.bench.step(1);
  s.cap_pending = false;
  s.completion = Completion();
  s.model = SnapModel(INPUTS);
  s.capture_input = -1;
  s.decision_at = ~0ull;
  s.done_expected = ~0ull;
  s.check_description();
  s.check.expect(s.read(CAPTURES) == 0 && s.read(AGE) == 0, "counters or age kept over reset");
  Completion c = s.capture(request(1, 2, 0, 4));
  s.check.expect(c.done && !c.reused, "capture after reset");
  s.replay(0, 3000);
  s.finish(results, "reset_mid_capture");
}

// the longest capture and a replay across the end of the store
void full_capture(Snap &s, drn::Results &results) {
  s.reset();
  s.bench.step(20);
  Completion c = s.capture(request(2, 63, 12, 0xffffffffu), 8'000'000);
  s.check.expect(c.done && !c.reused, "N = 10 capture");
  s.check_description();
  s.check.expect(s.model.description.length == 226083, "N above 10 not taken as 10");
  s.replay(226083 - 5000, 5000);
  s.replay(229376 - 300, 700);
  s.replay(0, 262143 % 64 + 64);
  s.finish(results, "full_capture");
}

// a shorter capture leaves the lanes after its last sample in the last word as they were
void partial_word_kept(Snap &s, drn::Results &results) {
  s.reset();
  s.bench.step(20);
  Completion c = s.capture(request(0, 1, 1, 0));
  c = s.capture(request(1, 2, 0, 0));
  s.check.expect(c.done && !c.reused, "N = 0 capture after N = 1");
  s.replay(21483 - 100, 400);
  s.finish(results, "partial_word_kept");
}

// IF_WORD writes: another input's write changes nothing, the input's own write ends reuse of a stored capture, of a
// capture in progress and of a request whose decision is not yet made
void if_write_rules(Snap &s, drn::Results &results) {
  s.reset();
  s.bench.step(50);
  Completion c = s.capture(request(1, 1, 1, 0x77));
  s.if_writes[s.bench.cycle + 2] = 1u << 0;
  s.bench.step(5);
  c = s.capture(request(1, 2, 1, 0x77));
  s.check.expect(c.reused, "a write of input 0 ended reuse of input 1");

  s.if_writes[s.bench.cycle + 2] = 1u << 1;
  s.bench.step(5);
  s.check_description();
  c = s.capture(request(1, 3, 1, 0x77));
  s.check.expect(!c.reused, "capture reused after its input's IF_WORD write");

  // a write during the capture leaves it invalid once it completes
  s.cap_request = request(2, 4, 0, 0x77);
  s.cap_pending = true;
  s.completion = Completion();
  s.bench.wait_for([&s] { return s.capture_input >= 0; }, 1000);
  s.if_writes[s.bench.cycle + 20000] = 1u << 2;
  s.check.expect(s.bench.wait_for([&s] { return s.completion.done; }, 2'000'000), "capture got no cap_done");
  s.check.expect(!s.completion.reused, "capture in progress reported as reused");
  s.bench.step(2);
  s.check_description();
  c = s.capture(request(2, 5, 0, 0x77));
  s.check.expect(!c.reused, "capture written over by an IF_WORD write was reused");

  // a write in the cycle of acceptance or in one of the two cycles after it
  for (int offset = 0; offset < 3; offset++) {
    c = s.capture(request(2, 10 + offset, 0, 0x77));
    s.check.expect(c.reused, format("setup for offset %d: valid reuse refused", offset));
    uint64_t accept = s.bench.cycle;
    s.if_writes[accept + offset] = 1u << 2;
    c = s.capture(request(2, 20 + offset, 0, 0x77));
    s.check.expect(c.accept_cycle == accept, format("request accepted at %llu, not at %llu",
                                                    (unsigned long long)c.accept_cycle, (unsigned long long)accept));
    s.check.expect(!c.reused, format("write %d cycles after acceptance: capture reused", offset));
    uint32_t reuses = s.read(REUSES);
    s.check.expect(reuses == s.model.reuses, format("write %d cycles after acceptance: REUSES %u, expected %u", offset,
                                                    reuses, s.model.reuses));
  }
  uint32_t captures = s.read(CAPTURES);
  uint32_t reuses = s.read(REUSES);
  s.check.expect(captures == s.model.captures && reuses == s.model.reuses,
                 format("CAPTURES %u REUSES %u, expected %u %u", captures, reuses, s.model.captures, s.model.reuses));
  s.finish(results, "if_write_rules");
}

// cycle of the last snapshot sample of the capture in progress, found once the one before it is stored
uint64_t last_sample_cycle(Snap &s) {
  uint32_t length = SnapModel::capture_length(s.wanted.noncoh);
  auto pending_last = [&s, length]() -> uint64_t {
    if (s.capture_input < 0 || s.captured + 1 != length) return 0;
    for (const auto &out : s.pending_outputs)
      if (out.input == s.capture_input && out.cycle >= s.bench.cycle) return out.cycle;
    return 0;
  };
  bool ok = s.bench.wait_for([&pending_last] { return pending_last() != 0; }, 2'000'000);
  s.check.expect(ok, "last snapshot sample not scheduled");
  return ok ? pending_last() : s.bench.cycle;
}

// IF_WORD writes at the edges of a capture in progress: while it waits for its first tick, in the tick of its first
// sample, with its last sample and in the two cycles before cap_done, then in the cap_done cycle
void if_write_capture_edges(Snap &s, drn::Results &results) {
  s.reset();
  s.bench.step(40);
  constexpr int INPUT = 2;
  enum Edge { WAITING, FIRST_TICK, LAST_SAMPLE, AFTER_LAST, BEFORE_DONE, DONE };
  for (Edge edge : {WAITING, FIRST_TICK, LAST_SAMPLE, AFTER_LAST, BEFORE_DONE, DONE}) {
    // acceptance two cycles before a tick, so the decision falls on that tick and the wait lasts a whole period
    while (s.next_tick - s.bench.cycle != 2) s.bench.step();
    s.cap_request = request(INPUT, 40 + edge, 0, 0x55);
    s.cap_pending = true;
    s.completion = Completion();
    uint64_t accept = s.bench.cycle;
    if (edge == WAITING) s.if_writes[accept + 6] = 1u << INPUT;
    if (edge == FIRST_TICK) s.if_writes[accept + 12] = 1u << INPUT;
    s.bench.step(1);
    s.check.expect(!s.cap_pending && s.completion.accept_cycle == accept,
                   format("edge %d: request not accepted in its first cycle", edge));
    if (edge >= LAST_SAMPLE) {
      uint64_t last = last_sample_cycle(s);
      s.if_writes[last + uint64_t(edge - LAST_SAMPLE)] = 1u << INPUT;
    }
    s.check.expect(s.bench.wait_for([&s] { return s.completion.done; }, 2'000'000),
                   format("edge %d: no cap_done", edge));
    s.check.expect(!s.completion.reused, format("edge %d: capture reported as reused", edge));
    s.bench.step(4);
    s.check_description();
    s.check.expect(!s.model.description.valid && s.model.prn_map == 0,
                   format("edge %d: the model kept the capture", edge));
  }

  // nothing is left behind, so the next capture is valid and served again
  s.capture(request(INPUT, 50, 0, 0x55));
  Completion c = s.capture(request(INPUT, 51, 0, 0x55));
  s.check.expect(c.reused, "capture after the edge cases not reused");
  uint32_t captures = s.read(CAPTURES);
  uint32_t reuses = s.read(REUSES);
  s.check.expect(captures == s.model.captures && reuses == s.model.reuses,
                 format("CAPTURES %u REUSES %u, expected %u %u", captures, reuses, s.model.captures, s.model.reuses));
  s.finish(results, "if_write_capture_edges");
}

// a write of CAPTURES or REUSES in the cycle of the event it counts leaves 1. The chapter gives no cycle for the
// events, so for every cycle of a window a read shows whether the event has counted yet, and a write seen in the same
// cycle of a like event must leave 1 exactly when that read did not show it
void counter_write_same_cycle(Snap &s, drn::Results &results) {
  s.reset();
  s.bench.step(40);
  s.capture(request(0, 1, 1, 0x99));
  int prn = 2;

  // event starts: a reuse referred to its acceptance, a capture referred to its cap_done
  auto start_reuse = [&s, &prn]() {
    s.cap_request = request(0, prn++, 0, 0x99);
    s.cap_pending = true;
    s.completion = Completion();
    return s.bench.cycle;
  };
  auto start_capture = [&s, &prn]() {
    s.cap_request = request(1, prn++, 0, 0x99, true);
    s.cap_pending = true;
    s.completion = Completion();
    return last_sample_cycle(s) + 3;
  };

  auto probe = [&s](const char *name, uint16_t reg, const std::function<uint64_t()> &start,
                    std::initializer_list<int> offsets) {
    bool before = false;
    bool after = false;
    for (int offset : offsets) {
      std::array<bool, 2> counted{};
      for (int writing = 0; writing < 2; writing++) {
        uint32_t base = s.read(reg);
        uint64_t reference = start();
        uint64_t target = uint64_t(int64_t(reference) + offset);
        s.check.expect(s.bench.cycle <= target, format("%s: cycle %+d passed before the access", name, offset));
        while (s.bench.cycle < target) s.bench.step();
        uint32_t seen = 0;
        if (writing) s.write(reg, 0x5555);
        else seen = s.read(reg);
        s.check.expect(s.bench.wait_for([&s] { return s.completion.done; }, 100), format("%s: no cap_done", name));
        s.bench.step(4);
        uint32_t now = s.read(reg);
        if (!writing) {
          counted[0] = seen != base;
          s.check.expect(now == base + 1, format("%s: %u after one event, expected %u", name, now, base + 1));
          continue;
        }
        uint32_t expect = counted[0] ? 0 : 1;
        s.check.expect(now == expect, format("%s written at cycle %+d reads %u, expected %u", name, offset, now, expect));
      }
      before = before || !counted[0];
      after = after || counted[0];
    }
    s.check.expect(before && after, format("%s: the counting edge lies outside the window", name));
  };

  probe("REUSES", REUSES, start_reuse, {1, 2, 3});
  probe("CAPTURES", CAPTURES, start_capture, {-2, -1, 0});
  s.finish(results, "counter_write_same_cycle");
}

// snapshot samples of the selected input exactly three cycles apart, while the other inputs pulse in every cycle:
// a capture of N = 1, then one of N = 0 over it, each replayed whole
void valid_spacing_three(Snap &s, drn::Results &results) {
  s.reset();
  s.bench.step(30);
  uint64_t cycles = 0;
  for (auto [input, noncoh] : {std::pair<int, int>{1, 1}, std::pair<int, int>{2, 0}}) {
    s.dense_input = input;
    uint64_t begin = s.bench.cycle;
    Completion c = s.capture(request(input, 5 + input, noncoh, 0x3c3c'0000u + uint32_t(input)), 400'000);
    cycles += s.bench.cycle - begin;
    s.check.expect(c.done && !c.reused, format("input %d: dense capture not completed", input));
    s.bench.step(3 * DENSE_EXTRA + 10);
    s.check.expect(s.dense_left == 0, format("input %d: %u dense pulses not sent", input, s.dense_left));
    s.dense_input = -1;
    s.check_description();
    uint32_t length = SnapModel::capture_length(noncoh);
    s.check.expect(s.model.description.length == length, format("input %d: LENGTH, expected %u", input, length));
    s.replay(0, length);
    // the lanes after the last sample of the shorter capture keep the first one
    if (noncoh == 0) s.replay(length - 100, 200);
  }
  std::printf("  valid_spacing_three: two captures in %llu cycles\n", (unsigned long long)cycles);
  s.check.expect(s.read(CAPTURES) == 2, "CAPTURES after two dense captures");
  s.finish(results, "valid_spacing_three");
}

// CTRL.INVALIDATE answered around the cycle A in which a request that could be reused is accepted. Answered in A or
// before, it clears the description first and the request is served by a new capture. Answered in A + 2 it meets the
// reuse decision and is refused, so the request is reused. Answered in A + 1 it is seen in A, and the page does not
// say whether that write meets the acceptance or the decision, so either pair of outcomes passes. Captures run at the
// closest sample spacing to keep the test short
void invalidate_at_accept(Snap &s, drn::Results &results) {
  constexpr int INPUT = 1;
  s.reset();
  s.bench.step(30);
  s.dense_input = INPUT;
  s.capture(request(INPUT, 1, 0, 0x77), 400'000);
  s.bench.step(3 * DENSE_EXTRA + 10);
  int prn = 2;
  for (int k : {-1, 0, 1, 2}) {
    s.check.expect(s.model.description.valid, format("INVALIDATE %+d: no valid description before the request", k));
    uint64_t accept = s.bench.cycle + 4;
    s.cap_request = request(INPUT, prn++, 0, 0x77);
    s.cap_pending = true;
    s.cap_from = accept;
    s.completion = Completion();
    s.bench.step(uint64_t(int64_t(accept) + k - 1) - s.bench.cycle);
    drn::RegResult r = s.regs.write(CTRL, 1);
    s.check.expect(r.done && r.cycles == 1, format("INVALIDATE %+d: not answered in one cycle", k));
    if (!r.error) s.model.clear();
    bool refused = k == 2 || (k == 1 && r.error);
    s.check.expect(r.error == refused, format("INVALIDATE %+d: error %d, expected %d", k, r.error, refused));
    s.check.expect(s.bench.wait_for([&s] { return s.completion.done; }, 400'000),
                   format("INVALIDATE %+d: no cap_done", k));
    s.check.expect(s.completion.accept_cycle == accept, format("INVALIDATE %+d: request not accepted in its cycle", k));
    s.check.expect(s.completion.reused == refused, format("INVALIDATE %+d: reused %d, expected %d", k,
                                                          s.completion.reused, refused));
    s.bench.step(3 * DENSE_EXTRA + 10);
    s.cap_from = 0;
    s.check_description();
  }
  s.dense_input = -1;
  s.check.expect(s.read(CAPTURES) == s.model.captures && s.read(REUSES) == s.model.reuses,
                 format("CAPTURES or REUSES differ, expected %u %u", s.model.captures, s.model.reuses));
  s.finish(results, "invalidate_at_accept");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Snap snap;
  snap.bench.arm_watchdog(80'000'000);
  try {
    registers(snap, results);
    capture_replay(snap, results);
    reuse_rules(snap, results);
    abort_cases(snap, results);
    invalidate_and_order(snap, results);
    reset_mid_capture(snap, results);
    full_capture(snap, results);
    partial_word_kept(snap, results);
    if_write_rules(snap, results);
    if_write_capture_edges(snap, results);
    counter_write_same_cycle(snap, results);
    valid_spacing_three(snap, results);
    invalidate_at_accept(snap, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  snap.bench.top.final();
  return 0;
}
