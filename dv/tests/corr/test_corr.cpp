#include <cmath>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>

#include "Vdrn_tb_corr.h"
#include "chan_records.h"
#include "drn_bench.h"
#include "drn_code.h"
#include "drn_corr_model.h"
#include "drn_dump_gen.h"
#include "drn_regbus.h"
#include "drn_regs.h"
#include "drn_signal.h"

using namespace drn;

namespace {

constexpr int CHANNELS = 20;
constexpr int INPUTS = 3;
constexpr uint32_t CODE_NOMINAL = 715827883;

using Top = Vdrn_tb_corr;

struct Tick {
  uint64_t cycle = 0;
  uint64_t count = 0;
  std::vector<CorrSample> samples;
  bool measure = false;
  int64_t offset = 0;
};

struct Written {
  uint64_t cycle = 0;
  MboxWord word;
  bool applied = false;
  uint64_t read_cycle = 0;
};

struct SeenAck {
  uint64_t cycle = 0;
  MboxAck ack;
};

// slot state in the model just before a mailbox entry is applied
struct Prior {
  int channel = 0;
  int op = 0;
  int state = 0;
  bool adv = false;
  int filled = 0;
};

class Harness {
 public:
  explicit Harness(uint32_t seed) : model(CHANNELS, INPUTS), regs(bench), rng(seed) {
    bench.before_edge = [this] { drive(); };
    bench.at_edge = [this] { sample(); };
  }

  void restart() {
    ticking = false;
    hold_meas = false;
    hold_dumps = false;
    offer_in_reset = false;
    tick_period = 10;
    source = nullptr;
    bench.step(12);
    bench.assert_reset();
    idle_inputs();
    bench.step(4);
    bench.top.rst_n = 1;
    bench.step(2);
    clear();
  }

  void clear() {
    model.reset();
    count = 0;
    ticking = true;
    tick_phase = 0;
    pending_ticks.clear();
    to_send.clear();
    written.clear();
    acks.clear();
    rtl_dumps.clear();
    rtl_meas.clear();
    dump_cycles.clear();
    meas_cycles.clear();
    dropped_channels = 0;
    epoch_at.clear();
    for (auto &changes : sense_changes) changes.clear();
    sense_toggles.clear();
    tick_cycle_of.clear();
    tick_at.clear();
    sample_at.clear();
    priors.clear();
    meas_holds.clear();
  }

  void idle_inputs() {
    to_port(bench.top.tick, tick_layout().make());
    to_port(bench.top.epoch, epoch_layout().make());
    to_port(bench.top.mbox, mbox_layout().make());
    bench.top.samples = 0;
    bench.top.mbox_valid = 0;
    bench.top.dump_ready = 1;
    bench.top.meas_ready = 1;
    bench.top.carrier_sense = 0;
  }

  void drive() {
    auto &top = bench.top;
    while (!timed_sends.empty() && timed_sends.begin()->first <= bench.cycle) {
      to_send.push_back(timed_sends.begin()->second);
      timed_sends.erase(timed_sends.begin());
    }
    Bits tick = tick_layout().make();
    if (ticking && top.rst_n && tick_phase == 0) {
      Tick record;
      record.count = count;
      uint32_t packed = 0;
      for (int n = 0; n < INPUTS; n++) {
        CorrSample s;
        s.i = int(rng() % 16) - 8;
        s.q = int(rng() % 16) - 8;
        s.blank = rng() % 50 == 0;
        if (source) s = source(n, count);
        record.samples.push_back(s);
        uint32_t bits = (uint32_t(s.i & 15) << 5) | (uint32_t(s.q & 15) << 1) | uint32_t(s.blank);
        packed |= bits << (9 * n);
      }
      auto it = epoch_at.find(count);
      if (it != epoch_at.end()) {
        record.measure = true;
        record.offset = it->second;
      }
      tick_layout().put(tick, "valid", 1);
      tick_layout().put(tick, "count", count);
      top.samples = packed;
      current_tick = record;
      tick_driven = true;
    } else {
      tick_driven = false;
    }
    to_port(top.tick, tick);

    if (tick_driven) {
      for (auto it = sense_toggles.begin(); it != sense_toggles.end();) {
        if (it->second.first == count) {
          int channel = it->first;
          uint64_t at = latch_cycle(bench.cycle, channel) + it->second.second;
          sense_changes[channel][at] = !sense_at(channel, at);
          it = sense_toggles.erase(it);
        } else {
          ++it;
        }
      }
    }
    uint32_t sense = 0;
    for (int c = 0; c < CHANNELS; c++) sense |= uint32_t(sense_at(c, bench.cycle)) << c;
    top.carrier_sense = sense;

    Bits epoch = epoch_layout().make();
    auto announce = announce_at.find(bench.cycle);
    if (announce != announce_at.end()) {
      epoch_layout().put(epoch, "valid", 1);
      epoch_layout().put(epoch, "count", announce->second.first);
      epoch_layout().put(epoch, "offset", uint64_t(announce->second.second));
    }
    to_port(top.epoch, epoch);

    top.mbox_valid = !to_send.empty() && (top.rst_n || offer_in_reset);
    if (!to_send.empty()) to_port(top.mbox, pack_mbox(to_send.front()));
    top.dump_ready = hold_dumps ? 0 : stall_outputs ? (rng() % 4 != 0) : 1;
    bool held = hold_meas;
    for (const auto &[from, to] : meas_holds) held = held || (bench.cycle >= from && bench.cycle < to);
    top.meas_ready = held ? 0 : stall_outputs ? (rng() % 3 != 0) : 1;
  }

  void sample() {
    auto &top = bench.top;
    uint64_t cycle = bench.cycle;
    if (!top.rst_n) {
      taken_in_reset += top.mbox_valid && top.mbox_ready;
      busy_in_reset += top.dump_valid || top.meas_valid || top.mbox_ack_valid || top.mbox_ready;
      return;
    }

    if (top.mbox_valid && top.mbox_ready) {
      MboxWord word = to_send.front();
      to_send.pop_front();
      last_accept = cycle;
      if (word.channel >= CHANNELS)
        dropped_channels++;
      else
        written.push_back(Written{cycle, word, false, 0});
    }
    if (top.dump_valid && top.dump_ready) {
      rtl_dumps.push_back(unpack_dump(from_port(top.dump, dump_layout().width())));
      dump_cycles.push_back(cycle);
    }
    if (top.mbox_ack_valid) {
      Bits bits = from_port(top.mbox_ack, mbox_ack_layout().width());
      const Layout &l = mbox_ack_layout();
      MboxAck ack{int(l.get(bits, "channel")), int(l.get(bits, "gen")), int(l.get(bits, "op")),
                  l.get(bits, "late") != 0};
      acks.push_back(SeenAck{cycle, ack});
    }
    if (top.meas_valid && top.meas_ready) {
      Bits bits = from_port(top.meas, meas_layout().width());
      rtl_meas.push_back(bits);
      meas_cycles.push_back(cycle);
    }

    if (tick_driven) {
      current_tick.cycle = cycle;
      if (current_tick.measure) tick_cycle_of[current_tick.count] = cycle;
      tick_at[current_tick.count] = cycle;
      sample_at[cycle] = current_tick.count;
      pending_ticks.push_back(current_tick);
      count++;
    }
    tick_phase = (tick_phase + 1) % tick_period;

    // a tick is modelled once every slot of it has been visited
    while (!pending_ticks.empty() && pending_ticks.front().cycle + 10 <= cycle) {
      Tick &t = pending_ticks.front();
      std::vector<const MboxWord *> entries(CHANNELS, nullptr);
      for (auto &w : written) {
        if (w.applied) continue;
        int slot = w.word.channel % 10;
        if (w.cycle <= t.cycle + slot && !entries[w.word.channel]) {
          entries[w.word.channel] = &w.word;
          w.applied = true;
          w.read_cycle = t.cycle + 1 + slot;
        }
      }
      model.carrier_sense.assign(CHANNELS, false);
      for (int c = 0; c < CHANNELS; c++) {
        model.carrier_sense[c] = sense_at(c, latch_cycle(t.cycle, c));
        if (entries[c]) priors.push_back(Prior{c, entries[c]->op, model.state(c), model.adv(c), model.filled(c)});
      }
      model.process(t.count, t.samples, entries, t.measure, t.offset);
      pending_ticks.pop_front();
    }
  }

  void run(uint64_t cycles) { bench.step(cycles); }

  // runs until the sample count reaches the target
  void run_to(uint64_t target) {
    while (count < target) bench.step(10);
  }

  void send(const MboxWord &word) { to_send.push_back(word); }

  // offered from the given cycle on, behind any word still waiting
  void send_at(uint64_t cycle, const MboxWord &word) { timed_sends.insert({cycle, word}); }

  // cycle of the tick of a sample not yet ticked
  uint64_t tick_cycle(uint64_t sample) const {
    return bench.cycle + uint64_t((tick_period - tick_phase) % tick_period) + uint64_t(tick_period) * (sample - count);
  }

  // the sample whose visit of the slot first reads an entry written in the given cycle
  uint64_t read_sample(int channel, uint64_t write_cycle) const {
    uint64_t slot = uint64_t(channel % 10);
    auto it = sample_at.lower_bound(write_cycle > slot ? write_cycle - slot : 0);
    return it == sample_at.end() ? ~0ull : it->second;
  }

  void announce_before(uint64_t sample, int64_t offset, int lead_cycles) {
    announce_at[tick_cycle(sample) - uint64_t(lead_cycles)] = {sample, offset};
    epoch_at[sample] = offset;
  }

  bool sense_at(int channel, uint64_t cycle) const {
    const auto &changes = sense_changes[channel];
    auto it = changes.upper_bound(cycle);
    return it == changes.begin() ? false : std::prev(it)->second;
  }

  // from the next cycle on
  void set_sense(int channel, bool value) { sense_changes[channel][bench.cycle + 1] = value; }

  // toggles the bit in the cycle in which the channel's slot latches the given sample, plus a shift in cycles
  void toggle_sense_at(int channel, uint64_t sample, int shift) { sense_toggles.push_back({channel, {sample, shift}}); }

  static uint64_t latch_cycle(uint64_t tick_cycle, int channel) { return tick_cycle + 9 + channel % 10; }

  void announce(uint64_t sample, int64_t offset, uint64_t lead_cycles = 40) {
    uint64_t ticks_ahead = sample - count;
    announce_at[bench.cycle + ticks_ahead * tick_period - lead_cycles] = {sample, offset};
    epoch_at[sample] = offset;
  }

  // compares everything seen so far against the model
  void compare(Checker &check, bool dumps = true, bool ack_checks = true, bool meas = true) {
    if (dumps) {
      std::map<int, std::deque<CorrDump>> expected;
      for (const auto &d : model.dumps) expected[d.channel].push_back(d);
      std::map<int, std::deque<CorrDump>> seen;
      for (const auto &d : rtl_dumps) seen[d.channel].push_back(d);
      for (int c = 0; c < CHANNELS; c++) {
        auto &e = expected[c];
        auto &s = seen[c];
        size_t n = std::min(e.size(), s.size());
        for (size_t k = 0; k < n; k++)
          if (!same_dump(e[k], s[k]))
            check.fail(format("dump %zu of channel %d: expected %s, seen %s", k, c, describe(e[k]).c_str(),
                              describe(s[k]).c_str()));
        // the last model dump may still be in the pipeline
        if (s.size() > e.size() || e.size() > s.size() + 1)
          check.fail(format("channel %d: %zu dumps expected, %zu seen", c, e.size(), s.size()));
      }
    }
    if (ack_checks) {
      std::map<int, std::deque<MboxAck>> expected;
      for (const auto &a : model.acks) expected[a.channel].push_back(a);
      std::map<int, std::deque<SeenAck>> seen;
      for (const auto &a : acks) seen[a.ack.channel].push_back(a);
      std::map<int, std::deque<uint64_t>> reads;
      for (const auto &w : written)
        if (w.applied) reads[w.word.channel].push_back(w.read_cycle);
      for (int c = 0; c < CHANNELS; c++) {
        auto &e = expected[c];
        auto &s = seen[c];
        if (e.size() != s.size() && e.size() != s.size() + 1)
          check.fail(format("channel %d: %zu acknowledges expected, %zu seen", c, e.size(), s.size()));
        size_t n = std::min(e.size(), s.size());
        for (size_t k = 0; k < n; k++) {
          const MboxAck &x = e[k];
          const MboxAck &y = s[k].ack;
          if (x.gen != y.gen || x.op != y.op || x.late != y.late)
            check.fail(format("ack %zu of channel %d: expected gen %d op %d late %d, seen gen %d op %d late %d", k, c,
                              x.gen, x.op, x.late, y.gen, y.op, y.late));
          if (k < reads[c].size() && s[k].cycle < reads[c][k] + 4)
            check.fail(format("ack %zu of channel %d %llu cycles after its read", k, c,
                              (unsigned long long)(s[k].cycle - reads[c][k])));
        }
      }
    }
    if (meas) {
      const Layout &l = meas_layout();
      size_t n = std::min(model.meas.size(), rtl_meas.size());
      if (rtl_meas.size() != model.meas.size())
        check.fail(format("%zu measurement entries expected, %zu seen", model.meas.size(), rtl_meas.size()));
      for (size_t k = 0; k < n; k++) {
        const MeasEntry &m = model.meas[k];
        const Bits &b = rtl_meas[k];
        bool ok = l.get(b, "channel") == uint64_t(m.channel) && l.get(b, "gen") == uint64_t(m.gen) &&
                  l.get(b, "active") == uint64_t(m.active) && l.get(b, "last") == uint64_t(m.last) &&
                  l.get(b, "count") == m.count && int64_t(l.get(b, "offset")) == m.offset &&
                  l.get(b, "epoch") == m.epoch && l.get(b, "chip") == uint64_t(m.chip) &&
                  l.get(b, "code_fraction") == m.code_fraction && l.get(b, "carrier_cycles") == m.carrier_cycles &&
                  l.get(b, "carrier_fraction") == m.carrier_fraction &&
                  l.get(b, "carrier_word") == m.carrier_word && l.get(b, "cn0") == uint64_t(m.cn0) &&
                  l.get(b, "lock") == uint64_t(m.lock);
        if (!ok)
          check.fail(format("measurement %zu (channel %d, count %llu): expected active %d E %u chip %d phi %08x K %u "
                            "theta %08x W %08x, seen active %d E %u chip %d phi %08x K %u theta %08x W %08x count %llu",
                            k, m.channel, (unsigned long long)m.count, m.active, m.epoch, m.chip, m.code_fraction,
                            m.carrier_cycles, m.carrier_fraction, m.carrier_word, int(l.get(b, "active")),
                            uint32_t(l.get(b, "epoch")), int(l.get(b, "chip")), uint32_t(l.get(b, "code_fraction")),
                            uint32_t(l.get(b, "carrier_cycles")), uint32_t(l.get(b, "carrier_fraction")),
                            uint32_t(l.get(b, "carrier_word")), (unsigned long long)l.get(b, "count")));
      }
    }
  }

  Bench<Top> bench;
  CorrModel model;
  RegBus<Top> regs;
  std::mt19937 rng;

  uint64_t count = 0;
  bool ticking = false;
  int tick_phase = 0;
  int tick_period = 10;
  bool tick_driven = false;
  bool stall_outputs = true;
  bool hold_meas = false;
  bool hold_dumps = false;
  bool offer_in_reset = false;
  int taken_in_reset = 0;
  int busy_in_reset = 0;
  std::function<CorrSample(int, uint64_t)> source;
  Tick current_tick;
  std::deque<Tick> pending_ticks;
  std::deque<MboxWord> to_send;
  std::multimap<uint64_t, MboxWord> timed_sends;
  std::vector<Written> written;
  std::vector<SeenAck> acks;
  std::vector<CorrDump> rtl_dumps;
  std::vector<Bits> rtl_meas;
  // cycles in which each dump and measurement entry was taken
  std::vector<uint64_t> dump_cycles;
  std::vector<uint64_t> meas_cycles;
  // cycle ranges [from, to) in which meas_ready is held low
  std::vector<std::pair<uint64_t, uint64_t>> meas_holds;
  std::map<uint64_t, std::pair<uint64_t, int64_t>> announce_at;
  std::map<uint64_t, int64_t> epoch_at;
  int dropped_channels = 0;
  uint64_t last_accept = 0;
  // carrier sense of every channel as a list of changes by cycle, future ones included
  std::vector<std::map<uint64_t, bool>> sense_changes = std::vector<std::map<uint64_t, bool>>(CHANNELS);
  std::vector<std::pair<int, std::pair<uint64_t, int>>> sense_toggles;
  std::map<uint64_t, uint64_t> tick_cycle_of;
  // tick cycle by sample and sample by tick cycle
  std::map<uint64_t, uint64_t> tick_at;
  std::map<uint64_t, uint64_t> sample_at;
  std::vector<Prior> priors;
};

std::vector<CodeParams> codes;

MboxWord start_word(int channel, int gen, int input, int spacing, int32_t doppler_word, int32_t code_offset,
                    uint64_t start, uint32_t fraction, int prn, int length) {
  MboxWord w;
  w.op = MBOX_START;
  w.channel = channel;
  w.gen = gen;
  w.input = input;
  w.code = codes[prn - 1];
  if (length) {
    w.code.length = length;
    w.code.trunc1 = std::min(w.code.trunc1, length - 7);
  }
  w.carrier_word = uint32_t(doppler_word);
  w.code_word = CODE_NOMINAL + uint32_t(code_offset);
  w.start_count = start;
  w.code_fraction = fraction;
  w.spacing = spacing;
  w.cn0 = 100 + channel;
  w.lock = channel & 3;
  return w;
}

MboxWord simple(int op, int channel, int gen) {
  MboxWord w;
  w.op = op;
  w.channel = channel;
  w.gen = gen;
  return w;
}

int bench_errors(Harness &h) { return h.bench.new_errors(); }

void test_dump_exact(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = true;
  std::mt19937 rng(11);

  // every slot with its own input, spacing, doppler and start; four slots run the full code
  for (int c = 0; c < CHANNELS; c++) {
    int32_t doppler = int32_t(rng() % 1400000) - 700000;
    if (c == 7) doppler = int32_t(0x9000'0000u);
    int32_t code_offset = int32_t(rng() % 8000) - 4000;
    int length = (c % 5 == 0) ? 0 : 1023 + 37 * c;
    MboxWord w = start_word(c, 1 + c, c % 4, c == 13 ? 0 : 1 + c % 3, doppler, code_offset, 60 + 7 * c,
                            uint32_t(rng()), 1 + c, length);
    h.send(w);
  }

  // updates while running, some with the wrong generation, and a stop and restart
  uint64_t next_update = 9000;
  int round = 0;
  while (h.count < 200000) {
    h.run_to(next_update);
    int c = int(rng() % CHANNELS);
    MboxWord u = simple(MBOX_UPDATE, c, round % 5 == 4 ? 200 : 1 + c);
    u.carrier_word = uint32_t(int32_t(rng() % 1400000) - 700000);
    u.code_word = CODE_NOMINAL + uint32_t(int32_t(rng() % 8000) - 4000);
    u.cn0 = int(rng() % 256);
    u.lock = int(rng() % 4);
    h.send(u);
    if (round == 6) {
      h.send(simple(MBOX_STOP, 3, 50));
      MboxWord again = start_word(3, 51, 2, 2, 300000, 1000, h.count + 400, 0, 9, 2046);
      h.send(again);
    }
    next_update += 7000 + rng() % 3000;
    round++;
  }
  h.run(2000);
  h.compare(check, true, false, false);

  // status copies are at most a sample old and the model lags the design by up to two ticks
  for (int c = 0; c < CHANNELS; c++) {
    RegResult st = h.regs.read(uint16_t(0x100 + 8 * c));
    RegResult ep = h.regs.read(uint16_t(0x104 + 8 * c));
    int64_t diff = int64_t(ep.data) - int64_t(h.model.epoch(c));
    check.expect(st.done && !st.error && int(st.data & 3) == h.model.state(c) &&
                     int((st.data >> 8) & 0xff) == h.model.gen(c) && diff >= -1 && diff <= 1,
                 format("channel %d status %08x epoch %u, model state %d gen %d epoch %u", c, st.data, ep.data,
                        h.model.state(c), h.model.gen(c), h.model.epoch(c)));
  }
  RegResult config = h.regs.read(0x008);
  check.expect(config.data == (20u | (2u << 8) | (3u << 12)), format("CONFIG %08x", config.data));
  check.expect(bench_errors(h) == 0, "design assertion failed");
  size_t dumps = h.rtl_dumps.size();
  check.expect(dumps > 100, format("only %zu dumps seen", dumps));
  results.check("dump_exact", check.ok(), check.why());

  Checker acks;
  h.compare(acks, false, true, false);
  results.check("ack_order", acks.ok(), acks.why());
}

void test_start_timing(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = false;
  h.run_to(500);

  // a start already past, one at the sample of the read and one just after
  h.send(start_word(0, 5, 0, 1, 1000, 0, 100, 0, 1, 1023));
  h.run_to(1000);
  h.send(start_word(1, 6, 1, 2, 1000, 0, 0, 0, 2, 1023));
  h.run_to(1500);
  uint64_t near = h.count + 40;
  h.send(start_word(2, 7, 2, 3, -2000, 0, near, 0x8000'0000u, 3, 1023));
  h.send(start_word(12, 8, 0, 3, 2000, 0, near + 1, 0x4000'0000u, 4, 1023));
  h.run_to(15000);
  h.run(200);

  h.compare(check, true, true, false);
  int late = 0;
  for (const auto &a : h.acks) late += a.ack.late;
  check.expect(late == 2, format("%d late acknowledges, 2 expected", late));
  RegResult r = h.regs.read(0x014);
  check.expect(r.done && !r.error && r.data == h.model.late_count,
               format("LATE_COUNT %u, model %u", r.data, h.model.late_count));
  check.expect(h.model.state(2) == SLOT_RUNNING && h.model.state(12) == SLOT_RUNNING, "model slots not running");
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("start_timing", check.ok(), check.why());
}

void test_measurement(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = true;
  std::mt19937 rng(5);
  for (int c = 0; c < CHANNELS; c += 1) {
    if (c == 4 || c == 15) continue;
    MboxWord w = start_word(c, 9, c % 3, 1 + c % 3, int32_t(rng() % 1000000) - 500000, int32_t(rng() % 2000) - 1000,
                            100 + 11 * c, uint32_t(rng()), 1 + c, 1023 + c);
    h.send(w);
  }
  h.run_to(400);

  // epochs while the slots run, one right after a start is read
  h.announce(3000, 12345);
  h.announce(9000, -77);
  h.run_to(20000);
  h.send(start_word(4, 3, 1, 2, 5000, 0, 20400, 0, 30, 1023));
  h.announce(20020, 1);
  h.run_to(26000);
  h.announce(26100, 99);
  h.run_to(30000);
  h.run(400);

  h.compare(check, true, false, true);
  std::map<uint64_t, int> per_count;
  for (const auto &b : h.rtl_meas) per_count[meas_layout().get(b, "count")]++;
  for (const auto &[count, n] : per_count)
    check.expect(n == CHANNELS, format("epoch %llu has %d entries", (unsigned long long)count, n));
  check.expect(per_count.size() == 4, format("%zu epochs streamed, 4 expected", per_count.size()));
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("meas_latch", check.ok(), check.why());
}

void test_discards(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = false;
  h.send(start_word(5, 20, 0, 2, 10000, 0, 200, 0, 5, 1023));
  h.run_to(1000);

  // updates with another generation, to an idle slot, op none, and a channel beyond the build
  MboxWord wrong = simple(MBOX_UPDATE, 5, 19);
  wrong.carrier_word = 123456;
  h.send(wrong);
  MboxWord idle = simple(MBOX_UPDATE, 6, 0);
  idle.carrier_word = 5;
  h.send(idle);
  h.send(simple(MBOX_NONE, 5, 20));
  h.send(simple(MBOX_UPDATE, 25, 1));
  h.send(simple(MBOX_STOP, 5, 21));
  MboxWord after = simple(MBOX_UPDATE, 5, 20);
  after.carrier_word = 77;
  h.send(after);
  h.run_to(3000);
  h.run(100);

  h.compare(check, true, true, false);
  uint32_t expected = h.model.discard_count + uint32_t(h.dropped_channels);
  RegResult r = h.regs.read(0x010);
  check.expect(r.done && !r.error && r.data == expected, format("DISCARD_COUNT %u, expected %u", r.data, expected));
  check.expect(h.dropped_channels == 1, "entry beyond the build not accepted");
  bool beyond = false;
  for (const auto &a : h.acks) beyond |= a.ack.channel >= CHANNELS;
  check.expect(!beyond, "acknowledge for a channel beyond the build");
  RegResult status = h.regs.read(0x100 + 8 * 5);
  check.expect(status.done && (status.data & 3) == 0 && ((status.data >> 8) & 0xff) == 21,
               format("CHAN_STATUS[5] %08x after the stop", status.data));
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("stale_discard", check.ok(), check.why());
}

// the second epoch arrives while the first still waits for meas_ready
void test_meas_cut(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = false;
  for (int c = 0; c < CHANNELS; c++) h.send(start_word(c, 2, c % 3, 2, 1000 * c, 0, 100 + c, 0, 1 + c, 1023));
  h.run_to(2000);
  h.hold_meas = true;
  h.announce(3000, 5);
  h.run_to(3001);
  h.announce(3006, 6);
  h.run_to(3008);
  h.hold_meas = false;
  h.run_to(3100);

  size_t total = h.rtl_meas.size();
  size_t first = total >= 20 ? total - 20 : 0;
  RegResult drops = h.regs.read(0x01C);
  check.expect(first <= 2, format("%zu entries of the cut epoch delivered", first));
  check.expect(drops.data == 20 - first, format("MEAS_DROP_COUNT %u with %zu entries delivered", drops.data, first));
  const Layout &l = meas_layout();
  for (size_t k = 0; k < total; k++) {
    const Bits &b = h.rtl_meas[k];
    bool second = k >= first;
    size_t index = second ? 20 + (k - first) : k;
    if (index >= h.model.meas.size()) {
      check.fail("more measurement entries than the model");
      break;
    }
    const MeasEntry &m = h.model.meas[index];
    bool ok = l.get(b, "channel") == uint64_t(m.channel) && l.get(b, "count") == m.count &&
              l.get(b, "last") == uint64_t(m.last) && l.get(b, "carrier_fraction") == m.carrier_fraction &&
              l.get(b, "code_fraction") == m.code_fraction && l.get(b, "chip") == uint64_t(m.chip);
    check.expect(ok, format("entry %zu: channel %d count %llu last %d, expected channel %d count %llu last %d", k,
                            int(l.get(b, "channel")), (unsigned long long)l.get(b, "count"), int(l.get(b, "last")),
                            m.channel, (unsigned long long)m.count, m.last));
  }
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("meas_cut", check.ok(), check.why());
}

// reset while slots run: outputs quiet, mailbox refused for one more cycle, registers answer at once
void test_reset_traffic(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = true;
  for (int c = 0; c < CHANNELS; c += 2) h.send(start_word(c, 4, c % 3, 1, 2000 * c, 0, 100 + c, 0, 1 + c, 1100));
  h.run_to(15000);

  auto &top = h.bench.top;
  h.ticking = false;
  h.bench.step(12);
  h.bench.assert_reset();
  h.idle_inputs();
  bool busy = false;
  for (int k = 0; k < 5; k++) {
    top.clk = 0;
    top.mbox_valid = 0;
    top.eval();
    busy |= top.dump_valid || top.meas_valid || top.mbox_ack_valid || top.mbox_ready;
    h.bench.step();
  }
  top.rst_n = 1;
  top.clk = 0;
  top.eval();
  bool ready_first = top.mbox_ready;
  check.expect(!busy, "valid or mbox_ready high during reset");
  check.expect(!ready_first, "mbox_ready high in the first cycle after reset");
  h.clear();
  h.ticking = false;
  RegResult id = h.regs.read(0x000);
  check.expect(id.done && !id.error && id.data == 0xD7A00007, format("ID %08x right after reset", id.data));
  RegResult status = h.regs.read(0x100 + 8 * 4);
  check.expect(status.data == 0, format("CHAN_STATUS[4] %08x after reset", status.data));
  h.bench.step(12);
  h.count = 0;
  h.tick_phase = 0;
  h.ticking = true;

  h.send(start_word(4, 1, 1, 3, -30000, 100, 300, 0, 10, 1023));
  h.send(start_word(15, 1, 2, 2, 30000, -100, 320, 0, 11, 1023));
  h.run_to(30000);
  h.run(200);
  h.compare(check, true, true, false);
  check.expect(h.rtl_dumps.size() >= 8, format("%zu dumps after reset", h.rtl_dumps.size()));
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("reset_traffic", check.ok(), check.why());
}

// a satellite from the synthesizer through the correlator, against the dump generator's scaling
void test_signal_level(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = false;
  const double doppler = 1000.0;
  const uint64_t start = 1000;
  const double rate = SignalSynth::CHIP_RATE * (1.0 + doppler / SignalSynth::CARRIER_HZ);

  // the signal is half a chip behind the early replica at the start, so it lines up with the prompt
  SignalSynth synth(3);
  synth.gain = 2.0;
  Satellite sat;
  sat.code = codes[0];
  sat.cn0_dbhz = 45.0;
  sat.doppler_hz = doppler;
  double at_start = rate * double(start) / SignalSynth::SAMPLE_RATE;
  sat.code_phase_chips = std::fmod(10 * 10230.0 - 0.5 - at_start, 10230.0);
  synth.satellites.push_back(sat);
  std::mt19937 noise(4);
  h.source = [&](int input, uint64_t) {
    CorrSample s;
    if (input == 0) {
      IqCode c = synth.next();
      s.i = c.i;
      s.q = c.q;
    } else {
      s.i = int(noise() % 16) - 8;
      s.q = int(noise() % 16) - 8;
    }
    return s;
  };

  MboxWord w = start_word(0, 1, 0, 3, int32_t(std::lround(doppler / SignalSynth::SAMPLE_RATE * 4294967296.0)), 0,
                          start, 0, 1, 0);
  w.code_word = uint32_t(std::lround(rate / SignalSynth::SAMPLE_RATE * 4294967296.0));
  h.send(w);
  h.run_to(start + 4 * 61380 + 100);
  h.run(200);
  h.compare(check, true, true, false);

  double expected = std::sqrt(2.0 * std::pow(10.0, 4.5) / SignalSynth::SAMPLE_RATE) * synth.gain * 7.095 * 61380;
  double sum = 0.0;
  int n = 0;
  for (const auto &d : h.rtl_dumps) {
    if (d.channel != 0) continue;
    sum += std::hypot(double(d.ip), double(d.qp));
    n++;
  }
  double level = n ? sum / n : 0.0;
  check.expect(n >= 3, format("%d dumps of channel 0", n));
  // four dumps at 45 dB-Hz leave about 6 % of noise on the mean magnitude
  check.expect(std::fabs(level / expected - 1.0) < 0.25,
               format("prompt magnitude %.0f, dump generator scale %.0f", level, expected));

  // the same signal for 40 ms through the model alone
  SignalSynth long_synth(3);
  long_synth.gain = 2.0;
  long_synth.satellites.push_back(sat);
  CorrModel model(1, 1);
  std::vector<const MboxWord *> entries(1, nullptr);
  for (uint64_t c = 0; c < 61380ull * 41; c++) {
    IqCode code = long_synth.next();
    entries[0] = c == 10 ? &w : nullptr;
    model.process(c, {CorrSample{code.i, code.q, false}}, entries);
  }
  double model_sum = 0.0;
  double noise_power = 0.0;
  for (const auto &d : model.dumps) {
    model_sum += std::hypot(double(d.ip), double(d.qp));
    noise_power += double(d.inoise) * d.inoise + double(d.qnoise) * d.qnoise;
  }
  size_t count = model.dumps.size();
  double model_level = count ? model_sum / count : 0.0;
  double noise_rms = count ? std::sqrt(noise_power / count / 2) : 0.0;
  double noise_expected = std::sqrt((4.0 + 1.0 / 12.0) * 51.0 * 61380);
  check.expect(count == 40 && std::fabs(model_level / expected - 1.0) < 0.06,
               format("model prompt magnitude %.0f over %zu dumps, dump generator %.0f", model_level, count, expected));
  check.expect(std::fabs(noise_rms / noise_expected - 1.0) < 0.2,
               format("noise tap rms %.0f, dump generator %.0f", noise_rms, noise_expected));
  std::printf("signal_level: prompt magnitude %.0f (design, %d dumps) and %.0f (model, %zu dumps), dump generator "
              "%.0f, noise rms %.0f against %.0f\n",
              level, n, model_level, count, expected, noise_rms, noise_expected);
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("signal_level", check.ok(), check.why());
}

// carrier sense applied to the latched carrier phase, with slips right at a latch and one cycle after it
void test_meas_sense(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = true;
  std::mt19937 rng(17);
  for (int c = 0; c < CHANNELS; c++) {
    if (c == 9) continue;
    MboxWord w = start_word(c, 4 + c, c % 3, 1 + c % 3, int32_t(rng() % 4000000) - 2000000,
                            int32_t(rng() % 2000) - 1000, 100 + 13 * c, uint32_t(rng()), 1 + c, 1023 + 3 * c);
    h.send(w);
  }
  h.run_to(500);

  // first epoch with half the channels set, channel 9 idle and set
  for (int c = 0; c < CHANNELS; c++) h.set_sense(c, c % 2 == 1);
  h.announce(2000, 10);
  h.run_to(2100);

  // slips of the second epoch: even channels in the latch cycle, odd ones a cycle later, channel 9 stays
  const uint64_t second = 4000;
  for (int c = 0; c < CHANNELS; c++)
    if (c != 9) h.toggle_sense_at(c, second, c % 2 == 0 ? 0 : 1);
  h.announce(second, 20);
  h.run_to(5000);
  h.announce(6000, 30);

  // slips between epochs, then a fourth epoch
  h.run_to(6100);
  for (int c = 0; c < CHANNELS; c += 3)
    if (c != 9) h.set_sense(c, !h.sense_at(c, h.bench.cycle));
  h.announce(8000, 40);
  h.run_to(8400);
  h.run(400);

  h.compare(check, false, false, true);

  // cover points: the correction with and without a carry into K, and the bit taken in the latch cycle only
  int carry = 0;
  int no_carry = 0;
  int taken = 0;
  int held = 0;
  int idle_set = 0;
  for (const auto &m : h.model.meas) {
    if (!h.tick_cycle_of.count(m.count)) continue;
    if (!m.active) {
      idle_set += m.channel == 9 && h.sense_at(9, Harness::latch_cycle(h.tick_cycle_of[m.count], 9));
      continue;
    }
    bool sense = h.sense_at(m.channel, Harness::latch_cycle(h.tick_cycle_of[m.count], m.channel));
    if (sense) (m.carrier_fraction >> 31 ? no_carry : carry)++;
    if (m.count == second) {
      bool before = h.sense_at(m.channel, Harness::latch_cycle(h.tick_cycle_of[second], m.channel) - 1);
      (sense != before ? taken : held)++;
    }
  }
  check.expect(carry > 0 && no_carry > 0, format("%d corrections with a carry into K, %d without", carry, no_carry));
  check.expect(taken == 10 && held == 9, format("second epoch: %d slips taken in the latch cycle (10 expected), %d "
                                                "left for the next epoch (9 expected)",
                                                taken, held));
  check.expect(idle_set == 4, format("%d entries of the idle slot with its bit set, 4 expected", idle_set));
  std::map<uint64_t, int> per_count;
  const Layout &l = meas_layout();
  for (const auto &b : h.rtl_meas) per_count[l.get(b, "count")]++;
  check.expect(per_count.size() == 4, format("%zu epochs streamed, 4 expected", per_count.size()));
  for (const auto &[count, n] : per_count)
    check.expect(n == CHANNELS, format("epoch %llu has %d entries", (unsigned long long)count, n));
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("meas_sense", check.ok(), check.why());
}

// every word of the region read once, with the reads past the last channel refused
void test_channel_range_reads(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = false;
  h.send(start_word(0, 3, 0, 1, 20000, 0, 300, 0, 1, 1023));
  h.send(start_word(CHANNELS - 1, 7, 1, 2, -15000, 0, 300, 0, 2, 1023));
  h.run_to(2000);

  const uint32_t channels_end = DRN_CORR_CHAN_STATUS(CHANNELS);
  int answered = 0;
  int refused = 0;
  for (uint32_t offset = 0; offset < DRN_REGION_SIZE; offset += 4) {
    bool counter = offset >= DRN_CORR_DISCARD_COUNT && offset <= DRN_CORR_MEAS_DROP_COUNT;
    bool channel = offset >= DRN_CORR_CHAN_STATUS(0) && offset < channels_end;
    bool mapped = offset <= DRN_CORR_CONFIG || counter || channel;
    RegResult r = h.regs.read(uint16_t(offset));
    check.expect(r.done, format("read of %03x not answered", offset));
    if (mapped) {
      check.expect(!r.error, format("read of %03x refused", offset));
    } else {
      check.expect(r.error, format("read of %03x answered with %08x", offset, r.data));
    }
    (r.error ? refused : answered)++;
  }

  // the last channel holds its own slot, and a write past it is refused as before
  RegResult last = h.regs.read(DRN_CORR_CHAN_STATUS(CHANNELS - 1));
  uint32_t running = (7u << 8) | DRN_CORR_SLOT_RUNNING;
  check.expect(last.done && !last.error && last.data == running,
               format("CHAN_STATUS[%d] %08x, %08x expected", CHANNELS - 1, last.data, running));
  RegResult write = h.regs.write(0x904, 0x1234);
  check.expect(write.done && write.error, "write of 0x904 not refused");
  std::printf("channel_range_reads: %d offsets answered, %d refused\n", answered, refused);
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("channel_range_reads", check.ok(), check.why());
}

// noise chip of sample n, from the shared 23-bit sequence stepped once per tick since reset
bool noise_chip_of(uint64_t n) {
  uint32_t s = 0x7fffff;
  for (uint64_t k = 0; k < n; k++) s = ((s << 1) | (((s >> 22) ^ (s >> 17)) & 1)) & 0x7fffff;
  return (s >> 22) & 1;
}

// a start clears adv and F: on a fresh slot, on a running slot whose previous sample advanced the code, on a
// stopped slot and on a slot left idle by a late start. Each input carries a short burst at the start sample and
// zeros around it, so the first dump holds only the early and noise terms of the d burst samples
void test_start_clears_adv(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = false;
  const uint64_t start = 3000;
  const uint64_t quiet_from = start - 400;
  const uint64_t quiet_to = start + 6400;
  const CorrSample burst[3] = {{3, 2, false}, {-5, 6, false}, {7, -8, false}};
  std::mt19937 noise(23);
  h.source = [&](int input, uint64_t count) {
    CorrSample s;
    if (count >= start && count < start + uint64_t(input) + 1) return burst[count - start];
    if (count >= quiet_from && count < quiet_to) return s;
    s.i = int(noise() % 16) - 8;
    s.q = int(noise() % 16) - 8;
    return s;
  };

  // previous runs with a code word that advances the generator on almost every sample
  const uint32_t fast_code = 0xffff'ff00u;
  for (int input = 0; input < INPUTS; input++) {
    for (int channel : {10 + input, 4 + input, 14 + input}) {
      MboxWord w = start_word(channel, 1, input, 3, 20000 * (input + 1), 0, 100 + input, 0x1234'5678u, 1 + channel,
                              1023);
      w.code_word = fast_code;
      h.send(w);
    }
  }
  h.run_to(2000);
  for (int input = 0; input < INPUTS; input++) {
    h.send(simple(MBOX_STOP, 4 + input, 2));
    h.send(start_word(14 + input, 2, input, 3, 0, 0, 5, 0, 1, 1023));
  }
  h.run_to(start - 200);

  // the starts under test, with their own spacing d = input + 1
  struct Case {
    int channel;
    int input;
    const char *kind;
    uint32_t fraction;
    int32_t doppler;
  };
  std::vector<Case> cases;
  for (int input = 0; input < INPUTS; input++) {
    cases.push_back({1 + input, input, "fresh", 0, 150000});
    cases.push_back({10 + input, input, "running", 0xc000'0000u, -250000});
    cases.push_back({4 + input, input, "stopped", 0x4000'0000u, 70000});
    cases.push_back({14 + input, input, "late", 0xffff'ffffu, -9000});
  }
  std::map<int, MboxWord> sent;
  for (const Case &c : cases) {
    MboxWord w = start_word(c.channel, 9, c.input, c.input + 1, c.doppler, 100 * c.input, start, c.fraction,
                            11 + c.channel, 1023);
    sent[c.channel] = w;
    h.send(w);
  }
  h.announce(start + 2, 0);
  h.run_to(start - 20);
  for (const Case &c : cases) {
    RegResult status = h.regs.read(uint16_t(0x100 + 8 * c.channel));
    check.expect(status.done && (status.data & 3) == SLOT_ARMED && ((status.data >> 8) & 0xff) == 9,
                 format("%s channel %d: CHAN_STATUS %08x before the start sample", c.kind, c.channel, status.data));
  }
  h.run_to(quiet_to - 100);
  h.run(200);
  h.compare(check, true, true, true);

  // the previous state of the slots that were not fresh
  int stale_adv = 0;
  for (const Case &c : cases) {
    const Prior *prior = nullptr;
    for (const auto &p : h.priors)
      if (p.channel == c.channel && p.op == MBOX_START) prior = &p;
    if (!prior) {
      check.fail(format("%s channel %d: start never applied", c.kind, c.channel));
      continue;
    }
    if (std::string(c.kind) == "fresh") continue;
    int state = std::string(c.kind) == "running" ? SLOT_RUNNING : SLOT_IDLE;
    check.expect(prior->filled == 6 && prior->state == state,
                 format("%s channel %d: F %d and state %d before the start", c.kind, c.channel, prior->filled,
                        prior->state));
    stale_adv += prior->adv;
  }
  check.expect(stale_adv == 9, format("%d of 9 slots had adv set when their start was read", stale_adv));

  const Layout &ml = meas_layout();
  for (const Case &c : cases) {
    const MboxWord &w = sent[c.channel];
    int d = c.input + 1;
    std::vector<uint8_t> chips = code_chips(w.code);

    // first dump of the new assignment, independent of the model
    const CorrDump *first = nullptr;
    for (const auto &dump : h.rtl_dumps)
      if (dump.channel == c.channel && dump.gen == 9) {
        first = &dump;
        break;
      }
    if (!first) {
      check.fail(format("%s channel %d: no dump after the start", c.kind, c.channel));
      continue;
    }
    uint64_t carries = (uint64_t(w.code.length) << 32) - w.code_fraction;
    uint64_t last_carry = (carries + w.code_word - 1) / w.code_word - 1;
    uint64_t dump_sample = start + last_carry + 1 + uint64_t(d);
    int64_t early_i = 0, early_q = 0, noise_i = 0, noise_q = 0;
    for (int m = 0; m < d; m++) {
      uint32_t theta = uint32_t(m) * w.carrier_word;
      int k = int(theta >> 28);
      int wiped_i = burst[m].i * CorrModel::COS[k] + burst[m].q * CorrModel::SIN[k];
      int wiped_q = burst[m].q * CorrModel::COS[k] - burst[m].i * CorrModel::SIN[k];
      uint64_t chip = (uint64_t(w.code_fraction) + uint64_t(m) * w.code_word) >> 32;
      int early = chips[chip] ? -1 : 1;
      int noise_sign = noise_chip_of(start + m) ? -1 : 1;
      early_i += early * wiped_i;
      early_q += early * wiped_q;
      noise_i += noise_sign * wiped_i;
      noise_q += noise_sign * wiped_q;
    }
    check.expect(first->epoch == 1 && first->epoch_count == dump_sample,
                 format("%s channel %d: first dump epoch %u at sample %llu, expected epoch 1 at %llu", c.kind,
                        c.channel, first->epoch, (unsigned long long)first->epoch_count,
                        (unsigned long long)dump_sample));
    check.expect(first->ip == 0 && first->qp == 0 && first->il == 0 && first->ql == 0,
                 format("%s channel %d: prompt (%d, %d) late (%d, %d) in the first dump, all 0 expected", c.kind,
                        c.channel, first->ip, first->qp, first->il, first->ql));
    check.expect(first->ie == early_i && first->qe == early_q && first->inoise == noise_i &&
                     first->qnoise == noise_q && first->blanked == 0 && first->ip_half == 0 && first->qp_half == 0,
                 format("%s channel %d: early (%d, %d) noise (%d, %d), expected (%lld, %lld) (%lld, %lld)", c.kind,
                        c.channel, first->ie, first->qe, first->inoise, first->qnoise, (long long)early_i,
                        (long long)early_q, (long long)noise_i, (long long)noise_q));

    // the measurement two samples after the start
    bool found = false;
    for (const auto &b : h.rtl_meas) {
      if (ml.get(b, "count") != start + 2 || int(ml.get(b, "channel")) != c.channel) continue;
      found = true;
      uint64_t phase = uint64_t(w.code_fraction) + 2ull * w.code_word;
      uint64_t carrier = uint64_t(2 * int64_t(int32_t(w.carrier_word)));
      bool ok = ml.get(b, "active") == 1 && ml.get(b, "gen") == 9 && ml.get(b, "epoch") == 0 &&
                ml.get(b, "chip") == (phase >> 32) && ml.get(b, "code_fraction") == uint32_t(phase) &&
                ml.get(b, "carrier_fraction") == uint32_t(carrier) &&
                ml.get(b, "carrier_cycles") == uint32_t(carrier >> 32);
      check.expect(ok, format("%s channel %d: measurement at S + 2 active %d E %u chip %u phi %08x K %08x theta %08x",
                              c.kind, c.channel, int(ml.get(b, "active")), uint32_t(ml.get(b, "epoch")),
                              uint32_t(ml.get(b, "chip")), uint32_t(ml.get(b, "code_fraction")),
                              uint32_t(ml.get(b, "carrier_cycles")), uint32_t(ml.get(b, "carrier_fraction"))));
    }
    check.expect(found, format("%s channel %d: no measurement at S + 2", c.kind, c.channel));
    RegResult status = h.regs.read(uint16_t(0x100 + 8 * c.channel));
    check.expect(status.done && (status.data & 3) == SLOT_RUNNING && ((status.data >> 8) & 0xff) == 9,
                 format("%s channel %d: CHAN_STATUS %08x after the first dump", c.kind, c.channel, status.data));
  }
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("start_clears_adv", check.ok(), check.why());
}

// A write that clears a counter loses the events added in its own cycle. For every request cycle of a window around
// one event, a read shows how much of the increment has landed, and a write one cycle earlier must leave exactly the
// rest. This assumes that a read and a write are taken at the same point after their request, as the page gives
// one answer time for every access.
void clear_window(Checker &check, Harness &h, const char *name, uint16_t offset, int first, int last,
                  const std::function<uint64_t()> &event, const std::function<void(uint64_t)> &settle) {
  std::map<int, uint32_t> seen;
  uint32_t settled = 0;
  bool answer_time = true;
  auto trial = [&](int k, bool clear) {
    h.regs.write(offset, 0);
    uint64_t reference = event();
    h.run(reference + uint64_t(k) - h.bench.cycle);
    RegResult access = clear ? h.regs.write(offset, 0x5555) : h.regs.read(offset);
    answer_time = answer_time && access.done && !access.error && access.cycles == 3;
    settle(reference);
    RegResult after = h.regs.read(offset);
    return std::make_pair(access.data, after.data);
  };
  for (int k = first; k <= last; k++) {
    auto [read, now] = trial(k, false);
    check.expect(now != 0 && (k == first || now == settled), format("%s reads %u after its event", name, now));
    settled = now;
    seen[k] = read;
  }
  bool whole = false;
  bool none = false;
  for (int k = first; k < last; k++) {
    uint32_t after = trial(k, true).second;
    uint32_t expect = settled - seen[k + 1];
    (expect ? whole : none) = true;
    check.expect(after == expect, format("%s cleared by a write %d cycles after its event reads %u, %u expected",
                                         name, k, after, expect));
  }
  check.expect(whole && none, format("%s: the increment lies outside the window", name));
  int visible = first;
  while (visible <= last && seen[visible] == 0) visible++;
  std::printf("counter_clear: %s read from %d cycles after its event, %u in all\n", name, visible, settled);
  check.expect(answer_time, format("%s: an access not answered 3 cycles after its request", name));
}

// one counter per source of events: the mailbox port (DISCARD_COUNT, an entry beyond the build), a slot's read of
// its entry (LATE_COUNT) and the measurement stream (MEAS_DROP_COUNT, one cut dropping the entries of an epoch)
void test_counter_clear(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = false;
  h.run_to(200);

  // the entry is accepted in the cycle it is offered
  auto accepted = [&h, &check](const char *name) {
    return [&h, &check, name](uint64_t reference) {
      h.run(reference + 80 - h.bench.cycle);
      check.expect(h.last_accept == reference, format("%s: entry not accepted in the planned cycle", name));
    };
  };
  clear_window(check, h, "DISCARD_COUNT", 0x010, -6, 6, [&h] {
    uint64_t at = h.bench.cycle + 8;
    h.timed_sends.insert({at, simple(MBOX_UPDATE, 25, 1)});
    return at;
  }, accepted("DISCARD_COUNT"));

  // a start whose sample has passed, sent at one tick phase so that its slot reads it at the same point each time
  int gen = 0;
  clear_window(check, h, "LATE_COUNT", 0x014, -6, 24, [&h, &gen] {
    uint64_t at = h.bench.cycle + 10 + uint64_t((13 - h.tick_phase) % 10);
    h.timed_sends.insert({at, start_word(2, ++gen & 0xff, 0, 1, 0, 0, 1, 0, 1, 1023)});
    return at;
  }, accepted("LATE_COUNT"));

  // a stalled stream of one epoch cut by the next, six samples later
  clear_window(check, h, "MEAS_DROP_COUNT", 0x01C, -2, 10, [&h] {
    h.run_to(h.count + 40);
    uint64_t sample = h.count + 10;
    h.hold_meas = true;
    h.announce(sample, 1);
    h.announce(sample + 6, 2);
    return h.bench.cycle + uint64_t((10 - h.tick_phase) % 10) + 10 * (sample + 6 - h.count);
  }, [&h](uint64_t reference) {
    if (h.bench.cycle < reference + 4) h.run(reference + 4 - h.bench.cycle);
    h.hold_meas = false;
    h.run(400);
  });
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("counter_clear", check.ok(), check.why());
}

// every access is answered three cycles after the request, refused ones included
void test_answer_times(Results &results, Harness &h) {
  Checker check;
  h.restart();
  struct Access {
    const char *what;
    bool write;
    uint16_t offset;
    bool error;
  };
  const Access accesses[] = {{"ID read", false, 0x000, false},
                             {"ID write", true, 0x000, true},
                             {"CONFIG read", false, 0x008, false},
                             {"LATE_COUNT write", true, 0x014, false},
                             {"CHAN_STATUS[0] read", false, 0x100, false},
                             {"CHAN_EPOCH[19] read", false, 0x19C, false},
                             {"CHAN_STATUS[20] read", false, 0x1A0, true},
                             {"CHAN_STATUS[0] write", true, 0x100, true},
                             {"unmapped read", false, 0x020, true}};
  for (const Access &access : accesses) {
    RegResult result = access.write ? h.regs.write(access.offset, 0) : h.regs.read(access.offset);
    check.expect(result.done && result.error == access.error && result.cycles == 3,
                 format("%s answered after %d cycles with error %d, 3 cycles and error %d expected", access.what,
                        result.cycles, result.error, access.error));
  }
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("answer_times", check.ok(), check.why());
}

// first dump after a start: one sample past the carry that wraps the generator, plus the spacing
uint64_t first_dump_sample(const MboxWord &w) {
  uint64_t carries = (uint64_t(w.code.length) << 32) - w.code_fraction;
  uint64_t last_carry = (carries + w.code_word - 1) / w.code_word - 1;
  return w.start_count + last_carry + 1 + uint64_t(w.spacing ? w.spacing : 1);
}

const Written *find_written(const Harness &h, int channel, int gen, int op) {
  for (const auto &w : h.written)
    if (w.word.channel == channel && w.word.gen == gen && w.word.op == op) return &w;
  return nullptr;
}

const SeenAck *find_ack(const Harness &h, int channel, int gen, int op) {
  for (const auto &a : h.acks)
    if (a.ack.channel == channel && a.ack.gen == gen && a.ack.op == op) return &a;
  return nullptr;
}

// After the queues have drained every accepted entry must have been read once, acknowledged once and in its order,
// and a channel's next entry must not have been taken before the acknowledge of the previous one.
void expect_each_once(Checker &check, const Harness &h) {
  std::map<int, std::vector<const Written *>> sent;
  for (const auto &w : h.written) {
    check.expect(w.applied, format("entry never read: %s", describe(w.word).c_str()));
    sent[w.word.channel].push_back(&w);
  }
  std::map<int, std::vector<const SeenAck *>> seen;
  for (const auto &a : h.acks) seen[a.ack.channel].push_back(&a);
  for (int c = 0; c < CHANNELS; c++) {
    auto &words = sent[c];
    auto &answers = seen[c];
    check.expect(words.size() == answers.size(),
                 format("channel %d: %zu entries taken, %zu acknowledges", c, words.size(), answers.size()));
    size_t n = std::min(words.size(), answers.size());
    for (size_t k = 0; k < n; k++) {
      check.expect(answers[k]->ack.gen == words[k]->word.gen && answers[k]->ack.op == words[k]->word.op,
                   format("channel %d acknowledge %zu: gen %d op %d for an entry with gen %d op %d", c, k,
                          answers[k]->ack.gen, answers[k]->ack.op, words[k]->word.gen, words[k]->word.op));
      if (k + 1 < words.size())
        check.expect(words[k + 1]->cycle >= answers[k]->cycle,
                     format("channel %d: entry %zu taken in cycle %llu, before the acknowledge of entry %zu in %llu",
                            c, k + 1, (unsigned long long)words[k + 1]->cycle, k,
                            (unsigned long long)answers[k]->cycle));
    }
  }
  check.expect(h.to_send.empty() && h.timed_sends.empty(), "mailbox words still waiting at the end");
}

// within one engine dumps leave in the order they were written, by sample and then by slot
void expect_engine_order(Checker &check, const Harness &h) {
  for (int engine = 0; engine < CHANNELS / 10; engine++) {
    const CorrDump *last = nullptr;
    for (const auto &d : h.rtl_dumps) {
      if (d.channel / 10 != engine) continue;
      if (last && (d.epoch_count < last->epoch_count ||
                   (d.epoch_count == last->epoch_count && d.channel <= last->channel)))
        check.fail(format("engine %d: dump of channel %d at %llu left after that of channel %d at %llu", engine,
                          d.channel, (unsigned long long)d.epoch_count, last->channel,
                          (unsigned long long)last->epoch_count));
      last = &d;
    }
  }
}

void expect_counters(Checker &check, Harness &h) {
  RegResult discard = h.regs.read(0x010);
  RegResult late = h.regs.read(0x014);
  uint32_t discards = h.model.discard_count + uint32_t(h.dropped_channels);
  check.expect(discard.done && discard.data == discards,
               format("DISCARD_COUNT %u, expected %u", discard.data, discards));
  check.expect(late.done && late.data == h.model.late_count,
               format("LATE_COUNT %u, expected %u", late.data, h.model.late_count));
}

// Words to one slot offered back to back, so that each waits for the acknowledge of the one before it, and words to
// two slots of one engine offered in consecutive cycles at every phase of the sweep. The checks hold for a ready
// that is decoded from the channel or registered, because they use only the cycles in which words were taken.
void test_mbox_back_to_back(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = true;
  const uint32_t half_chip = 0x8000'0000u;

  // chains to one slot, in an order that matters: two updates, op none, another generation
  const int chained[] = {0, 7, 9, 10, 16, 19};
  for (int c : chained) {
    MboxWord start = start_word(c, 10 + c, c % 3, 1 + c % 3, 30000 * (c - 10), 0, 300 + c,
                                0x1111'1111u * uint32_t(c % 7), 1 + c, 100);
    start.code_word = half_chip;
    h.send(start);
    MboxWord first = simple(MBOX_UPDATE, c, 10 + c);
    first.carrier_word = uint32_t(-20000 * c);
    first.code_word = half_chip + 5000;
    first.cn0 = 30;
    first.lock = 1;
    h.send(first);
    MboxWord second = first;
    second.carrier_word = uint32_t(15000 * c + 7);
    second.code_word = half_chip - 3000;
    second.cn0 = 40 + c;
    second.lock = 3;
    h.send(second);
    h.send(simple(MBOX_NONE, c, 10 + c));
    h.send(simple(MBOX_UPDATE, c, 200));
  }
  // words beyond the build, always taken, between words to one slot
  h.send(simple(MBOX_UPDATE, 25, 1));
  h.send(simple(MBOX_UPDATE, 31, 1));
  h.send(simple(MBOX_NONE, 19, 29));
  h.send(simple(MBOX_UPDATE, 127, 1));
  h.send(simple(MBOX_NONE, 19, 29));
  h.run_to(1500);
  h.announce(1700, 3);

  // chains on running slots: update, stop, restart and an update of the new assignment
  for (int c : chained) {
    MboxWord update = simple(MBOX_UPDATE, c, 10 + c);
    update.carrier_word = uint32_t(1000 * c);
    update.code_word = half_chip + 777;
    update.cn0 = 77;
    update.lock = 2;
    h.send(update);
    h.send(simple(MBOX_STOP, c, 40 + c));
    MboxWord again = start_word(c, 60 + c, (c + 1) % 3, 1 + (c + 1) % 3, -11000 * c, 0, h.count + 400, 0x8000'0000u,
                                20 + c, 100);
    again.code_word = half_chip;
    h.send(again);
    MboxWord after = simple(MBOX_UPDATE, c, 60 + c);
    after.carrier_word = uint32_t(3000 * c + 1);
    after.code_word = half_chip + 100;
    after.cn0 = 90;
    after.lock = 1;
    h.send(after);
  }
  h.run_to(2500);
  h.announce(2600, 4);
  h.run_to(3000);

  // pairs in one engine at every phase of the sweep, the second slot after the first and then before it
  struct Pair {
    MboxWord word;
    uint64_t sample;
  };
  std::vector<Pair> pairs;
  int gen = 100;
  for (int round = 0; round < 30; round++) {
    int phase = round % 10;
    int engine = (round + round / 10) % 2;
    int second = round < 10 ? (phase + 1) % 10 : (phase + 9) % 10;
    uint64_t sample = h.count + 5;
    uint64_t cycle = h.tick_cycle(sample) + uint64_t(phase);
    // the last ten rounds pair one slot of each engine, so both acknowledge queues fill in one cycle
    std::pair<int, int> channels = {10 * engine + phase, 10 * engine + second};
    if (round >= 20) channels = {10 * engine + phase, 10 * (1 - engine) + phase};
    for (int channel : {channels.first, channels.second}) {
      int slot = channel % 10;
      MboxWord w = start_word(channel, gen++, slot % 3, 1 + slot % 3, 20000 * (slot - 5), 0, sample + 1,
                              0x0400'0000u * uint32_t(round), 1 + channel, 100);
      w.code_word = half_chip;
      h.send_at(cycle, w);
      pairs.push_back({w, sample});
    }
    h.run_to(sample + 300);
  }
  h.run(400);

  h.compare(check, true, true, true);
  expect_each_once(check, h);
  expect_counters(check, h);

  // a start of a pair is late exactly when its slot reads it after the tick of the start sample
  int consecutive = 0;
  int late = 0;
  for (size_t k = 0; k < pairs.size(); k++) {
    const MboxWord &w = pairs[k].word;
    const Written *taken = find_written(h, w.channel, w.gen, MBOX_START);
    const SeenAck *ack = find_ack(h, w.channel, w.gen, MBOX_START);
    if (!taken || !ack) {
      check.fail(
          format("pair start on channel %d gen %d: %s", w.channel, w.gen, taken ? "no acknowledge" : "not taken"));
      continue;
    }
    if (k % 2 == 1) {
      const Written *before = find_written(h, pairs[k - 1].word.channel, pairs[k - 1].word.gen, MBOX_START);
      if (before && taken->cycle == before->cycle + 1) consecutive++;
      check.expect(before && taken->cycle > before->cycle,
                   format("pair on channels %d and %d taken out of order", pairs[k - 1].word.channel, w.channel));
    }
    bool expect_late = h.read_sample(w.channel, taken->cycle) >= w.start_count;
    late += expect_late;
    check.expect(ack->ack.late == expect_late,
                 format("channel %d gen %d taken in cycle %llu (tick %llu): late %d, expected %d", w.channel, w.gen,
                        (unsigned long long)taken->cycle, (unsigned long long)h.tick_at[pairs[k].sample],
                        ack->ack.late, expect_late));
    if (expect_late) continue;
    const CorrDump *first = nullptr;
    for (const auto &d : h.rtl_dumps)
      if (d.channel == w.channel && d.gen == w.gen) {
        first = &d;
        break;
      }
    uint64_t expected = first_dump_sample(w);
    check.expect(first && first->epoch == 1 && first->epoch_count == expected,
                 format("channel %d gen %d: first dump %s, expected epoch 1 at %llu", w.channel, w.gen,
                        first ? describe(*first).c_str() : "missing", (unsigned long long)expected));
  }
  std::printf("mbox_back_to_back: %d of %zu pairs taken in consecutive cycles, %d of %zu pair starts late\n",
              consecutive, pairs.size() / 2, late, pairs.size());
  check.expect(late > 0 && late < int(pairs.size()),
               format("%d of %zu pair starts late, both outcomes expected", late, pairs.size()));
  expect_engine_order(check, h);
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("mbox_back_to_back", check.ok(), check.why());
}

// An entry under test and the assignment it meets. The epoch at sample M shows the outcome of the read.
struct VisitCase {
  MboxWord word;
  MboxWord before;
  uint64_t epoch = 0;
  uint64_t planned = 0;
};

// the entry a slot latches at sample M, from the chapter's rules and the sample r of the read
void expect_visit_outcome(Checker &check, Harness &h, const VisitCase &v, int &on_plan) {
  const MboxWord &w = v.word;
  const Written *taken = find_written(h, w.channel, w.gen, w.op);
  const SeenAck *ack = find_ack(h, w.channel, w.gen, w.op);
  if (!taken || !ack) {
    check.fail(format("channel %d gen %d op %d: %s", w.channel, w.gen, w.op, taken ? "no acknowledge" : "not taken"));
    return;
  }
  uint64_t r = h.read_sample(w.channel, taken->cycle);
  uint64_t m = v.epoch;
  on_plan += r == v.planned;
  bool late = w.op == MBOX_START && w.start_count <= r;
  check.expect(ack->ack.late == late,
               format("channel %d gen %d read at sample %llu: late %d", w.channel, w.gen, (unsigned long long)r,
                      ack->ack.late));

  // the assignment that processes sample M, if any
  const MboxWord *running = nullptr;
  int gen = v.before.gen;
  if (r > m) {
    if (v.before.start_count <= m) running = &v.before;
  } else {
    gen = w.gen;
    if (w.op == MBOX_START && !late && w.start_count <= m) running = &w;
  }
  const Layout &l = meas_layout();
  const Bits *entry = nullptr;
  for (const auto &b : h.rtl_meas)
    if (l.get(b, "count") == m && int(l.get(b, "channel")) == w.channel) entry = &b;
  if (!entry) {
    check.fail(format("channel %d: no measurement at sample %llu", w.channel, (unsigned long long)m));
    return;
  }
  bool ok = int(l.get(*entry, "gen")) == gen && l.get(*entry, "active") == uint64_t(running != nullptr);
  // on its first sample a slot stands at chip 0 with the start's code fraction and carrier phase 0
  if (ok && running && running->start_count == m)
    ok = l.get(*entry, "epoch") == 0 && l.get(*entry, "chip") == 0 &&
         l.get(*entry, "code_fraction") == running->code_fraction && l.get(*entry, "carrier_cycles") == 0 &&
         l.get(*entry, "carrier_fraction") == 0 && l.get(*entry, "carrier_word") == running->carrier_word &&
         int(l.get(*entry, "cn0")) == running->cn0 && int(l.get(*entry, "lock")) == running->lock;
  check.expect(ok, format("channel %d op %d read at sample %llu, epoch %llu: active %d gen %d, expected active %d "
                          "gen %d",
                          w.channel, w.op, (unsigned long long)r, (unsigned long long)m, int(l.get(*entry, "active")),
                          int(l.get(*entry, "gen")), running != nullptr, gen));

  // a start that was not late dumps first at the sample the code gives
  if (w.op != MBOX_START || late || r > m) return;
  for (const auto &d : h.rtl_dumps)
    if (d.channel == w.channel && d.gen == w.gen) {
      uint64_t expected = first_dump_sample(w);
      check.expect(d.epoch == 1 && d.epoch_count == expected,
                   format("channel %d gen %d: first dump %s, expected epoch 1 at %llu", w.channel, w.gen,
                          describe(d).c_str(), (unsigned long long)expected));
      break;
    }
}

// Starts and stops whose read meets the slot's visit: stops written from one cycle before the read stage to one
// cycle after the write-back, starts for the sample before, at and after the one the slot processes, and entries
// meeting a slot armed for the sample of its visit. With a tick period above 10 the engines wait after slot 9, and
// some of the entries are written while they wait.
void test_visit_edges(Results &results, Harness &h, int period, const char *name) {
  Checker check;
  h.restart();
  h.tick_period = period;
  h.stall_outputs = true;
  const uint32_t half_chip = 0x8000'0000u;
  std::vector<int> gens(CHANNELS, 0);
  auto next_gen = [&gens](int channel) { return gens[channel] = (gens[channel] + 1) % 256; };
  auto assignment = [&](int channel, uint64_t start) {
    int slot = channel % 10;
    MboxWord w = start_word(channel, next_gen(channel), slot % 3, 1 + slot % 3, 25000 * (slot - 4) + 3, 0, start,
                            0x1357'9bdfu * uint32_t(channel + 1), 1 + channel, 50);
    w.code_word = half_chip + uint32_t(slot);
    return w;
  };

  // every slot runs from the start
  for (int c = 0; c < CHANNELS; c++) h.send(assignment(c, 50 + c));
  h.run_to(200);

  enum Kind { STOPS, STARTS, ARMED };
  struct Round {
    Kind kind;
    int offset;
  };
  std::vector<Round> rounds = {{STOPS, -1}, {STOPS, 0}, {STOPS, 1}, {STOPS, 10}, {STOPS, 11}, {STARTS, 0}, {ARMED, 0}};
  std::vector<VisitCase> cases;
  int offset_of_epoch = 0;
  for (int engine = 0; engine < 2; engine++) {
    for (const Round &round : rounds) {
      uint64_t n = h.count + 40;
      std::vector<MboxWord> before(10);
      for (int s = 0; s < 10; s++) {
        before[s] = assignment(10 * engine + s, round.kind == ARMED ? n : h.count + 10);
        h.send(before[s]);
      }
      uint64_t t = h.tick_cycle(n);
      uint64_t epoch = n;
      for (int s = 0; s < 10; s++) {
        int channel = 10 * engine + s;
        VisitCase v;
        v.before = before[s];
        uint64_t write = 0;
        if (round.kind == STOPS) {
          // read stage t + 1 + s, write-back t + 10 + s
          v.word = simple(MBOX_STOP, channel, next_gen(channel));
          write = t + uint64_t(s + round.offset);
          v.planned = n + (round.offset >= 1) + (round.offset > period);
          epoch = round.offset <= 1 ? n : n + 1;
        } else if (round.kind == STARTS) {
          // start samples n - 1 to n + 2, read in sample n by slots 0 to 4 and in n + 1 by slots 5 to 9
          v.word = assignment(channel, n - 1 + uint64_t(s % 4));
          int late_write = s >= 5;
          write = t + uint64_t(s + late_write);
          v.planned = n + uint64_t(late_write);
          epoch = n + 1;
        } else {
          // a slot armed for sample n, read mid-window in n - 1, n, n + 1, or on the last cycle of n or first of n + 1
          v.word = s < 5 ? simple(MBOX_STOP, channel, next_gen(channel)) : assignment(channel, n + 50);
          const int read[5] = {-1, 0, 1, 0, 1};
          int k = s % 5;
          v.planned = n + uint64_t(read[k]);
          write = k < 3 ? t + uint64_t(period * read[k] + s - 5) : t + uint64_t(s + read[k]);
          epoch = n;
        }
        v.epoch = epoch;
        h.send_at(write, v.word);
        cases.push_back(v);
      }
      h.announce_before(epoch, ++offset_of_epoch, 40);
      h.run_to(n + 150);
    }
  }
  h.run(300);

  h.compare(check, true, true, true);
  expect_each_once(check, h);
  expect_counters(check, h);
  expect_engine_order(check, h);
  int on_plan = 0;
  for (const auto &v : cases) expect_visit_outcome(check, h, v, on_plan);
  std::printf("%s: %d of %zu entries read in the planned sample\n", name, on_plan, cases.size());
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check(name, check.ok(), check.why());
}

// sample of the first dump after a given one when the code word changes in that dump's sample
uint64_t next_dump_sample(const MboxWord &start, uint64_t dump, uint32_t word, int periods) {
  uint64_t phase = uint64_t(start.code_fraction) + (dump - start.start_count) * uint64_t(start.code_word);
  uint64_t target = uint64_t(periods) * (uint64_t(start.code.length) << 32);
  uint64_t last_carry = (target - phase + word - 1) / word - 1;
  return dump + last_carry + 1 + uint64_t(start.spacing ? start.spacing : 1);
}

// Updates, stops and a start read in the visit of the sample whose dump is leaving the slot, one sample before
// and one after, each both in the middle of the read window and on its edge. All slots of an engine share the
// code, start and spacing, so they dump on the same sample D.
void test_mbox_at_dump(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = true;
  const uint32_t half_chip = 0x8000'0000u;

  struct Case {
    int op;
    int read;
    bool edge;
  };
  // read sample relative to D, and whether the write is on the last or first cycle of a window
  const Case plan[10] = {{MBOX_UPDATE, -1, false}, {MBOX_UPDATE, 0, false}, {MBOX_UPDATE, 1, false},
                         {MBOX_UPDATE, 0, true},   {MBOX_UPDATE, 1, true},  {MBOX_STOP, 0, false},
                         {MBOX_STOP, 1, false},    {MBOX_START, 0, false},  {MBOX_STOP, 0, true},
                         {MBOX_NONE, 0, false}};
  std::vector<MboxWord> starts(CHANNELS);
  std::vector<MboxWord> entries(CHANNELS);
  std::vector<uint64_t> dump_of(CHANNELS);
  for (int engine = 0; engine < 2; engine++) {
    int d = engine == 0 ? 1 : 3;
    for (int s = 0; s < 10; s++) {
      int c = 10 * engine + s;
      starts[c] = start_word(c, 5 + c, s % 3, d, 21000 * (s - 5) + 11, 0, 400 + 8 * uint64_t(engine), 0x2345'6789u, 7,
                             100);
      starts[c].code_word = half_chip;
      dump_of[c] = first_dump_sample(starts[c]);
      h.send(starts[c]);
    }
  }
  h.run_to(450);
  check.expect(dump_of[10] == dump_of[0] + 10, "the engines do not dump 10 samples apart");

  for (int c = 0; c < CHANNELS; c++) {
    int s = c % 10;
    const Case &k = plan[s];
    uint64_t t = h.tick_cycle(dump_of[c]);
    MboxWord w = simple(k.op, c, starts[c].gen);
    if (k.op == MBOX_UPDATE) {
      w.carrier_word = uint32_t(-9000 * c - 5);
      w.code_word = half_chip + 0x0100'0000u * uint32_t(s + 1) + uint32_t(c / 10);
      w.cn0 = 200 + c;
      w.lock = 3 - c % 4;
    } else if (k.op == MBOX_STOP) {
      w.gen = starts[c].gen + 100;
    } else if (k.op == MBOX_START) {
      w = start_word(c, starts[c].gen + 100, 1, 2, 4000, 0, dump_of[c] + 30, 0, 3, 100);
      w.code_word = half_chip;
    }
    entries[c] = w;
    uint64_t window_end = t + uint64_t(10 * k.read + s);
    h.send_at(k.edge ? window_end + (k.read > 0 ? 1 - 10 : 0) : window_end - 5, w);
  }
  h.announce_before(dump_of[0] + 2, 1, 40);
  h.announce_before(dump_of[10] + 2, 2, 40);
  h.run_to(dump_of[0] + 700);
  h.run(300);

  h.compare(check, true, true, true);
  expect_each_once(check, h);
  expect_counters(check, h);

  expect_engine_order(check, h);
  const Layout &l = meas_layout();
  int on_plan = 0;
  for (int c = 0; c < CHANNELS; c++) {
    const Case &k = plan[c % 10];
    const MboxWord &w = entries[c];
    uint64_t dump = dump_of[c];
    const Written *taken = find_written(h, c, w.gen, w.op);
    if (!taken) {
      check.fail(format("channel %d: entry not taken", c));
      continue;
    }
    uint64_t r = h.read_sample(c, taken->cycle);
    on_plan += r == dump + uint64_t(k.read);

    std::vector<const CorrDump *> own;
    for (const auto &d : h.rtl_dumps)
      if (d.channel == c && d.gen == starts[c].gen) own.push_back(&d);
    bool at_dump = !own.empty() && own[0]->epoch_count == dump;
    bool stopped = k.op == MBOX_STOP || k.op == MBOX_START;
    check.expect(at_dump == (!stopped || r > dump),
                 format("channel %d, op %d read at D%+d: dump at D %s", c, k.op, int(int64_t(r) - int64_t(dump)),
                        at_dump ? "seen" : "missing"));
    if (stopped) {
      check.expect(own.size() == size_t(at_dump), format("channel %d: %zu dumps of the stopped assignment", c,
                                                          own.size()));
    } else {
      // new words from D when read by D, else at the next epoch only
      bool now = k.op == MBOX_UPDATE && r <= dump;
      uint64_t next = next_dump_sample(starts[c], dump, now ? w.code_word : starts[c].code_word, 2);
      check.expect(own.size() >= 2 && own[1]->epoch_count == next,
                   format("channel %d, op %d read at D%+d: second dump at %llu, expected %llu", c, k.op,
                          int(int64_t(r) - int64_t(dump)),
                          (unsigned long long)(own.size() >= 2 ? own[1]->epoch_count : 0),
                          (unsigned long long)next));
    }

    for (const auto &b : h.rtl_meas) {
      if (int(l.get(b, "channel")) != c || l.get(b, "count") != dump + 2) continue;
      bool update = k.op == MBOX_UPDATE;
      uint32_t word = update && r <= dump ? w.carrier_word : starts[c].carrier_word;
      bool ok = l.get(b, "active") == uint64_t(!stopped) && int(l.get(b, "gen")) == w.gen &&
                (stopped || (l.get(b, "carrier_word") == word &&
                             int(l.get(b, "cn0")) == (update ? w.cn0 : starts[c].cn0)));
      check.expect(ok, format("channel %d, op %d read at D%+d: epoch D + 2 active %d gen %d carrier word %08x cn0 %d",
                              c, k.op, int(int64_t(r) - int64_t(dump)), int(l.get(b, "active")),
                              int(l.get(b, "gen")), uint32_t(l.get(b, "carrier_word")), int(l.get(b, "cn0"))));
    }
  }
  std::printf("mbox_at_dump: %d of 20 entries read in the planned sample\n", on_plan);
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("mbox_at_dump", check.ok(), check.why());
}

// Every slot of both engines latches on the epoch sample itself: running slots against their phase computed from
// the start, and slots that start or stop on that sample or next to it. Announcements come 1, 9 and 200 cycles
// before the tick of the epoch sample.
void test_latch_every_slot(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = true;
  std::mt19937 rng(29);
  std::vector<int> gens(CHANNELS, 0);
  auto next_gen = [&gens](int channel) { return gens[channel] = (gens[channel] + 1) % 256; };
  auto assignment = [&](int channel, uint64_t start) {
    int length = channel % 4 == 0 ? 0 : 60 + 41 * channel;
    MboxWord w = start_word(channel, next_gen(channel), channel % 3, 1 + channel % 3,
                            int32_t(rng() % 3000000) - 1500000, int32_t(rng() % 4000) - 2000, start, uint32_t(rng()),
                            1 + channel, length);
    if (channel % 4 == 1) w.code_word = 0x9000'0000u + uint32_t(rng() % 0x1000'0000u);
    return w;
  };

  // slots left running on both engines on both engines, one with a carrier word above one cycle in two samples
  std::vector<MboxWord> current(CHANNELS);
  for (int c = 0; c < CHANNELS; c++) {
    current[c] = assignment(c, 100 + 3 * uint64_t(c));
    if (c == 11) current[c].carrier_word = 0xA000'0001u;
    h.send(current[c]);
  }
  h.run_to(400);

  enum Kind { RUNS, ARMED_AT, ARMED_AFTER, STOP, START_AT, START_LATE };
  struct Special {
    int channel;
    Kind kind;
    int read;
    bool edge;
  };
  // read sample relative to S, in the middle of the window or on its last cycle
  const Special specials[] = {{3, ARMED_AT, -30, false},  {4, ARMED_AFTER, -30, false}, {5, STOP, 0, false},
                              {6, STOP, -1, false},       {7, STOP, 1, false},          {13, START_AT, 0, false},
                              {14, START_AT, 1, false},   {15, ARMED_AT, -1, false},    {16, START_LATE, 0, false},
                              {17, STOP, 0, true},        {12, START_AT, 0, true},      {9, ARMED_AT, -1, true}};
  const int leads[] = {1, 9, 200};
  struct Expect {
    int gen = 0;
    const MboxWord *run = nullptr;
  };
  std::map<uint64_t, std::vector<Expect>> expected;
  std::deque<MboxWord> kept;
  struct Entry {
    const Special *special;
    const MboxWord *word;
    uint64_t epoch;
  };
  std::vector<Entry> entries;
  for (int round = 0; round < 3; round++) {
    uint64_t epoch = h.count + 200 + uint64_t(round);
    for (const Special &sp : specials) {
      current[sp.channel] = assignment(sp.channel, h.count + 10);
      h.send(current[sp.channel]);
    }
    h.run_to(h.count + 20);
    uint64_t t = h.tick_cycle(epoch);
    std::vector<Expect> outcome(CHANNELS);
    for (int c = 0; c < CHANNELS; c++) {
      kept.push_back(current[c]);
      outcome[c] = Expect{current[c].gen, &kept.back()};
    }
    expected[epoch] = outcome;
    for (const Special &sp : specials) {
      int c = sp.channel;
      MboxWord w;
      if (sp.kind == STOP)
        w = simple(MBOX_STOP, c, next_gen(c));
      else
        w = assignment(c, epoch + (sp.kind == ARMED_AFTER) + 5 * (sp.kind == START_AT));
      uint64_t window_end = t + uint64_t(10 * sp.read + c % 10);
      h.send_at(sp.edge ? window_end : window_end - 5, w);
      kept.push_back(w);
      entries.push_back({&sp, &kept.back(), epoch});
    }
    h.announce_before(epoch, 100 + round, leads[round]);
    h.run_to(epoch + 200);
  }
  h.run(300);

  h.compare(check, true, true, true);
  expect_each_once(check, h);
  expect_counters(check, h);
  expect_engine_order(check, h);

  // outcome of each entry from the sample in which its slot read it
  int on_plan = 0;
  for (const Entry &e : entries) {
    const MboxWord &w = *e.word;
    const Written *taken = find_written(h, w.channel, w.gen, w.op);
    if (!taken) {
      check.fail(format("channel %d gen %d: entry not taken", w.channel, w.gen));
      continue;
    }
    uint64_t r = h.read_sample(w.channel, taken->cycle);
    on_plan += r == e.epoch + uint64_t(int64_t(e.special->read));
    if (r > e.epoch) continue;
    bool runs = w.op == MBOX_START && w.start_count > r && w.start_count <= e.epoch;
    expected[e.epoch][w.channel] = Expect{w.gen, runs ? &w : nullptr};
  }
  std::printf("latch_every_slot: %d of %zu entries read in the planned sample\n", on_plan, entries.size());

  const Layout &l = meas_layout();
  for (const auto &[epoch, outcome] : expected) {
    int seen = 0;
    for (const auto &b : h.rtl_meas) {
      if (l.get(b, "count") != epoch) continue;
      seen++;
      int c = int(l.get(b, "channel"));
      const Expect &e = outcome[c];
      const MboxWord *w = e.run;
      bool ok = int(l.get(b, "gen")) == e.gen && l.get(b, "active") == uint64_t(w != nullptr);
      if (ok && w) {
        // phase from the start: every sample before S advanced the code and carrier by their words
        int length = w->code.length;
        uint64_t samples = epoch - w->start_count;
        uint64_t code = uint64_t(w->code_fraction) + samples * uint64_t(w->code_word);
        uint64_t chips = code >> 32;
        uint64_t carrier = samples * uint64_t(int64_t(int32_t(w->carrier_word)));
        ok = l.get(b, "epoch") == chips / uint64_t(length) && l.get(b, "chip") == chips % uint64_t(length) &&
             l.get(b, "code_fraction") == uint32_t(code) && l.get(b, "carrier_cycles") == uint32_t(carrier >> 32) &&
             l.get(b, "carrier_fraction") == uint32_t(carrier) && l.get(b, "carrier_word") == w->carrier_word &&
             int(l.get(b, "cn0")) == w->cn0 && int(l.get(b, "lock")) == w->lock;
      }
      check.expect(ok, format("epoch %llu channel %d: active %d gen %d E %u chip %u phi %08x K %08x theta %08x, "
                              "expected active %d gen %d",
                              (unsigned long long)epoch, c, int(l.get(b, "active")), int(l.get(b, "gen")),
                              uint32_t(l.get(b, "epoch")), uint32_t(l.get(b, "chip")),
                              uint32_t(l.get(b, "code_fraction")), uint32_t(l.get(b, "carrier_cycles")),
                              uint32_t(l.get(b, "carrier_fraction")), w != nullptr, e.gen));
    }
    check.expect(seen == CHANNELS, format("epoch %llu: %d entries", (unsigned long long)epoch, seen));
  }
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("latch_every_slot", check.ok(), check.why());
}

// Reset asserted in each of the ten slot cycles of a sweep in which every slot dumps and latches an epoch, with one
// mailbox entry being acknowledged and one waiting. A mailbox word is offered through the reset and a register read
// starts in the first cycle after it.
void test_reset_mid_sweep(Results &results, Harness &h) {
  Checker check;
  const uint32_t half_chip = 0x8000'0000u;
  int both_planted = 0;
  for (int k = 0; k < 10; k++) {
    h.restart();
    h.stall_outputs = true;
    std::vector<MboxWord> starts(CHANNELS);
    for (int c = 0; c < CHANNELS; c++) {
      starts[c] = start_word(c, 30 + c, c % 3, 2, 17000 * (c - 9), 0, 100, 0x3000'0000u, 1 + c, 100);
      starts[c].code_word = half_chip;
      h.send(starts[c]);
    }
    // the second dump of every slot falls on the sample of the reset sweep
    uint64_t sample = first_dump_sample(starts[0]) + 200;
    h.announce_before(sample, 9, 40);
    // counters to be cleared by the reset
    h.send(simple(MBOX_UPDATE, 25, 1));
    h.send(simple(MBOX_NONE, 19, 49));
    h.send(start_word(18, 48, 0, 1, 0, 0, 1, 0, 1, 100));
    h.send(starts[18]);
    h.run_to(sample - 5);
    h.hold_dumps = true;
    uint64_t reset_cycle = h.tick_cycle(sample) + 1 + uint64_t(k);
    // one entry read a cycle before the reset, one that would be read in its first cycle
    MboxWord update = simple(MBOX_UPDATE, 10 + (k + 9) % 10, starts[10 + (k + 9) % 10].gen);
    update.carrier_word = 12345;
    h.send_at(reset_cycle - 2, update);
    h.send_at(reset_cycle - 1, simple(MBOX_STOP, k, 99));
    h.run(reset_cycle - h.bench.cycle);
    bool planted = find_written(h, update.channel, update.gen, MBOX_UPDATE) && find_written(h, k, 99, MBOX_STOP);
    both_planted += planted;

    h.bench.assert_reset();
    h.clear();
    h.ticking = false;
    h.hold_dumps = false;
    h.offer_in_reset = true;
    h.taken_in_reset = 0;
    h.busy_in_reset = 0;
    int held = (k + 3) % CHANNELS;
    MboxWord offered = start_word(held, 7, 1, 3, -40000, 0, 300, 0x0800'0000u, 12, 100);
    offered.code_word = half_chip;
    h.send(offered);
    h.run(4);
    h.bench.top.rst_n = 1;
    uint64_t first_cycle = h.bench.cycle;

    // registers answer from the first cycle after reset and hold no state from before it
    int watched = k % 2 ? 10 + k : k;
    RegResult first = h.regs.read(uint16_t((k % 2 ? 0x104 : 0x100) + 8 * watched));
    check.expect(first.done && !first.error && first.data == 0 && first.cycles == 3,
                 format("reset in slot cycle %d: register read in the first cycle after reset answered %d after %d "
                        "cycles with %08x",
                        k, first.done, first.cycles, first.data));
    for (int c = 0; c < CHANNELS; c++) {
      RegResult status = h.regs.read(uint16_t(0x100 + 8 * c));
      RegResult epoch = h.regs.read(uint16_t(0x104 + 8 * c));
      uint32_t mask = c == held ? 0xffffu : 0xffff'ffffu;
      check.expect((status.data & mask) == 0 && epoch.data == 0,
                   format("reset in slot cycle %d: channel %d CHAN_STATUS %08x CHAN_EPOCH %u after reset", k, c,
                          status.data, epoch.data));
    }
    check.expect(h.taken_in_reset == 0 && h.busy_in_reset == 0,
                 format("reset in slot cycle %d: %d words taken and %d cycles with a valid or ready high in reset", k,
                        h.taken_in_reset, h.busy_in_reset));
    check.expect(!h.written.empty() && h.written[0].cycle > first_cycle,
                 format("reset in slot cycle %d: offered word taken in the first cycle after reset", k));

    // the sample count starts again from 0, with the noise register at all ones
    h.count = 0;
    h.tick_phase = 0;
    h.ticking = true;
    h.offer_in_reset = false;
    MboxWord again = start_word(10 + k, 8, 2, 1, 25000, 0, 350, 0, 13, 100);
    again.code_word = half_chip;
    h.send(again);
    h.announce(150, 5);
    h.run_to(1000);
    h.run(300);

    h.compare(check, true, true, true);
    expect_each_once(check, h);
    expect_engine_order(check, h);
    expect_counters(check, h);
    size_t own = 0;
    for (const auto &d : h.rtl_dumps) {
      bool fresh = (d.channel == held && d.gen == 7) || (d.channel == 10 + k && d.gen == 8);
      check.expect(fresh, format("reset in slot cycle %d: dump after reset %s", k, describe(d).c_str()));
      if (d.channel == held && own++ == 0)
        check.expect(d.epoch_count == first_dump_sample(offered),
                     format("reset in slot cycle %d: first dump of channel %d at %llu", k, held,
                            (unsigned long long)d.epoch_count));
    }
    check.expect(own >= 3, format("reset in slot cycle %d: %zu dumps of channel %d after reset", k, own, held));
    check.expect(bench_errors(h) == 0, format("reset in slot cycle %d: design assertion failed", k));
  }
  std::printf("reset_mid_sweep: both entries planted before the reset in %d of 10 runs\n", both_planted);
  results.check("reset_mid_sweep", check.ok(), check.why());
}

// The visible latencies of the chapter with one request in flight and outputs never stalled: acknowledge s + 5 and
// dump s + 10 cycles after the tick, first measurement entry 22 cycles after it. "Or more" in the chapter covers
// waiting behind other engines and stalls, so with neither the figures are taken as exact.
void test_visible_latencies(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = false;
  h.run_to(50);
  const uint32_t half_chip = 0x8000'0000u;
  std::map<std::string, std::map<int64_t, int>> seen;
  auto note = [&seen](const std::string &what, int64_t delay) { seen[what][delay]++; };
  for (int c = 0; c < CHANNELS; c++) {
    int s = c % 10;
    MboxWord w = start_word(c, 1 + c, c % 3, 1 + c % 3, 30000, 0, h.count + 20, 0x1000'0000u * uint32_t(s), 1 + c, 50);
    w.code_word = half_chip;
    h.send(w);
    uint64_t dump = first_dump_sample(w);
    h.run_to(dump + 5);
    h.run(40);
    MboxWord stop = simple(MBOX_STOP, c, 101 + c);
    h.send(stop);
    h.run(60);

    for (const MboxWord *word : {&w, &stop}) {
      const Written *taken = find_written(h, c, word->gen, word->op);
      const SeenAck *ack = find_ack(h, c, word->gen, word->op);
      if (!taken || !ack) {
        check.fail(format("channel %d op %d: no acknowledge", c, word->op));
        continue;
      }
      uint64_t tick = h.tick_at[h.read_sample(c, taken->cycle)];
      note("acknowledge", int64_t(ack->cycle - tick) - s);
      check.expect(ack->cycle - tick == uint64_t(s + 5),
                   format("channel %d op %d: acknowledge %llu cycles after the tick of its read, %d expected", c,
                          word->op, (unsigned long long)(ack->cycle - tick), s + 5));
    }
    size_t k = 0;
    while (k < h.rtl_dumps.size() && !(h.rtl_dumps[k].channel == c && h.rtl_dumps[k].gen == w.gen)) k++;
    if (k == h.rtl_dumps.size() || h.rtl_dumps[k].epoch_count != dump) {
      check.fail(format("channel %d: no dump at sample %llu", c, (unsigned long long)dump));
      continue;
    }
    uint64_t delay = h.dump_cycles[k] - h.tick_at[dump];
    note("dump", int64_t(delay) - s);
    check.expect(delay == uint64_t(s + 10),
                 format("channel %d: dump %llu cycles after the tick of its sample, %d expected", c,
                        (unsigned long long)delay, s + 10));
  }

  // epochs with every slot idle and with one slot running
  for (int k = 0; k < 3; k++) {
    if (k == 2) h.send(start_word(13, 9, 0, 2, 5000, 0, h.count + 10, 0, 4, 50));
    uint64_t sample = h.count + 30;
    size_t first = h.rtl_meas.size();
    h.announce_before(sample, k, k == 0 ? 1 : 40);
    h.run_to(sample + 20);
    if (h.rtl_meas.size() < first + CHANNELS) {
      check.fail(format("epoch %llu: %zu entries", (unsigned long long)sample, h.rtl_meas.size() - first));
      continue;
    }
    uint64_t delay = h.meas_cycles[first] - h.tick_at[sample];
    note("measurement", int64_t(delay));
    check.expect(delay == 22, format("epoch %llu: first entry %llu cycles after the tick, 22 expected",
                                     (unsigned long long)sample, (unsigned long long)delay));
  }
  h.run(100);
  h.compare(check, true, true, true);
  std::string text;
  for (const auto &[what, delays] : seen)
    for (const auto &[delay, n] : delays)
      text += format(" %s %s%lld (%d)", what.c_str(), what == "measurement" ? "" : "s + ", (long long)delay, n);
  std::printf("visible_latencies: cycles after the tick:%s\n", text.c_str());
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("visible_latencies", check.ok(), check.why());
}

// First dumps of 1,023- and 10,230-chip codes at spacings 1 to 3 with the nominal code word. One slot of each pair
// reads an update while armed, so its words wait for the first dump sample D. The first two dumps fall where the code
// puts them, the half latch follows the code length, and an epoch at D or D - 1 shows the carrier word in force.
void test_first_dump_after_start(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = true;
  struct Case {
    int channel;
    int length;
    int spacing;
    bool update;
  };
  std::vector<Case> cases;
  for (int k = 0; k < 6; k++) {
    cases.push_back({k, k < 3 ? 1023 : 10230, 1 + k % 3, false});
    cases.push_back({10 + k, k < 3 ? 1023 : 10230, 1 + k % 3, true});
  }
  std::map<int, MboxWord> starts;
  std::map<int, MboxWord> updates;
  for (const Case &c : cases) {
    uint64_t start = 200 + 100 * uint64_t(c.channel);
    int length = c.length == 10230 ? 0 : c.length;
    MboxWord w = start_word(c.channel, 30 + c.channel, c.channel % 3, c.spacing, 40000 * (c.channel % 7) - 120000, 0,
                            start, 0x0123'4567u * uint32_t(c.channel + 1), 1 + c.channel, length);
    starts[c.channel] = w;
    h.send(w);
    if (!c.update) continue;
    MboxWord u = simple(MBOX_UPDATE, c.channel, w.gen);
    u.carrier_word = uint32_t(w.carrier_word + 90001);
    u.code_word = CODE_NOMINAL + 2500 - 1000 * uint32_t(c.spacing);
    u.cn0 = 11 + c.channel;
    u.lock = 3 - c.channel % 4;
    updates[c.channel] = u;
    h.send(u);
  }
  check.expect(starts[3].code.length == 10230, format("full code of %d chips", starts[3].code.length));

  // epochs on the first dump sample of even update slots and the sample before it on odd ones
  std::map<int, uint64_t> epoch_of;
  for (const Case &c : cases) {
    if (!c.update) continue;
    uint64_t dump = first_dump_sample(starts[c.channel]);
    epoch_of[c.channel] = dump - uint64_t(c.channel % 2);
    h.announce_before(epoch_of[c.channel], c.channel, 40);
  }
  uint64_t end = 0;
  for (const Case &c : cases) {
    const MboxWord &w = starts[c.channel];
    uint64_t dump = first_dump_sample(w);
    uint32_t word = c.update ? updates[c.channel].code_word : w.code_word;
    end = std::max(end, next_dump_sample(w, dump, word, 2));
  }
  h.run_to(end + 50);
  h.run(300);

  h.compare(check, true, true, true);
  expect_each_once(check, h);
  expect_counters(check, h);

  const Layout &l = meas_layout();
  for (const Case &c : cases) {
    const MboxWord &w = starts[c.channel];
    std::vector<const CorrDump *> own;
    for (const auto &d : h.rtl_dumps)
      if (d.channel == c.channel && d.gen == w.gen) own.push_back(&d);
    uint64_t first = first_dump_sample(w);
    uint32_t word = c.update ? updates[c.channel].code_word : w.code_word;
    uint64_t second = next_dump_sample(w, first, word, 2);
    std::string kind = format("channel %d (%d chips, d = %d%s)", c.channel, c.length, c.spacing,
                              c.update ? ", update" : "");
    if (own.size() < 2) {
      check.fail(format("%s: %zu dumps", kind.c_str(), own.size()));
      continue;
    }
    check.expect(own[0]->epoch == 1 && own[0]->epoch_count == first,
                 format("%s: first dump %s, expected epoch 1 at %llu", kind.c_str(), describe(*own[0]).c_str(),
                        (unsigned long long)first));
    check.expect(own[1]->epoch == 2 && own[1]->epoch_count == second,
                 format("%s: second dump %s, expected epoch 2 at %llu", kind.c_str(), describe(*own[1]).c_str(),
                        (unsigned long long)second));
    for (size_t k = 0; k < 2; k++) {
      bool latched = own[k]->ip_half != 0 || own[k]->qp_half != 0;
      check.expect(latched == (c.length == 10230),
                   format("%s: dump %zu with half (%d, %d)", kind.c_str(), k, own[k]->ip_half, own[k]->qp_half));
    }
    if (!c.update) continue;

    // the new carrier word from D on, C/N0 and lock at once
    const MboxWord &u = updates[c.channel];
    uint64_t epoch = epoch_of[c.channel];
    bool found = false;
    for (const auto &b : h.rtl_meas) {
      if (l.get(b, "count") != epoch || int(l.get(b, "channel")) != c.channel) continue;
      found = true;
      uint32_t carrier = epoch == first ? u.carrier_word : w.carrier_word;
      check.expect(l.get(b, "active") == 1 && l.get(b, "epoch") == 1 && l.get(b, "carrier_word") == carrier &&
                       int(l.get(b, "cn0")) == u.cn0 && int(l.get(b, "lock")) == u.lock,
                   format("%s: epoch at D%+d active %d E %u carrier word %08x cn0 %d, expected E 1 word %08x cn0 %d",
                          kind.c_str(), int(int64_t(epoch) - int64_t(first)), int(l.get(b, "active")),
                          uint32_t(l.get(b, "epoch")), uint32_t(l.get(b, "carrier_word")), int(l.get(b, "cn0")),
                          carrier, u.cn0));
    }
    check.expect(found, format("%s: no measurement at %llu", kind.c_str(), (unsigned long long)epoch));
  }
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("first_dump_after_start", check.ok(), check.why());
}

// Every acknowledge field for every op: starts in time and late, stops, applied updates, updates with another
// generation and to an idle slot, and op MBOX_NONE, on every channel of both engines, with generations that use all
// eight bits. Entries for channels beyond the build are mixed in and must not be acknowledged.
void test_mbox_ack_fields(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = true;
  h.run_to(100);
  const uint32_t half_chip = 0x8000'0000u;
  const int rounds = 9;
  std::vector<int> current(CHANNELS, 0);
  for (int round = 0; round < rounds; round++) {
    for (int c = 0; c < CHANNELS; c++) {
      int gen = (0x35 * c + 0x80 * (round % 2) + round) & 0xff;
      if (c == 0) gen = round % 2 ? 0xff : 0x00;
      MboxWord w;
      switch (round) {
        case 0:
        case 7:
          w = start_word(c, gen, c % 3, 1 + c % 3, 3000 * c, 0, h.count + 400, 0, 1 + c, 60);
          w.code_word = half_chip;
          current[c] = gen;
          break;
        case 1:
          w = simple(MBOX_UPDATE, c, current[c]);
          w.carrier_word = 777 * uint32_t(c);
          w.code_word = half_chip + 99;
          w.cn0 = 200 + c;
          break;
        case 2:
          w = simple(MBOX_UPDATE, c, current[c] ^ 0x80);
          break;
        case 3:
          w = simple(MBOX_NONE, c, gen);
          break;
        case 4:
          w = simple(MBOX_STOP, c, gen);
          current[c] = gen;
          break;
        case 5:
          // same generation as the stop, to an idle slot
          w = simple(MBOX_UPDATE, c, current[c]);
          break;
        case 6:
          w = start_word(c, gen, 0, 1, 0, 0, 1 + uint64_t(c), 0, 1 + c, 60);
          break;
        default:
          w = simple(MBOX_NONE, c, 0);
      }
      h.send(w);
    }
    h.send(simple(MBOX_UPDATE, CHANNELS + round, 1));
    h.send(simple(MBOX_NONE, 127 - round, 2));
    h.run_to(h.count + 300);
  }
  h.run(300);

  h.compare(check, true, true, false);
  expect_each_once(check, h);
  expect_counters(check, h);

  std::map<int, std::deque<const Written *>> sent;
  for (const auto &w : h.written) sent[w.word.channel].push_back(&w);
  std::map<std::string, int> kinds;
  int high_gen = 0;
  for (const auto &a : h.acks) {
    const MboxAck &ack = a.ack;
    if (ack.channel >= CHANNELS) {
      check.fail(format("acknowledge for channel %d", ack.channel));
      continue;
    }
    auto &queue = sent[ack.channel];
    if (queue.empty()) {
      check.fail(format("acknowledge for channel %d without an entry", ack.channel));
      continue;
    }
    const Written *w = queue.front();
    queue.pop_front();
    uint64_t r = h.read_sample(ack.channel, w->cycle);
    bool late = w->word.op == MBOX_START && w->word.start_count <= r;
    check.expect(ack.gen == w->word.gen && ack.op == w->word.op && ack.late == late,
                 format("channel %d: acknowledge gen %d op %d late %d for an entry with gen %d op %d read at %llu, "
                        "late %d expected",
                        ack.channel, ack.gen, ack.op, ack.late, w->word.gen, w->word.op, (unsigned long long)r, late));
    kinds[format("op %d late %d", ack.op, ack.late)]++;
    high_gen += ack.gen >= 0x80;
  }
  std::string text;
  for (const auto &[kind, n] : kinds) text += format(" %s (%d)", kind.c_str(), n);
  std::printf("mbox_ack_fields: acknowledges%s, %d with generation bit 7 set\n", text.c_str(), high_gen);
  check.expect(kinds.size() == 5 && high_gen > 0, format("acknowledge kinds:%s", text.c_str()));
  uint32_t discards = h.model.discard_count + uint32_t(h.dropped_channels);
  check.expect(h.model.discard_count == 4 * CHANNELS && h.dropped_channels == 2 * rounds,
               format("%u discards in the model, %d entries beyond the build", discards, h.dropped_channels));
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("mbox_ack_fields", check.ok(), check.why());
}

// drn_time announces sample S two cycles after the tick of S - 2, 18 cycles ahead at a tick every 10 cycles
constexpr int ANNOUNCE_LEAD = 18;

struct StreamTally {
  int epochs = 0;
  int delivered = 0;
  int whole = 0;
  int cut = 0;
  int mislabelled = 0;
  uint32_t dropped = 0;
};

bool same_latch(const Layout &l, const Bits &b, const MeasEntry &m) {
  return l.get(b, "channel") == uint64_t(m.channel) && l.get(b, "gen") == uint64_t(m.gen) &&
         l.get(b, "active") == uint64_t(m.active) && l.get(b, "epoch") == m.epoch &&
         l.get(b, "chip") == uint64_t(m.chip) && l.get(b, "code_fraction") == m.code_fraction &&
         l.get(b, "carrier_cycles") == m.carrier_cycles && l.get(b, "carrier_fraction") == m.carrier_fraction &&
         l.get(b, "carrier_word") == m.carrier_word && l.get(b, "cn0") == uint64_t(m.cn0) &&
         l.get(b, "lock") == uint64_t(m.lock);
}

// Every entry taken against the model's latch of its channel at the entry's count and the offset announced for that
// count, the stream in runs of one count that start at channel 0 and rise by one with last on the last channel, and
// every announced epoch either delivered whole or its missing entries in MEAS_DROP_COUNT. The model latches every
// announced sample, so an entry sent with the label of another epoch shows as a mismatch and is traced to its latch.
StreamTally expect_meas_stream(Checker &check, Harness &h, const std::string &name) {
  StreamTally tally;
  const Layout &l = meas_layout();
  std::map<std::pair<uint64_t, int>, const MeasEntry *> latches;
  for (const auto &m : h.model.meas) latches[{m.count, m.channel}] = &m;
  std::map<uint64_t, int> per_count;
  uint64_t run_count = 0;
  int previous = -1;
  for (size_t k = 0; k < h.rtl_meas.size(); k++) {
    const Bits &b = h.rtl_meas[k];
    uint64_t count = l.get(b, "count");
    int channel = int(l.get(b, "channel"));
    int64_t offset = int64_t(l.get(b, "offset"));
    bool last = l.get(b, "last") != 0;
    per_count[count]++;

    // runs of one count
    bool start_of_run = k == 0 || count != run_count;
    if (start_of_run) {
      check.expect(channel == 0, format("%s: entry %zu (count %llu) opens its run with channel %d", name.c_str(), k,
                                        (unsigned long long)count, channel));
      check.expect(k == 0 || count > run_count,
                   format("%s: entry %zu with count %llu after count %llu", name.c_str(), k,
                          (unsigned long long)count, (unsigned long long)run_count));
    } else {
      check.expect(channel == previous + 1,
                   format("%s: entry %zu, channel %d after channel %d within count %llu", name.c_str(), k, channel,
                          previous, (unsigned long long)count));
    }
    check.expect(last == (channel == CHANNELS - 1),
                 format("%s: entry %zu, channel %d with last %d", name.c_str(), k, channel, int(last)));
    run_count = count;
    previous = channel;

    // the latch the entry names
    auto it = latches.find({count, channel});
    auto announced = h.epoch_at.find(count);
    if (it == latches.end() || announced == h.epoch_at.end()) {
      check.fail(format("%s: entry %zu, channel %d with count %llu, which was not announced", name.c_str(), k,
                        channel, (unsigned long long)count));
      continue;
    }
    if (same_latch(l, b, *it->second) && offset == announced->second) continue;
    tally.mislabelled++;
    std::string source = "no latch of the model";
    for (const auto &m : h.model.meas)
      if (m.channel == channel && same_latch(l, b, m)) {
        source = format("the latch of count %llu (offset %lld)", (unsigned long long)m.count, (long long)m.offset);
        break;
      }
    check.fail(format("%s: entry %zu, channel %d sent with count %llu offset %lld, holds %s", name.c_str(), k,
                      channel, (unsigned long long)count, (long long)offset, source.c_str()));
  }

  // each announced epoch whole or counted, and at most two entries of a cut epoch after the tick that cut it
  for (auto it = h.epoch_at.begin(); it != h.epoch_at.end(); ++it) {
    uint64_t count = it->first;
    tally.epochs++;
    int n = per_count.count(count) ? per_count[count] : 0;
    (n == CHANNELS ? tally.whole : tally.cut)++;
    auto next = std::next(it);
    if (n == CHANNELS || next == h.epoch_at.end() || !h.tick_at.count(next->first)) continue;
    uint64_t cut = h.tick_at[next->first];
    int after = 0;
    for (size_t k = 0; k < h.rtl_meas.size(); k++)
      after += l.get(h.rtl_meas[k], "count") == count && h.meas_cycles[k] >= cut;
    check.expect(after <= 2, format("%s: %d entries of epoch %llu taken after the tick of epoch %llu", name.c_str(),
                                    after, (unsigned long long)count, (unsigned long long)next->first));
  }
  tally.delivered = int(h.rtl_meas.size());
  RegResult drops = h.regs.read(0x01C);
  tally.dropped = drops.data;
  uint32_t expected = uint32_t(tally.epochs * CHANNELS - tally.delivered);
  check.expect(drops.done && !drops.error && drops.data == expected,
               format("%s: MEAS_DROP_COUNT %u for %d epochs and %d entries delivered, %u expected", name.c_str(),
                      drops.data, tally.epochs, tally.delivered, expected));
  return tally;
}

// slots for the epoch tests: most run with their own words, channels 6 and 17 stay idle
void start_meas_slots(Harness &h, uint32_t seed) {
  std::mt19937 rng(seed);
  for (int c = 0; c < CHANNELS; c++) {
    if (c == 6 || c == 17) continue;
    h.send(start_word(c, 1 + c, c % 3, 1 + c % 3, int32_t(rng() % 2000000) - 1000000, int32_t(rng() % 4000) - 2000,
                      100 + 5 * uint64_t(c), uint32_t(rng()), 1 + c, 200 + 17 * c));
  }
  h.run_to(400);
}

// announces epochs as drn_time does for the given samples, each with an offset of its own
void announce_all(Harness &h, const std::vector<uint64_t> &samples) {
  for (uint64_t s : samples) h.announce_before(s, int64_t(s) * 7 - 50000, ANNOUNCE_LEAD);
}

std::string describe_tally(const StreamTally &t) {
  return format("%d epochs, %d whole, %d cut, %d entries delivered, %d mislabelled, MEAS_DROP_COUNT %u", t.epochs,
                t.whole, t.cut, t.delivered, t.mislabelled, t.dropped);
}

// EPOCH_PERIOD 1 for 20 samples on its own, then 1 for 20 samples followed by 2 for ten epochs, as drn_time
// announces them, with meas_ready high. An epoch far from the others then has to stream whole. MEAS_DROP_COUNT is
// read after each group, so the report shows where entries went missing.
void test_epoch_period_1_and_2(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = false;
  start_meas_slots(h, 41);
  std::vector<std::vector<uint64_t>> groups(3);
  uint64_t first = h.count + 40;
  for (int k = 0; k < 20; k++) groups[0].push_back(first + uint64_t(k));
  first = groups[0].back() + 300;
  for (int k = 0; k < 20; k++) groups[1].push_back(first + uint64_t(k));
  for (int k = 1; k <= 10; k++) groups[1].push_back(first + 19 + 2 * uint64_t(k));
  groups[2].push_back(groups[1].back() + 300);
  const char *names[3] = {"P = 1", "P = 1 then 2", "alone"};
  std::string text;
  uint32_t counted = 0;
  const Layout &l = meas_layout();
  for (int g = 0; g < 3; g++) {
    announce_all(h, groups[g]);
    h.run_to(groups[g].back() + 100);
    RegResult drops = h.regs.read(0x01C);
    int sent = 0;
    for (const auto &b : h.rtl_meas) {
      uint64_t count = l.get(b, "count");
      sent += count >= groups[g].front() && count <= groups[g].back();
    }
    uint32_t missing = uint32_t(groups[g].size()) * CHANNELS - uint32_t(sent);
    text += format(" %s: %zu epochs, %d entries sent, %u counted as dropped;", names[g], groups[g].size(), sent,
                   drops.data - counted);
    check.expect(drops.data - counted == missing,
                 format("%s: %zu epochs, %d entries sent, %u counted as dropped, %u expected", names[g],
                        groups[g].size(), sent, drops.data - counted, missing));
    counted = drops.data;
  }
  h.run(300);

  h.compare(check, true, true, false);
  StreamTally tally = expect_meas_stream(check, h, "epoch_period_1_and_2");
  int alone_entries = 0;
  for (const auto &b : h.rtl_meas) alone_entries += l.get(b, "count") == groups[2][0];
  check.expect(alone_entries == CHANNELS, format("epoch %llu after the close ones: %d entries",
                                                 (unsigned long long)groups[2][0], alone_entries));
  std::printf("epoch_period_1_and_2:%s %s\n", text.c_str(), describe_tally(tally).c_str());
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("epoch_period_1_and_2", check.ok(), check.why());
}

// Epochs P = 2, 3, 4, 5, 9, 11 and 100 samples apart, each period in a group of its own. The next announcement comes
// before the stream of an epoch starts for P = 3 and 4 and while it runs for P = 5. With 20 channels the stream of
// an epoch may end 41 cycles after its tick, so for P = 9 and 11 meas_ready is held low from 24 cycles after the tick
// until 6 cycles after the next announcement, which then arrives while the stream is under way as it does on the
// large build with meas_ready high. At P = 100 meas_ready is low for 30 cycles.
void test_epoch_label_close_epochs(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.stall_outputs = false;
  start_meas_slots(h, 43);
  struct Group {
    int period;
    int epochs;
    int hold_from;
    int hold_to;
  };
  const Group groups[] = {{2, 6, 0, 0},   {3, 4, 0, 0},    {4, 4, 0, 0},     {5, 4, 0, 0},
                          {9, 4, 24, 78}, {11, 4, 24, 98}, {100, 3, 25, 55}};
  std::vector<uint64_t> samples;
  uint64_t next = h.count + 40;
  for (const Group &g : groups) {
    for (int k = 0; k < g.epochs; k++) {
      uint64_t s = next + uint64_t(g.period * k);
      samples.push_back(s);
      uint64_t tick = h.tick_cycle(s);
      if (g.hold_to > g.hold_from) h.meas_holds.push_back({tick + uint64_t(g.hold_from), tick + uint64_t(g.hold_to)});
    }
    next = samples.back() + 300;
  }
  uint64_t alone = next;
  samples.push_back(alone);
  announce_all(h, samples);
  h.run_to(alone + 100);
  h.run(300);

  h.compare(check, true, true, false);
  StreamTally tally = expect_meas_stream(check, h, "epoch_label_close_epochs");

  // per group, for the report
  const Layout &l = meas_layout();
  std::string text;
  size_t index = 0;
  std::map<std::pair<uint64_t, int>, const MeasEntry *> latches;
  for (const auto &m : h.model.meas) latches[{m.count, m.channel}] = &m;
  for (const Group &g : groups) {
    int sent = 0;
    int wrong = 0;
    uint64_t from = samples[index];
    uint64_t to = samples[index + size_t(g.epochs) - 1];
    int behind = 0;
    for (size_t k = 0; k < h.rtl_meas.size(); k++) {
      const Bits &b = h.rtl_meas[k];
      uint64_t count = l.get(b, "count");
      if (count < from || count > to) continue;
      sent++;
      auto it = latches.find({count, int(l.get(b, "channel"))});
      bool own = it != latches.end() && same_latch(l, b, *it->second) &&
                 int64_t(l.get(b, "offset")) == it->second->offset;
      wrong += !own;
      // taken after the next epoch of the group was announced
      uint64_t following = count + uint64_t(g.period);
      behind += following <= to && h.meas_cycles[k] >= h.tick_at[following] - ANNOUNCE_LEAD;
    }
    text += format(" P %d: %d sent, %d after the next announcement, %d mislabelled;", g.period, sent, behind, wrong);
    if (g.period > 2 && g.period < 100)
      check.expect(behind > 0, format("P %d: no entry taken after the next announcement", g.period));
    index += size_t(g.epochs);
  }
  int alone_entries = 0;
  for (const auto &b : h.rtl_meas) alone_entries += l.get(b, "count") == alone;
  check.expect(alone_entries == CHANNELS,
               format("epoch %llu after the close ones: %d entries", (unsigned long long)alone, alone_entries));
  std::printf("epoch_label_close_epochs:%s %s\n", text.c_str(), describe_tally(tally).c_str());
  check.expect(bench_errors(h) == 0, "design assertion failed");
  results.check("epoch_label_close_epochs", check.ok(), check.why());
}

// reads CHAN_STATUS and CHAN_EPOCH of every channel and expects them at 0
void expect_status_zero(Checker &check, Harness &h, const std::string &when) {
  for (int c = 0; c < CHANNELS; c++) {
    RegResult status = h.regs.read(uint16_t(0x100 + 8 * c));
    RegResult epoch = h.regs.read(uint16_t(0x104 + 8 * c));
    check.expect(status.done && !status.error && status.data == 0 && epoch.done && !epoch.error && epoch.data == 0,
                 format("%s: channel %d CHAN_STATUS %08x CHAN_EPOCH %u", when.c_str(), c, status.data, epoch.data));
  }
}

// ticks exactly once and waits until every slot has written that visit back
void tick_once(Harness &h) {
  h.tick_phase = 0;
  h.ticking = true;
  uint64_t before = h.count;
  while (h.count == before) h.run(1);
  h.ticking = false;
  h.run(30);
}

// after reset the status copies read 0 until a start, also once every slot has been visited
void expect_fresh_slots(Checker &check, Harness &h, const std::string &when) {
  h.ticking = false;
  h.count = 0;
  h.run(100);
  expect_status_zero(check, h, when + ", before the first tick");
  tick_once(h);
  expect_status_zero(check, h, when + ", after one tick");
  h.tick_phase = 0;
  h.ticking = true;
  h.run_to(40);
  expect_status_zero(check, h, when + ", after 40 ticks");

  // a start after reset counts its epochs from 0
  const int channel = 13;
  MboxWord w = start_word(channel, 1, 1, 2, 5000, 0, h.count + 20, 0, 3, 50);
  w.code_word = 0x8000'0000u;
  h.send(w);
  h.run_to(h.count + 10);
  RegResult status = h.regs.read(uint16_t(0x100 + 8 * channel));
  RegResult epoch = h.regs.read(uint16_t(0x104 + 8 * channel));
  check.expect(status.data == ((1u << 8) | SLOT_ARMED) && epoch.data == 0,
               format("%s: armed channel %d CHAN_STATUS %08x CHAN_EPOCH %u", when.c_str(), channel, status.data,
                      epoch.data));
  h.run_to(w.start_count + 250);
  status = h.regs.read(uint16_t(0x100 + 8 * channel));
  epoch = h.regs.read(uint16_t(0x104 + 8 * channel));
  int64_t diff = int64_t(epoch.data) - int64_t(h.model.epoch(channel));
  check.expect(status.data == ((1u << 8) | SLOT_RUNNING) && h.model.epoch(channel) >= 2 && diff >= -1 && diff <= 1,
               format("%s: running channel %d CHAN_STATUS %08x CHAN_EPOCH %u, model %u", when.c_str(), channel,
                      status.data, epoch.data, h.model.epoch(channel)));
  h.run(300);
  h.compare(check, true, true, true);
  expect_each_once(check, h);
}

// Every slot run to E > 0 and reset asserted in each of the ten slot cycles of a sweep, then the power-up reset of
// three models with their own random initial state. CHAN_STATUS and CHAN_EPOCH read 0 before the first tick, after
// one tick and after 40, and a start then counts from 0. Each model is made and dropped in turn, so that no two
// coverage sets are open at once.
void test_status_after_reset(Results &results) {
  Checker check;
  const uint32_t half_chip = 0x8000'0000u;
  // a model joins the context only at time 0, after the one before it has gone
  Verilated::threadContextp()->time(0);
  {
    auto h = std::make_unique<Harness>(7);
    h->bench.arm_watchdog(10'000'000);
    h->bench.new_errors();
    for (int k = 0; k < 10; k++) {
      h->restart();
      h->stall_outputs = true;
      for (int c = 0; c < CHANNELS; c++) {
        MboxWord w = start_word(c, 20 + c, c % 3, 1 + c % 3, 7000 * (c - 10), 0, 50 + c, 0x0bad'cafeu * uint32_t(c),
                                1 + c, 40 + c);
        w.code_word = half_chip + uint32_t(c);
        h->send(w);
      }
      h->run_to(600);
      int counted = 0;
      for (int c = 0; c < CHANNELS; c++) counted += h->regs.read(uint16_t(0x104 + 8 * c)).data >= 3;
      check.expect(counted == CHANNELS, format("reset in slot cycle %d: %d channels at E >= 3 before it", k, counted));
      uint64_t reset_cycle = h->tick_cycle(h->count + 2) + 1 + uint64_t(k);
      h->run(reset_cycle - h->bench.cycle);
      h->bench.assert_reset();
      h->clear();
      h->ticking = false;
      h->run(4);
      h->bench.top.rst_n = 1;
      expect_fresh_slots(check, *h, format("reset in slot cycle %d", k));
      check.expect(bench_errors(*h) == 0, format("reset in slot cycle %d: design assertion failed", k));
    }
  }
  const int seed = Verilated::threadContextp()->randSeed();
  for (int other : {2, 3, 4}) {
    Verilated::threadContextp()->time(0);
    Verilated::threadContextp()->randSeed(other);
    auto h = std::make_unique<Harness>(uint32_t(other));
    Verilated::threadContextp()->randSeed(seed);
    h->bench.arm_watchdog(10'000'000);
    h->bench.new_errors();
    h->restart();
    expect_fresh_slots(check, *h, format("power-up with seed %d", other));
    check.expect(bench_errors(*h) == 0, format("power-up with seed %d: design assertion failed", other));
  }
  results.check("status_after_reset", check.ok(), check.why());
}
}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Results results;
  try {
    codes = load_codes("dv/tests/cases/codes.txt");
    auto h = std::make_unique<Harness>(1);
    h->bench.arm_watchdog(40'000'000);
    test_dump_exact(results, *h);
    test_start_timing(results, *h);
    test_measurement(results, *h);
    test_discards(results, *h);
    test_meas_cut(results, *h);
    test_meas_sense(results, *h);
    test_reset_traffic(results, *h);
    test_signal_level(results, *h);
    test_channel_range_reads(results, *h);
    test_start_clears_adv(results, *h);
    test_counter_clear(results, *h);
    test_answer_times(results, *h);
    test_mbox_back_to_back(results, *h);
    test_visit_edges(results, *h, 10, "visit_edges");
    test_visit_edges(results, *h, 13, "visit_edges_paused");
    test_mbox_at_dump(results, *h);
    test_latch_every_slot(results, *h);
    test_reset_mid_sweep(results, *h);
    test_visible_latencies(results, *h);
    test_first_dump_after_start(results, *h);
    test_mbox_ack_fields(results, *h);
    test_epoch_period_1_and_2(results, *h);
    test_epoch_label_close_epochs(results, *h);
    h.reset();
    test_status_after_reset(results);
  } catch (const std::exception &e) {
    results.check("harness", false, e.what());
  }
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
