#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vdrn_msg.h"
#include "drn_bench.h"
#include "drn_frame.h"
#include "drn_msg_model.h"
#include "drn_pack.h"
#include "drn_regbus.h"
#include "drn_regs.h"
#include "verilated.h"

namespace {

using Top = Vdrn_msg;
using drn::Bits;
using drn::format;

constexpr int CHANNELS = 80;
constexpr uint64_t DECISION_DELAY = 10;

constexpr uint16_t UNMAPPED_OFFSET = 0x02C;

Bits frame_record(const drn::DecodedFrame &frame) {
  const auto &layout = drn::frame_layout();
  Bits record = layout.make();
  layout.put(record, "channel", frame.channel);
  layout.put(record, "gen", frame.gen);
  layout.put(record, "seq", frame.seq);
  layout.put(record, "polarity", frame.polarity);
  layout.put(record, "status", frame.status);
  layout.put(record, "rx_count", frame.rx_count);
  layout.put(record, "iterations", frame.iterations);
  layout.put(record, "converged", frame.converged);
  int lsb = layout.lsb("bits");
  for (int i = 0; i < drn::MESSAGE_BITS; i++) record.set(lsb + 485 - i, frame.bits[i]);
  return record;
}

Bits entry_record(const drn::MsgEntry &entry) {
  const auto &layout = drn::msg_entry_layout();
  Bits record = layout.make();
  layout.put(record, "marker", DRN_MSG_MARKER);
  layout.put(record, "channel", entry.channel);
  layout.put(record, "gen", entry.gen);
  layout.put(record, "prn", entry.prn);
  layout.put(record, "msg_type", entry.type);
  layout.put(record, "sow", entry.sow);
  layout.put(record, "status", entry.status);
  layout.put(record, "iterations", entry.iterations);
  layout.put(record, "flags", entry.flags);
  layout.put(record, "seq", entry.seq);
  layout.put(record, "rx_count", entry.rx_count);
  int lsb = layout.lsb("payload");
  for (int i = 0; i < drn::MESSAGE_BITS; i++) record.set(lsb + 511 - i, entry.bits[i]);
  return record;
}

std::string describe_difference(const Bits &seen, const Bits &expect) {
  const auto &layout = drn::msg_entry_layout();
  for (const char *field : {"marker", "channel", "gen", "prn", "msg_type", "sow", "status", "iterations", "flags", "seq",
                            "rx_count", "reserved", "payload"}) {
    int lsb = layout.lsb(field);
    int width = layout.width(field);
    for (int b = 0; b < width; b++)
      if (seen.bit(lsb + b) != expect.bit(lsb + b)) return format("entry field %s differs at bit %d", field, b);
  }
  return "";
}

class Msg : public drn::Agent {
 public:
  Msg() : regs(bench), model(CHANNELS) {
    bench.add(*this);
    idle();
  }

  void idle() {
    auto &top = bench.top;
    top.init_valid = 0;
    top.frame_valid = 0;
    top.entry_ready = 1;
  }

  struct Start {
    uint64_t cycle;
    int channel;
    int gen;
    int prn;
  };

  void drive() override {
    auto &top = bench.top;
    top.entry_ready = entry_ready_percent >= 100 || int(rng() % 100) < entry_ready_percent;
    top.init_valid = 0;
    starting_ = !starts.empty() && starts.front().cycle <= bench.cycle;
    if (starting_) {
      Bits init = drn::chan_init_layout().make();
      drn::chan_init_layout().put(init, "channel", starts.front().channel);
      drn::chan_init_layout().put(init, "gen", starts.front().gen);
      drn::chan_init_layout().put(init, "prn", starts.front().prn);
      drn::to_port(top.init, init);
      top.init_valid = 1;
    }
    offering_ = !frames.empty() && bench.cycle >= next_offer_;
    top.frame_valid = offering_;
    if (offering_) drn::to_port(top.frame, frame_record(frames.front()));
  }

  void sample() override {
    auto &top = bench.top;
    if (!top.rst_n) return;

    while (!mask_changes.empty() && mask_changes.begin()->first <= bench.cycle) {
      model.type_mask = mask_changes.begin()->second;
      mask_changes.erase(mask_changes.begin());
    }

    // decisions due now go before a start of the same cycle
    while (!decisions_.empty() && decisions_.front().first <= bench.cycle) {
      auto decision = model.decide(decisions_.front().second);
      expected_results_.push_back({decisions_.front().second.channel, decisions_.front().second.gen, decision.pass,
                                   decision.drop_event, bench.cycle + 1});
      if (decision.outcome == drn::MsgOutcome::Released) expected_entries_.push_back(entry_record(decision.entry));
      outcomes.push_back(decision.outcome);
      decisions_.pop_front();
    }
    if (starting_) {
      model.start(starts.front().channel, starts.front().gen, starts.front().prn);
      starts.pop_front();
    }

    if (offering_ && top.frame_ready) {
      last_accept = bench.cycle;
      decisions_.push_back({bench.cycle + DECISION_DELAY, frames.front()});
      frames.pop_front();
      next_offer_ = bench.cycle + 1 + gap;
    }

    if (top.result_valid) {
      const auto &layout = drn::frame_result_layout();
      Bits result = drn::from_port(top.result, layout.width());
      if (expected_results_.empty()) {
        check.fail("result the model does not expect");
      } else {
        const auto &expect = expected_results_.front();
        check.expect(int(layout.get(result, "channel")) == expect.channel && int(layout.get(result, "gen")) == expect.gen &&
                         bool(layout.get(result, "pass")) == expect.pass,
                     format("result ch %d pass %d, model ch %d pass %d", int(layout.get(result, "channel")),
                            int(layout.get(result, "pass")), expect.channel, expect.pass));
        if (exact_timing)
          check.expect(bench.cycle == expect.cycle, format("result %lld cycles late", (long long)(bench.cycle - expect.cycle)));
        check.expect(bool(top.evt_drop) == expect.drop, "evt_drop differs from the model");
        expected_results_.pop_front();
        results_seen++;
      }
    } else if (top.evt_drop) {
      check.fail("evt_drop without a result");
    }

    if (top.entry_valid && top.entry_ready) {
      Bits entry = drn::from_port(top.entry, drn::msg_entry_layout().width());
      if (expected_entries_.empty()) {
        check.fail("entry the model does not expect");
      } else {
        std::string difference = describe_difference(entry, expected_entries_.front());
        if (!difference.empty()) check.fail(difference);
        expected_entries_.pop_front();
        entries_seen++;
      }
    }
  }

  void reset() override {
    frames.clear();
    starts.clear();
    mask_changes.clear();
    decisions_.clear();
    expected_results_.clear();
    expected_entries_.clear();
  }

  void begin() {
    idle();
    bench.reset(6);
    bench.step(2);
    model = drn::MsgModel(CHANNELS);
    check = drn::Checker();
    outcomes.clear();
    entries_seen = 0;
    results_seen = 0;
    entry_ready_percent = 100;
    exact_timing = true;
    gap = 0;
    bench.new_errors();
  }

  void start_channel(int channel, int gen, int prn, uint64_t delay = 1) {
    starts.push_back({bench.cycle + delay, channel, gen, prn});
  }

  drn::DecodedFrame frame(int channel, int gen, uint16_t seq, int type, uint32_t sow) {
    drn::DecodedFrame out;
    auto message = drn::make_message(type, sow, rng);
    out.channel = channel;
    out.gen = gen;
    out.seq = seq;
    out.polarity = rng() & 1;
    out.status = rng() & 0xfff;
    out.rx_count = (uint64_t(rng()) << 20) | rng();
    out.iterations = 1 + rng() % 32;
    out.bits = message.bits;
    return out;
  }

  void run_out() {
    for (int n = 0; n < 2000 && (!frames.empty() || !starts.empty() || !decisions_.empty() ||
                                 !expected_results_.empty() || !expected_entries_.empty());
         n++)
      bench.step(16);
    bench.step(20);
    check.expect(expected_results_.empty(), format("%zu results never came", expected_results_.size()));
    check.expect(expected_entries_.empty(), format("%zu entries never came", expected_entries_.size()));
  }

  uint32_t reg(uint16_t offset) {
    auto result = regs.read(offset);
    if (!result.done || result.error) check.fail(format("register %03x not readable", offset));
    return result.data;
  }

  void compare_counters() {
    struct Row {
      const char *name;
      uint16_t offset;
      uint32_t expect;
    };
    for (const Row &row : {Row{"RELEASE_COUNT", DRN_MSG_RELEASE_COUNT, model.counters.release},
                           Row{"DROP_STALE_COUNT", DRN_MSG_DROP_STALE_COUNT, model.counters.stale},
                           Row{"DROP_NOCONV_COUNT", DRN_MSG_DROP_NOCONV_COUNT, model.counters.noconv},
                           Row{"DROP_CRC_COUNT", DRN_MSG_DROP_CRC_COUNT, model.counters.crc},
                           Row{"DROP_SOW_COUNT", DRN_MSG_DROP_SOW_COUNT, model.counters.sow},
                           Row{"DROP_MASKED_COUNT", DRN_MSG_DROP_MASKED_COUNT, model.counters.masked},
                           Row{"SOW_JUMP_COUNT", DRN_MSG_SOW_JUMP_COUNT, model.counters.sow_jump}}) {
      uint32_t seen = reg(row.offset);
      check.expect(seen == row.expect, format("%s %u, model %u", row.name, seen, row.expect));
    }
  }

  void set_mask(uint64_t mask) {
    regs.write(DRN_MSG_TYPE_MASK_LO, uint32_t(mask));
    regs.write(DRN_MSG_TYPE_MASK_HI, uint32_t(mask >> 32));
    model.type_mask = mask;
  }

  void finish(drn::Results &results, const std::string &name) {
    check.expect(bench.new_errors() == 0, "assertion failed in the design");
    results.check(name, check.ok(), check.why());
  }

  drn::Bench<Top> bench;
  drn::RegBus<Top> regs;
  drn::MsgModel model;
  drn::Checker check;
  std::mt19937 rng{31};
  std::deque<drn::DecodedFrame> frames;
  std::deque<Start> starts;
  std::vector<drn::MsgOutcome> outcomes;
  int entry_ready_percent = 100;
  bool exact_timing = true;
  uint64_t gap = 0;
  int entries_seen = 0;
  int results_seen = 0;
  uint64_t last_accept = 0;
  std::map<uint64_t, uint64_t> mask_changes;

 private:
  struct ExpectedResult {
    int channel;
    int gen;
    bool pass;
    bool drop;
    uint64_t cycle;
  };
  bool starting_ = false;
  bool offering_ = false;
  uint64_t next_offer_ = 0;
  std::deque<std::pair<uint64_t, drn::DecodedFrame>> decisions_;
  std::deque<ExpectedResult> expected_results_;
  std::deque<Bits> expected_entries_;
};

void crc_pass_fail(Msg &m, drn::Results &results) {
  m.begin();
  m.start_channel(3, 7, 19);
  m.bench.step(4);
  for (int n = 0; n < 24; n++) {
    auto frame = m.frame(3, 7, uint16_t(100 + n), 10 + n % 5, 5000 + n);
    if (n % 3 == 1) frame.bits[m.rng() % drn::MESSAGE_BITS] ^= 1;
    if (n % 6 == 2) frame.bits[462 + m.rng() % 24] ^= 1;
    m.frames.push_back(frame);
  }
  m.run_out();
  m.compare_counters();
  m.check.expect(m.model.counters.crc >= 8 && m.model.counters.release >= 8, "too few passes or failures");
  m.finish(results, "crc_pass_fail");
}

// PPP-B2b: type 4, five type 63 fill frames masked, type 4 again
void ppp_masked_fill(Msg &m, drn::Results &results) {
  m.begin();
  m.set_mask(~(1ull << 63));
  m.start_channel(12, 1, 60);
  m.bench.step(4);
  int types[] = {4, 63, 63, 63, 63, 63, 4};
  for (int n = 0; n < 7; n++) m.frames.push_back(m.frame(12, 1, uint16_t(9 + n), types[n], 345600 + n));
  m.run_out();
  m.compare_counters();
  m.check.expect(m.model.counters.masked == 5 && m.model.counters.release == 2 && m.model.counters.sow_jump == 0,
                 "model outcome of the PPP sequence differs");
  m.finish(results, "ppp_masked_fill");
}

// week end and out-of-range SOW, with a CRC failure in between
void sow_week_end(Msg &m, drn::Results &results) {
  m.begin();
  m.start_channel(44, 200, 33);
  m.bench.step(4);
  uint32_t sows[] = {604797, 604798, 604799, 0, 1, 604800, 3, 4, 5};
  for (int n = 0; n < 9; n++) {
    auto frame = m.frame(44, 200, uint16_t(65534 + n), 30, sows[n]);
    if (n == 7) frame.bits[100] ^= 1;
    m.frames.push_back(frame);
  }
  m.run_out();
  m.compare_counters();
  m.check.expect(m.model.counters.sow == 1 && m.model.counters.crc == 1 && m.model.counters.sow_jump == 0,
                 "model outcome of the week end differs");
  m.finish(results, "sow_week_end");
}

// jumps are flagged, not dropped, and a start forgets the reference
void sow_jump_and_start(Msg &m, drn::Results &results) {
  m.begin();
  m.set_mask(~(1ull << 34));
  m.start_channel(5, 1, 2);
  m.bench.step(4);
  m.frames.push_back(m.frame(5, 1, 10, 10, 1000));
  m.frames.push_back(m.frame(5, 1, 11, 10, 1003));
  m.frames.push_back(m.frame(5, 1, 12, 34, 1009));
  m.frames.push_back(m.frame(5, 1, 13, 10, 1010));
  m.run_out();
  m.start_channel(5, 2, 2);
  m.bench.step(4);
  m.frames.push_back(m.frame(5, 2, 14, 10, 77));
  m.frames.push_back(m.frame(5, 1, 15, 10, 78));
  auto noconv = m.frame(5, 2, 16, 10, 79);
  noconv.converged = false;
  m.frames.push_back(noconv);
  m.frames.push_back(m.frame(9, 1, 16, 10, 79));
  m.run_out();
  m.compare_counters();
  m.check.expect(m.model.counters.sow_jump == 2 && m.model.counters.stale == 2 && m.model.counters.noconv == 1,
                 "model outcome of the jump sequence differs");
  m.finish(results, "sow_jump_and_start");
}

// a start while a frame is checked, in its decision cycle and after it
void start_during_check(Msg &m, drn::Results &results) {
  m.begin();
  m.start_channel(20, 1, 5);
  m.bench.step(4);
  int gen = 1;
  for (uint64_t offset : {uint64_t(5), DECISION_DELAY, DECISION_DELAY + 1}) {
    m.frames.push_back(m.frame(20, gen, uint16_t(offset), 10, uint32_t(offset)));
    m.start_channel(20, gen + 1, 5, offset);
    gen++;
    m.run_out();
  }
  m.compare_counters();
  m.check.expect(m.model.counters.stale == 1 && m.model.counters.release == 2, "model outcome differs");
  m.finish(results, "start_during_check");
}

void random_traffic(Msg &m, drn::Results &results) {
  m.begin();
  m.entry_ready_percent = 40;
  m.exact_timing = false;
  m.set_mask(0xFFFF'FFFF'FFFF'FFF0ull);
  int gens[CHANNELS] = {};
  for (int channel = 0; channel < CHANNELS; channel += 7) {
    gens[channel] = 1;
    m.start_channel(channel, 1, channel % 63 + 1, 1 + channel);
  }
  m.bench.step(100);
  uint16_t seq[CHANNELS] = {};
  uint32_t sow[CHANNELS] = {};
  for (int n = 0; n < 300; n++) {
    int channel = 7 * int(m.rng() % 12);
    seq[channel] += 1 + (m.rng() % 4 == 0);
    sow[channel] = (sow[channel] + 1 + (m.rng() % 20 == 0)) % 604800;
    auto frame = m.frame(channel, gens[channel] + (m.rng() % 25 == 0), seq[channel], int(m.rng() % 64), sow[channel]);
    if (m.rng() % 8 == 0) frame.bits[m.rng() % 486] ^= 1;
    if (m.rng() % 16 == 0) frame.converged = false;
    m.frames.push_back(frame);
  }
  m.run_out();
  m.compare_counters();
  m.check.expect(m.entries_seen > 100, format("only %d entries released", m.entries_seen));
  m.finish(results, "random_traffic");
}

void registers(Msg &m, drn::Results &results) {
  m.begin();
  m.check.expect(m.reg(DRN_ID) == DRN_ID_VALUE(DRN_REGION_MSG) && m.reg(DRN_VERSION) == DRN_VERSION_VALUE, "ID or VERSION");
  m.check.expect(m.reg(DRN_MSG_TYPE_MASK_LO) == 0xffffffff && m.reg(DRN_MSG_TYPE_MASK_HI) == 0xffffffff, "mask reset value");
  auto id = m.regs.write(DRN_ID, 5);
  m.check.expect(id.done && id.error, "write to ID not refused");
  auto unmapped = m.regs.read(UNMAPPED_OFFSET);
  m.check.expect(unmapped.done && unmapped.error, "unmapped offset 0x02C answered without error");
  auto timing = m.regs.read(DRN_MSG_RELEASE_COUNT);
  m.check.expect(timing.done && timing.cycles == 1, format("register answered after %d cycles", timing.cycles));
  m.start_channel(1, 1, 1);
  m.bench.step(4);
  m.frames.push_back(m.frame(1, 1, 0, 1, 1));
  m.run_out();
  m.check.expect(m.reg(DRN_MSG_RELEASE_COUNT) == 1, "RELEASE_COUNT not 1");
  m.regs.write(DRN_MSG_RELEASE_COUNT, 0);
  m.check.expect(m.reg(DRN_MSG_RELEASE_COUNT) == 0, "RELEASE_COUNT not cleared by a write");
  m.finish(results, "registers");
}

void reset_mid_traffic(Msg &m, drn::Results &results) {
  m.begin();
  m.start_channel(8, 3, 4);
  m.bench.step(4);
  for (int n = 0; n < 6; n++) m.frames.push_back(m.frame(8, 3, uint16_t(n), 10, 100 + n));
  m.bench.step(25);
  m.bench.assert_reset();
  m.bench.step(3);
  auto &top = m.bench.top;
  top.eval();
  m.check.expect(!top.frame_ready && !top.entry_valid && !top.result_valid,
                 format("active in reset: frame_ready %d entry_valid %d result_valid %d", top.frame_ready,
                        top.entry_valid, top.result_valid));
  top.rst_n = 1;
  auto first = m.regs.read(DRN_ID);
  m.check.expect(first.done && !first.error && first.data == DRN_ID_VALUE(DRN_REGION_MSG), "first-cycle register read failed");
  m.check.expect(m.reg(DRN_MSG_RELEASE_COUNT) == 0 && m.reg(DRN_MSG_TYPE_MASK_HI) == 0xffffffff, "counters or mask survived reset");
  m.model = drn::MsgModel(CHANNELS);

  // the channel is not started after reset, so its frames are stale
  m.frames.push_back(m.frame(8, 3, 7, 10, 107));
  m.run_out();
  m.start_channel(8, 4, 4);
  m.bench.step(4);
  m.frames.push_back(m.frame(8, 4, 8, 10, 108));
  m.run_out();
  m.compare_counters();
  m.check.expect(m.model.counters.stale == 1 && m.model.counters.release == 1, "model outcome after reset differs");
  m.finish(results, "reset_mid_traffic");
}

// frames with more than one fault take the first outcome of the decision order, and a masked frame still becomes
// the reference
void decision_order(Msg &m, drn::Results &results) {
  m.begin();
  m.set_mask(~(1ull << 41));
  m.start_channel(50, 3, 17);
  m.bench.step(4);
  auto frame = [&m](int gen, uint16_t seq, int type, uint32_t sow, bool converged, bool crc) {
    auto f = m.frame(50, gen, seq, type, sow);
    f.converged = converged;
    if (!crc) f.bits[200] ^= 1;
    return f;
  };
  m.frames.push_back(frame(3, 1, 10, 1000, true, true));
  m.frames.push_back(frame(2, 2, 10, 1001, false, false));
  m.frames.push_back(frame(2, 3, 10, 1002, true, true));
  m.frames.push_back(frame(3, 4, 10, 1003, false, false));
  m.frames.push_back(frame(3, 5, 10, 1004, false, true));
  m.frames.push_back(frame(3, 6, 10, 604800, true, false));
  m.frames.push_back(frame(3, 7, 41, 604801, true, true));
  m.frames.push_back(frame(3, 8, 10, 1048575, true, true));
  m.frames.push_back(frame(3, 9, 41, 5000, true, true));
  m.frames.push_back(frame(3, 10, 10, 5001, true, true));
  auto parity = m.frame(50, 3, 11, 10, 5002);
  parity.bits[470] ^= 1;
  m.frames.push_back(parity);
  m.frames.push_back(m.frame(51, 0, 12, 10, 5003));
  m.run_out();
  m.compare_counters();
  using drn::MsgOutcome;
  const std::vector<MsgOutcome> expected = {
      MsgOutcome::Released, MsgOutcome::Stale,    MsgOutcome::Stale,    MsgOutcome::NoConvergence,
      MsgOutcome::NoConvergence, MsgOutcome::CrcFail, MsgOutcome::SowRange, MsgOutcome::SowRange,
      MsgOutcome::Masked,   MsgOutcome::Released, MsgOutcome::CrcFail,  MsgOutcome::Stale};
  m.check.expect(m.outcomes == expected, "model outcomes differ from the decision order of the chapter");
  m.check.expect(m.model.counters.sow_jump == 1, format("%u jumps, 1 expected (the masked frame)",
                                                         m.model.counters.sow_jump));
  m.finish(results, "decision_order");
}

// a mask write answered one cycle before, in and one cycle after the decision cycle of a frame of the type it
// disables: the frame is masked in the first two cases and released in the third
void mask_write_timing(Msg &m, drn::Results &results, int type = 20, const char *name = "mask_write_timing") {
  m.begin();
  m.start_channel(60, 1, 9);
  m.bench.step(4);
  uint16_t seq = 0;
  const uint64_t all = ~0ull;
  const uint64_t without = ~(1ull << type);
  const uint16_t offset = type < 32 ? DRN_MSG_TYPE_MASK_LO : DRN_MSG_TYPE_MASK_HI;
  const uint32_t word = uint32_t(type < 32 ? without : without >> 32);
  for (int shift : {-1, 0, 1}) {
    m.frames.push_back(m.frame(60, 1, seq, type, 100u + seq));
    seq++;
    m.bench.step(1);
    uint64_t decision = m.last_accept + DECISION_DELAY;
    uint64_t answer = uint64_t(int64_t(decision) + shift);
    m.bench.step(answer - 1 - m.bench.cycle);
    m.mask_changes[answer] = without;
    m.regs.write(offset, word);
    m.check.expect(m.bench.cycle - 1 == answer, "mask write not answered at the planned cycle");
    m.run_out();
    m.check.expect(m.outcomes.back() == (shift <= 0 ? drn::MsgOutcome::Masked : drn::MsgOutcome::Released),
                   format("mask written %+d cycles from the decision: model outcome %d", shift,
                          int(m.outcomes.back())));
    m.set_mask(all);
  }
  m.compare_counters();
  m.check.expect(m.model.counters.masked == 2 && m.model.counters.release == 1, "model counts differ");
  m.finish(results, name);
}

// a start in the decision cycle of a frame that is released leaves the reference invalid, so the next frame of the
// new generation is not flagged whatever its SOW
void start_meets_release(Msg &m, drn::Results &results) {
  m.begin();
  m.start_channel(30, 1, 4);
  m.bench.step(4);
  m.frames.push_back(m.frame(30, 1, 5, 10, 100));
  m.run_out();
  m.frames.push_back(m.frame(30, 1, 6, 10, 101));
  m.start_channel(30, 2, 4, DECISION_DELAY);
  m.run_out();
  m.frames.push_back(m.frame(30, 2, 7, 10, 5000));
  m.frames.push_back(m.frame(30, 2, 8, 10, 5001));
  m.frames.push_back(m.frame(30, 2, 9, 10, 7));
  m.run_out();
  m.compare_counters();
  m.check.expect(m.model.counters.release == 5 && m.model.counters.sow_jump == 1,
                 format("model released %u with %u jumps, 5 and 1 expected", m.model.counters.release,
                        m.model.counters.sow_jump));
  m.finish(results, "start_meets_release");
}

// a counter write that meets the counter's own increment leaves 0. For every request cycle of a window around the
// decision, a read shows whether the increment has landed, and a write one cycle earlier must leave 1 exactly when
// that read does not show it
void counter_clear_meets_count(Msg &m, drn::Results &results) {
  m.begin();
  m.set_mask(~(1ull << 40));
  for (int channel = 70; channel < 77; channel++) m.start_channel(channel, 1, channel - 60);
  m.bench.step(10);
  struct Counter {
    const char *name;
    uint16_t offset;
    int channel;
  };
  const Counter counters[] = {
      {"RELEASE_COUNT", DRN_MSG_RELEASE_COUNT, 70},  {"DROP_STALE_COUNT", DRN_MSG_DROP_STALE_COUNT, 71},
      {"DROP_NOCONV_COUNT", DRN_MSG_DROP_NOCONV_COUNT, 72}, {"DROP_CRC_COUNT", DRN_MSG_DROP_CRC_COUNT, 73},
      {"DROP_SOW_COUNT", DRN_MSG_DROP_SOW_COUNT, 74},  {"DROP_MASKED_COUNT", DRN_MSG_DROP_MASKED_COUNT, 75},
      {"SOW_JUMP_COUNT", DRN_MSG_SOW_JUMP_COUNT, 76}};
  uint16_t seq = 0;
  uint32_t sow = 0;
  auto event = [&m, &seq, &sow](int channel) {
    seq++;
    sow += channel == 76 ? 1000 : 1;
    auto f = m.frame(channel, 1, seq, channel == 75 ? 40 : 10, channel == 74 ? 604800 + seq : sow);
    if (channel == 71) f.gen = 2;
    if (channel == 72) f.converged = false;
    if (channel == 73) f.bits[300] ^= 1;
    return f;
  };
  // the first frame of the jump channel sets its reference
  m.frames.push_back(event(76));
  m.run_out();
  const int first = 7;
  const int last = 13;
  for (const Counter &counter : counters) {
    // reads at request cycles first to last after acceptance
    std::map<int, bool> counted;
    for (int k = first; k <= last; k++) {
      uint32_t base = m.reg(counter.offset);
      m.frames.push_back(event(counter.channel));
      m.bench.step(1);
      m.bench.step(m.last_accept + uint64_t(k) - m.bench.cycle);
      uint32_t seen = m.reg(counter.offset);
      m.run_out();
      uint32_t now = m.reg(counter.offset);
      m.check.expect(now == base + 1, format("%s: %u after one event from %u", counter.name, now, base));
      counted[k] = seen != base;
    }
    bool zero = false;
    bool one = false;
    for (int k = first; k < last; k++) {
      m.frames.push_back(event(counter.channel));
      m.bench.step(1);
      m.bench.step(m.last_accept + uint64_t(k) - m.bench.cycle);
      m.regs.write(counter.offset, 0x1234);
      m.run_out();
      uint32_t after = m.reg(counter.offset);
      uint32_t expect = counted[k + 1] ? 0 : 1;
      (expect ? one : zero) = true;
      m.check.expect(after == expect, format("%s written %d cycles after acceptance reads %u, expected %u",
                                             counter.name, k, after, expect));
      if (after) m.regs.write(counter.offset, 0);
    }
    m.check.expect(zero && one, format("%s: the increment lies outside the window", counter.name));
  }
  m.finish(results, "counter_clear_meets_count");
}

// every access is answered in the cycle after the request, refused ones included
void answer_times(Msg &m, drn::Results &results) {
  m.begin();
  struct Access {
    const char *what;
    bool write;
    uint16_t offset;
    bool error;
  };
  const Access accesses[] = {{"ID read", false, DRN_ID, false},
                             {"ID write", true, DRN_ID, true},
                             {"TYPE_MASK_HI write", true, DRN_MSG_TYPE_MASK_HI, false},
                             {"TYPE_MASK_LO read", false, DRN_MSG_TYPE_MASK_LO, false},
                             {"SOW_JUMP_COUNT write", true, DRN_MSG_SOW_JUMP_COUNT, false},
                             {"unmapped read", false, UNMAPPED_OFFSET, true}};
  for (const Access &access : accesses) {
    auto result = access.write ? m.regs.write(access.offset, 0xFFFFFFFF) : m.regs.read(access.offset);
    m.check.expect(result.done && result.error == access.error && result.cycles == 1,
                   format("%s answered after %d cycles with error %d, 1 cycle and error %d expected", access.what,
                          result.cycles, result.error, access.error));
  }
  m.finish(results, "answer_times");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Msg msg;
  msg.bench.arm_watchdog(20'000'000);
  try {
    crc_pass_fail(msg, results);
    ppp_masked_fill(msg, results);
    sow_week_end(msg, results);
    sow_jump_and_start(msg, results);
    start_during_check(msg, results);
    random_traffic(msg, results);
    registers(msg, results);
    reset_mid_traffic(msg, results);
    decision_order(msg, results);
    mask_write_timing(msg, results);
    mask_write_timing(msg, results, 52, "mask_hi_write_timing");
    start_meets_release(msg, results);
    counter_clear_meets_count(msg, results);
    answer_times(msg, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  msg.bench.top.final();
  return 0;
}
