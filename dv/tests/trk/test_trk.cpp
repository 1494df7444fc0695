#include <algorithm>
#include <cmath>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <tuple>

#include "../corr/chan_records.h"
#include "Vdrn_trk.h"
#include "drn_bench.h"
#include "drn_code.h"
#include "drn_dump_gen.h"
#include "drn_regbus.h"
#include "drn_regs.h"
#include "drn_trk_model.h"

using namespace drn;

namespace {

constexpr int CHANNELS = 80;
constexpr double NCO_HZ = 61.38e6 / 4294967296.0;
constexpr double ONE_G_HZ_S = 9.80665 * 1207.14e6 / 299792458.0;

using Top = Vdrn_trk;

std::vector<CodeParams> codes;

struct Done {
  uint64_t cycle = 0;
  int channel = 0;
  int status = 0;
  bool host = false;
};

struct SentWord {
  uint64_t cycle = 0;
  MboxWord word;
};

struct Expected {
  MboxWord word;
  uint64_t dump_cycle = 0;
};

class Harness {
 public:
  Harness() : model(CHANNELS), regs(bench) {
    bench.before_edge = [this] { drive(); };
    bench.at_edge = [this] { sample(); };
  }

  void restart() {
    on_word = nullptr;
    bench.assert_reset();
    clear_inputs();
    bench.step(4);
    bench.top.rst_n = 1;
    // wait for a tick so the design has latched a sample count before the first handover
    bench.step(12);
    model = TrkModel(CHANNELS);
    dumps.clear();
    cmd_pending = false;
    ho_pending = false;
    acks_due.clear();
    expected.clear();
    seen.clear();
    done.clear();
    research.clear();
    research_expected.clear();
    modes = Modes{};
    symbols = 0;
    inits = 0;
    lock_lost = 0;
    released = 0;
    handed_over.clear();
    mismatches = 0;
    first_mismatch.clear();
    late_next.clear();
    research_hold = false;
    slips_to_send.clear();
    symbols_expected.clear();
    symbols_seen.clear();
    bench.new_errors();
  }

  void clear_inputs() {
    auto &top = bench.top;
    top.cmd_valid = 0;
    top.handover_valid = 0;
    top.dump_valid = 0;
    mbox_ready = false;
    to_port(top.mbox_empty, Bits(CHANNELS));
    top.mbox_ack_valid = 0;
    top.slip_valid = 0;
    top.research_ready = 0;
    to_port(top.tick, tick_layout().make());
  }

  void drive() {
    auto &top = bench.top;
    Bits tick = tick_layout().make();
    if (top.rst_n && ticks && bench.cycle % 10 == 0) {
      tick_layout().put(tick, "valid", 1);
      tick_layout().put(tick, "count", now);
      latched = now;
    }
    to_port(top.tick, tick);

    top.dump_valid = top.rst_n && !dumps.empty();
    if (!dumps.empty()) to_port(top.dump, pack_dump(dumps.front()));

    top.cmd_valid = top.rst_n && cmd_pending;
    if (cmd_pending) to_port(top.cmd, pack_cmd(cmd));
    top.handover_valid = top.rst_n && ho_pending;
    if (ho_pending) to_port(top.handover, pack_handover(ho));

    // a stall holds every channel's mailbox flag low
    mbox_ready = top.rst_n && (mbox_stall == 0 || rng() % mbox_stall != 0);
    Bits flags(CHANNELS);
    for (int c = 0; c < CHANNELS; c++) flags.set(c, mbox_ready);
    to_port(top.mbox_empty, flags);
    top.research_ready = top.rst_n && !research_hold;

    top.mbox_ack_valid = 0;
    if (!acks_due.empty() && acks_due.front().first <= bench.cycle) {
      const MboxAck &a = acks_due.front().second;
      Bits bits = mbox_ack_layout().make();
      mbox_ack_layout().put(bits, "channel", a.channel);
      mbox_ack_layout().put(bits, "gen", a.gen);
      mbox_ack_layout().put(bits, "op", a.op);
      mbox_ack_layout().put(bits, "late", a.late);
      to_port(top.mbox_ack, bits);
      top.mbox_ack_valid = 1;
    }
    top.slip_valid = 0;
    if (top.rst_n && !slips_to_send.empty()) {
      Bits bits = slip_layout().make();
      slip_layout().put(bits, "channel", slips_to_send.front().first);
      slip_layout().put(bits, "gen", slips_to_send.front().second);
      to_port(top.slip, bits);
      top.slip_valid = 1;
    }
  }

  void sample() {
    auto &top = bench.top;
    uint64_t cycle = bench.cycle;
    if (!top.rst_n) return;

    // the dump goes to the sequencer ahead of a command taken in the same cycle
    if (top.dump_valid && top.dump_ready) {
      CorrDump d = dumps.front();
      dumps.pop_front();
      MboxWord word;
      SymbolOut symbol;
      bool loss = false;
      bool locked_before = d.channel < CHANNELS && model.channel(d.channel).phase_lock;
      int bound = model.regs.cn0_k >= 7 ? 255 : 1 << (model.regs.cn0_k + 1);
      int updates_before = d.channel < CHANNELS ? model.channel(d.channel).updates : 0;
      int counter_before = d.channel < CHANNELS ? model.channel(d.channel).pl_count : 0;
      int64_t a_before = d.channel < CHANNELS ? model.channel(d.channel).A : 0;
      if (model.update(d, word, symbol, loss)) {
        const auto &c = model.channel(d.channel);
        modes.normalized += c.normalized;
        modes.fll_unlocked += c.fll_engaged && !locked_before;
        modes.fll_locked += c.fll_engaged && locked_before;
        modes.fll_early += !c.fll_engaged && updates_before < bound;
        modes.fll_weak += !c.fll_engaged && c.pulling && updates_before >= bound;
        modes.fll_counter += !c.fll_engaged && !locked_before && counter_before > 0;
        modes.rate_held += c.pulling;
        modes.rate_moved += c.pulling && c.A != a_before;
        if (loss) {
          bool again = false;
          expect(model.lose(d.channel, again), cycle);
          if (again) research_expected.push_back(model.research(d.channel));
        } else {
          expect(word, cycle);
          symbols_expected.push_back(symbol);
        }
      }
    }
    if (top.cmd_valid && top.cmd_ready) {
      cmd_pending = false;
      bool in_range = cmd.channel < CHANNELS;
      if (in_range && cmd.op == 1) expect(model.start(cmd), cycle);
      if (in_range && cmd.op == 2) expect(model.stop(cmd.channel), cycle);
      if (in_range && cmd.op == 3) model.host_update(cmd.channel, cmd.carrier_word);
    }
    if (top.handover_valid && top.handover_ready) {
      ho_pending = false;
      MboxWord word;
      HandoverResult result = model.handover(ho, latched, word);
      if (result == HO_STARTED) {
        expect(word, cycle);
        handed_over.insert(ho.channel);
      }
      if (result == HO_FAILED && model.channel(ho.channel).research_pending)
        research_expected.push_back(model.research(ho.channel));
    }
    if (top.mbox_valid && mbox_ready) {
      MboxWord w = unpack_mbox(from_port(top.mbox, mbox_layout().width()));
      seen.push_back(SentWord{cycle, w});
      check_word(w, cycle);
      MboxAck a{w.channel, w.gen, w.op, false};
      if (w.op == MBOX_START && w.start_count <= now + 20) a.late = true;
      if (w.op == MBOX_START && late_next.count(w.channel)) {
        a.late = true;
        late_next.erase(w.channel);
      }
      acks_due.push_back({cycle + ack_delay, a});
    }
    if (top.mbox_ack_valid) {
      const MboxAck &a = acks_due.front().second;
      if (a.late && a.op == MBOX_START) {
        bool host = !handed_over.count(a.channel);
        model.start_late(a.channel, host);
        if (!host) {
          bool again = false;
          expect(model.lose(a.channel, again), cycle);
          if (again) research_expected.push_back(model.research(a.channel));
        }
      }
      if (a.op == MBOX_START) handed_over.erase(a.channel);
      acks_due.pop_front();
    }
    if (top.cmd_done_valid) {
      Bits bits = from_port(top.cmd_done, cmd_done_layout().width());
      done.push_back(Done{cycle, int(cmd_done_layout().get(bits, "channel")),
                          int(cmd_done_layout().get(bits, "status")), cmd_done_layout().get(bits, "host") != 0});
    }
    if (top.research_valid && top.research_ready) {
      Bits bits = from_port(top.research, research_layout().width());
      model.research_accepted(int(research_layout().get(bits, "channel")), int(research_layout().get(bits, "gen")));
      research.push_back(bits);
    }
    if (top.slip_valid) {
      model.slip(slips_to_send.front().first, slips_to_send.front().second);
      slips_to_send.pop_front();
    }
    if (top.sym_valid) {
      symbols++;
      const Layout &l = symbol_layout();
      Bits bits = from_port(top.sym, l.width());
      symbols_seen.push_back(SymbolOut{int(l.get(bits, "channel")), int(l.get(bits, "gen")),
                                       int32_t(l.get_signed(bits, "prompt")), int(l.get(bits, "lock")),
                                       l.get(bits, "epoch_count")});
      if (symbols_expected.empty()) {
        note("symbol without an update");
      } else {
        const SymbolOut &e = symbols_expected.front();
        if (l.get(bits, "channel") != uint64_t(e.channel) || l.get(bits, "gen") != uint64_t(e.gen) ||
            l.get_signed(bits, "prompt") != e.prompt || l.get(bits, "lock") != uint64_t(e.lock) ||
            l.get(bits, "epoch_count") != e.epoch_count)
          note(format("symbol of channel %d: expected prompt %d lock %d at %llu, seen prompt %lld lock %d at %llu",
                      e.channel, e.prompt, e.lock, (unsigned long long)e.epoch_count,
                      (long long)l.get_signed(bits, "prompt"), int(l.get(bits, "lock")),
                      (unsigned long long)l.get(bits, "epoch_count")));
        symbols_expected.pop_front();
      }
    }
    if (top.evt_lock_lost) lock_lost++;
    if (top.evt_released) released++;
    if (top.init_valid) inits++;
  }

  void expect(const MboxWord &word, uint64_t cycle) { expected.push_back(Expected{word, cycle}); }

  void check_word(const MboxWord &w, uint64_t cycle) {
    if (expected.empty()) {
      note(format("unexpected mailbox word %s", describe(w).c_str()));
      return;
    }
    Expected e = expected.front();
    expected.pop_front();
    if (!same_mbox(e.word, w))
      note(format("mailbox word: expected %s, seen %s", describe(e.word).c_str(), describe(w).c_str()));
    if (w.op == MBOX_UPDATE) {
      uint64_t latency = cycle - e.dump_cycle;
      worst_latency = std::max(worst_latency, latency);
    }
    if (on_word) on_word(w);
  }

  void note(const std::string &why) {
    mismatches++;
    if (first_mismatch.size() < 3) first_mismatch.push_back(why);
    if (std::getenv("DRN_VERBOSE")) std::printf("  %s\n", why.c_str());
  }

  static Bits pack_cmd(const ChanCommand &c) {
    const Layout &l = chan_cmd_layout();
    Bits b = l.make();
    l.put(b, "op", c.op);
    l.put(b, "channel", c.channel);
    l.put(b, "input_sel", c.input);
    l.put(b, "prn", c.prn);
    put_code(l, b, c.code);
    l.put(b, "carrier_word", c.carrier_word);
    l.put(b, "code_word", c.code_word);
    l.put(b, "start_count", c.start_count);
    l.put(b, "code_fraction", c.code_fraction);
    l.put(b, "spacing", c.spacing);
    return b;
  }

  static Bits pack_handover(const Handover &h) {
    const Layout &l = handover_layout();
    Bits b = l.make();
    l.put(b, "status", uint64_t(h.status));
    l.put(b, "channel", h.channel);
    l.put(b, "gen", h.gen);
    l.put(b, "input_sel", h.input);
    l.put(b, "prn", h.prn);
    put_code(l, b, h.code);
    l.put(b, "code_phase", h.code_phase);
    l.put(b, "code_fine", uint64_t(h.code_fine) & 7);
    l.put(b, "doppler", uint32_t(h.doppler));
    l.put(b, "capture_count", h.capture_count);
    return b;
  }

  void command(const ChanCommand &c) {
    cmd = c;
    cmd_pending = true;
    bench.wait_for([this] { return !cmd_pending; }, 20000);
  }

  void hand_over(const Handover &h) {
    ho = h;
    ho_pending = true;
    bench.wait_for([this] { return !ho_pending; }, 20000);
  }

  void settle(uint64_t cycles = 200) {
    if (!bench.wait_for([this] { return dumps.empty() && expected.empty() && acks_due.empty(); }, 50000))
      note(format("%zu dumps, %zu mailbox words and %zu acknowledges outstanding after 50,000 cycles", dumps.size(),
                  expected.size(), acks_due.size()));
    bench.step(cycles);
  }

  // the re-search fields of CHAN_STATUS against the model, empty when they agree
  std::string status_against_model(int channel) {
    uint32_t v = regs.read(uint16_t(DRN_TRK_CHAN_STATUS(channel))).data;
    const auto &c = model.channel(channel);
    bool same = int(DRN_TRK_STATUS_GEN(v)) == c.gen && bool(v & DRN_TRK_STATUS_ACTIVE) == c.active &&
                int(DRN_TRK_STATUS_ATTEMPTS(v)) == c.attempts && int(DRN_TRK_STATUS_OUTCOME(v)) == int(c.outcome) &&
                bool(v & DRN_TRK_STATUS_RELEASED) == c.released &&
                bool(v & DRN_TRK_STATUS_RESEARCH) == c.research_pending &&
                bool(v & DRN_TRK_STATUS_OUTSTANDING) == c.research_outstanding;
    if (same) return "";
    return format("channel %d: CHAN_STATUS %08x, model gen %d active %d attempts %d outcome %d released %d pending %d "
                  "outstanding %d",
                  channel, v, c.gen, c.active, c.attempts, int(c.outcome), c.released, c.research_pending,
                  c.research_outstanding);
  }

  int generation(int channel) {
    Bits bits = from_port(bench.top.chan_gen, CHANNELS * 8);
    return int(bits.get(8 * channel, 8));
  }

  std::string why() const {
    std::string text;
    for (const auto &r : first_mismatch) text += (text.empty() ? "" : "; ") + r;
    if (mismatches > 3) text += format(" (%d mismatches)", mismatches);
    return text;
  }

  Bench<Top> bench;
  TrkModel model;
  RegBus<Top> regs;
  std::mt19937 rng{7};

  uint64_t now = 1'000'000;
  uint64_t latched = 0;
  bool ticks = true;
  std::deque<CorrDump> dumps;
  bool cmd_pending = false;
  ChanCommand cmd;
  bool ho_pending = false;
  Handover ho;
  int mbox_stall = 8;
  bool mbox_ready = false;
  bool research_hold = false;
  uint64_t ack_delay = 6;
  std::deque<std::pair<uint64_t, MboxAck>> acks_due;
  std::deque<Expected> expected;
  std::vector<SentWord> seen;
  std::vector<Done> done;
  std::vector<Bits> research;
  std::vector<ResearchRequest> research_expected;
  std::map<int, int> late_next;
  std::deque<std::pair<int, int>> slips_to_send;
  std::deque<SymbolOut> symbols_expected;
  std::vector<SymbolOut> symbols_seen;
  int symbols = 0;
  int inits = 0;
  int lock_lost = 0;
  int released = 0;
  std::set<int> handed_over;
  int mismatches = 0;
  std::vector<std::string> first_mismatch;
  uint64_t worst_latency = 0;
  std::function<void(const MboxWord &)> on_word;

  // fll gate bit changes per channel in the model

  // loop modes the model went through, as cover points
  struct Modes {
    int normalized = 0;
    int fll_unlocked = 0;
    int fll_locked = 0;
    int fll_early = 0;
    int fll_weak = 0;
    int fll_counter = 0;
    int rate_held = 0;
    int rate_moved = 0;
  } modes;
};

ChanCommand host_start(int channel, int prn, double doppler_hz, uint64_t start) {
  ChanCommand c;
  c.op = 1;
  c.channel = channel;
  c.input = channel % 3;
  c.prn = prn;
  c.code = codes[prn - 1];
  c.carrier_word = uint32_t(int32_t(std::lround(doppler_hz / NCO_HZ)));
  c.code_word = uint32_t(715827883 + trk::rnd(int64_t(int32_t(c.carrier_word)) * 35545, 22));
  c.start_count = start;
  c.spacing = 3;
  return c;
}

// one tracked channel: a dump generator fed back from the mailbox words of the design
struct Track {
  DumpGen gen;
  std::map<uint64_t, int> data;
  bool started = false;
  bool locked = false;
  int lock_at = -1;
  int dumps = 0;
};

// declaration and hold thresholds of phase lock, in the design and the model
void lock_thresholds(Harness &h, uint32_t declare, uint32_t hold) {
  h.regs.write(0x064, declare);
  h.regs.write(0x05C, hold);
  h.model.regs.pl_thresh = declare;
  h.model.regs.pl_hold = hold;
}

// set 0 as it was before the 20 Hz pull-in loop: the set-1 PLL, an FLL rate term and a 1 Hz DLL
void narrow_set0(Harness &h) {
  const Gain narrow[4] = {{34251, 0}, {51227, 8}, {37992, 14}, {65301, 15}};
  const uint16_t offsets[4] = {0x010, 0x014, 0x018, 0x020};
  for (int k = 0; k < 4; k++) h.regs.write(offsets[k], (uint32_t(narrow[k].shift) << 16) | narrow[k].mantissa);
  h.regs.write(0x050, (24u << 16) | 35826);
  h.model.regs.pll_p[0] = narrow[0];
  h.model.regs.pll_w[0] = narrow[1];
  h.model.regs.pll_a[0] = narrow[2];
  h.model.regs.fll_a[0] = narrow[3];
  h.model.regs.dll[0] = Gain{35826, 24};
}

// runs the channels' dump streams for a number of epochs, one dump per channel per epoch
void run_epochs(Harness &h, std::map<int, Track> &tracks, int epochs) {
  for (int k = 0; k < epochs; k++) {
    uint64_t epoch_count = 0;
    for (auto &[channel, t] : tracks) {
      if (!t.started) continue;
      CorrDump d = t.gen.next();
      t.data[d.epoch_count] = t.gen.symbol;
      epoch_count = std::max(epoch_count, d.epoch_count);
      h.dumps.push_back(d);
      t.dumps++;
    }
    if (epoch_count) h.now = epoch_count + 5;
    if (!h.bench.wait_for([&h] { return h.dumps.empty() && h.expected.empty(); }, 20000)) {
      h.note(format("epoch %d: dumps or mailbox words still outstanding after 20,000 cycles", k));
      return;
    }
    h.bench.step(20);
  }
}

void connect(Harness &h, std::map<int, Track> &tracks) {
  h.on_word = [&tracks](const MboxWord &w) {
    auto it = tracks.find(w.channel);
    if (it == tracks.end()) return;
    Track &t = it->second;
    if (w.op == MBOX_START) {
      t.gen.start(w, w.start_count + 3);
      t.started = true;
    } else if (w.op == MBOX_UPDATE && w.gen == t.gen.gen) {
      t.gen.apply(w);
      if ((w.lock & 2) && t.lock_at < 0) t.lock_at = t.dumps;
      t.locked = (w.lock & 2) != 0;
    } else if (w.op == MBOX_STOP) {
      t.started = false;
    }
  };
}

void test_first_start(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.command(host_start(0, 1, 1000.0, h.now + 50000));
  h.settle();
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.seen.size() == 1 && h.seen[0].word.gen == 1, "first start does not carry generation 1");
  check.expect(h.inits == 1, format("%d init pulses", h.inits));
  check.expect(h.done.size() == 1 && h.done[0].status == CMD_OK && h.done[0].host, "start not completed with CMD_OK");
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("first_start", check.ok(), check.why());
}

void test_update_exact(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  const double cn0[4] = {45, 38, 32, 27};
  const double err[4] = {40, -25, 10, 0};
  for (int c = 0; c < 4; c++) {
    int channel = c * 17;
    Track &t = tracks[channel];
    t.gen = DumpGen(100 + c);
    t.gen.cn0_dbhz = cn0[c];
    t.gen.doppler_hz = -3000 + 1500 * c;
    t.gen.code_offset_chips = 0.1 * c;
    h.command(host_start(channel, 3 + c, t.gen.doppler_hz + err[c], h.now + 10000));
  }
  h.settle();
  run_epochs(h, tracks, 400);
  h.settle();
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.seen.size() > 1500, format("only %zu mailbox words", h.seen.size()));
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("update_exact", check.ok(), check.why());
}

void pull_in(Results &results, Harness &h, const char *name, double hz, double chips) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);

  // the handover carries the acquisition's error; the generation is the channel's current one
  int channel = 42;
  Track &t = tracks[channel];
  t.gen = DumpGen(9);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = 2345.0;
  t.gen.code_offset_chips = chips;
  Handover ho;
  ho.channel = channel;
  ho.gen = 0;
  ho.prn = 7;
  ho.code = codes[6];
  ho.code_phase = 1000;
  ho.doppler = int32_t(std::lround((t.gen.doppler_hz + hz) / NCO_HZ));
  ho.capture_count = h.now - 200000;
  h.hand_over(ho);
  h.settle();
  check.expect(t.started, "handover did not start the channel");
  run_epochs(h, tracks, 4000);
  h.settle();
  double phase = std::fabs(t.gen.phase_error_cycles - std::nearbyint(t.gen.phase_error_cycles * 2) / 2);
  check.expect(h.mismatches == 0, h.why());
  check.expect(t.locked, format("no phase lock after 4 s (frequency error %.1f Hz, code error %.3f chip)",
                                t.gen.frequency_error_hz, t.gen.code_error_chips));
  check.expect(phase < 0.05 && std::fabs(t.gen.code_error_chips) < 0.05,
               format("residual phase %.3f cycle, code %.3f chip", phase, t.gen.code_error_chips));
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  std::printf("%s: phase lock after %d updates\n", name, t.lock_at);
  results.check(name, check.ok(), check.why());
}

void test_retask(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  int channel = 5;
  Track &t = tracks[channel];
  t.gen = DumpGen(21);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = 1500;
  h.command(host_start(channel, 1, 1510, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 1500);
  check.expect(t.locked, "first PRN never locked");

  // retask to another satellite: a dump of the old assignment still arrives afterwards
  CorrDump old = t.gen.next();
  t.gen = DumpGen(22);
  t.gen.cn0_dbhz = 42;
  t.gen.doppler_hz = -4200;
  t.lock_at = -1;
  t.locked = false;
  t.dumps = 0;
  h.command(host_start(channel, 2, -4190, h.now + 10000));
  h.dumps.push_back(old);
  h.settle();
  uint32_t stale_before = h.model.stale_dumps;
  run_epochs(h, tracks, 1500);
  h.settle();
  RegResult r = h.regs.read(0x0A0);
  check.expect(r.done && r.data == h.model.stale_dumps && stale_before >= 1,
               format("STALE_DUMPS %u, model %u", r.data, h.model.stale_dumps));
  check.expect(t.locked, "second PRN never locked");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("retask", check.ok(), check.why());
}

void test_host_update(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  int channel = 63;
  Track &t = tracks[channel];
  t.gen = DumpGen(31);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = 800;
  h.command(host_start(channel, 11, 800, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 300);

  // the satellite steps by 30 Hz and the host tells the loop
  t.gen.doppler_hz += 30;
  ChanCommand u;
  u.op = 3;
  u.channel = channel;
  u.carrier_word = uint32_t(int32_t(std::lround((t.gen.doppler_hz) / NCO_HZ)));
  size_t done_before = h.done.size();
  size_t seen_before = h.seen.size();
  h.command(u);
  run_epochs(h, tracks, 3);
  check.expect(h.seen.size() > seen_before, "no update after the host command");
  if (h.seen.size() > seen_before) {
    int64_t word = int32_t(h.seen[seen_before].word.carrier_word);
    check.expect(std::fabs(word * NCO_HZ - t.gen.doppler_hz) < 15,
                 format("first word after the host update at %.1f Hz", word * NCO_HZ));
  }
  run_epochs(h, tracks, 500);
  h.settle();
  int64_t last = int32_t(h.seen.back().word.carrier_word);
  check.expect(std::fabs(last * NCO_HZ - t.gen.doppler_hz) < 3, format("loop at %.1f Hz", last * NCO_HZ));
  bool ok_done = false;
  for (size_t k = done_before; k < h.done.size(); k++)
    ok_done |= h.done[k].channel == channel && h.done[k].status == CMD_OK && h.done[k].host;
  check.expect(ok_done, "host update not completed with CMD_OK");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("host_update", check.ok(), check.why());
}

void test_update_stopped(Results &results, Harness &h) {
  Checker check;
  h.restart();
  ChanCommand u;
  u.op = 3;
  u.channel = 9;
  u.carrier_word = 1234;
  uint64_t at = h.bench.cycle;
  h.command(u);
  h.bench.step(50);
  check.expect(h.done.size() == 1 && h.done[0].status == CMD_NOT_RUNNING && h.done[0].host,
               "update of a stopped channel not answered with CMD_NOT_RUNNING");
  if (!h.done.empty())
    check.expect(h.done[0].cycle - at < 20, format("CMD_NOT_RUNNING after %llu cycles",
                                                   (unsigned long long)(h.done[0].cycle - at)));
  check.expect(h.seen.empty(), "mailbox word written for a stopped channel");
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("update_stopped", check.ok(), check.why());
}

void test_stale_handover(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.command(host_start(3, 4, 0, h.now + 10000));
  h.settle();
  Handover ho;
  ho.channel = 3;
  ho.gen = 0;
  ho.prn = 5;
  ho.code = codes[4];
  ho.capture_count = h.now - 1000;
  size_t words = h.seen.size();
  h.hand_over(ho);
  h.settle();
  check.expect(h.seen.size() == words, "stale handover wrote a mailbox word");
  bool reported = false;
  for (const auto &d : h.done) reported |= d.channel == 3 && !d.host && d.status == CMD_STALE;
  check.expect(reported, "stale handover not reported with CMD_STALE");
  RegResult r = h.regs.read(0x0A4);
  check.expect(r.done && r.data == 1, format("HO_DISCARDED %u", r.data));
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("stale_handover", check.ok(), check.why());
}

void test_stale_dump(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.command(host_start(20, 4, 0, h.now + 10000));
  h.settle();
  CorrDump d;
  d.channel = 20;
  d.gen = 7;
  d.ip = 1000;
  d.epoch_count = h.now;
  h.dumps.push_back(d);
  d.channel = 21;
  d.gen = 0;
  h.dumps.push_back(d);
  h.settle();
  check.expect(h.seen.size() == 1, "stale dump wrote a mailbox word");
  RegResult r = h.regs.read(0x0A0);
  check.expect(r.done && r.data == 2, format("STALE_DUMPS %u", r.data));
  check.expect(h.symbols == 0, "symbol sent for a stale dump");
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("stale_dump", check.ok(), check.why());
}

void test_deadline(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.mbox_stall = 0;
  std::map<int, Track> tracks;
  connect(h, tracks);
  for (int c = 0; c < CHANNELS; c++) {
    Track &t = tracks[c];
    t.gen = DumpGen(500 + c);
    t.gen.cn0_dbhz = 40;
    t.gen.doppler_hz = -5000 + 125 * c;
    h.command(host_start(c, 1 + c % 63, t.gen.doppler_hz, h.now + 10000));
  }
  h.settle();

  // 80 dumps of one epoch queued together
  h.worst_latency = 0;
  for (auto &[c, t] : tracks) h.dumps.push_back(t.gen.next());
  uint64_t begin = h.bench.cycle;
  h.bench.wait_for([&h] { return h.dumps.empty() && h.expected.empty(); }, 200000);
  uint64_t total = h.bench.cycle - begin;
  h.settle();
  check.expect(h.worst_latency <= 1000, format("an update took %llu cycles", (unsigned long long)h.worst_latency));
  check.expect(total <= 80000, format("80 updates took %llu cycles", (unsigned long long)total));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  std::printf("deadline: worst update %llu cycles, 80 updates in %llu cycles\n", (unsigned long long)h.worst_latency,
              (unsigned long long)total);
  results.check("deadline", check.ok(), check.why());
  h.mbox_stall = 8;
}

// a channel that never sees a signal loses lock, stops and asks for a re-search
void test_loss(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  int channel = 77;
  Track &t = tracks[channel];
  t.gen = DumpGen(41);
  t.gen.cn0_dbhz = 0;
  h.command(host_start(channel, 12, 700, h.now + 10000));
  h.settle();

  // noise crosses the C/N0 threshold now and then, so the model says when the next update is the loss
  for (int k = 0; k < 5000 && h.model.channel(channel).low_count < h.model.regs.cl_limit - 1; k++)
    run_epochs(h, tracks, 1);
  ChanCommand u;
  u.op = 3;
  u.channel = channel;
  u.carrier_word = 5000;
  size_t done_before = h.done.size();
  h.command(u);
  run_epochs(h, tracks, 4);
  h.settle(2000);

  int stops = 0;
  for (const auto &w : h.seen) stops += w.word.op == MBOX_STOP && w.word.channel == channel;
  check.expect(stops == 1, format("%d stop words after the loss", stops));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.research.size() == 1 && h.research_expected.size() == 1,
               format("%zu re-search requests, %zu expected", h.research.size(), h.research_expected.size()));
  if (h.research.size() == 1 && h.research_expected.size() == 1) {
    const Layout &l = research_layout();
    const Bits &b = h.research[0];
    const ResearchRequest &e = h.research_expected[0];
    bool same = l.get(b, "channel") == uint64_t(e.channel) && l.get(b, "gen") == uint64_t(e.gen) &&
                l.get(b, "input_sel") == uint64_t(e.input) && l.get(b, "prn") == uint64_t(e.prn) &&
                same_code(get_code(l, b), e.code) && l.get(b, "centre_phase") == 0 &&
                int32_t(l.get(b, "doppler")) == e.doppler && l.get(b, "phase_count") == e.phase_count;
    check.expect(same, format("re-search request: expected gen %d doppler %d count %llu, seen gen %d doppler %d "
                              "count %llu",
                              e.gen, e.doppler, (unsigned long long)e.phase_count, int(l.get(b, "gen")),
                              int32_t(l.get(b, "doppler")), (unsigned long long)l.get(b, "phase_count")));
  }
  bool answered = false;
  for (size_t k = done_before; k < h.done.size(); k++)
    answered |= h.done[k].channel == channel && h.done[k].host && h.done[k].status == CMD_NOT_RUNNING;
  check.expect(answered, "host update pending at the loss not answered with CMD_NOT_RUNNING");

  // the folded frequency stays in the loop state, so the re-search carries it within the loop's own step
  if (h.research.size() == 1) {
    int32_t doppler = int32_t(research_layout().get(h.research[0], "doppler"));
    check.expect(std::abs(doppler - int32_t(u.carrier_word)) < 100,
                 format("re-search doppler %d, folded word %u", doppler, u.carrier_word));
  }
  RegResult status = h.regs.read(0x400 + 4 * channel);
  check.expect(status.done && ((status.data >> 8) & 1) == 0 && ((status.data >> 12) & 15) == 1,
               format("CHAN_STATUS %08x after the loss", status.data));
  RegResult losses = h.regs.read(0x0AC);
  check.expect(losses.done && losses.data == 1, format("LOSSES %u", losses.data));
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("loss_research", check.ok(), check.why());
}

// a handover that restarts a channel retires the host update waiting for it
void test_update_retired(Results &results, Harness &h) {
  Checker check;
  h.restart();
  int channel = 30;
  h.command(host_start(channel, 8, 100, h.now + 10000));
  h.settle();
  ChanCommand u;
  u.op = 3;
  u.channel = channel;
  u.carrier_word = 999;
  size_t done_before = h.done.size();
  h.command(u);
  Handover ho;
  ho.channel = channel;
  ho.gen = h.model.channel(channel).gen;
  ho.prn = 8;
  ho.code = codes[7];
  ho.code_phase = 5;
  ho.doppler = 7000;
  ho.capture_count = h.now - 5000;
  h.hand_over(ho);
  h.settle();
  bool stale = false;
  for (size_t k = done_before; k < h.done.size(); k++)
    stale |= h.done[k].channel == channel && h.done[k].host && h.done[k].status == CMD_STALE;
  check.expect(stale, "host update not retired with CMD_STALE by the handover start");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("update_retired", check.ok(), check.why());
}

void test_registers(Results &results, Harness &h) {
  Checker check;
  h.restart();
  struct Expect {
    uint16_t offset;
    uint32_t value;
  };
  const Expect values[] = {{0x000, 0xD7A00008}, {0x004, DRN_TRK_VERSION_VALUE}, {0x010, 65535},
                           {0x014, (6u << 16) | 51227}, {0x018, (11u << 16) | 37992}, {0x01C, (1u << 16) | 47791},
                           {0x020, 0}, {0x03C, 0}, {0x040, 0}, {0x050, (22u << 16) | 35826},
                           {0x054, (24u << 16) | 35826}, {0x058, 140}, {0x05C, 8192}, {0x060, 0x645}, {0x064, 16384}, {0x068, 180}, {0x06C, 104},
                           {0x070, 200}, {0x074, 131072}, {0x078, 50}, {0x07C, 3}, {0x080, 122760}, {0x084, 3},
                           {0x088, 715827883}, {0x08C, 2000}, {0x090, 0}, {0x0A0, 0}, {0x400, 0}, {0x400 + 4 * 79, 0}};
  for (const auto &v : values) {
    RegResult r = h.regs.read(v.offset);
    check.expect(r.done && !r.error && r.data == v.value,
                 format("offset %03x read %08x (error %d), expected %08x", v.offset, r.data, r.error, v.value));
    check.expect(r.cycles <= 1, format("offset %03x answered after %d cycles", v.offset, r.cycles));
  }
  RegResult ro = h.regs.write(0x000, 1);
  check.expect(ro.done && ro.error, "write to ID not refused");
  RegResult unmapped = h.regs.read(0x00C);
  check.expect(unmapped.done && unmapped.error, "unmapped offset not refused");
  RegResult beyond = h.regs.read(0x400 + 4 * 80);
  check.expect(beyond.done && beyond.error, "CHAN_STATUS of channel 80 not refused");
  RegResult w = h.regs.write(0x068, 0x1234);
  RegResult back = h.regs.read(0x068);
  check.expect(w.done && !w.error && back.data == 0x34, format("PL_CONFIRM read back %08x", back.data));
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("registers", check.ok(), check.why());
}

// ready outputs low in reset and in the first cycle after it, and a register answer right after
void test_reset_ready(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.command(host_start(1, 2, 0, h.now + 10000));
  h.bench.assert_reset();
  h.clear_inputs();
  h.bench.top.cmd_valid = 0;
  bool ready_in_reset = false;
  for (int k = 0; k < 4; k++) {
    h.bench.top.clk = 0;
    h.bench.top.eval();
    ready_in_reset |= h.bench.top.cmd_ready || h.bench.top.handover_ready || h.bench.top.dump_ready ||
                      h.bench.top.mbox_valid || h.bench.top.research_valid || h.bench.top.cmd_done_valid;
    h.bench.step();
  }
  h.bench.top.rst_n = 1;
  h.bench.top.clk = 0;
  h.bench.top.eval();
  bool ready_first = h.bench.top.cmd_ready || h.bench.top.handover_ready || h.bench.top.dump_ready;
  check.expect(!ready_in_reset, "a ready or valid output high during reset");
  check.expect(!ready_first, "a ready output high in the first cycle after reset");
  h.model = TrkModel(CHANNELS);
  h.expected.clear();
  h.acks_due.clear();
  RegResult r = h.regs.read(0x400 + 4 * 1);
  check.expect(r.done && !r.error && r.data == 0, format("CHAN_STATUS[1] %08x right after reset", r.data));
  h.bench.step(2);
  h.command(host_start(1, 2, 0, h.now + 10000));
  h.settle();
  check.expect(h.mismatches == 0, h.why());
  check.expect(!h.seen.empty() && h.seen.back().word.gen == 1,
               format("start after reset does not carry generation 1 (%zu words, last %s)", h.seen.size(),
                      h.seen.empty() ? "none" : describe(h.seen.back().word).c_str()));
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("reset_ready", check.ok(), check.why());
}

// commands refused at once, a late start, an old capture and slips
void test_command_errors(Results &results, Harness &h) {
  Checker check;
  h.restart();
  ChanCommand bad = host_start(0, 1, 0, h.now + 10000);
  bad.channel = 100;
  h.command(bad);
  h.bench.step(20);
  check.expect(!h.done.empty() && h.done.back().status == CMD_BAD_CHANNEL && h.done.back().host,
               "command for channel 100 not answered with CMD_BAD_CHANNEL");

  h.command(host_start(4, 1, 0, h.now - 100));
  h.settle();
  check.expect(!h.done.empty() && h.done.back().status == CMD_START_LATE && h.done.back().host,
               "late start not answered with CMD_START_LATE");
  RegResult status = h.regs.read(0x400 + 4 * 4);
  check.expect(status.done && ((status.data >> 8) & 1) == 0 && (status.data & 0xff) == 1,
               format("CHAN_STATUS[4] %08x after a late start", status.data));

  Handover old;
  old.channel = 6;
  old.gen = 0;
  old.prn = 3;
  old.code = codes[2];
  old.capture_count = h.now - (uint64_t(1) << 25);
  h.hand_over(old);
  Handover future = old;
  future.capture_count = h.now + 1000;
  h.hand_over(future);
  Handover beyond = old;
  beyond.channel = 90;
  beyond.capture_count = h.now - 100;
  h.hand_over(beyond);
  h.settle();
  RegResult too_old = h.regs.read(0x0A8);
  RegResult discarded = h.regs.read(0x0A4);
  check.expect(too_old.data == 2 && discarded.data == 1,
               format("HO_TOO_OLD %u and HO_DISCARDED %u, expected 2 and 1", too_old.data, discarded.data));
  int stale = 0;
  for (const auto &d : h.done) stale += !d.host && d.status == CMD_STALE;
  check.expect(stale == 3, format("%d handovers reported stale, 3 expected", stale));

  h.command(host_start(8, 2, 0, h.now + 10000));
  h.settle();
  h.slips_to_send.push_back({8, 1});
  h.slips_to_send.push_back({8, 0});
  h.slips_to_send.push_back({8, 1});
  h.slips_to_send.push_back({8, 1});
  h.slips_to_send.push_back({9, 0});
  h.bench.step(20);
  RegResult slips = h.regs.read(0x0B4);
  RegResult sense = h.regs.read(0x400 + 4 * 8);
  check.expect(slips.data == h.model.slips && h.model.slips == 3, format("SLIPS %u, 3 expected", slips.data));
  check.expect(((sense.data >> 11) & 1) == 1, format("SENSE of CHAN_STATUS[8] %08x after three slips", sense.data));
  Bits exported = from_port(h.bench.top.carrier_sense, CHANNELS);
  check.expect(exported.get(8, 1) == 1 && exported.get(9, 1) == 0,
               format("carrier_sense bits 8 and 9 at %d and %d after the slips", int(exported.get(8, 1)),
                      int(exported.get(9, 1))));
  check.expect(h.seen.size() == 1 + 1, format("%zu mailbox words", h.seen.size()));
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("command_errors", check.ok(), check.why());
}

// a late handover start is a loss, and with MAX_ATTEMPTS at 0 a loss releases the channel
void test_late_handover(Results &results, Harness &h) {
  Checker check;
  h.restart();
  Handover ho;
  ho.channel = 50;
  ho.gen = 0;
  ho.prn = 20;
  ho.code = codes[19];
  ho.code_phase = 300;
  ho.doppler = -90000;
  ho.capture_count = h.now - 70000;
  h.late_next[50] = 1;
  h.hand_over(ho);
  h.settle(2000);
  bool late = false;
  for (const auto &d : h.done) late |= d.channel == 50 && !d.host && d.status == CMD_START_LATE;
  check.expect(late, "late handover start not reported with CMD_START_LATE and host 0");
  check.expect(h.lock_lost == 1, format("%d lock-lost events", h.lock_lost));
  check.expect(h.research.size() == 1, format("%zu re-search requests", h.research.size()));
  check.expect(h.mismatches == 0, h.why());

  h.regs.write(0x07C, 0);
  h.model.regs.max_attempts = 0;
  ho.channel = 51;
  h.late_next[51] = 1;
  h.hand_over(ho);
  h.settle(2000);
  check.expect(h.released == 1, format("%d release events with MAX_ATTEMPTS 0", h.released));
  check.expect(h.research.size() == 1, "re-search sent for a released channel");
  RegResult releases = h.regs.read(0x0B0);
  RegResult losses = h.regs.read(0x0AC);
  check.expect(releases.data == 1 && losses.data == 2,
               format("RELEASES %u and LOSSES %u, expected 1 and 2", releases.data, losses.data));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("late_handover", check.ok(), check.why());
}

// a low false-lock threshold forces the 500 Hz step on a locked channel
void test_false_lock_step(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  int channel = 12;
  Track &t = tracks[channel];
  t.gen = DumpGen(61);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = 321;
  h.command(host_start(channel, 14, 321, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 600);
  check.expect(t.locked, "no phase lock before the step");

  h.regs.write(0x074, 1);
  h.regs.write(0x078, 3);
  h.model.regs.fl_thresh = 1;
  h.model.regs.fl_confirm = 3;
  size_t before = h.seen.size();
  run_epochs(h, tracks, 6);
  h.settle();
  bool dropped = false;
  double jump = 0.0;
  for (size_t k = before + 1; k < h.seen.size(); k++) {
    double previous = int32_t(h.seen[k - 1].word.carrier_word) * NCO_HZ;
    double current = int32_t(h.seen[k].word.carrier_word) * NCO_HZ;
    if (std::fabs(current - previous) > std::fabs(jump)) jump = current - previous;
    dropped |= (h.seen[k].word.lock & 2) == 0;
  }
  check.expect(std::fabs(std::fabs(jump) - 500.0) < 20.0, format("largest carrier step %.1f Hz", jump));
  check.expect(dropped, "phase lock bit not cleared by the step");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("false_lock_step", check.ok(), check.why());
}

// a host stop bumps the generation, so a dump of the stopped assignment is stale
void test_stop_generation(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  int channel = 25;
  Track &t = tracks[channel];
  t.gen = DumpGen(71);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = -1200;
  h.command(host_start(channel, 9, -1200, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 400);
  h.settle();
  check.expect(t.locked, "no phase lock before the stop");
  int running = h.generation(channel);
  check.expect(running == h.model.channel(channel).gen,
               format("chan_gen %d while tracking, model %d", running, h.model.channel(channel).gen));

  // stop
  CorrDump old = t.gen.next();
  ChanCommand stop;
  stop.op = 2;
  stop.channel = channel;
  size_t done_before = h.done.size();
  size_t seen_before = h.seen.size();
  h.command(stop);
  h.settle();
  int stopped = h.generation(channel);
  check.expect(stopped == ((running + 1) & 0xff), format("chan_gen %d after the stop, %d before", stopped, running));
  check.expect(stopped == h.model.channel(channel).gen,
               format("chan_gen %d after the stop, model %d", stopped, h.model.channel(channel).gen));
  bool stop_word = h.seen.size() == seen_before + 1 && h.seen.back().word.op == MBOX_STOP &&
                   h.seen.back().word.gen == stopped;
  check.expect(stop_word, "stop did not write one MBOX_STOP word with the new generation");
  bool stop_ok = false;
  for (size_t k = done_before; k < h.done.size(); k++)
    stop_ok |= h.done[k].channel == channel && h.done[k].host && h.done[k].status == CMD_OK;
  check.expect(stop_ok, "stop not completed with CMD_OK");

  // dump of the old generation after the stop
  check.expect(old.gen == running, format("held dump carries generation %d, %d expected", old.gen, running));
  uint32_t stale_before = h.model.stale_dumps;
  seen_before = h.seen.size();
  int symbols_before = h.symbols;
  h.dumps.push_back(old);
  h.settle();
  RegResult stale = h.regs.read(0x0A0);
  check.expect(h.model.stale_dumps == stale_before + 1 && stale.done && stale.data == h.model.stale_dumps,
               format("STALE_DUMPS %u, model %u", stale.data, h.model.stale_dumps));
  check.expect(h.seen.size() == seen_before, "dump of the old generation wrote a mailbox word");
  check.expect(h.symbols == symbols_before, "symbol sent for the dump of the old generation");

  // restart
  h.command(host_start(channel, 9, -1200, h.now + 10000));
  h.settle();
  int restarted = h.generation(channel);
  check.expect(restarted == ((stopped + 1) & 0xff),
               format("chan_gen %d after the restart, %d after the stop", restarted, stopped));
  check.expect(restarted == h.model.channel(channel).gen,
               format("chan_gen %d after the restart, model %d", restarted, h.model.channel(channel).gen));
  run_epochs(h, tracks, 20);
  h.settle();
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("stop_bumps_generation", check.ok(), check.why());
}

// host update on an input with a nonzero IF word
void test_host_update_if(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);

  // a different IF on every input, so a wrong input or sign shows in the word
  const uint32_t if_words[3] = {uint32_t(std::lround(1.023e6 / NCO_HZ)), uint32_t(std::lround(4.092e6 / NCO_HZ)),
                                uint32_t(std::lround(2.5575e6 / NCO_HZ))};
  for (int k = 0; k < 3; k++) {
    RegResult w = h.regs.write(0x090 + 4 * k, if_words[k]);
    RegResult r = h.regs.read(0x090 + 4 * k);
    check.expect(w.done && !w.error && r.data == if_words[k], format("IF%d read back %08x", k, r.data));
    h.model.regs.if_word[k] = if_words[k];
  }

  int channel = 44;
  Track &t = tracks[channel];
  t.gen = DumpGen(33);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = -2100;
  ChanCommand start = host_start(channel, 15, -2100, h.now + 10000);
  t.gen.if_word = if_words[start.input];
  start.carrier_word += if_words[start.input];
  h.command(start);
  h.settle();
  run_epochs(h, tracks, 300);
  check.expect(t.locked, "no phase lock before the host update");

  t.gen.doppler_hz -= 40;
  ChanCommand u;
  u.op = 3;
  u.channel = channel;
  u.carrier_word = if_words[start.input] + uint32_t(int32_t(std::lround(t.gen.doppler_hz / NCO_HZ)));
  size_t done_before = h.done.size();
  size_t seen_before = h.seen.size();
  h.command(u);
  run_epochs(h, tracks, 20);
  h.settle();
  check.expect(h.seen.size() >= seen_before + 20,
               format("%zu mailbox words after the host update", h.seen.size() - seen_before));
  if (h.seen.size() > seen_before) {
    int64_t offset = int32_t(h.seen[seen_before].word.carrier_word - if_words[start.input]);
    check.expect(std::fabs(offset * NCO_HZ - t.gen.doppler_hz) < 15,
                 format("first word after the host update at %.1f Hz from the IF", offset * NCO_HZ));
  }
  bool ok_done = false;
  for (size_t k = done_before; k < h.done.size(); k++)
    ok_done |= h.done[k].channel == channel && h.done[k].status == CMD_OK && h.done[k].host;
  check.expect(ok_done, "host update not completed with CMD_OK");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("host_update_if", check.ok(), check.why());
}


// every operation on a channel beyond the build's count completes at once with CMD_BAD_CHANNEL
void test_bad_channel_ops(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.command(host_start(2, 3, 500, h.now + 10000));
  h.settle();
  size_t words = h.seen.size();
  int inits = h.inits;
  const int ops[] = {1, 2, 3};
  const int channels[] = {CHANNELS, 100, 127};
  int reports = 0;
  for (int op : ops) {
    for (int channel : channels) {
      ChanCommand c = host_start(0, 1, 0, h.now + 10000);
      c.op = op;
      c.channel = channel;
      size_t done_before = h.done.size();
      uint64_t at = h.bench.cycle;
      h.command(c);
      h.bench.wait_for([&h, done_before] { return h.done.size() > done_before; }, 100);
      bool answered = h.done.size() == done_before + 1 && h.done.back().status == CMD_BAD_CHANNEL &&
                      h.done.back().host && h.done.back().channel == channel;
      check.expect(answered, format("op %d on channel %d: %s", op, channel,
                                    h.done.size() > done_before
                                        ? format("status %d host %d", h.done.back().status, h.done.back().host).c_str()
                                        : "no completion within 100 cycles"));
      if (answered) {
        reports++;
        check.expect(h.done.back().cycle - at < 20, format("op %d on channel %d answered after %llu cycles", op,
                                                           channel, (unsigned long long)(h.done.back().cycle - at)));
      }
      h.bench.step(5);
      check.expect(h.bench.top.cmd_ready, format("cmd_ready low after op %d on channel %d", op, channel));
    }
  }
  h.settle();
  check.expect(reports == 9, format("%d of 9 commands answered with CMD_BAD_CHANNEL", reports));
  check.expect(h.seen.size() == words, "a command for a missing channel wrote a mailbox word");
  check.expect(h.inits == inits, "a command for a missing channel sent a start notice");
  for (int c = 0; c < CHANNELS; c++)
    check.expect(h.generation(c) == h.model.channel(c).gen,
                 format("chan_gen[%d] %d, model %d", c, h.generation(c), h.model.channel(c).gen));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("bad_channel_ops", check.ok(), check.why());
}

// an acknowledge completion and a sequencer completion meeting in one cycle: the acknowledge goes out first
void test_done_collision(Results &results, Harness &h) {
  Checker check;
  h.mbox_stall = 0;
  Handover ho;
  ho.channel = 90;
  ho.gen = 0;
  ho.prn = 3;
  ho.code = codes[2];
  ho.capture_count = h.now - 1000;

  // sweep the handover across the acknowledge of a host start, so one trial lands its discard on the same cycle
  struct Trial {
    int64_t start_done = 0;
    int64_t discard_done = 0;
    int64_t latency = 0;
  };
  std::vector<Trial> trials;
  std::map<int64_t, int> latencies;
  for (int offset = 0; offset < 40; offset++) {
    h.restart();
    h.command(host_start(11, 6, 200, h.now + 10000));
    uint64_t accepted = h.bench.cycle;
    h.bench.step(offset);
    h.ho = ho;
    h.ho.capture_count = h.now - 1000;
    h.ho_pending = true;
    uint64_t offered = h.bench.cycle;
    h.bench.wait_for([&h] { return h.done.size() >= 2 && !h.ho_pending; }, 400);
    h.bench.step(20);
    int ok = 0;
    int stale = 0;
    Trial t;
    for (const auto &d : h.done) {
      if (d.host && d.channel == 11 && d.status == CMD_OK) {
        ok++;
        t.start_done = int64_t(d.cycle - accepted);
      } else if (!d.host && d.channel == 90 && d.status == CMD_STALE) {
        stale++;
        t.discard_done = int64_t(d.cycle - accepted);
        t.latency = int64_t(d.cycle - offered);
      }
    }
    check.expect(ok == 1 && stale == 1 && h.done.size() == 2,
                 format("offset %d: %zu completions, %d CMD_OK for the start, %d CMD_STALE for the handover", offset,
                        h.done.size(), ok, stale));
    check.expect(h.mismatches == 0, h.why());
    RegResult r = h.regs.read(0x0A4);
    check.expect(r.done && r.data == 1, format("offset %d: HO_DISCARDED %u", offset, r.data));
    if (std::getenv("DRN_VERBOSE"))
      std::printf("  offset %d: start done %+lld, discard done %+lld\n", offset, (long long)t.start_done,
                  (long long)t.discard_done);
    if (ok == 1 && stale == 1) {
      trials.push_back(t);
      latencies[t.latency]++;
    }
  }

  // the usual discard latency is the most frequent one; a collision shows as one cycle more, right behind the start
  int64_t usual = 0;
  int most = 0;
  for (const auto &[latency, count] : latencies)
    if (count > most) {
      most = count;
      usual = latency;
    }
  int collisions = 0;
  for (const auto &t : trials) collisions += t.latency == usual + 1 && t.discard_done == t.start_done + 1;
  check.expect(trials.size() == 40, format("%zu of 40 trials complete", trials.size()));
  check.expect(collisions == 1, format("%d trials with both completions in one cycle", collisions));
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  h.mbox_stall = 8;
  results.check("done_collision", check.ok(), check.why());
}

// distinct gain sets, used by the phase lock bit from before each update, through a lock, a drop and a relock
void test_gain_sets(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);

  // set 1 off the reset values, so an update run on the wrong set shows in its word
  struct Write {
    uint16_t offset;
    Gain gain;
    Gain *model;
  };
  TrkRegs &r = h.model.regs;
  const Write writes[] = {{0x030, {33001, 0}, &r.pll_p[1]}, {0x034, {49999, 8}, &r.pll_w[1]},
                          {0x038, {37001, 14}, &r.pll_a[1]}, {0x03C, {50001, 11}, &r.fll_w[1]},
                          {0x040, {53501, 27}, &r.fll_a[1]}, {0x054, {30001, 23}, &r.dll[1]}};
  for (const auto &w : writes) {
    uint32_t value = (uint32_t(w.gain.shift) << 16) | w.gain.mantissa;
    RegResult done = h.regs.write(w.offset, value);
    RegResult back = h.regs.read(w.offset);
    check.expect(done.done && !done.error && back.data == value, format("offset %03x read back %08x", w.offset, back.data));
    *w.model = w.gain;
  }

  int channel = 37;
  Track &t = tracks[channel];
  t.gen = DumpGen(81);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = 1900;
  h.command(host_start(channel, 16, 1905, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 700);
  check.expect(t.locked, format("no phase lock on set 1 gains (first lock after %d updates)", t.lock_at));

  // a threshold that no signal meets drops the phase lock bit, and the reset value brings it back
  lock_thresholds(h, 0xFFFF, 0xFFFF);
  run_epochs(h, tracks, 200);
  check.expect(!t.locked, "phase lock bit held with PL_THRESH and PL_HOLD at 0xFFFF");
  lock_thresholds(h, 16384, 8192);
  run_epochs(h, tracks, 400);
  h.settle();
  check.expect(t.locked, "no phase lock after PL_THRESH and PL_HOLD returned to their reset values");

  int rises = 0;
  int falls = 0;
  for (size_t k = 1; k < h.seen.size(); k++) {
    if (h.seen[k].word.op != MBOX_UPDATE || h.seen[k - 1].word.op != MBOX_UPDATE) continue;
    bool before = h.seen[k - 1].word.lock & 2;
    bool after = h.seen[k].word.lock & 2;
    rises += !before && after;
    falls += before && !after;
  }
  check.expect(rises == 2 && falls == 1, format("phase lock rose %d and fell %d times, 2 and 1 expected", rises, falls));
  check.expect(h.modes.fll_locked > 0 && h.modes.fll_unlocked > 0,
               format("set-1 FLL in %d updates, set-0 FLL in %d", h.modes.fll_locked, h.modes.fll_unlocked));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("gain_sets", check.ok(), check.why());
}

// a channel that never finds its signal is re-searched MAX_ATTEMPTS times, each handover keeps the count, then released
void test_research_release(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  h.regs.write(0x070, 4);
  h.model.regs.cl_limit = 4;
  int channel = 60;
  Track &t = tracks[channel];
  t.gen = DumpGen(91);
  t.gen.cn0_dbhz = 0;
  h.command(host_start(channel, 21, -600, h.now + 10000));
  h.settle();

  const Layout &l = research_layout();
  for (int attempt = 0; attempt <= 3; attempt++) {
    for (int k = 0; k < 3000 && t.started; k++) run_epochs(h, tracks, 1);
    h.settle(2000);
    check.expect(!t.started, format("attempt %d: channel still running after 3,000 epochs", attempt));
    check.expect(h.lock_lost == attempt + 1, format("attempt %d: %d lock-lost events", attempt, h.lock_lost));
    RegResult status = h.regs.read(0x400 + 4 * channel);
    int attempts = int((status.data >> 12) & 15);
    check.expect(((status.data >> 8) & 1) == 0 && attempts == std::min(attempt + 1, 3),
                 format("attempt %d: CHAN_STATUS %08x", attempt, status.data));
    if (attempt == 3) break;

    // acquisition answers the request with a handover of the request's own generation
    check.expect(h.research.size() == size_t(attempt + 1) && h.research_expected.size() == size_t(attempt + 1),
                 format("attempt %d: %zu re-search requests, %zu expected", attempt, h.research.size(),
                        h.research_expected.size()));
    if (h.research.size() != size_t(attempt + 1) || h.research_expected.size() != size_t(attempt + 1)) break;
    const Bits &b = h.research.back();
    const ResearchRequest &e = h.research_expected.back();
    bool same = l.get(b, "channel") == uint64_t(e.channel) && l.get(b, "gen") == uint64_t(e.gen) &&
                l.get(b, "input_sel") == uint64_t(e.input) && l.get(b, "prn") == uint64_t(e.prn) &&
                same_code(get_code(l, b), e.code) && l.get(b, "centre_phase") == 0 &&
                int32_t(l.get(b, "doppler")) == e.doppler && l.get(b, "phase_count") == e.phase_count;
    check.expect(same, format("attempt %d: re-search request differs from the model (gen %d doppler %d)", attempt,
                              int(l.get(b, "gen")), int32_t(l.get(b, "doppler"))));
    Handover ho;
    ho.channel = e.channel;
    ho.gen = e.gen;
    ho.input = e.input;
    ho.prn = e.prn;
    ho.code = e.code;
    ho.code_phase = 200 + 100 * attempt;
    ho.doppler = e.doppler;
    ho.capture_count = h.now - 20000;
    h.hand_over(ho);
    h.settle();
    check.expect(t.started, format("attempt %d: handover did not restart the channel", attempt));
    RegResult restarted = h.regs.read(0x400 + 4 * channel);
    check.expect(((restarted.data >> 12) & 15) == uint32_t(attempt + 1),
                 format("attempt %d: CHAN_STATUS %08x after the handover start", attempt, restarted.data));
  }

  check.expect(h.released == 1, format("%d release events", h.released));
  check.expect(h.research.size() == 3, format("%zu re-search requests in all, 3 expected", h.research.size()));
  RegResult releases = h.regs.read(0x0B0);
  RegResult losses = h.regs.read(0x0AC);
  check.expect(releases.data == 1 && losses.data == 4,
               format("RELEASES %u and LOSSES %u, expected 1 and 4", releases.data, losses.data));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("research_release", check.ok(), check.why());
}

// handover starts place the code epoch half a sample before the record's sample E0, plus whole code periods
void test_start_convention(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::mt19937 rng(57);
  int compared = 0;
  for (int k = 0; k < 12; k++) {
    const int channel = 20 + k;
    Handover ho;
    ho.channel = channel;
    ho.gen = h.generation(channel);
    ho.input = k % 3;
    ho.prn = 1 + k;
    ho.code = codes[size_t(k)];
    ho.code_phase = int(rng() % 20460);
    ho.doppler = int32_t(rng() % 1400000) - 700000;
    ho.capture_count = h.now - 30000 - rng() % 200000;
    size_t words = h.seen.size();
    h.hand_over(ho);
    h.settle();
    if (!check.expect(h.seen.size() == words + 1 && h.seen.back().word.op == MBOX_START,
                      format("handover %d started no channel", k)))
      continue;
    const MboxWord &w = h.seen.back().word;

    // the replica's epoch from the start word, against E0 - 1/2 and the code period of the record's doppler
    const double e0 = double(ho.capture_count + 3 * uint64_t(ho.code_phase) + 2);
    const double samples_per_chip = 4294967296.0 / double(w.code_word);
    const double epoch = double(w.start_count + 3) - double(w.code_fraction) / 4294967296.0 * samples_per_chip;
    const double d = double(std::clamp<int64_t>(ho.doppler, -(1 << 23), (1 << 23) - 1));
    const double period = 61380.0 - d * 798980.0 / 256.0 / 4294967296.0;
    const double periods = std::round((epoch - (e0 - 0.5)) / period);
    const double error = epoch - (e0 - 0.5) - periods * period;
    check.expect(std::fabs(error) < 0.002 && periods >= 0 && w.start_count + 3 >= h.latched,
                 format("handover %d: epoch %.4f samples from E0 - 1/2 after %.0f periods", k, error, periods));
    compared++;
  }
  check.expect(compared == 12, format("%d starts compared", compared));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("start_convention", check.ok(), check.why());
}

// a handover offered from the release of reset waits at the port for the first tick and then starts normally
void test_handover_first_tick(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.ticks = false;
  h.bench.assert_reset();
  h.clear_inputs();
  h.bench.step(4);
  h.model = TrkModel(CHANNELS);
  h.now += 50000;
  Handover ho;
  ho.channel = 7;
  ho.gen = 0;
  ho.prn = 4;
  ho.code = codes[3];
  ho.code_phase = 777;
  ho.doppler = 21866;
  ho.capture_count = h.now - 40000;
  h.ho = ho;
  h.ho_pending = true;
  h.bench.top.rst_n = 1;

  int ready = 0;
  for (int k = 0; k < 60; k++) {
    h.bench.step();
    ready += h.bench.top.handover_ready;
  }
  check.expect(ready == 0 && h.ho_pending, format("handover_ready high in %d cycles before the first tick", ready));
  h.ticks = true;
  bool taken = h.bench.wait_for([&h] { return !h.ho_pending; }, 200);
  h.settle();
  check.expect(taken, "handover not taken after the first tick");
  check.expect(h.seen.size() == 1 && h.seen[0].word.op == MBOX_START && h.seen[0].word.channel == 7,
               format("%zu mailbox words, one start of channel 7 expected", h.seen.size()));
  RegResult too_old = h.regs.read(0x0A8);
  RegResult discarded = h.regs.read(0x0A4);
  check.expect(too_old.data == 0 && discarded.data == 0,
               format("HO_TOO_OLD %u and HO_DISCARDED %u, the record was checked before the tick", too_old.data,
                      discarded.data));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("handover_first_tick", check.ok(), check.why());
}

// re-searches that end without a satellite are failed attempts. One that found nothing is retried while attempts
// remain and the last one releases the channel, a rejected one releases it at once, and the outcome and the release
// stay in CHAN_STATUS until the next start
void test_research_outcomes(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  h.regs.write(0x070, 4);
  h.model.regs.cl_limit = 4;
  h.regs.write(0x07C, 2);
  h.model.regs.max_attempts = 2;
  const int channels[2] = {61, 35};
  const HandoverStatus outcomes[2] = {HO_NOT_FOUND, HO_REJECTED};
  const Layout &l = research_layout();
  auto status_of = [&](int channel) { return h.regs.read(uint16_t(0x400 + 4 * channel)).data; };
  auto answer = [&](const Bits &request, HandoverStatus status) {
    Handover ho;
    ho.status = status;
    ho.channel = int(l.get(request, "channel"));
    ho.gen = int(l.get(request, "gen"));
    ho.input = int(l.get(request, "input_sel"));
    ho.prn = int(l.get(request, "prn"));
    ho.code = get_code(l, request);
    ho.doppler = int32_t(l.get(request, "doppler"));
    ho.capture_count = h.now - 20000;
    h.hand_over(ho);
    h.settle();
  };

  for (int n = 0; n < 2; n++) {
    const int channel = channels[n];
    const uint32_t outcome = uint32_t(outcomes[n]);
    Track &t = tracks[channel];
    t.gen = DumpGen(131 + n);
    t.gen.cn0_dbhz = 0;
    h.command(host_start(channel, 12 + n, 300.0 - 700.0 * n, h.now + 10000));
    h.settle();
    for (int k = 0; k < 3000 && t.started; k++) run_epochs(h, tracks, 1);
    h.settle(2000);
    check.expect(!t.started && h.lock_lost == n + 1, format("channel %d: running %d, %d lock-lost events", channel,
                                                            t.started, h.lock_lost));
    const int gen = int(h.model.channel(channel).gen);

    // the loss spent the first attempt. Every failed record but the last sends a new request of the same
    // generation and writes nothing. A rejected record is the last, and the release keeps the count.
    const bool rejected = outcomes[n] == HO_REJECTED;
    const int records = rejected ? 1 : 2;
    for (int attempt = 1; attempt <= records; attempt++) {
      size_t requests = h.research.size();
      size_t words = h.seen.size();
      size_t reports = h.done.size();
      if (!check.expect(requests >= size_t(2 * n + attempt),
                        format("channel %d attempt %d: %zu re-search requests", channel, attempt, requests)))
        break;
      answer(h.research.back(), outcomes[n]);
      uint32_t status = status_of(channel);
      bool last = attempt == records;
      std::printf("  channel %d attempt %d: CHAN_STATUS %08x\n", channel, attempt, status);
      check.expect(h.research.size() == requests + (last ? 0 : 1),
                   format("channel %d attempt %d: %zu requests after the record, %zu before", channel, attempt,
                          h.research.size(), requests));
      check.expect(h.seen.size() == words && h.done.size() == reports,
                   format("channel %d attempt %d: a mailbox word or a completion for a failed record", channel,
                          attempt));
      check.expect(!(status & DRN_TRK_STATUS_ACTIVE) && int(DRN_TRK_STATUS_GEN(status)) == gen &&
                       DRN_TRK_STATUS_ATTEMPTS(status) == uint32_t(rejected ? 1 : std::min(attempt + 1, 2)) &&
                       DRN_TRK_STATUS_OUTCOME(status) == outcome && bool(status & DRN_TRK_STATUS_RELEASED) == last,
                   format("channel %d attempt %d: CHAN_STATUS %08x", channel, attempt, status));
    }
    check.expect(h.released == n + 1, format("channel %d: %d release events", channel, h.released));
    check.expect(h.regs.read(0x0B0).data == uint32_t(n + 1) && h.regs.read(0x0AC).data == uint32_t(n + 1),
                 format("channel %d: RELEASES %u, LOSSES %u", channel, h.regs.read(0x0B0).data,
                        h.regs.read(0x0AC).data));

    // a failed record of an old generation is stale
    uint32_t discarded = h.regs.read(0x0A4).data;
    size_t reports = h.done.size();
    Bits old = h.research.back();
    l.put(old, "gen", uint64_t((gen + 255) & 0xff));
    answer(old, outcomes[n]);
    check.expect(h.regs.read(0x0A4).data == discarded + 1 && h.done.size() == reports + 1 &&
                     h.done.back().status == CMD_STALE && !h.done.back().host,
                 format("channel %d: stale failed record not discarded", channel));
  }

  // a stop keeps the outcome and the release, a start clears both
  const int channel = channels[0];
  h.command(ChanCommand{2, channel});
  h.settle();
  uint32_t stopped = status_of(channel);
  check.expect(DRN_TRK_STATUS_OUTCOME(stopped) == HO_NOT_FOUND && (stopped & DRN_TRK_STATUS_RELEASED),
               format("CHAN_STATUS %08x after a stop", stopped));
  tracks[channel].gen.cn0_dbhz = 45;
  h.command(host_start(channel, 12, 300.0, h.now + 10000));
  h.settle();
  uint32_t started = status_of(channel);
  check.expect((started & DRN_TRK_STATUS_ACTIVE) && DRN_TRK_STATUS_OUTCOME(started) == 0 &&
                   !(started & DRN_TRK_STATUS_RELEASED) && DRN_TRK_STATUS_ATTEMPTS(started) == 0,
               format("CHAN_STATUS %08x after a start", started));

  // a failed record for an active channel is stale
  uint32_t discarded = h.regs.read(0x0A4).data;
  Bits request = h.research.front();
  l.put(request, "channel", uint64_t(channel));
  l.put(request, "gen", uint64_t(h.model.channel(channel).gen));
  answer(request, HO_NOT_FOUND);
  uint32_t running = status_of(channel);
  check.expect(h.regs.read(0x0A4).data == discarded + 1 && (running & DRN_TRK_STATUS_ACTIVE) &&
                   DRN_TRK_STATUS_OUTCOME(running) == 0,
               format("failed record for an active channel: HO_DISCARDED %u, CHAN_STATUS %08x",
                      h.regs.read(0x0A4).data, running));
  check.expect(h.research.size() == h.research_expected.size(),
               format("%zu re-search requests, %zu expected", h.research.size(), h.research_expected.size()));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("research_outcomes", check.ok(), check.why());
}

// the record drn_acq returns for a re-search that starts nothing: every field not taken from the request is 0
Handover failed_record(const Bits &request, HandoverStatus status) {
  const Layout &l = research_layout();
  Handover ho;
  ho.status = status;
  ho.channel = int(l.get(request, "channel"));
  ho.gen = int(l.get(request, "gen"));
  ho.input = int(l.get(request, "input_sel"));
  ho.prn = int(l.get(request, "prn"));
  ho.code = get_code(l, request);
  return ho;
}

// starts a channel on noise and runs it until its loss of lock
bool run_to_loss(Harness &h, std::map<int, Track> &tracks, int channel, int prn, uint32_t seed) {
  Track &t = tracks[channel];
  t.gen = DumpGen(seed);
  t.gen.cn0_dbhz = 0;
  h.command(host_start(channel, prn, 400.0, h.now + 10000));
  h.settle();
  for (int k = 0; k < 3000 && t.started; k++) run_epochs(h, tracks, 1);
  h.settle(2000);
  return !t.started;
}

// a failed record has capture_count 0, so past 2^25 samples after reset it would look too old if it were aged
void test_failed_record_late(Results &results, Harness &h) {
  Checker check;
  h.restart();
  h.now = std::max<uint64_t>(h.now, (uint64_t(1) << 25) + 1'000'000);
  std::map<int, Track> tracks;
  connect(h, tracks);
  h.regs.write(DRN_TRK_CL_LIMIT, 4);
  h.model.regs.cl_limit = 4;
  const int channel = 44;
  bool lost = run_to_loss(h, tracks, channel, 9, 171);
  if (!check.expect(lost && h.research.size() == 1, format("loss %d, %zu re-search requests", lost, h.research.size()))) {
    results.check("failed_record_late", false, check.why());
    return;
  }

  size_t words = h.seen.size();
  size_t reports = h.done.size();
  h.hand_over(failed_record(h.research.back(), HO_NOT_FOUND));
  h.settle();
  std::printf("  latched count %llu at the record\n", (unsigned long long)h.latched);
  uint32_t status = h.regs.read(uint16_t(DRN_TRK_CHAN_STATUS(channel))).data;
  check.expect(h.latched >= (uint64_t(1) << 25), format("latched count %llu", (unsigned long long)h.latched));
  check.expect(h.regs.read(DRN_TRK_HO_TOO_OLD).data == 0 && h.regs.read(DRN_TRK_HO_DISCARDED).data == 0,
               format("HO_TOO_OLD %u, HO_DISCARDED %u for a failed record", h.regs.read(DRN_TRK_HO_TOO_OLD).data,
                      h.regs.read(DRN_TRK_HO_DISCARDED).data));
  check.expect(DRN_TRK_STATUS_ATTEMPTS(status) == 2 && DRN_TRK_STATUS_OUTCOME(status) == DRN_TRK_STATUS_OUTCOME_NOT_FOUND &&
                   !(status & DRN_TRK_STATUS_RELEASED),
               format("CHAN_STATUS %08x, two attempts and outcome NOT_FOUND expected", status));
  check.expect(h.research.size() == 2 && h.research_expected.size() == 2,
               format("%zu re-search requests, %zu expected", h.research.size(), h.research_expected.size()));
  check.expect(h.seen.size() == words && h.done.size() == reports, "a mailbox word or a completion for the record");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("failed_record_late", check.ok(), check.why());
}

// an aborted re-search is a failed attempt like one that found nothing, and the outstanding bit follows the request
// from its acceptance to its record or to the next command of the channel
void test_research_aborted(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  h.regs.write(DRN_TRK_CL_LIMIT, 4);
  h.model.regs.cl_limit = 4;
  h.regs.write(DRN_TRK_MAX_ATTEMPTS, 2);
  h.model.regs.max_attempts = 2;
  auto status_of = [&](int channel) { return h.regs.read(uint16_t(DRN_TRK_CHAN_STATUS(channel))).data; };
  auto agree = [&](int channel, const char *when) {
    std::string differs = h.status_against_model(channel);
    check.expect(differs.empty(), format("%s: %s", when, differs.c_str()));
  };

  // two aborted records: a retry, then the release
  const int channel = 52;
  bool lost = run_to_loss(h, tracks, channel, 17, 181);
  uint32_t status = status_of(channel);
  const int gen = int(DRN_TRK_STATUS_GEN(status));
  check.expect(lost && h.research.size() == 1, format("loss %d, %zu re-search requests", lost, h.research.size()));
  check.expect((status & DRN_TRK_STATUS_OUTSTANDING) && !(status & DRN_TRK_STATUS_RESEARCH) &&
                   DRN_TRK_STATUS_ATTEMPTS(status) == 1,
               format("CHAN_STATUS %08x with the request out", status));
  agree(channel, "request out");
  for (int attempt = 1; attempt <= 2 && h.research.size() == size_t(attempt); attempt++) {
    size_t words = h.seen.size();
    size_t reports = h.done.size();
    h.hand_over(failed_record(h.research.back(), HO_ABORTED));
    h.settle();
    status = status_of(channel);
    bool last = attempt == 2;
    std::printf("  aborted record %d: CHAN_STATUS %08x\n", attempt, status);
    check.expect(h.research.size() == size_t(attempt + (last ? 0 : 1)),
                 format("record %d: %zu re-search requests", attempt, h.research.size()));
    check.expect(h.seen.size() == words && h.done.size() == reports,
                 format("record %d: a mailbox word or a completion", attempt));
    check.expect(!(status & DRN_TRK_STATUS_ACTIVE) && int(DRN_TRK_STATUS_GEN(status)) == gen &&
                     DRN_TRK_STATUS_ATTEMPTS(status) == 2 &&
                     DRN_TRK_STATUS_OUTCOME(status) == DRN_TRK_STATUS_OUTCOME_ABORTED &&
                     bool(status & DRN_TRK_STATUS_RELEASED) == last &&
                     bool(status & DRN_TRK_STATUS_OUTSTANDING) == !last,
                 format("record %d: CHAN_STATUS %08x", attempt, status));
    agree(channel, last ? "after the release" : "after the retry");
  }
  check.expect(h.released == 1 && h.regs.read(DRN_TRK_RELEASES).data == 1,
               format("%d release events, RELEASES %u", h.released, h.regs.read(DRN_TRK_RELEASES).data));

  // an aborted record of an old generation is stale
  Bits old = h.research.back();
  research_layout().put(old, "gen", uint64_t((gen + 255) & 0xff));
  size_t reports = h.done.size();
  h.hand_over(failed_record(old, HO_ABORTED));
  h.settle();
  check.expect(h.regs.read(DRN_TRK_HO_DISCARDED).data == 1 && h.done.size() == reports + 1 &&
                   h.done.back().status == CMD_STALE && !h.done.back().host,
               "aborted record of an old generation not discarded");

  // a stop clears the bit, and the request's late record is stale
  const int stopped = 53;
  lost = run_to_loss(h, tracks, stopped, 18, 182);
  check.expect(lost && (status_of(stopped) & DRN_TRK_STATUS_OUTSTANDING),
               format("channel %d: loss %d, CHAN_STATUS %08x", stopped, lost, status_of(stopped)));
  Bits request = h.research.back();
  h.command(ChanCommand{2, stopped});
  h.settle();
  status = status_of(stopped);
  check.expect(!(status & (DRN_TRK_STATUS_OUTSTANDING | DRN_TRK_STATUS_RESEARCH)),
               format("channel %d: CHAN_STATUS %08x after a stop", stopped, status));
  agree(stopped, "after the stop");
  h.hand_over(failed_record(request, HO_ABORTED));
  h.settle();
  check.expect(h.regs.read(DRN_TRK_HO_DISCARDED).data == 2, "record of the stopped request not discarded");
  agree(stopped, "after the stale record");

  // a found record that is too old is discarded, and it still answers the request
  const int restarted = 54;
  lost = run_to_loss(h, tracks, restarted, 19, 183);
  check.expect(lost && (status_of(restarted) & DRN_TRK_STATUS_OUTSTANDING),
               format("channel %d: loss %d, CHAN_STATUS %08x", restarted, lost, status_of(restarted)));
  Handover late = failed_record(h.research.back(), HO_FOUND);
  late.capture_count = h.now + 100000;
  late.code_phase = 100;
  h.hand_over(late);
  h.settle();
  status = status_of(restarted);
  check.expect(h.regs.read(DRN_TRK_HO_TOO_OLD).data == 1 && !(status & DRN_TRK_STATUS_OUTSTANDING),
               format("channel %d: HO_TOO_OLD %u, CHAN_STATUS %08x after a found record from the future", restarted,
                      h.regs.read(DRN_TRK_HO_TOO_OLD).data, status));
  agree(restarted, "after the discarded found record");

  // a start clears the bit
  lost = run_to_loss(h, tracks, restarted, 19, 184);
  check.expect(lost && (status_of(restarted) & DRN_TRK_STATUS_OUTSTANDING),
               format("channel %d: second loss %d, CHAN_STATUS %08x", restarted, lost, status_of(restarted)));
  tracks[restarted].gen.cn0_dbhz = 45;
  h.command(host_start(restarted, 19, 400.0, h.now + 10000));
  h.settle();
  status = status_of(restarted);
  check.expect((status & DRN_TRK_STATUS_ACTIVE) && !(status & DRN_TRK_STATUS_OUTSTANDING),
               format("channel %d: CHAN_STATUS %08x after a start", restarted, status));
  agree(restarted, "after the start");

  check.expect(h.research.size() == h.research_expected.size(),
               format("%zu re-search requests, %zu expected", h.research.size(), h.research_expected.size()));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("research_aborted", check.ok(), check.why());
}

// a request held at the port is neither pending nor outstanding, and a stop before its acceptance leaves the bit
// clear because the request's generation is no longer the channel's
void test_research_held(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  h.regs.write(DRN_TRK_CL_LIMIT, 4);
  h.model.regs.cl_limit = 4;
  auto agree = [&](int channel, const char *when) {
    std::string differs = h.status_against_model(channel);
    check.expect(differs.empty(), format("%s: %s", when, differs.c_str()));
  };

  const int channel = 71;
  h.research_hold = true;
  bool lost = run_to_loss(h, tracks, channel, 27, 201);
  uint32_t status = h.regs.read(uint16_t(DRN_TRK_CHAN_STATUS(channel))).data;
  check.expect(lost && h.bench.top.research_valid && h.research.empty(),
               format("loss %d, research_valid %d, %zu requests taken", lost, int(h.bench.top.research_valid),
                      h.research.size()));
  check.expect(!(status & (DRN_TRK_STATUS_RESEARCH | DRN_TRK_STATUS_OUTSTANDING)) &&
                   DRN_TRK_STATUS_ATTEMPTS(status) == 1,
               format("CHAN_STATUS %08x with the request held", status));
  agree(channel, "request held");

  h.command(ChanCommand{2, channel});
  h.settle();
  check.expect(h.bench.top.research_valid, "request withdrawn by the stop");
  h.research_hold = false;
  h.settle();
  status = h.regs.read(uint16_t(DRN_TRK_CHAN_STATUS(channel))).data;
  check.expect(h.research.size() == 1 && !(status & DRN_TRK_STATUS_OUTSTANDING),
               format("%zu requests taken, CHAN_STATUS %08x after the stop and the acceptance", h.research.size(),
                      status));
  agree(channel, "after the acceptance");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("research_held", check.ok(), check.why());
}

// a rejected re-search releases its channel at once, whatever attempts are left
void test_research_rejected(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  h.regs.write(DRN_TRK_CL_LIMIT, 4);
  h.model.regs.cl_limit = 4;
  const int channels[2] = {66, 67};
  const int limits[2] = {3, 15};
  for (int n = 0; n < 2; n++) {
    const int channel = channels[n];
    h.regs.write(DRN_TRK_MAX_ATTEMPTS, uint32_t(limits[n]));
    h.model.regs.max_attempts = limits[n];
    bool lost = run_to_loss(h, tracks, channel, 23 + n, 191 + uint32_t(n));
    if (!check.expect(lost && h.research.size() == size_t(n + 1),
                      format("channel %d: loss %d, %zu re-search requests", channel, lost, h.research.size())))
      break;
    const int gen = int(DRN_TRK_STATUS_GEN(h.regs.read(uint16_t(DRN_TRK_CHAN_STATUS(channel))).data));
    size_t words = h.seen.size();
    size_t reports = h.done.size();
    int released = h.released;
    h.hand_over(failed_record(h.research.back(), HO_REJECTED));
    h.settle();
    uint32_t status = h.regs.read(uint16_t(DRN_TRK_CHAN_STATUS(channel))).data;
    std::printf("  channel %d with MAX_ATTEMPTS %d: CHAN_STATUS %08x after the rejection\n", channel, limits[n],
                status);
    check.expect(h.released == released + 1 && h.regs.read(DRN_TRK_RELEASES).data == uint32_t(n + 1),
                 format("channel %d: %d release events, RELEASES %u", channel, h.released - released,
                        h.regs.read(DRN_TRK_RELEASES).data));
    check.expect(h.research.size() == size_t(n + 1), format("channel %d: the rejected request was retried", channel));
    check.expect(h.seen.size() == words && h.done.size() == reports,
                 format("channel %d: a mailbox word or a completion for the record", channel));
    check.expect(!(status & DRN_TRK_STATUS_ACTIVE) && int(DRN_TRK_STATUS_GEN(status)) == gen &&
                     (status & DRN_TRK_STATUS_RELEASED) && DRN_TRK_STATUS_ATTEMPTS(status) == 1 &&
                     DRN_TRK_STATUS_OUTCOME(status) == DRN_TRK_STATUS_OUTCOME_REJECTED &&
                     !(status & (DRN_TRK_STATUS_RESEARCH | DRN_TRK_STATUS_OUTSTANDING)),
                 format("channel %d: CHAN_STATUS %08x, released with one attempt and outcome REJECTED expected",
                        channel, status));
    std::string differs = h.status_against_model(channel);
    check.expect(differs.empty(), differs);
  }
  check.expect(h.research.size() == h.research_expected.size(),
               format("%zu re-search requests, %zu expected", h.research.size(), h.research_expected.size()));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("research_rejected", check.ok(), check.why());
}

// the fll acts on a strong channel only after the c/n0 bound and outside phase lock; a weak one pulls in on the pll
void test_fll_gate(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  narrow_set0(h);
  const double cn0[2] = {45, 32};
  const int channel[2] = {14, 15};
  for (int k = 0; k < 2; k++) {
    Track &t = tracks[channel[k]];
    t.gen = DumpGen(111 + k);
    t.gen.cn0_dbhz = cn0[k];
    t.gen.doppler_hz = -700 + 900 * k;
    h.command(host_start(channel[k], 30 + k, t.gen.doppler_hz + 4, h.now + 10000));
  }
  h.settle();
  run_epochs(h, tracks, 600);
  check.expect(tracks[14].locked, "strong channel not in phase lock after 600 epochs");
  Harness::Modes first = h.modes;

  // thresholds no signal meets drop both locks, so the strong channel pulls in with the fll again
  lock_thresholds(h, 0xFFFF, 0xFFFF);
  run_epochs(h, tracks, 200);
  check.expect(!tracks[14].locked && !tracks[15].locked, "phase lock held with PL_THRESH and PL_HOLD at 0xFFFF");
  lock_thresholds(h, 16384, 8192);
  run_epochs(h, tracks, 300);
  h.settle();

  check.expect(first.fll_early >= 128, format("%d updates before the bound without the FLL", first.fll_early));
  check.expect(first.fll_unlocked > 0 && first.fll_weak > 0,
               format("FLL engaged in %d pull-in updates, held off by a weak C/N0 in %d", first.fll_unlocked,
                      first.fll_weak));
  check.expect(h.modes.fll_unlocked > first.fll_unlocked, "set-0 FLL not engaged again after the lock dropped");
  check.expect(h.modes.fll_counter > 0, "set-0 FLL never held off by a confirmation run");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("fll_gate", check.ok(), check.why());
}

// a weak channel in phase lock runs on the normalized costas error
void test_weak_costas(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  int channel = 66;
  Track &t = tracks[channel];
  t.gen = DumpGen(121);
  t.gen.cn0_dbhz = 31;
  t.gen.doppler_hz = 2600;
  h.command(host_start(channel, 40, 2600, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 1500);
  h.settle();
  check.expect(t.lock_at >= 0, "no phase lock at 31 dB-Hz in 1.5 s");
  check.expect(h.modes.normalized > 100, format("normalized error used in %d updates", h.modes.normalized));
  std::printf("  FLL engaged in %d pull-in updates\n", h.modes.fll_unlocked);
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("weak_costas", check.ok(), check.why());
}

// carrier words of one channel's updates from a given mailbox word on, in hertz off the if
std::vector<double> carrier_hz(const Harness &h, int channel, size_t from) {
  std::vector<double> hz;
  for (size_t k = from; k < h.seen.size(); k++)
    if (h.seen[k].word.channel == channel && h.seen[k].word.op == MBOX_UPDATE)
      hz.push_back(int32_t(h.seen[k].word.carrier_word) * NCO_HZ);
  return hz;
}

// a locked loop whose signal moves 500 Hz holds the symbol-rate sideband until the false-lock detector steps it back
void test_false_lock_sideband(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  const int channel[2] = {33, 34};
  const double offset[2] = {500.0, -500.0};
  for (int k = 0; k < 2; k++) {
    Track &t = tracks[channel[k]];
    t.gen = DumpGen(131 + k);
    t.gen.cn0_dbhz = 45;
    t.gen.doppler_hz = 321 - 1500 * k;
    h.command(host_start(channel[k], 45 + k, t.gen.doppler_hz, h.now + 10000));
  }
  h.settle();
  run_epochs(h, tracks, 600);
  for (int k = 0; k < 2; k++) check.expect(tracks[channel[k]].locked, format("channel %d not in phase lock", channel[k]));

  size_t before = h.seen.size();
  for (int k = 0; k < 2; k++) tracks[channel[k]].gen.step_frequency(offset[k]);

  // the sideband first: the costas error sees half a cycle per integration and the phase lock bit stays set
  run_epochs(h, tracks, 20);
  for (int k = 0; k < 2; k++) {
    const Track &t = tracks[channel[k]];
    check.expect(t.locked && std::fabs(std::fabs(t.gen.frequency_error_hz) - 500.0) < 30.0,
                 format("channel %d: no sideband lock 20 ms after the step (lock %d, error %.1f Hz)", channel[k],
                        int(t.locked), t.gen.frequency_error_hz));
  }
  run_epochs(h, tracks, 600);
  h.settle();

  for (int k = 0; k < 2; k++) {
    const Track &t = tracks[channel[k]];
    std::vector<double> hz = carrier_hz(h, channel[k], before);
    int at = -1;
    double jump = 0.0;
    for (size_t n = 1; n < hz.size(); n++) {
      if (std::fabs(hz[n] - hz[n - 1]) > std::fabs(jump)) {
        jump = hz[n] - hz[n - 1];
        at = int(n);
      }
    }
    check.expect(std::fabs(jump - offset[k]) < 20.0 && at > 20 && at < 250,
                 format("channel %d: largest carrier step %.1f Hz at update %d after the signal moved %.0f Hz",
                        channel[k], jump, at, offset[k]));
    check.expect(t.locked && std::fabs(t.gen.frequency_error_hz) < 5.0,
                 format("channel %d: lock %d and %.1f Hz of error at the end", channel[k], int(t.locked),
                        t.gen.frequency_error_hz));
  }
  check.expect(h.lock_lost == 0, format("%d losses of lock", h.lock_lost));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("false_lock_sideband", check.ok(), check.why());
}

// a half-cycle step of the carrier leaves the loops alone and inverts the prompts; the slip report sets the sense bit
void test_half_cycle_slip(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  const int channel = 51;
  Track &t = tracks[channel];
  t.gen = DumpGen(141);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = -2222;
  h.command(host_start(channel, 52, t.gen.doppler_hz, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 600);
  check.expect(t.locked, "no phase lock before the phase step");

  // polarity of the prompts against the data over the last count updates
  auto polarity = [&](int count, int &agree) {
    agree = 0;
    int seen = 0;
    for (auto it = h.symbols_seen.rbegin(); it != h.symbols_seen.rend() && seen < count; ++it) {
      if (it->channel != channel || !t.data.count(it->epoch_count)) continue;
      agree += (it->prompt >= 0) == (t.data[it->epoch_count] > 0);
      seen++;
    }
    return seen;
  };
  int agree = 0;
  int seen = polarity(200, agree);
  bool upright = agree > seen / 2;
  check.expect(seen == 200 && (agree >= 195 || agree <= 5), format("%d of %d prompts agree with the data", agree, seen));

  size_t before = h.seen.size();
  int gen = h.generation(channel);
  for (int step = 0; step < 2; step++) {
    t.gen.step_phase(0.5);
    run_epochs(h, tracks, 200);
    seen = polarity(200, agree);
    bool now_upright = agree > seen / 2;
    check.expect(seen == 200 && (agree >= 195 || agree <= 5) && now_upright != upright,
                 format("step %d: %d of %d prompts agree with the data, polarity %s", step + 1, agree, seen,
                        now_upright == upright ? "kept" : "inverted"));
    upright = now_upright;

    // drn_fsync reports the inverted sync as a slip of the current generation
    h.slips_to_send.push_back({channel, gen});
    h.bench.step(4);
    RegResult status = h.regs.read(0x400 + 4 * channel);
    Bits exported = from_port(h.bench.top.carrier_sense, CHANNELS);
    bool sense = step == 0;
    check.expect(((status.data >> 11) & 1) == uint32_t(sense) && exported.get(channel, 1) == uint64_t(sense),
                 format("step %d: SENSE %d and carrier_sense %d", step + 1, int((status.data >> 11) & 1),
                        int(exported.get(channel, 1))));
  }
  h.settle();

  // the costas loop is blind to the steps: phase lock held and no frequency excursion
  bool held = true;
  for (size_t k = before; k < h.seen.size(); k++)
    if (h.seen[k].word.channel == channel && h.seen[k].word.op == MBOX_UPDATE) held &= (h.seen[k].word.lock & 2) != 0;
  std::vector<double> hz = carrier_hz(h, channel, before);
  double swing = 0.0;
  for (double f : hz) swing = std::max(swing, std::fabs(f - t.gen.doppler_hz));
  check.expect(held && swing < 10.0, format("phase lock %s, carrier within %.1f Hz of the signal after the steps",
                                            held ? "held" : "dropped", swing));
  RegResult slips = h.regs.read(0x0B4);
  check.expect(slips.data == 2 && h.model.slips == 2, format("SLIPS %u, model %u", slips.data, h.model.slips));
  check.expect(h.lock_lost == 0, format("%d losses of lock", h.lock_lost));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("half_cycle_slip", check.ok(), check.why());
}

// the pull-in fll waits for the trusted c/n0 bound and stays out of a channel that reads more than 2 dB below WEAK_CN0
void test_fll_weak_gate(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);

  // no phase lock, so every update pulls in; CN0_K at 8 puts the bound at 255
  h.regs.write(0x060, 8 | (4 << 4) | (6 << 8));
  h.model.regs.cn0_k = 8;
  lock_thresholds(h, 0xFFFF, 0xFFFF);
  h.regs.write(0x08C, 0);
  h.model.regs.pull_limit = 0;

  const int channel = 71;
  Track &t = tracks[channel];
  t.gen = DumpGen(151);
  t.gen.cn0_dbhz = 40;
  t.gen.doppler_hz = 777;
  h.command(host_start(channel, 33, t.gen.doppler_hz, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 600);
  Harness::Modes first = h.modes;
  check.expect(first.fll_early == 255 && first.fll_weak == 0 && first.fll_unlocked == 600 - 255,
               format("first 600 updates: %d before the bound, %d held off as weak, %d with the FLL", first.fll_early,
                      first.fll_weak, first.fll_unlocked));

  // the estimate, about 160, is then more than 8 below WEAK_CN0
  h.regs.write(0x058, 200);
  h.model.regs.weak_cn0 = 200;
  run_epochs(h, tracks, 300);
  check.expect(h.modes.fll_weak == 300 && h.modes.fll_unlocked == first.fll_unlocked,
               format("WEAK_CN0 200: %d updates held off as weak, %d more with the FLL", h.modes.fll_weak,
                      h.modes.fll_unlocked - first.fll_unlocked));
  int cn0 = h.model.channel(channel).cn0;

  // WEAK_CN0 exactly 4 above the estimate turns the gate on again
  h.regs.write(0x058, uint32_t(cn0 + 4));
  h.model.regs.weak_cn0 = cn0 + 4;
  run_epochs(h, tracks, 1);
  h.settle();
  check.expect(h.modes.fll_unlocked == first.fll_unlocked + 1,
               format("WEAK_CN0 at the estimate plus 4 (%d): FLL not engaged", cn0 + 4));
  check.expect(h.modes.rate_held == h.modes.fll_early + h.modes.fll_weak + h.modes.fll_unlocked,
               "an update without phase lock or a confirmation run did not hold the PLL rate term out");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("fll_weak_gate", check.ok(), check.why());
}

// the pull-in fll gate keeps its state for estimates from 3 dB to 1 dB below WEAK_CN0
void test_fll_gate_cn0_boundary(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  h.regs.write(0x060, 8 | (4 << 4) | (6 << 8));
  h.model.regs.cn0_k = 8;
  lock_thresholds(h, 0xFFFF, 0xFFFF);
  h.regs.write(0x08C, 0);
  h.model.regs.pull_limit = 0;

  const int channel = 72;
  Track &t = tracks[channel];
  t.gen = DumpGen(152);
  t.gen.cn0_dbhz = 40;
  t.gen.doppler_hz = -555;
  h.command(host_start(channel, 35, t.gen.doppler_hz, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 300);

  // WEAK_CN0 set from the estimate of the previous update, one update at each offset
  struct Step {
    int offset;
    bool engaged;
  };
  const Step steps[] = {{12, true}, {5, true}, {13, false}, {5, false}, {12, false}, {4, true}, {0, true}, {12, true}};
  int wrong = 0;
  std::string first_wrong;
  for (int round = 0; round < 10; round++) {
    for (const Step &step : steps) {
      int cn0 = h.model.channel(channel).cn0;
      int weak = cn0 + step.offset;
      h.regs.write(0x058, uint32_t(weak));
      h.model.regs.weak_cn0 = weak;
      int before = h.modes.fll_unlocked;
      run_epochs(h, tracks, 1);
      bool engaged = h.modes.fll_unlocked == before + 1;
      if (engaged != step.engaged && wrong++ == 0)
        first_wrong = format("round %d, estimate %d, WEAK_CN0 %d: FLL %s", round, cn0, weak,
                             engaged ? "engaged" : "out");
    }
  }
  h.settle();
  check.expect(wrong == 0, format("%d updates with the gate in the wrong state, first %s", wrong, first_wrong.c_str()));
  check.expect(h.modes.fll_weak == 30, format("%d updates held off as weak, 30 expected", h.modes.fll_weak));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("fll_gate_cn0_boundary", check.ok(), check.why());
}

// while a channel pulls in, the rate state moves only by the fll, so with the pull-in fll off it stays 0 until the
// first confirmation run
void test_pull_in_rate(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  h.regs.write(0x01C, 0);
  h.regs.write(0x020, 0);
  h.model.regs.fll_w[0] = Gain{};
  h.model.regs.fll_a[0] = Gain{};
  const int channel = 8;
  Track &t = tracks[channel];
  t.gen = DumpGen(161);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = 1111;
  h.command(host_start(channel, 34, t.gen.doppler_hz + 3, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 600);
  h.settle();
  check.expect(h.modes.rate_held >= (1 << (h.model.regs.pl_k + 1)) && h.modes.rate_moved == 0 && h.modes.fll_counter > 0,
               format("%d pull-in updates, %d of them moved the rate state, %d confirmation updates",
                      h.modes.rate_held, h.modes.rate_moved, h.modes.fll_counter));
  check.expect(t.locked, "no phase lock in 600 epochs");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("pull_in_rate", check.ok(), check.why());
}

// lock field of one channel's update words from a given mailbox word on
std::vector<int> lock_bits(const Harness &h, int channel, size_t from) {
  std::vector<int> bits;
  for (size_t k = from; k < h.seen.size(); k++)
    if (h.seen[k].word.channel == channel && h.seen[k].word.op == MBOX_UPDATE)
      bits.push_back((h.seen[k].word.lock >> 1) & 1);
  return bits;
}

// position (from 1) of the first update word whose phase lock bit differs from `from_bit`, 0 if none
int first_change(const std::vector<int> &bits, int from_bit) {
  for (size_t k = 0; k < bits.size(); k++)
    if (bits[k] != from_bit) return int(k) + 1;
  return 0;
}

// lock is declared by PL_CONFIRM updates in a row above PL_THRESH and kept while above PL_HOLD
void test_phase_lock_run(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  const int channel = 23;
  const int confirm = h.model.regs.pl_confirm;
  Track &t = tracks[channel];
  t.gen = DumpGen(171);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = -1234;
  h.command(host_start(channel, 35, t.gen.doppler_hz, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 600);
  check.expect(t.locked, "no phase lock at 45 dB-Hz after 600 epochs");

  // declaration threshold out of reach: the hold threshold keeps the lock
  size_t from = h.seen.size();
  lock_thresholds(h, 0xFFFF, 8192);
  run_epochs(h, tracks, 200);
  check.expect(first_change(lock_bits(h, channel, from), 1) == 0, "lock dropped with PL_HOLD at its reset value");

  // hold threshold out of reach: the counter runs down from PL_CONFIRM
  from = h.seen.size();
  lock_thresholds(h, 0xFFFF, 0xFFFF);
  run_epochs(h, tracks, confirm + 20);
  int dropped = first_change(lock_bits(h, channel, from), 1);
  check.expect(dropped == confirm, format("lock dropped on update %d after PL_HOLD 0xFFFF, %d expected", dropped,
                                          confirm));

  // below the declaration threshold the bit stays clear whatever the hold threshold
  from = h.seen.size();
  lock_thresholds(h, 0xFFFF, 8192);
  run_epochs(h, tracks, 2 * confirm);
  check.expect(first_change(lock_bits(h, channel, from), 0) == 0, "lock declared with PL_THRESH at 0xFFFF");

  // a single update below the declaration threshold restarts the run
  lock_thresholds(h, 16384, 8192);
  run_epochs(h, tracks, confirm - 10);
  lock_thresholds(h, 0xFFFF, 8192);
  run_epochs(h, tracks, 1);
  from = h.seen.size();
  lock_thresholds(h, 16384, 8192);
  run_epochs(h, tracks, confirm + 20);
  h.settle();
  int declared = first_change(lock_bits(h, channel, from), 0);
  check.expect(declared == confirm, format("lock declared on update %d of the new run, %d expected", declared,
                                           confirm));
  check.expect(h.lock_lost == 0, format("%d losses of lock", h.lock_lost));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("phase_lock_run", check.ok(), check.why());
}

// PL_CONFIRM written below a running count brings the count down to it, and a PL_CONFIRM of 0 keeps the bit set
void test_phase_lock_confirm(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  const int channel = 27;
  Track &t = tracks[channel];
  t.gen = DumpGen(211);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = 2222;
  h.command(host_start(channel, 36, t.gen.doppler_hz, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 600);
  check.expect(t.locked, "no phase lock at 45 dB-Hz after 600 epochs");

  // the full count of 180 is first cut to 10, so ten updates below PL_HOLD drop the lock
  h.regs.write(0x068, 10);
  h.model.regs.pl_confirm = 10;
  size_t from = h.seen.size();
  lock_thresholds(h, 0xFFFF, 0xFFFF);
  run_epochs(h, tracks, 30);
  int dropped = first_change(lock_bits(h, channel, from), 1);
  check.expect(dropped == 10, format("lock dropped on update %d after PL_CONFIRM 10, 10 expected", dropped));

  // with PL_CONFIRM 0 the bit is set on the next update whatever the thresholds
  h.regs.write(0x068, 0);
  h.model.regs.pl_confirm = 0;
  from = h.seen.size();
  run_epochs(h, tracks, 20);
  h.settle();
  std::vector<int> bits = lock_bits(h, channel, from);
  bool all_set = !bits.empty();
  for (int bit : bits) all_set = all_set && bit == 1;
  check.expect(all_set, format("PL_CONFIRM 0: phase lock bit clear in some of %zu updates", bits.size()));
  check.expect(h.lock_lost == 0, format("%d losses of lock", h.lock_lost));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("phase_lock_confirm", check.ok(), check.why());
}

// a channel that never declares phase lock is stopped on its update PULL_LIMIT, one that has declared it is not
void test_pull_limit(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  const int limit = 400;
  const int empty = 12;
  const int held = 13;

  // c/n0 always counts as high, so only the pull-in bound can stop the empty channel
  h.regs.write(0x06C, 0);
  h.model.regs.cl_thresh = 0;
  h.regs.write(0x08C, limit);
  h.model.regs.pull_limit = limit;
  h.regs.write(0x07C, 0);
  h.model.regs.max_attempts = 0;

  Track &e = tracks[empty];
  e.gen = DumpGen(181);
  e.gen.cn0_dbhz = -100;
  Track &l = tracks[held];
  l.gen = DumpGen(182);
  l.gen.cn0_dbhz = 45;
  l.gen.doppler_hz = 321;
  h.command(host_start(empty, 36, 0, h.now + 10000));
  h.command(host_start(held, 37, l.gen.doppler_hz, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 300);
  check.expect(l.locked, "strong channel not in phase lock after 300 epochs");

  // the strong channel's lock is dropped before the bound and stays dropped past it
  lock_thresholds(h, 0xFFFF, 0xFFFF);
  run_epochs(h, tracks, 250);
  h.settle();

  int updates = 0;
  int stops = 0;
  for (const auto &w : h.seen) {
    if (w.word.channel != empty) continue;
    updates += w.word.op == MBOX_UPDATE;
    stops += w.word.op == MBOX_STOP;
  }
  check.expect(updates == limit - 1 && stops == 1,
               format("empty channel: %d update words and %d stops, %d and 1 expected", updates, stops, limit - 1));
  check.expect(h.lock_lost == 1 && h.released == 1, format("%d losses and %d releases, 1 and 1 expected", h.lock_lost,
                                                           h.released));
  check.expect(!l.locked && h.model.channel(held).active, "strong channel stopped or still locked");

  // with the bound off the empty channel runs on
  h.regs.write(0x08C, 0);
  h.model.regs.pull_limit = 0;
  size_t from = h.seen.size();
  h.command(host_start(empty, 36, 0, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, limit + 50);
  h.settle();
  updates = 0;
  for (size_t k = from; k < h.seen.size(); k++) updates += h.seen[k].word.channel == empty && h.seen[k].word.op == MBOX_UPDATE;
  check.expect(updates == limit + 50 && h.lock_lost == 1,
               format("with PULL_LIMIT 0: %d update words, %d losses", updates, h.lock_lost));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("pull_limit", check.ok(), check.why());
}

// words and stops of one channel from a given mailbox word on
std::pair<int, int> words_of(const Harness &h, int channel, size_t from) {
  int updates = 0;
  int stops = 0;
  for (size_t k = from; k < h.seen.size(); k++) {
    if (h.seen[k].word.channel != channel) continue;
    updates += h.seen[k].word.op == MBOX_UPDATE;
    stops += h.seen[k].word.op == MBOX_STOP;
  }
  return {updates, stops};
}

// a PULL_LIMIT below the earliest declaration acts as that update, so a strong channel still locks
void test_pull_limit_below_declaration(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  const int limit = 100;
  const int empty = 20;
  const int strong = 21;

  h.regs.write(0x06C, 0);
  h.model.regs.cl_thresh = 0;
  h.regs.write(0x08C, limit);
  h.model.regs.pull_limit = limit;
  h.regs.write(0x07C, 0);
  h.model.regs.max_attempts = 0;
  RegResult back = h.regs.read(0x08C);
  check.expect(back.data == uint32_t(limit), format("PULL_LIMIT reads %u after a write of %d", back.data, limit));

  // shipped PL_K and PL_CONFIRM: the bound is 32 + 180
  Track &e = tracks[empty];
  e.gen = DumpGen(191);
  e.gen.cn0_dbhz = -100;
  Track &s = tracks[strong];
  s.gen = DumpGen(192);
  s.gen.cn0_dbhz = 45;
  s.gen.doppler_hz = 321;
  h.command(host_start(empty, 38, 0, h.now + 10000));
  h.command(host_start(strong, 39, s.gen.doppler_hz, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 330);
  h.settle();
  auto [updates, stops] = words_of(h, empty, 0);
  check.expect(updates == 211 && stops == 1,
               format("PL_K 4, PL_CONFIRM 180: %d update words and %d stops, 211 and 1 expected", updates, stops));
  check.expect(s.lock_at >= 212 && s.lock_at <= 330 && h.model.channel(strong).active,
               format("strong channel: lock after %d updates, active %d", s.lock_at,
                      int(h.model.channel(strong).active)));

  // PL_K of 7 or more: the first term is 255
  h.regs.write(0x060, 5 | (8 << 4) | (6 << 8));
  h.model.regs.pl_k = 8;
  h.regs.write(0x068, 20);
  h.model.regs.pl_confirm = 20;
  size_t from = h.seen.size();
  h.command(host_start(empty, 38, 0, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 320);
  h.settle();
  std::tie(updates, stops) = words_of(h, empty, from);
  check.expect(updates == 274 && stops == 1,
               format("PL_K 8, PL_CONFIRM 20: %d update words and %d stops, 274 and 1 expected", updates, stops));

  // above the earliest declaration the written value is the bound
  h.regs.write(0x08C, 290);
  h.model.regs.pull_limit = 290;
  from = h.seen.size();
  h.command(host_start(empty, 38, 0, h.now + 10000));
  h.settle();
  run_epochs(h, tracks, 320);
  h.settle();
  std::tie(updates, stops) = words_of(h, empty, from);
  check.expect(updates == 289 && stops == 1,
               format("PULL_LIMIT 290: %d update words and %d stops, 289 and 1 expected", updates, stops));
  check.expect(h.lock_lost == 3 && h.released == 3,
               format("%d losses and %d releases, 3 and 3 expected", h.lock_lost, h.released));
  check.expect(h.model.channel(strong).active, "strong channel stopped");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("pull_limit_below_declaration", check.ok(), check.why());
}

// op CMD_NONE completes with CMD_OK on any channel number and touches no channel
void test_command_none(Results &results, Harness &h) {
  Checker check;
  h.restart();
  for (int channel : {3, 79, 80, 127}) {
    ChanCommand none;
    none.op = 0;
    none.channel = channel;
    size_t before = h.done.size();
    h.command(none);
    h.bench.step(20);
    bool ok = h.done.size() == before + 1 && h.done.back().status == CMD_OK && h.done.back().host;
    check.expect(ok, format("op 0 on channel %d: %s", channel,
                            h.done.size() == before + 1 ? format("status %d", h.done.back().status).c_str()
                                                        : "no completion"));
  }
  h.settle();
  RegResult status = h.regs.read(0x400 + 4 * 3);
  check.expect(status.done && status.data == 0, format("CHAN_STATUS[3] %08x after op 0", status.data));
  check.expect(h.seen.empty(), format("%zu mailbox words", h.seen.size()));
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("command_none", check.ok(), check.why());
}

// a noise-free prompt reaches drn_fsync at 10,240 on every channel, whatever its c/n0
void test_soft_prompt(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  const int channels[3] = {40, 41, 42};
  const double cn0[3] = {31, 38, 48};
  for (int k = 0; k < 3; k++) {
    Track &t = tracks[channels[k]];
    t.gen = DumpGen(191 + k);
    t.gen.cn0_dbhz = cn0[k];
    t.gen.doppler_hz = 400.0 * k;
    h.command(host_start(channels[k], 38 + k, t.gen.doppler_hz, h.now + 10000));
  }
  h.settle();
  size_t first = h.symbols_seen.size();
  run_epochs(h, tracks, 1500);
  h.settle();

  // data-stripped prompt over the last second, either sign because the costas loop may hold either branch
  for (int k = 0; k < 3; k++) {
    Track &t = tracks[channels[k]];
    std::vector<double> stripped;
    bool first_zero = false;
    for (size_t n = first; n < h.symbols_seen.size(); n++) {
      const SymbolOut &s = h.symbols_seen[n];
      if (s.channel != channels[k]) continue;
      if (stripped.empty() && !first_zero) first_zero = s.prompt == 0;
      auto data = t.data.find(s.epoch_count);
      stripped.push_back(data == t.data.end() ? NAN : double(s.prompt) * data->second);
    }
    double sum = 0.0;
    int count = 0;
    for (size_t n = stripped.size() > 1000 ? stripped.size() - 1000 : 0; n < stripped.size(); n++) {
      if (std::isnan(stripped[n])) continue;
      sum += stripped[n];
      count++;
    }
    double mean = count ? std::fabs(sum / count) : 0.0;
    check.expect(first_zero, format("channel %d: first soft prompt not 0", channels[k]));
    check.expect(t.locked && count >= 900 && std::fabs(mean / 10240.0 - 1.0) < 0.05,
                 format("%.0f dB-Hz: mean data-stripped soft prompt %.0f over %d symbols, 10,240 expected within 5 %%",
                        cn0[k], mean, count));
    std::printf("  soft prompt at %.0f dB-Hz: mean %.0f over %d symbols\n", cn0[k], mean, count);
  }
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("soft_prompt", check.ok(), check.why());
}

// random prompt and noise taps at amplitudes stepping over a factor of up to 64, and a retask part way, so that the
// soft amplitude average runs through its growing shift twice on one channel
void test_soft_scale_random(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  std::mt19937 rng(4242);
  std::normal_distribution<double> normal(0.0, 1.0);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  const int channels[4] = {3, 27, 52, 79};
  const int retasked = 27;
  std::map<int, double> amplitude;
  std::map<int, double> sigma;
  for (int k = 0; k < 4; k++) {
    Track &t = tracks[channels[k]];
    t.gen = DumpGen(311 + k);
    t.gen.cn0_dbhz = 45;
    amplitude[channels[k]] = std::pow(2.0, 6.0 + 14.0 * uniform(rng));
    sigma[channels[k]] = 0.2 + 0.6 * uniform(rng);
    h.command(host_start(channels[k], 10 + k, 0.0, h.now + 10000));
  }
  h.settle();
  size_t first = h.symbols_seen.size();
  auto draw = [&](double x) { return int32_t(std::lround(std::max(-8388000.0, std::min(8388000.0, x)))); };
  for (int epoch = 0; epoch < 900; epoch++) {
    if (epoch == 450) {
      h.command(host_start(retasked, 30, 0.0, h.now + 10000));
      h.settle();
    }

    // amplitude steps of up to a factor of 8 either way, kept inside the dump width
    if (epoch % 150 == 149)
      for (auto &[channel, a] : amplitude)
        a = std::max(16.0, std::min(1048576.0, a * std::pow(2.0, 6.0 * uniform(rng) - 3.0)));

    uint64_t epoch_count = 0;
    for (auto &[channel, t] : tracks) {
      if (!t.started) continue;
      CorrDump d = t.gen.next();
      double a = amplitude[channel];
      double s = sigma[channel];
      int sign = (rng() & 1) ? 1 : -1;
      d.ip = draw(a * (sign + s * normal(rng)));
      d.qp = draw(a * s * normal(rng));
      d.inoise = draw(a * s * normal(rng));
      d.qnoise = draw(a * s * normal(rng));
      d.ip_half = draw(0.5 * d.ip + 0.5 * a * s * normal(rng));
      d.qp_half = draw(0.5 * d.qp + 0.5 * a * s * normal(rng));
      t.data[d.epoch_count] = sign;
      epoch_count = std::max(epoch_count, d.epoch_count);
      h.dumps.push_back(d);
      t.dumps++;
    }
    if (epoch_count) h.now = epoch_count + 5;
    if (!h.bench.wait_for([&h] { return h.dumps.empty() && h.expected.empty(); }, 20000)) {
      h.note(format("epoch %d: dumps or mailbox words still outstanding after 20,000 cycles", epoch));
      break;
    }
    h.bench.step(20);
  }
  h.settle();

  std::map<int, int> count;
  std::map<int, int> nonzero;
  for (size_t n = first; n < h.symbols_seen.size(); n++) {
    count[h.symbols_seen[n].channel]++;
    nonzero[h.symbols_seen[n].channel] += h.symbols_seen[n].prompt != 0;
  }
  for (int channel : channels)
    check.expect(count[channel] >= 850 && nonzero[channel] >= 800,
                 format("channel %d: %d symbols, %d of them not 0", channel, count[channel], nonzero[channel]));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  std::printf("  soft scale: %zu symbols compared\n", h.symbols_seen.size() - first);
  results.check("soft_scale_random", check.ok(), check.why());
}

// a start on the right frequency with a costas error of 0.2 cycle, under the top_dr lock settings: the loop closes
// the phase by running its carrier a few hertz off the truth, and lock waits for the error to fall below the
// declaration angle
void test_start_phase_error(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  h.regs.write(0x060, 1 | (1 << 4) | (6 << 8));
  h.model.regs.cn0_k = 1;
  h.model.regs.pl_k = 1;
  h.model.regs.fl_k = 6;
  h.regs.write(0x068, 2);
  h.model.regs.pl_confirm = 2;
  narrow_set0(h);
  const int channels[2] = {14, 15};
  const double phase[2] = {0.3, 0.0};
  for (int k = 0; k < 2; k++) {
    Track &t = tracks[channels[k]];
    t.gen = DumpGen(201);
    t.gen.cn0_dbhz = 50;
    t.gen.doppler_hz = -1562.5;
    t.gen.carrier_phase_cycles = phase[k];
    h.command(host_start(channels[k], 5, t.gen.doppler_hz, h.now + 10000));
  }
  h.settle();

  std::vector<double> error[2];
  for (int n = 0; n < 400; n++) {
    run_epochs(h, tracks, 1);
    for (int k = 0; k < 2; k++) {
      double e = tracks[channels[k]].gen.phase_error_cycles;
      error[k].push_back(std::fabs(e - std::nearbyint(e * 2) / 2));
    }
  }
  h.settle();
  std::vector<double> offset[2];
  for (int k = 0; k < 2; k++)
    for (double hz : carrier_hz(h, channels[k], 0)) offset[k].push_back(hz - tracks[channels[k]].gen.doppler_hz);
  int lock[2] = {tracks[channels[0]].lock_at, tracks[channels[1]].lock_at};

  // the offset channel: no lock in 16 updates, carrier below the truth while the error closes
  double low = 1e9;
  double high = -1e9;
  for (size_t n = 1; n < 16 && n < offset[0].size(); n++) {
    low = std::min(low, offset[0][n]);
    high = std::max(high, offset[0][n]);
  }
  std::printf("  start 0.2 cycle off: carrier %.1f to %.1f Hz off the truth in updates 2 to 16, error %.3f cycle at "
              "update 16, lock after %d updates; start on phase: lock after %d updates\n",
              low, high, error[0].size() > 15 ? error[0][15] : -1.0, lock[0], lock[1]);
  check.expect(lock[0] < 0 || lock[0] >= 16, format("lock after %d updates with a 0.2 cycle start error", lock[0]));
  check.expect(low >= -8.0 && high <= -2.0, format("carrier %.1f to %.1f Hz off the truth", low, high));
  check.expect(error[0].size() > 15 && error[0][15] > 0.1, "error below 0.1 cycle at update 16");
  check.expect(lock[0] >= 16 && lock[0] < 400, format("no lock within 400 updates (lock after %d)", lock[0]));
  check.expect(lock[1] >= 0 && lock[1] < 8, format("start on phase: lock after %d updates", lock[1]));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("start_phase_error", check.ok(), check.why());
}

// host starts on frequency whose replica carrier phase is off by 0 to 0.45 cycle, at the lock settings of top_e2e
void test_start_phase_pull_in(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  h.regs.write(0x060, 2 | (2 << 4) | (6 << 8));
  h.model.regs.cn0_k = 2;
  h.model.regs.pl_k = 2;
  h.model.regs.fl_k = 6;
  h.regs.write(0x068, 6);
  h.model.regs.pl_confirm = 6;
  const int first = 64;
  const int count = 10;
  for (int k = 0; k < count; k++) {
    Track &t = tracks[first + k];
    t.gen = DumpGen(240 + k);
    t.gen.cn0_dbhz = 48;
    t.gen.doppler_hz = -2340.0 + 170.0 * k;
    t.gen.carrier_phase_cycles = 0.05 * k;
    h.command(host_start(first + k, 20 + k, t.gen.doppler_hz, h.now + 10000));
  }
  h.settle();
  run_epochs(h, tracks, 60);
  h.settle();

  std::string at;
  for (int k = 0; k < count; k++) {
    const Track &t = tracks[first + k];
    std::vector<int> bits = lock_bits(h, first + k, 0);
    int declared = first_change(bits, 0);
    int dropped = declared > 0 ? first_change(std::vector<int>(bits.begin() + declared - 1, bits.end()), 1) : 0;
    at += format(" %d", t.lock_at);
    check.expect(t.lock_at >= 14 && t.lock_at <= 30,
                 format("start %.2f cycle off: lock declared on update %d, 14 to 30 expected", 0.05 * k, t.lock_at));
    check.expect(dropped == 0, format("start %.2f cycle off: lock dropped", 0.05 * k));
  }
  std::printf("  declarations on updates%s\n", at.c_str());
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("start_phase_pull_in", check.ok(), check.why());
}

// a confirmation run that fails before the declaration writes the rate state back as 0
void test_failed_run_rate(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  const int channel = 75;
  Track &t = tracks[channel];
  t.gen = DumpGen(251);
  t.gen.cn0_dbhz = 45;
  t.gen.doppler_hz = 1500;
  t.gen.rate_hz_s = 30;
  h.command(host_start(channel, 40, t.gen.doppler_hz, h.now + 10000));
  h.settle();

  // into a run far enough for the rate term to move, then one update below every threshold
  int epochs = 0;
  while (epochs < 400 && h.model.channel(channel).pl_count < 40) {
    run_epochs(h, tracks, 1);
    epochs++;
  }
  int64_t rate_before = h.model.channel(channel).A;
  int count_before = h.model.channel(channel).pl_count;
  lock_thresholds(h, 0xFFFF, 0xFFFF);
  run_epochs(h, tracks, 1);
  h.settle();
  int64_t rate_after = h.model.channel(channel).A;
  int count_after = h.model.channel(channel).pl_count;
  lock_thresholds(h, 16384, 8192);
  run_epochs(h, tracks, 300);
  h.settle();

  check.expect(count_before >= 40 && rate_before != 0,
               format("run at %d with rate %lld before the failure", count_before, (long long)rate_before));
  check.expect(count_after == 0 && rate_after == 0,
               format("after the failed update: count %d, rate %lld", count_after, (long long)rate_after));
  check.expect(t.locked, "no phase lock after the failed run");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("failed_run_rate", check.ok(), check.why());
}

// every code_fine step moves the replica's epoch by exactly that many input samples
void test_handover_code_fine(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::mt19937 rng(83);
  for (int trial = 0; trial < 2; trial++) {
    const int code_phase = int(rng() % 20460);
    const int32_t doppler = int32_t(rng() % 1400000) - 700000;
    const uint64_t capture = h.now - 30000 - rng() % 200000;
    double reference = 0.0;
    bool have_reference = false;
    for (int fine = -2; fine <= 2; fine++) {
      const int channel = 40 + 5 * trial + fine + 2;
      Handover ho;
      ho.channel = channel;
      ho.gen = h.generation(channel);
      ho.prn = 3 + fine + 2;
      ho.code = codes[size_t(fine + 2)];
      ho.code_phase = code_phase;
      ho.code_fine = fine;
      ho.doppler = doppler;
      ho.capture_count = capture;
      size_t words = h.seen.size();
      h.hand_over(ho);
      h.settle();
      if (!check.expect(h.seen.size() == words + 1 && h.seen.back().word.op == MBOX_START,
                        format("code_fine %d started no channel", fine)))
        continue;
      const MboxWord &w = h.seen.back().word;

      // replica epoch against E0 - 1/2 with E0 from the record's code_fine
      const double e0 = double(capture + 3 * uint64_t(code_phase) + 2) + fine;
      const double samples_per_chip = 4294967296.0 / double(w.code_word);
      const double epoch = double(w.start_count + 3) - double(w.code_fraction) / 4294967296.0 * samples_per_chip;
      const double d = double(std::clamp<int64_t>(doppler, -(1 << 23), (1 << 23) - 1));
      const double period = 61380.0 - d * 798980.0 / 256.0 / 4294967296.0;
      const double periods = std::round((epoch - (e0 - 0.5)) / period);
      const double error = epoch - (e0 - 0.5) - periods * period;
      check.expect(std::fabs(error) < 0.002 && periods >= 0,
                   format("code_fine %d: epoch %.4f samples from E0 - 1/2 after %.0f periods", fine, error, periods));

      // the same record with code_fine 0 fixes the grid, so the step is exact modulo the period
      const double phase = std::fmod(epoch, period);
      if (!have_reference) {
        reference = phase - fine;
        have_reference = true;
      }
      double step = std::remainder(phase - reference, period);
      check.expect(std::fabs(step - fine) < 0.002,
                   format("code_fine %d moved the epoch by %.4f samples", fine, step));
    }
  }
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("handover_code_fine", check.ok(), check.why());
}

// loops opened so the replica keeps its start frequency, and neither lock rule stops a channel
void open_loops(TrkRegs &regs) {
  for (int set = 0; set < 2; set++) {
    regs.pll_p[set] = Gain{};
    regs.pll_w[set] = Gain{};
    regs.pll_a[set] = Gain{};
  }
  regs.fll_w[0] = Gain{};
  regs.fll_a[0] = Gain{};
  regs.fl_confirm = 0;
  regs.cl_thresh = 0;
  regs.pull_limit = 0;
}

void open_loops(Harness &h) {
  const uint16_t open_gains[6] = {0x010, 0x014, 0x018, 0x030, 0x034, 0x038};
  for (uint16_t offset : open_gains) h.regs.write(offset, 0);
  h.regs.write(DRN_TRK_FLL_W0, 0);
  h.regs.write(DRN_TRK_FL_CONFIRM, 0);
  h.regs.write(DRN_TRK_CL_THRESH, 0);
  h.regs.write(DRN_TRK_PULL_LIMIT, 0);
  open_loops(h.model.regs);
}

// one channel on the model alone, started and fed as the harness does it, so a seed run here and through the RTL
// gives the same dumps
struct ModelChannel {
  TrkModel model{1};
  DumpGen gen;

  void start(ChanCommand cmd) {
    cmd.channel = 0;
    cmd.input = 0;
    MboxWord word = model.start(cmd);
    gen.start(word, word.start_count + 3);
  }

  bool step() {
    CorrDump dump = gen.next();
    MboxWord word;
    SymbolOut symbol;
    bool loss = false;
    model.update(dump, word, symbol, loss);
    if (!loss) gen.apply(word);
    return !loss;
  }

  bool locked() const { return model.channel(0).phase_lock; }
};

// true phase errors at the declarations of one channel
struct Declarations {
  int count = 0;
  int beyond = 0;
  int first = -1;
  double worst = 0.0;

  void add(double cycles, int update) {
    double degrees = 360.0 * std::fabs(cycles - std::nearbyint(cycles * 2) / 2);
    if (first < 0) first = update;
    count++;
    beyond += degrees > 45.0;
    worst = std::max(worst, degrees);
  }
};

// a prompt whose phase turns at a constant rate against the replica, channel k of a turning-phase run
struct Turning {
  DumpGen gen;
  double replica = 0.0;
};

Turning turning_channel(int k, double rate, bool noise, double cn0, uint32_t seed) {
  Turning t;
  t.gen = DumpGen(seed + uint32_t(k));
  t.gen.noise = noise;
  t.gen.cn0_dbhz = cn0;
  t.gen.carrier_phase_cycles = 0.1 * (k % 10);

  // the signal is placed on the replica's own word plus the rate, so the rate is exact
  t.replica = double(std::lround((300.0 * (k % 8) - 700.0 - rate) / NCO_HZ)) * NCO_HZ;
  t.gen.doppler_hz = t.replica + rate;
  return t;
}

// channel j of the RTL runs channel index[j] of the turning-phase run
std::vector<Declarations> turning_phase(Harness &h, const std::vector<int> &index, const std::vector<double> &rates,
                                        bool noise, double cn0, uint32_t seed, int epochs) {
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  open_loops(h);
  const int count = int(index.size());
  for (int j = 0; j < count; j++) {
    int k = index[size_t(j)];
    Turning t = turning_channel(k, rates[size_t(j)], noise, cn0, seed);
    tracks[j].gen = t.gen;
    h.command(host_start(j, 1 + k % 60, t.replica, h.now + 10000));
  }
  h.settle();

  std::vector<Declarations> found(size_t(count), Declarations{});
  std::vector<bool> was_locked(size_t(count), false);
  for (int n = 0; n < epochs; n++) {
    run_epochs(h, tracks, 1);
    for (int j = 0; j < count; j++) {
      bool now = h.model.channel(j).phase_lock;
      if (now && !was_locked[j]) found[j].add(tracks[j].gen.phase_error_cycles, n);
      was_locked[j] = now;
    }
  }
  h.settle();
  return found;
}

Declarations turning_phase_model(int k, double rate, bool noise, double cn0, uint32_t seed, int epochs) {
  Turning t = turning_channel(k, rate, noise, cn0, seed);
  ModelChannel c;
  open_loops(c.model.regs);
  c.gen = t.gen;
  c.start(host_start(k, 1 + k % 60, t.replica, 10000));
  Declarations found;
  bool was_locked = false;
  for (int n = 0; n < epochs && c.step(); n++) {
    if (c.locked() && !was_locked) found.add(c.gen.phase_error_cycles, n);
    was_locked = c.locked();
  }
  return found;
}

// noise-free, the declaration lags the failing angle by the filter, at most 44 degrees up to the rate at which runs
// stop completing. The rates near that limit beyond 1.16 Hz run on the model alone.
void test_pl_declare_turning_phase(Results &results, Harness &h) {
  Checker check;
  const int epochs = 1500;
  const std::vector<double> rates = {0.25, 0.6, 0.85, 1.0, 1.1, 1.15, 1.16};
  const std::vector<double> model_rates = {1.155, 1.16, 1.162, 1.164, 1.165, 1.166, 1.168, 1.17};
  std::vector<int> index(rates.size());
  for (size_t k = 0; k < rates.size(); k++) index[k] = int(k);
  std::vector<Declarations> found = turning_phase(h, index, rates, false, 45.0, 230, epochs);
  for (size_t k = 0; k < rates.size(); k++) {
    Declarations d = turning_phase_model(int(k), rates[k], false, 45.0, 230, epochs);
    check.expect(d.count == found[k].count && d.worst == found[k].worst,
                 format("%.3f Hz: the RTL run differs from the model run", rates[k]));
  }
  for (size_t j = 0; j < model_rates.size(); j++) {
    found.push_back(turning_phase_model(int(rates.size() + j), model_rates[j], false, 45.0, 230, epochs));
  }
  for (size_t k = 0; k < found.size(); k++) {
    double rate = k < rates.size() ? rates[k] : model_rates[k - rates.size()];
    std::printf("  %.3f Hz%s: %d declarations, largest true error at a declaration %.2f degrees\n", rate,
                k < rates.size() ? "" : " (model)", found[k].count, found[k].worst);
    check.expect(found[k].worst <= 44.0, format("%.3f Hz: lock declared at %.2f degrees", rate, found[k].worst));
  }
  check.expect(found[0].count > 0 && found[6].count > 0, "no declaration at 0.25 or 1.16 Hz");
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("pl_declare_turning_phase", check.ok(), check.why());
}

// with noise, runs complete beyond the noise-free limit and a small share of their declarations passes 45 degrees.
// The share is taken over 160 seeds on the model alone, because a declaration at 1.18 Hz needs several seconds of
// updates. The RTL runs the two seeds that declare first, up to just after their first declarations.
void test_pl_declare_turning_phase_noise(Results &results, Harness &h) {
  Checker check;
  const int epochs = 1500;
  const int seeds = 160;
  std::vector<int> earliest;
  Declarations all;
  for (int k = 0; k < seeds; k++) {
    Declarations d = turning_phase_model(k, 1.18, true, 40.0, 700, epochs);
    all.count += d.count;
    all.beyond += d.beyond;
    all.worst = std::max(all.worst, d.worst);
    if (d.count == 0) continue;
    earliest.push_back(d.first * 1000 + k);
  }
  std::sort(earliest.begin(), earliest.end());
  earliest.resize(std::min<size_t>(earliest.size(), 2));
  std::vector<int> rtl_seeds;
  int rtl_epochs = 0;
  for (int e : earliest) {
    rtl_seeds.push_back(e % 1000);
    rtl_epochs = std::max(rtl_epochs, e / 1000 + 10);
  }
  std::vector<Declarations> rtl =
      turning_phase(h, rtl_seeds, std::vector<double>(rtl_seeds.size(), 1.18), true, 40.0, 700, rtl_epochs);
  for (size_t j = 0; j < rtl_seeds.size(); j++) {
    Declarations d = turning_phase_model(rtl_seeds[j], 1.18, true, 40.0, 700, rtl_epochs);
    std::printf("  seed %d: declared on update %d at %.2f degrees\n", 700 + rtl_seeds[j], rtl[j].first + 1,
                rtl[j].worst);
    check.expect(d.count == rtl[j].count && d.first == rtl[j].first && d.worst == rtl[j].worst,
                 format("seed %d: %d declarations up to %.2f degrees through the RTL, %d up to %.2f on the model",
                        700 + rtl_seeds[j], rtl[j].count, rtl[j].worst, d.count, d.worst));
  }
  std::printf("  1.18 Hz at 40 dB-Hz, %d seeds of %.1f s: %d declarations, %d beyond 45 degrees, largest %.2f "
              "degrees\n",
              seeds, epochs / 1000.0, all.count, all.beyond, all.worst);
  check.expect(rtl_seeds.size() == 2, "fewer than two seeds declare");
  check.expect(2 * all.beyond < all.count,
               format("%d of %d declarations beyond 45 degrees, not a small share", all.beyond, all.count));
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("pl_declare_turning_phase_noise", check.ok(), check.why());
}

// a start 4.75 Hz off with a quarter cycle of costas error under 1 g, and what follows the declaration
struct Takeover {
  double offset = 0.0;
  double rate = 0.0;
  double cn0 = 0.0;
  uint32_t seed = 0;
  int declared = -1;
  double at_declaration = 0.0;
  double peak = 0.0;
  int drops = 0;
  int slips = 0;
  long branch = 0;
  bool was_locked = false;

  DumpGen signal(double &replica, int k) const {
    DumpGen gen(seed);
    gen.cn0_dbhz = cn0;
    gen.rate_hz_s = rate;
    gen.carrier_phase_cycles = 0.25;
    replica = double(std::lround((900.0 * (k % 9) - 4000.0) / NCO_HZ)) * NCO_HZ;
    gen.doppler_hz = replica - offset;
    return gen;
  }

  void observe(int n, double cycles, bool locked) {
    long now_branch = std::lround(cycles * 2.0);
    double degrees = 360.0 * std::fabs(cycles - now_branch / 2.0);
    if (locked && declared < 0) {
      declared = n;
      branch = now_branch;
      at_declaration = degrees;
    } else if (declared >= 0) {
      peak = std::max(peak, degrees);
      drops += was_locked && !locked;
      slips += int(std::labs(now_branch - branch));
      branch = now_branch;
    }
    was_locked = locked;
  }

  std::string name() const { return format("%+.2f Hz, %+.1f Hz/s, %.0f dB-Hz, seed %u", offset, rate, cn0, seed); }
};

Takeover takeover_model(Takeover run, int k, int epochs) {
  ModelChannel c;
  double replica = 0.0;
  c.gen = run.signal(replica, k);
  c.start(host_start(k, 30 + k % 30, replica, 10000));
  for (int n = 0; n < epochs && c.step(); n++) run.observe(n, c.gen.phase_error_cycles, c.locked());
  return run;
}

// after set 1 takes over, the error of the adverse signs peaks at about 44 degrees without noise, and with noise
// some runs pass 45 degrees but none drops or slips. The clean runs are at 80 dB-Hz, because a noise-free dump reads
// a C/N0 of 0, which keeps the FLL gate off and stops the channel by the low C/N0 rule. The RTL runs the two adverse
// clean starts and two noisy seeds past their peaks, and the model alone runs every start for 1 s, with 30 noisy
// seeds.
void test_takeover_overshoot_1g(Results &results, Harness &h) {
  Checker check;
  const int rtl_epochs = 400;
  const int epochs = 1000;
  std::vector<Takeover> runs;
  runs.push_back(Takeover{4.75, -ONE_G_HZ_S, 80.0, 301});
  runs.push_back(Takeover{-4.75, ONE_G_HZ_S, 80.0, 302});
  for (int k = 0; k < 30; k++)
    runs.push_back(Takeover{k % 2 ? -4.75 : 4.75, k % 2 ? ONE_G_HZ_S : -ONE_G_HZ_S, 45.0, 311u + k});
  runs.push_back(Takeover{4.75, ONE_G_HZ_S, 80.0, 303});
  runs.push_back(Takeover{-4.75, -ONE_G_HZ_S, 80.0, 304});
  const int rtl_runs = 4;

  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  const int first = 20;
  for (int k = 0; k < rtl_runs; k++) {
    double replica = 0.0;
    tracks[first + k].gen = runs[size_t(k)].signal(replica, k);
    h.command(host_start(first + k, 30 + k % 30, replica, h.now + 10000));
  }
  h.settle();
  std::vector<Takeover> rtl(runs.begin(), runs.begin() + rtl_runs);
  for (int n = 0; n < rtl_epochs; n++) {
    run_epochs(h, tracks, 1);
    for (int k = 0; k < rtl_runs; k++)
      rtl[size_t(k)].observe(n, tracks[first + k].gen.phase_error_cycles, h.model.channel(first + k).phase_lock);
  }
  h.settle();

  int beyond = 0;
  int noisy = 0;
  double worst = 0.0;
  for (size_t k = 0; k < runs.size(); k++) {
    Takeover r = takeover_model(runs[k], int(k), epochs);
    if (k < size_t(rtl_runs)) {
      const Takeover &seen = rtl[k];
      const Takeover same = takeover_model(runs[k], int(k), rtl_epochs);
      check.expect(seen.declared == same.declared && seen.peak == same.peak && seen.drops == same.drops &&
                       seen.slips == same.slips,
                   format("%s: the RTL run differs from the model run", r.name().c_str()));
    }
    if (k < size_t(rtl_runs) || r.cn0 >= 80.0)
      std::printf("  %s%s: declared on update %d at %.2f degrees, peak after it %.2f degrees, %d drops, %d slips\n",
                  r.name().c_str(), k < size_t(rtl_runs) ? ", RTL" : "", r.declared + 1, r.at_declaration, r.peak,
                  r.drops, r.slips);
    check.expect(r.declared >= 0, r.name() + ": no declaration");
    check.expect(r.drops == 0 && r.slips == 0, format("%s: %d drops, %d slips", r.name().c_str(), r.drops, r.slips));
    if (r.cn0 < 80.0) {
      noisy++;
      beyond += r.peak > 45.0;
      worst = std::max(worst, r.peak);
      continue;
    }
    check.expect(r.peak <= 45.0, format("%s: peak %.2f degrees after the declaration", r.name().c_str(), r.peak));

    // the adverse signs, where the offset and the acceleration push the same way
    if (r.offset * r.rate < 0)
      check.expect(std::fabs(r.peak - 44.0) <= 1.0,
                   format("%s: peak %.2f degrees, about 44 stated", r.name().c_str(), r.peak));
  }
  std::printf("  45 dB-Hz: %d of %d seeds pass 45 degrees after the declaration, largest %.2f degrees\n", beyond, noisy,
              worst);
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("takeover_overshoot_1g", check.ok(), check.why());
}

// the set-0 DLL removes a quarter chip of start error with a time constant of 62.5 updates, 0.096 chip left after
// 60 updates and 0.025 chip after 144. The word of an update acts two dumps later, which shortens the time constant
// to about 61 updates, so each figure is checked to within 10 % and the time constant to within 5 %.
void test_dll_set0_settle(Results &results, Harness &h) {
  Checker check;
  h.restart();
  std::map<int, Track> tracks;
  connect(h, tracks);
  const double start[2] = {0.25, -0.25};
  const int first = 50;
  for (int k = 0; k < 2; k++) {
    Track &t = tracks[first + k];
    t.gen = DumpGen(321 + k);
    t.gen.noise = false;
    double replica = double(std::lround((2500.0 - 3000.0 * k) / NCO_HZ)) * NCO_HZ;
    t.gen.doppler_hz = replica;
    t.gen.code_offset_chips = -start[k];
    h.command(host_start(first + k, 12 + k, replica, h.now + 10000));
  }
  h.settle();

  // start error of every dump, positive when the replica leads
  std::vector<double> error[2];
  bool set1 = false;
  for (int n = 0; n < 145; n++) {
    run_epochs(h, tracks, 1);
    for (int k = 0; k < 2; k++) {
      error[k].push_back(-tracks[first + k].gen.code_error_chips);
      set1 = set1 || h.model.channel(first + k).phase_lock;
    }
  }
  h.settle();

  check.expect(!set1, "phase lock declared within 145 updates, so set 1 took over");
  for (int k = 0; k < 2; k++) {
    const std::vector<double> &e = error[k];
    if (!check.expect(e.size() == 145, "dumps missing")) break;
    double tau = 124.0 / std::log(e[20] / e[144]);
    std::printf("  start %+.4f chip: %+.4f chip after 60 updates, %+.4f after 144, time constant %.1f updates\n",
                e[0], e[60], e[144], tau);
    check.expect(std::fabs(std::fabs(e[0]) - 0.25) < 0.001, format("start error %.4f chip", e[0]));
    check.expect(e[60] * e[0] > 0 && std::fabs(std::fabs(e[60]) - 0.096) <= 0.0096,
                 format("%+.4f chip after 60 updates, 0.096 stated", e[60]));
    check.expect(e[144] * e[0] > 0 && std::fabs(std::fabs(e[144]) - 0.025) <= 0.0025,
                 format("%+.4f chip after 144 updates, 0.025 stated", e[144]));
    check.expect(std::fabs(tau - 62.5) <= 0.05 * 62.5, format("time constant %.1f updates, 62.5 stated", tau));
  }
  check.expect(h.mismatches == 0, h.why());
  check.expect(h.bench.new_errors() == 0, "design assertion failed");
  results.check("dll_set0_settle", check.ok(), check.why());
}
}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Results results;
  try {
    codes = load_codes("dv/tests/cases/codes.txt");
    auto h = std::make_unique<Harness>();
    h->bench.arm_watchdog(200'000'000);
    test_registers(results, *h);
    test_reset_ready(results, *h);
    test_first_start(results, *h);
    test_update_exact(results, *h);
    pull_in(results, *h, "pull_in_plus", 300.0, 0.25);
    pull_in(results, *h, "pull_in_minus", -300.0, -0.25);
    test_retask(results, *h);
    test_host_update(results, *h);
    test_update_stopped(results, *h);
    test_stale_handover(results, *h);
    test_stale_dump(results, *h);
    test_deadline(results, *h);
    test_loss(results, *h);
    test_update_retired(results, *h);
    test_command_errors(results, *h);
    test_late_handover(results, *h);
    test_false_lock_step(results, *h);
    test_stop_generation(results, *h);
    test_host_update_if(results, *h);
    test_bad_channel_ops(results, *h);
    test_done_collision(results, *h);
    test_gain_sets(results, *h);
    test_research_release(results, *h);
    test_start_convention(results, *h);
    test_handover_first_tick(results, *h);
    test_research_outcomes(results, *h);
    test_failed_record_late(results, *h);
    test_research_aborted(results, *h);
    test_research_rejected(results, *h);
    test_research_held(results, *h);
    test_fll_gate(results, *h);
    test_weak_costas(results, *h);
    test_false_lock_sideband(results, *h);
    test_half_cycle_slip(results, *h);
    test_fll_weak_gate(results, *h);
    test_fll_gate_cn0_boundary(results, *h);
    test_pull_in_rate(results, *h);
    test_phase_lock_run(results, *h);
    test_phase_lock_confirm(results, *h);
    test_pull_limit(results, *h);
    test_pull_limit_below_declaration(results, *h);
    test_command_none(results, *h);
    test_soft_prompt(results, *h);
    test_soft_scale_random(results, *h);
    test_start_phase_error(results, *h);
    test_start_phase_pull_in(results, *h);
    test_failed_run_rate(results, *h);
    test_handover_code_fine(results, *h);
    test_pl_declare_turning_phase(results, *h);
    test_pl_declare_turning_phase_noise(results, *h);
    test_takeover_overshoot_1g(results, *h);
    test_dll_set0_settle(results, *h);
  } catch (const std::exception &e) {
    results.check("harness", false, e.what());
  }
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
