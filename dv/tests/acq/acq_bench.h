#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "drn_acq_model.h"
#include "drn_bench.h"
#include "drn_code.h"
#include "drn_pack.h"
#include "drn_regbus.h"
#include "drn_regs.h"
#include "svdpi.h"
#include "verilated.h"

namespace acq {

using drn::Bits;
using drn::format;
using drn::Layout;

inline const Layout &tick_layout() {
  static const Layout layout{{"valid", 1}, {"count", 64}};
  return layout;
}
inline const Layout &cap_ctl_layout() {
  static const Layout layout{{"start", 1}, {"input_sel", 2}, {"nco_offset", 32}};
  return layout;
}
inline const Layout &cap_req_layout() {
  static const Layout layout{{"input_sel", 2}, {"prn", 6}, {"noncoh", 4}, {"nco_offset", 32}, {"fresh", 1}};
  return layout;
}
inline const Layout &cap_rsp_layout() {
  static const Layout layout{{"reused", 1}, {"start_count", 64}};
  return layout;
}
inline const Layout &replay_req_layout() {
  static const Layout layout{{"start", 18}, {"length", 18}};
  return layout;
}
inline const Layout &handover_layout() {
  static const Layout layout{{"status", 2},    {"channel", 7},        {"gen", 8},      {"input_sel", 2},
                             {"prn", 6},       {"code", 112},         {"code_phase", 15}, {"code_fine", 3}, {"doppler", 32},
                             {"capture_count", 64}, {"age", 32},      {"peak", 32},    {"second", 32},
                             {"floor", 32}};
  return layout;
}
inline const Layout &research_layout() {
  static const Layout layout{{"channel", 7}, {"gen", 8},          {"input_sel", 2}, {"prn", 6},
                             {"code", 112},  {"centre_phase", 15}, {"doppler", 32}, {"phase_count", 64}};
  return layout;
}

// images of the 256-bit and 384-bit RAMs, filled by the probe bound into drn_ram_sp
struct Probe {
  struct Ram {
    std::string path;
    std::map<int, std::array<uint32_t, 12>> words;
    std::vector<std::array<uint32_t, 12>> log;
    bool logging = false;
  };
  std::vector<Ram> rams;
  bool enabled = true;

  void clear_logs() {
    for (auto &ram : rams) ram.log.clear();
  }
  std::vector<int> find(const std::string &part) const {
    std::vector<int> found;
    for (size_t i = 0; i < rams.size(); i++)
      if (rams[i].path.find(part) != std::string::npos) found.push_back(int(i));
    return found;
  }
};

inline Probe &probe() {
  static Probe instance;
  return instance;
}

struct Stream {
  uint64_t start = 0;
  uint32_t nco = 0;
  uint32_t if_word = 0;
  int input = 0;
  std::shared_ptr<drn::AcqSnapshot> samples;
};

struct CaptureEvent {
  int input = 0;
  int prn = 0;
  int noncoh = 0;
  uint32_t nco = 0;
  bool fresh = false;
  uint64_t accepted_cycle = 0;
  bool done = false;
  bool reused = false;
  uint64_t start_count = 0;
};

struct ReplayEvent {
  int start = 0;
  int length = 0;
  uint64_t samples = 0;
};

// outcome of a handover record
enum HandoverStatus { HO_FOUND = 0, HO_NOT_FOUND = 1, HO_REJECTED = 2, HO_ABORTED = 3 };

// tick source, front-end snapshot emulator and monitors of the acquisition handshakes
template <class Top>
class Env : public drn::Agent {
  struct Output {
    uint64_t due;
    int input;
    uint8_t code;
  };

 public:
  static constexpr int INPUTS = 3;

  explicit Env(drn::Bench<Top> &bench) : bench_(bench) {
    for (int input = 0; input < INPUTS; input++) {
      signals[input].present = false;
      signals[input].noise_seed = 100 + input;
    }
  }

  void drive() override {
    auto &top = bench_.top;
    bool ticking = phase_ == 0;
    if (ticking && planned_) {
      count = planned_start_;
      next_count_ = count + 1;
    } else if (ticking) {
      count = next_count_++;
    }
    if (ticking != tick_sent_.first || count != tick_sent_.second) {
      tick_.put(tick_valid_, 1, ticking);
      tick_.put(tick_count_, 64, count);
      tick_sent_ = {ticking, count};
    }
    drn::to_port(top.tick, tick_);

    // a filter output leaves the front end 12 cycles after its tick
    uint32_t valid = 0;
    uint32_t codes = 0;
    while (!outputs_.empty() && outputs_.front().due <= cycle) {
      const auto &out = outputs_.front();
      valid |= 1u << out.input;
      codes |= uint32_t(out.code) << (4 * out.input);
      outputs_.pop_front();
    }
    top.snap_valid = valid;
    top.snap_sample = codes;
    top.handover_ready = handover_hold ? 0 : 1;
  }

  void sample() override {
    auto &top = bench_.top;
    bool ticking = phase_ == 0;
    phase_ = (phase_ + 1) % TICK_PERIOD;
    for (int k = 3; k > 0; k--) recent_[k] = recent_[k - 1];
    recent_[0] = count;
    cycle++;
    if (!top.rst_n) return;

    // capture start restarts the selected input's stream
    if ((uint64_t(top.cap_ctl) >> cap_start_) & 1) {
      Bits ctl = drn::from_port(top.cap_ctl, cap_ctl_layout().width());
      int input = int(cap_ctl_layout().get(ctl, "input_sel"));
      uint32_t nco = uint32_t(cap_ctl_layout().get(ctl, "nco_offset"));
      restart(input, count, nco);
      starts++;
      planned_ = false;
    }
    if (ticking) {
      for (int input = 0; input < INPUTS; input++) {
        auto &stream = streams[input];
        if (!stream.samples || count < stream.start + 4 || (count - stream.start - 4) % 3) continue;
        uint64_t k = (count - stream.start - 4) / 3;
        uint8_t code = k < stream.samples->size() ? (*stream.samples)[k] : 0;
        outputs_.push_back(Output{cycle - 1 + 12, input, code});
      }
    }

    if (top.cap_req_valid && top.cap_req_ready) {
      Bits req = drn::from_port(top.cap_req, cap_req_layout().width());
      CaptureEvent event;
      event.input = int(cap_req_layout().get(req, "input_sel"));
      event.prn = int(cap_req_layout().get(req, "prn"));
      event.noncoh = int(cap_req_layout().get(req, "noncoh"));
      event.nco = uint32_t(cap_req_layout().get(req, "nco_offset"));
      event.fresh = cap_req_layout().get(req, "fresh");
      event.accepted_cycle = cycle;
      captures.push_back(event);
      if (plan_start) {
        // ticks up to the capture start carry the planned count, so its first sample gets exactly that count
        planned_start_ = plan_start(event.noncoh);
        planned_ = true;
        if (planned_start_ < next_count_) plan_missed++;
      }
    }
    if (top.cap_done) {
      Bits rsp = drn::from_port(top.cap_rsp, cap_rsp_layout().width());
      for (auto &event : captures) {
        if (event.done) continue;
        event.done = true;
        event.reused = cap_rsp_layout().get(rsp, "reused");
        event.start_count = cap_rsp_layout().get(rsp, "start_count");
        break;
      }
      done_pulses++;
      planned_ = false;
    }
    if (top.cap_abort) abort_pulses++;
    if (top.replay_req_valid && top.replay_req_ready) {
      Bits req = drn::from_port(top.replay_req, replay_req_layout().width());
      replays.push_back(ReplayEvent{int(replay_req_layout().get(req, "start")),
                                    int(replay_req_layout().get(req, "length")), 0});
    }
    if (top.replay_valid && !replays.empty()) replays.back().samples++;
    // the record's age is taken from the count three cycles before it is offered
    if (top.handover_valid && !offered_) offer_count_ = recent_[3];
    offered_ = top.handover_valid;
    if (top.handover_valid && top.handover_ready) {
      handovers.push_back(drn::from_port(top.handover, handover_layout().width()));
      handover_counts.push_back(offer_count_);
      offered_ = false;
    }
    if (top.evt_handover) evt_handovers++;
    if (top.evt_done) {
      evt_dones++;
      done_cycle = cycle;
    }
  }

  void restart(int input, uint64_t start, uint32_t nco) {
    // outputs still in the front-end pipeline at a restart never appear
    std::deque<Output> kept;
    for (const auto &out : outputs_)
      if (out.input != input) kept.push_back(out);
    outputs_.swap(kept);
    Stream stream;
    stream.start = start;
    stream.nco = nco;
    stream.input = input;
    drn::AcqSignal source = signals[input];
    source.if_word = if_words[input];
    stream.if_word = if_words[input];
    // only the length of the request's capture is made, because the front end model is slow
    int length = snapshot_length;
    if (!captures.empty() && !captures.back().done) {
      int noncoh = std::min(std::max(captures.back().noncoh, 1), 10);
      length = std::min(length, (noncoh + 1) * drn::ACQ_PHASES + drn::ACQ_PARTIAL_SAMPLES);
    }
    stream.samples = std::make_shared<drn::AcqSnapshot>(drn::acq_synthesize(source, start, nco, length));
    streams[input] = stream;
    history[start] = stream;
  }

  void clear_log() {
    captures.clear();
    replays.clear();
    handovers.clear();
    handover_counts.clear();
    evt_dones = 0;
    evt_handovers = 0;
    abort_pulses = 0;
    done_pulses = 0;
    starts = 0;
  }

  // the tick count restarts here, only while the design is in reset
  void set_count(uint64_t next) { next_count_ = next; }

  // later ticks count on from a count this far ahead
  void jump(uint64_t ahead) { next_count_ += ahead; }

  // tick phase, count, front ends and logs as after construction, only while the design is in reset
  void rewind(uint64_t next) {
    for (int input = 0; input < INPUTS; input++) {
      signals[input] = drn::AcqSignal{};
      signals[input].present = false;
      signals[input].noise_seed = 100 + input;
      streams[input] = Stream{};
    }
    if_words = {};
    plan_start = nullptr;
    plan_missed = 0;
    history.clear();
    snapshot_length = 11 * 20460 + 1023;
    handover_hold = false;
    count = 0;
    done_cycle = 0;
    clear_log();
    phase_ = 0;
    next_count_ = next;
    planned_ = false;
    planned_start_ = 0;
    recent_ = {};
    outputs_.clear();
    offered_ = false;
    offer_count_ = 0;
  }

  std::array<drn::AcqSignal, INPUTS> signals;
  // IF_WORD of each emulated front end, taken at its capture start
  std::array<uint32_t, INPUTS> if_words{};
  // start count of each new capture, from its N
  std::function<uint64_t(int)> plan_start;
  int plan_missed = 0;
  std::array<Stream, INPUTS> streams;
  std::map<uint64_t, Stream> history;
  int snapshot_length = 11 * 20460 + 1023;
  bool handover_hold = false;

  static constexpr int TICK_PERIOD = 10;
  uint64_t count = 0;
  uint64_t cycle = 0;
  std::vector<CaptureEvent> captures;
  std::vector<ReplayEvent> replays;
  std::vector<Bits> handovers;
  std::vector<uint64_t> handover_counts;
  int evt_dones = 0;
  int evt_handovers = 0;
  int abort_pulses = 0;
  int done_pulses = 0;
  int starts = 0;
  uint64_t done_cycle = 0;

 private:
  drn::Bench<Top> &bench_;
  Bits tick_ = tick_layout().make();
  const int tick_valid_ = tick_layout().lsb("valid");
  const int tick_count_ = tick_layout().lsb("count");
  const int cap_start_ = cap_ctl_layout().lsb("start");
  std::pair<bool, uint64_t> tick_sent_{false, 0};
  int phase_ = 0;
  uint64_t next_count_ = 1000;
  bool planned_ = false;
  uint64_t planned_start_ = 0;
  std::array<uint64_t, 4> recent_{};
  std::deque<Output> outputs_;
  bool offered_ = false;
  uint64_t offer_count_ = 0;
};


constexpr double HZ_PER_WORD = 61.38e6 / 4294967296.0;

inline uint32_t hz_word(double hz) { return uint32_t(int32_t(std::lround(hz / HZ_PER_WORD))); }
inline double word_hz(uint32_t word) { return double(int32_t(word)) * HZ_PER_WORD; }

struct Search {
  drn::AcqRequest request;
  drn::CodeParams code;
};

struct Seen {
  bool finished = false;
  uint32_t result = 0;
  uint32_t phase = 0;
  uint32_t doppler = 0;
  uint32_t peak = 0;
  uint32_t second = 0;
  uint32_t floor = 0;
  uint64_t count = 0;
  uint32_t age = 0;
  uint32_t cycles = 0;
  uint32_t fine = 0;
  int outcome() const { return int(result & 7); }
};

// the record's 3-bit code_fine, sign-extended
inline int code_fine(const Bits &record) {
  int value = int(handover_layout().get(record, "code_fine"));
  return value >= 4 ? value - 8 : value;
}

template <class Top, int Lanes, int Channels>
class Harness {
 public:
  static constexpr int LANES = Lanes;
  static constexpr int CHANNELS = Channels;

  Harness() : regs(bench, 8) {
    settings.lanes = Lanes;
    bench.add(env);
    codes = drn::load_codes("dv/tests/cases/codes.txt");
    idle();
  }

  void idle() {
    auto &top = bench.top;
    top.research_valid = 0;
    top.if_write = 0;
    top.cap_hold = 0;
    top.replay_hold = 0;
    Bits research = research_layout().make();
    drn::to_port(top.research, research);
    set_gen(0, 0);
    snap_idle();
  }

  void set_gen(int channel, int gen) {
    gens[channel] = gen;
    Bits bits(CHANNELS * 8);
    for (int c = 0; c < CHANNELS; c++) bits.put(8 * c, 8, gens[c]);
    drn::to_port(bench.top.chan_gen, bits);
  }

  void snap_idle() { drn::to_port(bench.top.snap_reg_req, drn::reg_req_layout().make()); }

  drn::RegResult snap_access(bool write, uint16_t offset, uint32_t data) {
    const auto &req = drn::reg_req_layout();
    const auto &rsp = drn::reg_rsp_layout();
    Bits request = req.make();
    req.put(request, "valid", 1);
    req.put(request, "write", write);
    req.put(request, "addr", offset);
    req.put(request, "wdata", data);
    drn::to_port(bench.top.snap_reg_req, request);
    drn::RegResult result;
    for (int cycle = 0; cycle < 8; cycle++) {
      bench.top.clk = 0;
      bench.top.eval();
      Bits response = drn::from_port(bench.top.snap_reg_rsp, rsp.width());
      bench.step();
      if (rsp.get(response, "ready")) {
        result.done = true;
        result.error = rsp.get(response, "error");
        result.data = uint32_t(rsp.get(response, "rdata"));
        break;
      }
    }
    snap_idle();
    return result;
  }

  void reset() {
    bench.reset(8);
    bench.step(4);
  }

  // reset with the tick count taken from the name, so a test gives the same captures and noise wherever it runs
  void restart(const std::string &name) {
    uint64_t hash = 0xcbf29ce484222325ull;
    for (char c : name) hash = (hash ^ uint8_t(c)) * 0x100000001b3ull;
    bench.assert_reset();
    env.rewind(1'000'000 + hash % 10'000'000);
    gens = {};
    idle();
    bench.step(8);
    bench.top.rst_n = 1;
    bench.step(4);
  }

  drn::CodeParams code(int prn) const { return codes.at(prn - 1); }

  Search search(int prn, int noncoh, int start, int passes) const {
    Search s;
    s.code = code(prn);
    s.request.prn = prn;
    s.request.chips = drn::code_chips(s.code);
    s.request.code_length = s.code.length;
    s.request.noncoh = noncoh;
    s.request.start_phase = start;
    s.request.num_passes = passes;
    s.request.alpha = 0x0300;
    s.request.beta = 0x0100;
    return s;
  }

  void stage(const Search &s) {
    const auto &r = s.request;
    const auto &c = s.code;
    uint32_t ctrl = uint32_t(r.input) | uint32_t(r.prn) << 8 | uint32_t(r.noncoh & 15) << 16 | uint32_t(r.full) << 20 |
                    uint32_t(r.verify) << 21 | uint32_t(r.fresh) << 22 | uint32_t(r.handover) << 23 |
                    uint32_t(r.channel & 127) << 24;
    regs.write(DRN_ACQ_REQ_CTRL, ctrl);
    regs.write(DRN_ACQ_REQ_RANGE, uint32_t(r.start_phase & 0x7fff) | uint32_t(r.num_passes & 127) << 16);
    regs.write(DRN_ACQ_REQ_NCO, r.nco_offset);
    regs.write(DRN_ACQ_REQ_THRESH, uint32_t(r.alpha) | uint32_t(r.beta) << 16);
    regs.write(DRN_ACQ_REQ_TAPS, uint32_t(c.taps1) | uint32_t(c.taps2) << 16);
    regs.write(DRN_ACQ_REQ_INIT, uint32_t(c.init1) | uint32_t(c.init2) << 16);
    regs.write(DRN_ACQ_REQ_OUT, uint32_t(c.out1) | uint32_t(c.out2) << 16);
    regs.write(DRN_ACQ_REQ_LENGTH, uint32_t(c.trunc1) | uint32_t(c.length) << 16);
  }

  drn::RegResult submit(const Search &s) {
    stage(s);
    return regs.write(DRN_ACQ_CMD, DRN_ACQ_CMD_SUBMIT);
  }

  bool wait_done(int dones, uint64_t cycles) {
    return bench.wait_for([&] { return env.evt_dones >= dones; }, cycles);
  }

  Seen read_result() {
    Seen seen;
    seen.result = regs.read(DRN_ACQ_RESULT).data;
    seen.phase = regs.read(DRN_ACQ_RESULT_PHASE).data;
    seen.doppler = regs.read(DRN_ACQ_RESULT_DOPPLER).data;
    seen.peak = regs.read(DRN_ACQ_RESULT_PEAK).data;
    seen.second = regs.read(DRN_ACQ_RESULT_SECOND).data;
    seen.floor = regs.read(DRN_ACQ_RESULT_FLOOR).data;
    seen.count = regs.read(DRN_ACQ_RESULT_COUNT_LO).data | uint64_t(regs.read(DRN_ACQ_RESULT_COUNT_HI).data) << 32;
    seen.age = regs.read(DRN_ACQ_RESULT_AGE).data;
    seen.cycles = regs.read(DRN_ACQ_CYCLES).data;
    seen.fine = regs.read(DRN_ACQ_RESULT_FINE).data;
    return seen;
  }

  // the predicted code phase at a capture starting now plus the code fill
  int predicted_phase(int input, uint64_t delay = 1030) const {
    return int(std::lround(drn::acq_true_phase(env.signals[input], env.count + delay))) % drn::ACQ_PHASES;
  }

  void signal(int input, int prn, double cn0, double doppler, double chip, uint32_t seed) {
    auto &sig = env.signals[input];
    sig.present = cn0 > 0;
    sig.cn0_dbhz = cn0;
    sig.doppler_hz = doppler;
    sig.chip_at_zero = chip;
    sig.code = code(prn);
    sig.noise_seed = seed;
    sig.data_seed = seed * 7 + 1;
  }

  drn::Bench<Top> bench;
  Env<Top> env{bench};
  drn::RegBus<Top> regs;
  std::vector<drn::CodeParams> codes;
  std::array<int, Channels> gens{};
  drn::AcqSettings settings;
};

// the model run on the captures the design was served, with the capture requests checked on the way
template <class A>
drn::AcqResult run_model(A &a, const Search &s, drn::Checker &check, bool keep, bool fast = false) {
  size_t next = 0;
  auto capture = [&](uint32_t nco, int noncoh, bool fresh) {
    if (next >= a.env.captures.size()) throw std::runtime_error("model asked for a capture the design never made");
    const auto &event = a.env.captures[next++];
    check.expect(event.nco == nco && event.noncoh == noncoh && event.fresh == fresh && event.input == s.request.input &&
                     event.prn == s.request.prn,
                 format("capture %zu: nco %08x N %d fresh %d input %d prn %d, expected %08x %d %d %d %d", next - 1,
                        event.nco, event.noncoh, event.fresh, event.input, event.prn, nco, noncoh, fresh,
                        s.request.input, s.request.prn));
    if (!event.done) throw std::runtime_error("capture never completed");
    auto found = a.env.history.find(event.start_count);
    if (found == a.env.history.end())
      throw std::runtime_error(format("cap_rsp start count %llu matches no capture start",
                                      (unsigned long long)event.start_count));
    drn::AcqCapture served;
    served.samples = found->second.samples.get();
    served.start_count = event.start_count;
    served.reused = event.reused;
    return served;
  };
  // a full search takes every lane sum of the capture from one set of transforms
  const drn::AcqSnapshot *built = nullptr;
  auto raw = [&](const drn::AcqCapture &served, drn::AcqRaw &table, int first, int count, int partials) {
    if (!fast) {
      drn::acq_raw_direct(served, s.request.chips, table, first, count, partials);
    } else if (built != served.samples) {
      table.build_fft(*served.samples, s.request.chips, partials);
      built = served.samples;
    }
  };
  drn::AcqSearchOptions options;
  options.keep_passes = true;
  options.keep_partials = keep;
  uint64_t now = a.env.count;
  options.age = [now](uint64_t start) { return now - start; };
  drn::AcqSettings settings = a.settings;
  return drn::acq_search(s.request, settings, capture, raw, options);
}

// result registers, handover record and replay requests against the model
template <class A>
void compare_result(A &a, const Search &s, const drn::AcqResult &model, const Seen &seen, drn::Checker &check) {
  const auto &r = s.request;
  check.expect(seen.outcome() == model.outcome, format("outcome %d, model %d", seen.outcome(), model.outcome));
  check.expect(((seen.result >> 7) & 1) == uint32_t(model.reused), "REUSED bit");
  check.expect(((seen.result >> 8) & 63) == uint32_t(r.prn), "result PRN");
  check.expect(((seen.result >> 6) & 1) == uint32_t(r.research), "RESEARCH bit");
  check.expect(((seen.result >> 16) & 127) == uint32_t(r.channel) || !(r.handover || r.research), "result channel");
  if (model.outcome == drn::ACQ_VERIFIED || model.outcome == drn::ACQ_FOUND || model.outcome == drn::ACQ_STALE) {
    check.expect(seen.phase == uint32_t(model.code_phase), format("phase %u, model %d", seen.phase, model.code_phase));
    check.expect(seen.fine == uint32_t(model.code_fine),
                 format("RESULT_FINE %08x, model %d", seen.fine, model.code_fine));
    check.expect(seen.doppler == model.doppler, format("doppler %08x, model %08x", seen.doppler, model.doppler));
    check.expect(seen.peak == model.peak, format("peak %u, model %u", seen.peak, model.peak));
    check.expect(seen.second == model.second, format("second %u, model %u", seen.second, model.second));
    check.expect(seen.floor == model.floor, format("floor %u, model %u", seen.floor, model.floor));
    check.expect(seen.count == model.capture_count,
                 format("capture count %llu, model %llu", (unsigned long long)seen.count,
                        (unsigned long long)model.capture_count));
    check.expect(((seen.result >> 4) & 1) == uint32_t(model.edge_alias), "EDGE_ALIAS bit");
  } else {
    check.expect(seen.fine == 0, format("RESULT_FINE %08x with outcome %d", seen.fine, model.outcome));
  }

  // one replay per pass of the model, each of N x 20,460 + L - 1 samples
  std::vector<std::pair<int, int>> expected;
  for (const auto &pass : model.passes) expected.push_back({pass.tau0, pass.noncoh});
  for (const auto &dwell : model.dwells)
    if (dwell.propagated) expected.push_back({dwell.pass.tau0, dwell.pass.noncoh});
  check.expect(a.env.replays.size() == expected.size(),
               format("%zu replays, model runs %zu passes", a.env.replays.size(), expected.size()));
  for (size_t i = 0; i < std::min(expected.size(), a.env.replays.size()); i++) {
    const auto &seen_replay = a.env.replays[i];
    int length = expected[i].second * drn::ACQ_PHASES + A::LANES - 1;
    check.expect(seen_replay.start == expected[i].first && seen_replay.length == length &&
                     seen_replay.samples == uint64_t(length),
                 format("replay %zu: start %d length %d samples %llu, expected %d %d", i, seen_replay.start,
                        seen_replay.length, (unsigned long long)seen_replay.samples, expected[i].first, length));
  }

  // handover record, and for a failed re-search a record without evt_handover or HANDED_OVER
  size_t handovers = model.handover ? 1 : 0;
  bool found = model.handover && model.status == drn::ACQ_HO_FOUND;
  check.expect(a.env.handovers.size() == handovers,
               format("%zu handovers, model %zu", a.env.handovers.size(), handovers));
  check.expect(((seen.result >> 5) & 1) == uint32_t(found), "HANDED_OVER bit");
  check.expect(a.env.evt_handovers == int(found), format("%d evt_handover pulses", a.env.evt_handovers));
  if (model.handover && a.env.handovers.size() == 1) {
    const auto &h = handover_layout();
    const Bits &bits = a.env.handovers[0];
    check.expect(h.get(bits, "status") == uint64_t(model.status),
                 format("record status %llu, model %d", (unsigned long long)h.get(bits, "status"), model.status));
    check.expect(h.get(bits, "channel") == uint64_t(r.channel), "handover channel");
    check.expect(h.get(bits, "gen") == uint64_t(r.gen), format("handover gen %llu, expected %d",
                                                               (unsigned long long)h.get(bits, "gen"), r.gen));
    check.expect(h.get(bits, "input_sel") == uint64_t(r.input), "handover input");
    check.expect(h.get(bits, "prn") == uint64_t(r.prn), "handover prn");
    Bits code(112);
    for (int b = 0; b < 112; b++) code.set(b, bits.bit(h.lsb("code") + b));
    const auto &cl = drn::code_layout();
    check.expect(cl.get(code, "taps1") == s.code.taps1 && cl.get(code, "init2") == s.code.init2 &&
                     cl.get(code, "length") == uint64_t(s.code.length) && cl.get(code, "trunc1") == uint64_t(s.code.trunc1),
                 "handover code parameters");
    if (!found) {
      bool zero = true;
      for (const char *field : {"code_phase", "code_fine", "doppler", "capture_count", "age", "peak", "second", "floor"})
        zero = zero && h.get(bits, field) == 0;
      check.expect(zero, "a field of a failed re-search record is not 0");
      check.expect(a.env.evt_dones == 1, format("%d evt_done pulses", a.env.evt_dones));
      return;
    }
    check.expect(h.get(bits, "code_phase") == uint64_t(model.code_phase), "handover code phase");
    check.expect(code_fine(bits) == model.code_fine,
                 format("handover code_fine %d, model %d", code_fine(bits), model.code_fine));
    check.expect(uint32_t(h.get(bits, "doppler")) == model.doppler, "handover doppler");
    check.expect(h.get(bits, "capture_count") == model.capture_count, "handover capture count");
    check.expect(h.get(bits, "peak") == model.peak && h.get(bits, "second") == model.second &&
                     h.get(bits, "floor") == model.floor,
                 format("handover peak %llu second %llu floor %llu, model %u %u %u",
                        (unsigned long long)h.get(bits, "peak"), (unsigned long long)h.get(bits, "second"),
                        (unsigned long long)h.get(bits, "floor"), model.peak, model.second, model.floor));
    uint64_t age = std::min<uint64_t>(a.env.handover_counts[0] - model.capture_count, 0xffffffffu);
    check.expect(h.get(bits, "age") == age && seen.age == uint32_t(age),
                 format("age %llu (register %u), expected %llu", (unsigned long long)h.get(bits, "age"), seen.age,
                        (unsigned long long)age));
  }
  check.expect(a.env.evt_dones == 1, format("%d evt_done pulses", a.env.evt_dones));
}

inline std::array<uint32_t, 12> partial_word(const drn::AcqPass &pass, int partial, int group) {
  std::array<uint32_t, 12> word{};
  for (int n = 0; n < 16; n++) word[n / 2] |= uint32_t(pass.partials[16 * group + n][partial]) << (16 * (n % 2));
  return word;
}

// every partial word written to the partial buffer during the search, as a multiset
inline void compare_partials(const drn::AcqResult &model, int lanes, drn::Checker &check) {
  std::map<std::array<uint32_t, 12>, int> expected;
  size_t total = 0;
  auto add = [&](const drn::AcqPass &pass) {
    for (int m = 0; m < 20 * pass.noncoh; m++)
      for (int g = 0; g < lanes / 16; g++) {
        expected[partial_word(pass, m, g)]++;
        total++;
      }
  };
  for (const auto &pass : model.passes) add(pass);
  for (const auto &dwell : model.dwells)
    if (dwell.propagated) add(dwell.pass);
  auto rams = probe().find("pbuf");
  if (!check.expect(!rams.empty(), "no partial buffer RAM found under drn_acq")) return;
  size_t seen = 0;
  size_t unexpected = 0;
  for (int index : rams) {
    for (const auto &word : probe().rams[index].log) {
      seen++;
      auto found = expected.find(word);
      if (found == expected.end() || found->second == 0) {
        unexpected++;
      } else {
        found->second--;
      }
    }
  }
  size_t missing = 0;
  for (const auto &entry : expected) missing += entry.second;
  check.expect(missing == 0 && unexpected == 0,
               format("%zu partial words written, %zu expected, %zu missing, %zu unexpected", seen, total, missing,
                      unexpected));
}

// the four noncoherent banks after the last pass, each matched to one address parity and bin half
inline void compare_cells(const drn::AcqPass &pass, int lanes, drn::Checker &check) {
  auto rams = probe().find("ncoh");
  if (!check.expect(rams.size() == 4, format("%zu noncoherent RAMs found, expected 4 banks", rams.size()))) return;
  std::vector<bool> used(4, false);
  int words = lanes / 2;
  for (int index : rams) {
    const auto &image = probe().rams[index].words;
    int matched = -1;
    int best_errors = 1 << 30;
    for (int bank = 0; bank < 4 && matched < 0; bank++) {
      int parity = bank & 1;
      int half = bank >> 1;
      int errors = 0;
      for (int address = parity; address < lanes; address += 2) {
        for (int bin = 16 * half; bin < 16 * half + 16; bin++) {
          int word = (bin % 16) * lanes / 32 + (address >> 5);
          int slot = (address >> 1) % 16;
          auto found = image.find(word);
          uint32_t value = 0xffffffffu;
          if (found != image.end()) {
            uint64_t pair = found->second[24 * slot / 32] | uint64_t(found->second[(24 * slot / 32 + 1) % 12]) << 32;
            value = uint32_t(pair >> (24 * slot % 32)) & drn::ACQ_CELL_MAX;
          }
          if (value != pass.cells[size_t(address) * 32 + bin]) errors++;
        }
      }
      if (errors == 0 && !used[bank]) {
        matched = bank;
        used[bank] = true;
      }
      best_errors = std::min(best_errors, errors);
    }
    check.expect(matched >= 0, format("bank %s matches no parity and bin half (%d of %d cells differ at best)",
                                      probe().rams[index].path.c_str(), best_errors, words * 16));
  }
}

template <class A>
bool run_search(A &a, const Search &s, drn::Checker &check, drn::AcqResult &model, Seen &seen, bool keep = false,
                uint64_t limit = 40'000'000, bool fast = false) {
  a.env.clear_log();
  acq::probe().clear_logs();
  auto submitted = a.submit(s);
  if (!check.expect(submitted.done && !submitted.error, "submit refused")) return false;
  if (!check.expect(a.wait_done(1, limit), "no evt_done")) return false;
  a.bench.step(4);
  seen = a.read_result();
  seen.finished = true;
  try {
    model = run_model(a, s, check, keep, fast);
  } catch (const std::exception &error) {
    check.fail(error.what());
    return false;
  }
  compare_result(a, s, model, seen, check);
  check.expect(a.bench.new_errors() == 0, "assertion failed in the design");
  if (std::getenv("DRN_VERBOSE"))
    std::printf("  prn %d outcome %d bin %d dwells %zu edge_alias %d doppler %.1f Hz phase %d peak %u floor %u cycles %u\n",
                s.request.prn, model.outcome, drn::acq_bin_index(model.candidate_bin), model.dwells.size(),
                model.edge_alias, word_hz(model.doppler), model.code_phase, model.peak, model.floor, seen.cycles);
  return true;
}

}  // namespace acq

// the probe bound into every drn_ram_sp calls these, so exactly one file of a binary includes this header
extern "C" int acq_probe_register(const char *path) {
  auto &rams = acq::probe().rams;
  rams.push_back(acq::Probe::Ram{});
  rams.back().path = path;
  return int(rams.size() - 1);
}

extern "C" void acq_probe_write(int handle, int address, const svBitVecVal *data) {
  auto &probe = acq::probe();
  if (!probe.enabled || handle < 0 || handle >= int(probe.rams.size())) return;
  std::array<uint32_t, 12> word;
  for (int i = 0; i < 12; i++) word[i] = data[i];
  auto &ram = probe.rams[handle];
  ram.words[address] = word;
  if (ram.logging) ram.log.push_back(word);
}
