#include <algorithm>
#include <array>
#include <cmath>
#include <cstdlib>
#include <initializer_list>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vdrn_tb_fe.h"
#include "drn_bench.h"
#include "drn_code.h"
#include "drn_fe_model.h"
#include "drn_regs.h"
#include "drn_pack.h"
#include "drn_regbus.h"
#include "drn_signal.h"
#include "verilated.h"

namespace {

using Top = Vdrn_tb_fe;
using drn::format;
using drn::IqCode;

constexpr int PORTS = 3;
constexpr uint64_t SAMPLE_DELAY = 14;
constexpr uint64_t SNAP_DELAY = 13;

enum FeReg : uint16_t {
  ID = DRN_ID,
  VERSION = DRN_VERSION,
  CTRL = DRN_FE_CTRL,
  IF_WORD = DRN_FE_IF_WORD,
  STAT_LEN = DRN_FE_STAT_LEN,
  SAT_LIMIT = DRN_FE_SAT_LIMIT,
  NCO_OFFSET = DRN_FE_NCO_OFFSET,
  EARLY = DRN_FE_EARLY,
  STALE = DRN_FE_STALE,
  UNDERRUN = DRN_FE_UNDERRUN,
  DC_I = DRN_FE_DC_I,
  DC_Q = DRN_FE_DC_Q,
  SNAP_MAG = DRN_FE_SNAP_MAG,
  SNAP_THRESH = DRN_FE_SNAP_THRESH,
  STAT_SEQ = DRN_FE_STAT_SEQ,
  STAT_MAG = DRN_FE_STAT_MAG,
  STAT_POW = DRN_FE_STAT_POW,
  STAT_SAT = DRN_FE_STAT_SAT,
  STAT_BLANK = DRN_FE_STAT_BLANK,
  CLEAN_CTRL = DRN_FE_CLEAN_CTRL,
  BLANK_THRESH = DRN_FE_BLANK_THRESH,
  BLANK_SHIFT = DRN_FE_BLANK_SHIFT,
  BLANK_WINDOW = DRN_FE_BLANK_WINDOW,
  BLANK_CAP = DRN_FE_BLANK_CAP,
  BLANK_SETTLE = DRN_FE_BLANK_SETTLE,
  BLANK_EST = DRN_FE_BLANK_EST,
  BLANK_CAPS = DRN_FE_BLANK_CAPS,
  NOTCH_CFG = DRN_FE_NOTCH_CFG,
  NOTCH0_ZI = DRN_FE_NOTCH0_ZI,
  BLANK_RESUME = DRN_FE_BLANK_RESUME,
  BLANK_CLIP = DRN_FE_BLANK_CLIP,
  HIST_I = DRN_FE_HIST_I(0),
  HIST_Q = DRN_FE_HIST_Q(0),
};

struct Seen {
  uint64_t cycle;
  int i;
  int q;
  int blank;
  bool operator==(const Seen &other) const {
    return cycle == other.cycle && i == other.i && q == other.q && blank == other.blank;
  }
};

int sign4(uint32_t bits) { return int(bits & 7) - int(bits & 8); }
int sign2(uint32_t bits) { return int(bits & 1) - int(bits & 2); }

class Fe {
 public:
  Fe() : regs(bench) {
    bench.before_edge = [this] { drive(); };
    bench.at_edge = [this] { observe(); };
    idle();
  }

  void idle() {
    auto &top = bench.top;
    top.in_valid = 0;
    top.in_i = 0;
    top.in_q = 0;
    top.cap_ctl = 0;
    top.reg_sel = 0;
  }

  void reset(uint64_t cycles = 4) {
    idle();
    for (auto &port : schedule) port.clear();
    for (auto &port : changes) port.clear();
    captures.clear();
    bench.reset(cycles);
    clear_observed();
    sat_pulses = {};
    blank_pulses = {};
    for (auto &cycles : blank_pulse_cycles) cycles.clear();
    for (auto &model : models) model = drn::FeModel();
    totals = {};
    any_accepted = {};
    bench.new_errors();
  }

  void clear_observed() {
    for (int port = 0; port < PORTS; port++) {
      samples_seen[port].clear();
      snaps_seen[port].clear();
      strobes_seen[port].clear();
      accepted[port].clear();
    }
  }

  void drive() {
    auto &top = bench.top;
    uint32_t valid = 0;
    uint32_t i_bits = 0;
    uint32_t q_bits = 0;
    for (int port = 0; port < PORTS; port++) {
      auto strobe = schedule[port].find(bench.cycle);
      if (strobe == schedule[port].end()) continue;
      valid |= 1u << port;
      i_bits |= uint32_t(strobe->second.i & 15) << (4 * port);
      q_bits |= uint32_t(strobe->second.q & 15) << (4 * port);
    }
    top.in_valid = valid;
    top.in_i = i_bits;
    top.in_q = q_bits;
    auto capture = captures.find(bench.cycle);
    top.cap_ctl = capture == captures.end()
                      ? 0
                      : (uint64_t(1) << 34) | (uint64_t(capture->second.first) << 32) | capture->second.second;
  }

  void observe() {
    auto &top = bench.top;
    if (!top.rst_n) return;
    for (int port = 0; port < PORTS; port++) {
      uint32_t sample_bits = (top.sample >> (9 * port)) & 0x1ff;
      uint32_t snap_bits = (top.snap_sample >> (4 * port)) & 15;
      if ((top.sample_valid >> port) & 1) {
        samples_seen[port].push_back({bench.cycle, sign4(sample_bits >> 5), sign4(sample_bits >> 1),
                                      int(sample_bits & 1)});
      } else if (check_hold && !samples_seen[port].empty()) {
        const Seen &held = samples_seen[port].back();
        check.expect(sign4(sample_bits >> 5) == held.i && sign4(sample_bits >> 1) == held.q,
                     format("cycle %llu: input %d sample not held", (unsigned long long)bench.cycle, port));
      }
      if ((top.snap_valid >> port) & 1) {
        snaps_seen[port].push_back({bench.cycle, sign2(snap_bits >> 2), sign2(snap_bits), 0});
      } else if (check_hold && !snaps_seen[port].empty()) {
        const Seen &held = snaps_seen[port].back();
        check.expect(sign2(snap_bits >> 2) == held.i && sign2(snap_bits) == held.q,
                     format("cycle %llu: input %d snap_sample not held", (unsigned long long)bench.cycle, port));
      }
      if ((top.strobe >> port) & 1) strobes_seen[port].push_back(bench.cycle);
      if ((top.evt_sat >> port) & 1) sat_pulses[port]++;
      if ((top.evt_blank_cap >> port) & 1) {
        blank_pulses[port]++;
        blank_pulse_cycles[port].push_back(bench.cycle);
      }
    }
  }

  // runs the scheduled strobes, then checks every output of the segment against the models
  void run_segment(const std::string &label) {
    uint64_t end = bench.cycle;
    for (auto &port : schedule)
      if (!port.empty()) end = std::max(end, port.rbegin()->first);
    bench.step(end + 60 - bench.cycle);

    for (auto &flags : blank_flags) flags.clear();
    drn::FeAlignModel align(PORTS);
    std::map<uint64_t, std::vector<int>> order;
    for (int port = 0; port < PORTS; port++)
      for (const auto &strobe : schedule[port]) order[strobe.first].push_back(port);
    for (const auto &[cycle, ports] : order) {
      for (int port : ports) {
        // the first strobe after reset is always accepted, the spacing rule spans segments
        if (!any_accepted[port] || cycle - last_accepted[port] >= 10) {
          any_accepted[port] = true;
          last_accepted[port] = cycle;
          accepted[port].push_back(cycle + 1);
        } else {
          totals.early[port]++;
          continue;
        }
        align.strobe(port, cycle);
      }
    }
    align.finish();
    for (int port = 0; port < PORTS; port++) {
      totals.stale[port] += align.stale[port];
      totals.underrun[port] += align.underrun[port];
    }

    for (int port = 0; port < PORTS; port++) {
      std::vector<Seen> expect_samples;
      std::vector<Seen> expect_snaps;
      uint64_t previous_tick = 0;
      for (const auto &tick : align.ticks) {
        while (!changes[port].empty() && changes[port].begin()->first <= tick.cycle + SAMPLE_DELAY + 1) {
          changes[port].begin()->second(models[port]);
          changes[port].erase(changes[port].begin());
        }
        IqCode x{};
        if (tick.paired[port]) x = schedule[port].at(tick.strobe_cycle[port]);
        uint64_t valid_cycle = tick.cycle + SAMPLE_DELAY;
        auto capture = captures.find(valid_cycle + 1);
        bool restart = capture != captures.end() && capture->second.first == port;
        if (restart && !expect_snaps.empty() && expect_snaps.back().cycle == previous_tick + SNAP_DELAY)
          expect_snaps.pop_back();
        drn::FeSampleOut out = models[port].process(x.i, x.q, restart, restart ? capture->second.second : 0);
        expect_samples.push_back({valid_cycle, out.i, out.q, int(out.blank)});
        blank_flags[port].push_back(out.blank);
        if (out.snap) expect_snaps.push_back({valid_cycle + SNAP_DELAY, out.snap_i, out.snap_q, 0});
        previous_tick = valid_cycle;
      }
      check.expect(strobes_seen[port] == accepted[port],
                   format("%s input %d: %zu strobe pulses, %zu accepted strobes", label.c_str(), port,
                          strobes_seen[port].size(), accepted[port].size()));
      strobes_seen[port].clear();
      accepted[port].clear();
      seen_power[port] = 0;
      for (const auto &seen : samples_seen[port]) seen_power[port] += seen.i * seen.i + seen.q * seen.q;
      input_power[port] = 0;
      for (const auto &strobe : schedule[port])
        input_power[port] += strobe.second.i * strobe.second.i + strobe.second.q * strobe.second.q;
      compare(label + format(" input %d samples", port), samples_seen[port], expect_samples);
      compare(label + format(" input %d snapshot", port), snaps_seen[port], expect_snaps);
      samples_seen[port].clear();
      snaps_seen[port].clear();
      schedule[port].clear();
    }
    captures.clear();
  }

  void compare(const std::string &what, const std::vector<Seen> &seen, const std::vector<Seen> &expect) {
    check.expect(seen.size() == expect.size(), format("%s: %zu outputs, %zu expected", what.c_str(), seen.size(),
                                                      expect.size()));
    size_t n = std::min(seen.size(), expect.size());
    for (size_t k = 0; k < n; k++) {
      if (seen[k] == expect[k]) continue;
      check.fail(format("%s %zu: cycle %llu (%d, %d, %d), expected cycle %llu (%d, %d, %d)", what.c_str(), k,
                        (unsigned long long)seen[k].cycle, seen[k].i, seen[k].q, seen[k].blank,
                        (unsigned long long)expect[k].cycle, expect[k].i, expect[k].q, expect[k].blank));
      if (!std::getenv("DRN_VERBOSE")) break;
    }
  }

  // count strobes at one period on a port, each carrying a value from the source
  void periodic(int port, uint64_t first, int count, uint64_t period,
                const std::function<IqCode(int)> &value) {
    for (int k = 0; k < count; k++) schedule[port][first + k * period] = value(k);
  }

  uint32_t read(int port, uint16_t offset) {
    bench.top.reg_sel = port;
    drn::RegResult r = regs.read(offset);
    check.expect(r.done && !r.error && r.cycles == 1,
                 format("input %d read 0x%03x: done %d error %d after %d cycles", port, offset, r.done, r.error,
                        r.cycles));
    return r.data;
  }

  void write(int port, uint16_t offset, uint32_t data) {
    bench.top.reg_sel = port;
    drn::RegResult r = regs.write(offset, data);
    check.expect(r.done && !r.error && r.cycles == 1,
                 format("input %d write 0x%03x: done %d error %d", port, offset, r.done, r.error));
  }

  void refused(int port, uint16_t offset, bool write_access) {
    bench.top.reg_sel = port;
    drn::RegResult r = write_access ? regs.write(offset, 1) : regs.read(offset);
    check.expect(r.done && r.error, format("input %d %s 0x%03x not refused", port, write_access ? "write" : "read",
                                           offset));
  }

  void check_counters() {
    for (int port = 0; port < PORTS; port++) {
      uint32_t early = read(port, EARLY);
      uint32_t stale = read(port, STALE);
      uint32_t underrun = read(port, UNDERRUN);
      check.expect(early == totals.early[port] && stale == totals.stale[port] && underrun == totals.underrun[port],
                   format("input %d counters early %u stale %u underrun %u, expected %u %u %u", port, early, stale,
                          underrun, totals.early[port], totals.stale[port], totals.underrun[port]));
    }
  }

  void check_estimates() {
    for (int port = 0; port < PORTS; port++) {
      const drn::FeModel &m = models[port];
      uint32_t dc_i = read(port, DC_I);
      uint32_t dc_q = read(port, DC_Q);
      uint32_t mag = read(port, SNAP_MAG);
      uint32_t thresh = read(port, SNAP_THRESH);
      check.expect(int32_t(dc_i) == m.dc_i && int32_t(dc_q) == m.dc_q && mag == m.magnitude_estimate &&
                       thresh == m.threshold,
                   format("input %d DC %d %d M %u T %u, expected %d %d %u %u", port, int32_t(dc_i), int32_t(dc_q),
                          mag, thresh, m.dc_i, m.dc_q, m.magnitude_estimate, m.threshold));
    }
  }

  void finish(drn::Results &results, const std::string &name) {
    int errors = bench.new_errors();
    if (errors) check.fail(format("%d assertion failures", errors));
    results.check(name, check.ok(), check.why());
    check = drn::Checker();
  }

  struct Totals {
    std::array<uint32_t, PORTS> early{};
    std::array<uint32_t, PORTS> stale{};
    std::array<uint32_t, PORTS> underrun{};
  };

  drn::Bench<Top> bench;
  drn::RegBus<Top> regs;
  std::array<drn::FeModel, PORTS> models;
  std::array<std::map<uint64_t, IqCode>, PORTS> schedule;
  std::map<uint64_t, std::pair<int, uint32_t>> captures;
  // model updates keyed by the first tick cycle they apply to
  std::array<std::multimap<uint64_t, std::function<void(drn::FeModel &)>>, PORTS> changes;
  std::array<std::vector<Seen>, PORTS> samples_seen;
  std::array<std::vector<Seen>, PORTS> snaps_seen;
  std::array<std::vector<uint64_t>, PORTS> strobes_seen;
  std::array<std::vector<uint64_t>, PORTS> accepted;
  bool check_hold = false;
  // expected blank flag of every tick of the last segment
  std::array<std::vector<uint8_t>, PORTS> blank_flags;
  // sums of i^2 + q^2 over the last segment, of the outputs seen and of the input codes
  std::array<double, PORTS> seen_power{};
  std::array<double, PORTS> input_power{};
  std::array<uint32_t, PORTS> sat_pulses{};
  std::array<uint32_t, PORTS> blank_pulses{};
  std::array<std::vector<uint64_t>, PORTS> blank_pulse_cycles;
  std::array<bool, PORTS> any_accepted{};
  std::array<uint64_t, PORTS> last_accepted{};
  Totals totals;
  drn::Checker check;
};

std::function<IqCode(int)> random_codes(std::mt19937 &rng) {
  return [&rng](int) { return IqCode{int(rng() % 16) - 8, int(rng() % 16) - 8}; };
}

void registers(Fe &f, drn::Results &results) {
  f.reset();
  for (int port = 0; port < PORTS; port++) {
    f.check.expect(f.read(port, ID) == DRN_ID_VALUE(DRN_REGION_FE0 + port), format("input %d ID", port));
    f.check.expect(f.read(port, VERSION) == DRN_VERSION_VALUE, format("input %d VERSION", port));
    f.check.expect(f.read(port, CTRL) == 0xA1, format("input %d CTRL reset value", port));
    f.check.expect(f.read(port, IF_WORD) == 0, "IF_WORD reset value");
    f.check.expect(f.read(port, STAT_LEN) == 61380, "STAT_LEN reset value");
    f.check.expect(f.read(port, SAT_LIMIT) == 0xfffff, "SAT_LIMIT reset value");
    for (uint16_t offset : std::initializer_list<uint16_t>{NCO_OFFSET, EARLY, STALE, UNDERRUN, DC_I, DC_Q, SNAP_MAG, SNAP_THRESH, STAT_SEQ,
                            STAT_MAG, STAT_POW, STAT_SAT, STAT_BLANK, HIST_I, uint16_t(HIST_Q + 60)})
      f.check.expect(f.read(port, offset) == 0, format("input %d offset 0x%03x not 0 after reset", port, offset));
    f.refused(port, ID, true);
    f.refused(port, NCO_OFFSET, true);
    f.refused(port, STAT_MAG, true);
    f.refused(port, uint16_t(HIST_I + 8), true);
    f.refused(port, 0x01C, false);
    f.refused(port, 0x054, false);
    f.refused(port, 0x180, false);
    f.write(port, CTRL, 0xffffffffu);
    f.check.expect(f.read(port, CTRL) == 0x7f1, "CTRL keeps bits 0, 7:4 and 10:8 only");
    f.write(port, STAT_LEN, 0xffffffffu);
    f.check.expect(f.read(port, STAT_LEN) == 0xfffff, "STAT_LEN keeps bits 19:0");
    f.write(port, CTRL, 0xA1);
    f.write(port, STAT_LEN, 61380);
  }
  f.finish(results, "registers");
}

// inputs 1 and 2 behind input 0 by every skew from 0 to 9 cycles
void align_skew(Fe &f, drn::Results &results) {
  std::mt19937 rng(3);
  for (int skew = 0; skew < 10; skew++) {
    f.reset();
    uint64_t start = f.bench.cycle + 7;
    f.periodic(0, start, 300, 10, random_codes(rng));
    f.periodic(1, start + skew, 300, 10, random_codes(rng));
    f.periodic(2, start + 9 - skew, 300, 10, random_codes(rng));
    f.run_segment(format("skew %d", skew));
    f.check_counters();
  }
  f.finish(results, "align_skew");
}

// an input lagging by 3 cycles, reset released at each phase: every sample meets its own tick
void align_lag3_reset_phase(Fe &f, drn::Results &results) {
  std::mt19937 rng(4);
  for (int phase = 0; phase < 10; phase++) {
    f.reset(4 + phase);
    uint64_t base = (f.bench.cycle / 10 + 1) * 10;
    f.periodic(0, base + 2, 200, 10, [](int k) { return IqCode{k % 8, -(k % 7)}; });
    f.periodic(1, base + 5, 200, 10, [](int k) { return IqCode{(k + 3) % 8, -((k + 3) % 7)}; });
    f.periodic(2, base + 11, 199, 10, [](int k) { return IqCode{(k + 5) % 8, 1}; });
    f.run_segment(format("phase %d", phase));
    f.check_counters();
  }
  f.finish(results, "align_lag3_reset_phase");
}

// an input ahead of input 0 lines up one sample late and underruns once
void align_ahead(Fe &f, drn::Results &results) {
  std::mt19937 rng(5);
  f.reset();
  uint64_t start = f.bench.cycle + 12;
  f.periodic(0, start, 400, 10, random_codes(rng));
  f.periodic(1, start - 2, 400, 10, random_codes(rng));
  f.periodic(2, start - 9, 400, 10, random_codes(rng));
  f.run_segment("ahead");
  f.check_counters();
  f.check.expect(f.totals.underrun[1] == 0 || f.totals.underrun[1] == 1, "input 1 ahead underruns more than once");
  f.finish(results, "align_ahead");
}

// early strobes, a silent master, an input that goes missing, irregular master periods
void early_stale_underrun(Fe &f, drn::Results &results) {
  std::mt19937 rng(6);
  f.reset();
  uint64_t cycle = f.bench.cycle + 5;
  for (int k = 0; k < 3000; k++) {
    uint64_t period = 10 + (rng() % 5 == 0 ? rng() % 25 : 0);
    bool master_silent = k % 500 > 480;
    if (!master_silent) f.schedule[0][cycle] = random_codes(rng)(0);
    for (int port = 1; port < PORTS; port++) {
      int skew = port == 1 ? 4 : 8;
      if (k % 300 > 290 && port == 2) continue;
      f.schedule[port][cycle + skew] = random_codes(rng)(0);
      if (rng() % 40 == 0) f.schedule[port][cycle + skew + 3 + rng() % 6] = random_codes(rng)(0);
    }
    if (rng() % 60 == 0) f.schedule[0][cycle + 4] = random_codes(rng)(0);
    cycle += period;
  }
  f.run_segment("irregular");
  f.check_counters();
  for (int port = 0; port < PORTS; port++)
    f.check.expect(f.totals.early[port] > 0, format("input %d saw no early strobe", port));
  f.check.expect(f.totals.stale[1] > 0 && f.totals.underrun[2] > 0, "no stale or underrun case was made");

  // a counter write clears it
  f.write(1, STALE, 0);
  f.write(2, UNDERRUN, 0);
  f.write(0, EARLY, 0);
  f.check.expect(f.read(1, STALE) == 0 && f.read(2, UNDERRUN) == 0 && f.read(0, EARLY) == 0,
                 "counters not cleared by a write");
  f.check.expect(f.read(0, STALE) == 0 && f.read(0, UNDERRUN) == 0, "input 0 counted stale or underrun");
  f.finish(results, "early_stale_underrun");
}

// dc estimate and requantization over every shift, dc removal switched off and on
void dc_requant(Fe &f, drn::Results &results) {
  std::mt19937 rng(7);
  f.reset();
  for (int round = 0; round < 12; round++) {
    int requant = round % 8;
    int dc_shift = 4 + round % 9;
    bool dc_enable = round % 5 != 3;
    uint32_t ctrl = uint32_t(dc_enable) | uint32_t(dc_shift) << 4 | uint32_t(requant) << 8;
    for (int port = 0; port < PORTS; port++) {
      f.write(port, CTRL, ctrl);
      f.models[port].config.requant_shift = requant;
      f.models[port].config.dc_shift = dc_shift;
      f.models[port].set_dc_enable(dc_enable);
    }
    int bias_i = int(rng() % 7) - 3;
    int bias_q = int(rng() % 7) - 3;
    auto biased = [&rng, bias_i, bias_q](int) {
      auto clamp = [](int v) { return v < -8 ? -8 : v > 7 ? 7 : v; };
      return IqCode{clamp(bias_i + int(rng() % 5) - 2), clamp(bias_q + int(rng() % 5) - 2)};
    };
    uint64_t start = f.bench.cycle + 5;
    for (int port = 0; port < PORTS; port++) f.periodic(port, start + port, 1500, 10, biased);
    f.run_segment(format("round %d", round));
    f.check_estimates();
  }
  f.finish(results, "dc_requant");
}

// window sums, histograms, sequence number and the saturation event
void statistics(Fe &f, drn::Results &results) {
  std::mt19937 rng(8);
  f.reset();
  uint32_t lengths[PORTS] = {1000, 777, 0};
  uint32_t limits[PORTS] = {30, 0xfffff, 0};
  for (int port = 0; port < PORTS; port++) {
    f.write(port, STAT_LEN, lengths[port]);
    f.write(port, SAT_LIMIT, limits[port]);
    f.models[port].config.stat_length = lengths[port];
    f.models[port].config.sat_limit = limits[port];
    f.models[port].restart_stats();
    f.sat_pulses[port] = 0;
  }
  uint64_t start = f.bench.cycle + 5;
  for (int port = 0; port < PORTS; port++)
    f.periodic(port, start + 2 * port, 2600, 10, [&rng](int k) {
      int heavy = (k / 500) % 2;
      auto pick = [&rng, heavy] { return heavy && rng() % 8 == 0 ? (rng() % 2 ? 7 : -8) : int(rng() % 13) - 6; };
      return IqCode{pick(), pick()};
    });
  f.run_segment("statistics");
  for (int port = 0; port < PORTS; port++) {
    const drn::FeModel &m = f.models[port];
    uint32_t seq = f.read(port, STAT_SEQ);
    f.check.expect(seq == m.stat_seq, format("input %d STAT_SEQ %u, expected %u", port, seq, m.stat_seq));
    uint32_t mag = f.read(port, STAT_MAG);
    uint32_t pow = f.read(port, STAT_POW);
    uint32_t sat = f.read(port, STAT_SAT);
    uint32_t blank = f.read(port, STAT_BLANK);
    f.check.expect(mag == m.last_window.magnitude && pow == m.last_window.power && sat == m.last_window.saturated &&
                       blank == 0,
                   format("input %d window mag %u pow %u sat %u blank %u, expected %u %u %u 0", port, mag, pow, sat,
                          blank, m.last_window.magnitude, m.last_window.power, m.last_window.saturated));
    for (int bin = 0; bin < 16; bin++) {
      uint32_t hi = f.read(port, uint16_t(HIST_I + 4 * bin));
      uint32_t hq = f.read(port, uint16_t(HIST_Q + 4 * bin));
      f.check.expect(hi == m.last_window.hist_i[bin] && hq == m.last_window.hist_q[bin],
                     format("input %d bin %d: %u %u, expected %u %u", port, bin, hi, hq, m.last_window.hist_i[bin],
                            m.last_window.hist_q[bin]));
    }
    f.check.expect(f.sat_pulses[port] == m.sat_events,
                   format("input %d: %u evt_sat pulses, expected %u", port, f.sat_pulses[port], m.sat_events));
  }
  f.check.expect(f.models[0].sat_events > 0, "no window crossed the saturation limit");

  // a STAT_LEN write restarts the window and keeps the last one readable
  uint32_t kept = f.read(0, STAT_MAG);
  int before = f.bench.new_errors();
  if (before) f.check.fail(format("%d assertion failures before the STAT_LEN write", before));
  f.write(0, STAT_LEN, 50);
  f.bench.step(2);
  int at_write = f.bench.new_errors();
  if (at_write) f.check.fail(format("%d assertion failures at a STAT_LEN write below the running count", at_write));
  f.models[0].config.stat_length = 50;
  f.models[0].restart_stats();
  f.check.expect(f.read(0, STAT_MAG) == kept, "STAT_LEN write changed the readable window");
  for (int port = 0; port < PORTS; port++)
    f.periodic(port, f.bench.cycle + 5 + port, 120, 10, [](int k) { return IqCode{k % 16 - 8, 3}; });
  f.run_segment("restart");
  f.check.expect(f.read(0, STAT_MAG) == f.models[0].last_window.magnitude, "window after a STAT_LEN write");
  f.check.expect(f.read(0, STAT_SEQ) == f.models[0].stat_seq, "STAT_SEQ after a STAT_LEN write");
  f.finish(results, "statistics");
}

// register writes that meet running samples, answered at chosen cycles against the ticks
void register_write_timing(Fe &f, drn::Results &results) {
  std::mt19937 rng(10);
  f.reset();
  uint64_t start = f.bench.cycle + 6;
  for (int port = 0; port < PORTS; port++) {
    f.write(port, STAT_LEN, 100);
    f.write(port, IF_WORD, 0x0100'0000u * (port + 1));
    f.models[port].config.stat_length = 100;
    f.models[port].config.if_word = 0x0100'0000u * (port + 1);
  }
  start = f.bench.cycle + 6;
  for (int port = 0; port < PORTS; port++) f.periodic(port, start + 2 * port, 3000, 10, random_codes(rng));
  auto tick_cycle = [start](int k) { return start + 10 * uint64_t(k) + SAMPLE_DELAY + 1; };

  // presents the write one cycle ahead, so it is answered in cycle w
  auto write_at = [&f](int port, uint64_t w, uint16_t offset, uint32_t data) {
    f.bench.step(w - 1 - f.bench.cycle);
    f.write(port, offset, data);
    f.check.expect(f.bench.cycle - 1 == w, format("write 0x%03x answered at %llu, wanted %llu", offset,
                                                   (unsigned long long)(f.bench.cycle - 1), (unsigned long long)w));
  };

  uint64_t w = tick_cycle(200) + 5;
  write_at(1, w, CTRL, 1 | 6 << 4 | 3 << 8);
  f.changes[1].insert({w + 3, [](drn::FeModel &m) {
                         m.config.dc_shift = 6;
                         m.config.requant_shift = 3;
                       }});
  w = tick_cycle(400) + 5;
  write_at(2, w, CTRL, 0 | 10 << 4 | 1 << 8);
  f.changes[2].insert({w + 3, [](drn::FeModel &m) {
                         m.set_dc_enable(false);
                         m.config.requant_shift = 1;
                       }});
  w = tick_cycle(600) + 5;
  write_at(2, w, CTRL, 1 | 10 << 4 | 1 << 8);
  f.changes[2].insert({w + 3, [](drn::FeModel &m) { m.set_dc_enable(true); }});

  // IF_WORD answered two cycles after a tick takes the step after that sample, later ones the next step
  w = tick_cycle(800) + 2;
  write_at(0, w, IF_WORD, 0x3333'3333u);
  f.changes[0].insert({w - 2, [](drn::FeModel &m) { m.config.if_word = 0x3333'3333u; }});
  w = tick_cycle(1000) + 5;
  write_at(1, w, IF_WORD, 0x0777'0000u);
  f.changes[1].insert({w + 3, [](drn::FeModel &m) { m.config.if_word = 0x0777'0000u; }});

  // STAT_LEN answered in a tick cycle drops that sample, otherwise the next tick opens the window
  w = tick_cycle(1234);
  write_at(0, w, STAT_LEN, 333);
  f.changes[0].insert({w, [](drn::FeModel &m) {
                         m.config.stat_length = 333;
                         m.restart_stats();
                         m.count_stats = false;
                       }});
  f.changes[0].insert({w + 1, [](drn::FeModel &m) { m.count_stats = true; }});
  w = tick_cycle(1500) + 5;
  write_at(2, w, STAT_LEN, 250);
  f.changes[2].insert({w + 1, [](drn::FeModel &m) {
                         m.config.stat_length = 250;
                         m.restart_stats();
                       }});
  f.run_segment("register writes");
  f.check_estimates();
  for (int port = 0; port < PORTS; port++) {
    const drn::FeModel &m = f.models[port];
    uint32_t seq = f.read(port, STAT_SEQ);
    uint32_t mag = f.read(port, STAT_MAG);
    uint32_t pow = f.read(port, STAT_POW);
    f.check.expect(seq == m.stat_seq && mag == m.last_window.magnitude && pow == m.last_window.power,
                   format("input %d STAT_SEQ %u mag %u pow %u, expected %u %u %u", port, seq, mag, pow, m.stat_seq,
                          m.last_window.magnitude, m.last_window.power));
  }
  f.finish(results, "register_write_timing");
}

// signal with doppler and noise through the mixer, filter, decimator and quantizer, captures on each input
void snapshot_path(Fe &f, drn::Results &results) {
  f.reset();
  auto codes = drn::load_codes("dv/tests/cases/codes.txt");
  std::array<drn::SignalSynth, PORTS> synth{drn::SignalSynth(11), drn::SignalSynth(12), drn::SignalSynth(13)};
  const uint32_t if_words[PORTS] = {0, 0x0123'4567u, 0xfedc'ba98u};
  for (int port = 0; port < PORTS; port++) {
    drn::Satellite sat;
    sat.code = codes[port * 5];
    sat.cn0_dbhz = 60.0 - 5 * port;
    sat.doppler_hz = -4000.0 + 3500.0 * port;
    sat.doppler_rate_hz_s = 500.0;
    sat.symbols = {0, 1, 1, 0};
    synth[port].satellites.push_back(sat);
    synth[port].if_hz = 1.0e6 * port;
    synth[port].tones.push_back({250e3, 0.4 * port, 0.0});
    synth[port].gain = 2.5;
    synth[port].pulses.push_back({30e-6 + 20e-6 * port, 6.0, 100e3});
    f.write(port, IF_WORD, if_words[port]);
    f.models[port].config.if_word = if_words[port];
  }
  uint64_t start = f.bench.cycle + 5;
  const int count = 6000;
  for (int port = 0; port < PORTS; port++)
    f.periodic(port, start + 3 * port, count, 10, [&synth, port](int) { return synth[port].next(); });

  // capture starts on each input at chosen ticks, in the tick cycle
  const uint32_t offsets[] = {0x1000'0000u, 0x8000'0001u, 0x0000'0400u, 0x7fff'ffffu, 0};
  const int tick_index[] = {1000, 1601, 2302, 3003, 4500};
  const int inputs[] = {0, 1, 2, 1, 0};
  for (int c = 0; c < 5; c++)
    f.captures[start + 10 * uint64_t(tick_index[c]) + SAMPLE_DELAY + 1] = {inputs[c], offsets[c]};
  f.run_segment("snapshot");
  f.check_estimates();
  for (int port = 0; port < PORTS; port++) {
    uint32_t offset = f.read(port, NCO_OFFSET);
    f.check.expect(offset == f.models[port].nco_offset,
                   format("input %d NCO_OFFSET %08x, expected %08x", port, offset, f.models[port].nco_offset));
  }
  for (int port = 0; port < PORTS; port++)
    f.check.expect(f.blank_pulses[port] == 0, format("input %d: evt_blank_cap pulsed", port));
  f.finish(results, "snapshot_path");
}

// blanker and notch registers, written while both are disabled
void clean_setup(Fe &f, int port, const drn::FeConfig &c) {
  f.write(port, BLANK_THRESH, c.blank_thresh);
  f.write(port, BLANK_SHIFT, DRN_FE_BLANK_SHIFT_WORD(uint32_t(c.est_shift), uint32_t(c.slow_shift)));
  f.write(port, BLANK_WINDOW, DRN_FE_BLANK_WINDOW_WORD(uint32_t(c.blank_pre), uint32_t(c.blank_post)));
  f.write(port, BLANK_CAP, c.blank_cap);
  f.write(port, BLANK_SETTLE, c.blank_settle);
  f.write(port, BLANK_RESUME, c.blank_resume);
  f.write(port, BLANK_CLIP, c.blank_clip);
  f.write(port, NOTCH_CFG, DRN_FE_NOTCH_CFG_WORD(uint32_t(c.notch_pole), uint32_t(c.notch_step)));
  f.write(port, CLEAN_CTRL, (c.clean_enable ? DRN_FE_CLEAN_EN : 0) | (c.blank_enable ? DRN_FE_BLANK_EN : 0) |
                                (c.notch_enable[0] ? DRN_FE_NOTCH_EN(0) : 0) | (c.notch_enable[1] ? DRN_FE_NOTCH_EN(1) : 0));
  drn::FeConfig &m = f.models[port].config;
  m.clean_enable = c.clean_enable;
  m.blank_enable = c.blank_enable;
  m.notch_enable = c.notch_enable;
  m.blank_thresh = c.blank_thresh;
  m.est_shift = c.est_shift;
  m.slow_shift = c.slow_shift;
  m.blank_pre = c.blank_pre;
  m.blank_post = c.blank_post;
  m.blank_cap = c.blank_cap;
  m.blank_settle = c.blank_settle;
  m.blank_resume = c.blank_resume;
  m.blank_clip = c.blank_clip;
  m.notch_pole = c.notch_pole;
  m.notch_step = c.notch_step;
}

void check_clean_state(Fe &f) {
  for (int port = 0; port < PORTS; port++) {
    const drn::FeModel &m = f.models[port];
    uint32_t estimate = f.read(port, BLANK_EST);
    uint32_t caps = f.read(port, BLANK_CAPS);
    f.check.expect(estimate == m.blank_estimate && caps == m.blank_caps,
                   format("input %d BLANK_EST %u BLANK_CAPS %u, expected %llu %u", port, estimate, caps,
                          (unsigned long long)m.blank_estimate, m.blank_caps));
    f.check.expect(f.blank_pulses[port] == m.cap_events,
                   format("input %d: %u evt_blank_cap pulses, expected %u", port, f.blank_pulses[port], m.cap_events));
    // the chapter does not say which sample the zero registers follow, so the zero after the last
    // presented sample and the one after the next sample, already in the delay line, both pass
    std::array<drn::Notch, 2> ahead = m.notches_ahead();
    for (int k = 0; k < 2; k++) {
      int32_t zi = int32_t(f.read(port, uint16_t(NOTCH0_ZI + 8 * k)));
      int32_t zq = int32_t(f.read(port, uint16_t(NOTCH0_ZI + 8 * k + 4)));
      bool now = zi == m.notches[k].w_i && zq == m.notches[k].w_q;
      bool next = zi == ahead[k].w_i && zq == ahead[k].w_q;
      f.check.expect(now || next, format("input %d notch %d zero (%d, %d), expected (%lld, %lld) or (%lld, %lld)",
                                         port, k, zi, zq, (long long)m.notches[k].w_i, (long long)m.notches[k].w_q,
                                         (long long)ahead[k].w_i, (long long)ahead[k].w_q));
    }
  }
}

// reset values and field widths of the blanker and notch registers
void clean_registers(Fe &f, drn::Results &results) {
  f.reset();
  for (int port = 0; port < PORTS; port++) {
    f.check.expect(f.read(port, CLEAN_CTRL) == 0, "CLEAN_CTRL reset value");
    f.check.expect(f.read(port, BLANK_THRESH) == 192, "BLANK_THRESH reset value");
    f.check.expect(f.read(port, BLANK_SHIFT) == (10u | 16u << 8), "BLANK_SHIFT reset value");
    f.check.expect(f.read(port, BLANK_WINDOW) == (2u | 8u << 8), "BLANK_WINDOW reset value");
    f.check.expect(f.read(port, BLANK_CAP) == 1024, "BLANK_CAP reset value");
    f.check.expect(f.read(port, BLANK_RESUME) == 64 && DRN_FE_BLANK_RESUME_RESET == 64, "BLANK_RESUME reset value");
    f.check.expect(f.read(port, BLANK_SETTLE) == 4096, "BLANK_SETTLE reset value");
    f.check.expect(f.read(port, BLANK_CLIP) == 12 && DRN_FE_BLANK_CLIP_RESET == 12, "BLANK_CLIP reset value");
    f.check.expect(f.read(port, BLANK_EST) == 0 && f.read(port, BLANK_CAPS) == 0, "blanker state after reset");
    f.check.expect(f.read(port, NOTCH_CFG) == (4u | 14u << 8), "NOTCH_CFG reset value");
    for (uint16_t offset = NOTCH0_ZI; offset <= NOTCH0_ZI + 12; offset += 4)
      f.check.expect(f.read(port, offset) == 0, format("offset 0x%03x not 0 after reset", offset));
    f.refused(port, BLANK_EST, true);
    f.refused(port, NOTCH0_ZI, true);
    f.refused(port, 0x084, false);
    f.write(port, BLANK_WINDOW, 0xffffffffu);
    f.check.expect(f.read(port, BLANK_WINDOW) == 0xff0fu, "BLANK_WINDOW keeps bits 3:0 and 15:8");
    f.write(port, NOTCH_CFG, 0xffffffffu);
    f.check.expect(f.read(port, NOTCH_CFG) == 0x1f0fu, "NOTCH_CFG keeps bits 3:0 and 12:8");
    f.write(port, CLEAN_CTRL, 0xffffffffu);
    f.check.expect(f.read(port, CLEAN_CTRL) == 0xfu, "CLEAN_CTRL keeps bits 3:0");
    f.write(port, BLANK_CLIP, 0xffffffffu);
    f.check.expect(f.read(port, BLANK_CLIP) == 0xffu, "BLANK_CLIP keeps bits 7:0");
    f.write(port, BLANK_CLIP, 12);
    f.write(port, CLEAN_CTRL, 0);
    f.write(port, BLANK_WINDOW, 2u | 8u << 8);
    f.write(port, NOTCH_CFG, 4u | 14u << 8);
  }
  f.finish(results, "clean_registers");
}

// dme pulse pairs, a power step and a cw jammer that reaches the cap, with the 17-sample delay
void blank_pulses(Fe &f, drn::Results &results) {
  f.reset();
  std::array<drn::SignalSynth, PORTS> synth{drn::SignalSynth(31), drn::SignalSynth(32), drn::SignalSynth(33)};
  std::array<drn::SignalSynth, PORTS> jammed{drn::SignalSynth(34), drn::SignalSynth(35), drn::SignalSynth(36)};
  for (int port = 0; port < PORTS; port++) {
    drn::FeConfig c;
    c.clean_enable = true;
    c.blank_enable = true;
    c.blank_settle = 300;
    if (port == 1) {
      c.blank_pre = 15;
      c.blank_post = 20;
      c.blank_thresh = 100;
      c.notch_enable = {true, false};
    }
    // input 2's jammer saturates most samples and crosses a threshold of 6, so its runs reach the cap
    if (port == 2) {
      c.blank_cap = 64;
      c.blank_thresh = 96;
    }
    clean_setup(f, port, c);
    f.write(port, STAT_LEN, 2000);
    f.models[port].config.stat_length = 2000;
    f.models[port].restart_stats();
    synth[port].gain = 2.0;
    synth[port].pulses.push_back({20e-6, 1.5 + port, 50e3});
    synth[port].pulses.push_back({60e-6, 4.0, -300e3});
    jammed[port] = synth[port];
    jammed[port].tones.push_back({700e3, port == 2 ? 8.0 : 3.2, 0.0});
  }
  uint64_t start = f.bench.cycle + 5;
  const int count = 8000;
  for (int port = 0; port < PORTS; port++)
    f.periodic(port, start + port, count, 10, [&synth, &jammed, port](int k) {
      drn::IqCode a = synth[port].next();
      drn::IqCode b = jammed[port].next();
      return k >= 5000 && port != 0 ? b : a;
    });
  f.run_segment("blank");
  check_clean_state(f);
  for (int port = 0; port < PORTS; port++) {
    uint32_t blanked = f.read(port, STAT_BLANK);
    f.check.expect(blanked == f.models[port].last_window.blanked,
                   format("input %d STAT_BLANK %u, expected %u", port, blanked, f.models[port].last_window.blanked));
  }
  f.check.expect(f.models[2].blank_caps > 0, "no run reached the cap on input 2");
  for (int port = 0; port < PORTS; port++)
    f.check.expect(f.models[port].blanked_samples > 0, format("input %d blanked nothing", port));
  f.finish(results, "blank_pulses");
}

// a lasting power step and cw jammers with blanking on: once the estimate has followed, blanking stops
void blank_cw_jammer(Fe &f, drn::Results &results) {
  f.reset();
  std::array<drn::SignalSynth, PORTS> quiet{drn::SignalSynth(51), drn::SignalSynth(52), drn::SignalSynth(53)};
  std::array<drn::SignalSynth, PORTS> loud{drn::SignalSynth(54), drn::SignalSynth(55), drn::SignalSynth(56)};
  // input 0: 10 dB step without saturation, input 1: jammer that saturates some samples, input 2: most samples
  const double gains[PORTS] = {0.6, 2.0, 2.0};
  const double tones[PORTS] = {3.0, 3.2, 6.0};
  for (int port = 0; port < PORTS; port++) {
    drn::FeConfig c;
    c.clean_enable = true;
    c.blank_enable = true;
    c.blank_settle = 300;
    clean_setup(f, port, c);
    quiet[port].gain = gains[port];
    loud[port].gain = gains[port];
    if (port == 0) loud[port].noise = true;
    loud[port].tones.push_back({700e3, tones[port], 0.0});
  }
  const int onset = 2000;
  const int count = 22000;
  uint64_t start = f.bench.cycle + 5;
  std::array<uint64_t, PORTS> blanked_late{};
  for (int port = 0; port < PORTS; port++)
    f.periodic(port, start + port, count, 10, [&quiet, &loud, port, onset](int k) {
      drn::IqCode a = quiet[port].next();
      drn::IqCode b = loud[port].next();
      return k >= onset ? b : a;
    });

  // the first 12,000 samples let the estimate follow, the last 10,000 are counted
  f.run_segment("cw jammer");
  for (int port = 0; port < PORTS; port++) {
    const auto &flags = f.blank_flags[port];
    for (size_t k = flags.size() > 10000 ? flags.size() - 10000 : 0; k < flags.size(); k++) blanked_late[port] += flags[k];
    f.check.expect(blanked_late[port] < 100,
                   format("input %d: %llu of the last 10,000 samples blanked", port,
                          (unsigned long long)blanked_late[port]));
  }
  f.finish(results, "blank_cw_jammer");
}

// stretches of saturated codes around the BLANK_CLIP limit in noisy input, with a threshold of 16 times the estimate
// that the stretches do not cross: BLANK_CLIP 0 (saturation left out), 5, and 255 (the count stops at 255)
void blank_clip(Fe &f, drn::Results &results) {
  f.reset();
  const uint32_t clips[PORTS] = {0, 5, 255};
  const std::vector<int> stretches[PORTS] = {
      {1, 12, 40, 300}, {1, 4, 5, 6, 30, 3, 5}, {254, 255, 256, 300, 600}};
  std::array<drn::SignalSynth, PORTS> synth{drn::SignalSynth(91), drn::SignalSynth(92), drn::SignalSynth(93)};
  std::array<std::map<int, int>, PORTS> saturated;
  for (int port = 0; port < PORTS; port++) {
    drn::FeConfig c;
    c.clean_enable = true;
    c.blank_enable = true;
    c.blank_settle = 300;
    c.blank_thresh = 255;
    c.blank_clip = clips[port];
    clean_setup(f, port, c);
    f.write(port, STAT_LEN, 3000);
    f.models[port].config.stat_length = 3000;
    f.models[port].restart_stats();
    synth[port].gain = 3.0;
    // stretches 700 samples apart, so every one opens its own run
    int at = 1000;
    for (int length : stretches[port]) {
      for (int k = 0; k < length; k++) saturated[port][at + k] = k;
      at += length + 700;
    }
  }
  // a clipped tone on I with Q inside the range, so the power stays below the threshold
  auto clip_code = [](int k) { return drn::IqCode{k % 2 ? -8 : 7, k % 3 - 1}; };
  uint64_t start = f.bench.cycle + 5;
  const int count = 6000;
  for (int port = 0; port < PORTS; port++)
    f.periodic(port, start + port, count, 10, [&synth, &saturated, clip_code, port](int k) {
      drn::IqCode x = synth[port].next();
      auto found = saturated[port].find(k);
      return found == saturated[port].end() ? x : clip_code(found->second);
    });
  f.run_segment("clip");
  check_clean_state(f);
  for (int port = 0; port < PORTS; port++) {
    uint32_t blanked = f.read(port, STAT_BLANK);
    f.check.expect(blanked == f.models[port].last_window.blanked,
                   format("input %d STAT_BLANK %u, expected %u", port, blanked, f.models[port].last_window.blanked));
    f.check.expect(f.models[port].blanked_samples > 0 || clips[port] == 0,
                   format("input %d blanked nothing", port));
  }
  f.finish(results, "blank_clip");
}

// irregular master periods, a silent master and missing inputs with the blanker and both notches running
void clean_irregular(Fe &f, drn::Results &results) {
  std::mt19937 rng(16);
  f.reset();
  std::array<drn::SignalSynth, PORTS> synth{drn::SignalSynth(111), drn::SignalSynth(112), drn::SignalSynth(113)};
  for (int port = 0; port < PORTS; port++) {
    drn::FeConfig c;
    c.clean_enable = true;
    c.blank_enable = port != 1;
    c.notch_enable = {true, port != 2};
    c.blank_settle = 200;
    c.blank_thresh = 64;
    c.notch_step = 8;
    clean_setup(f, port, c);
    synth[port].gain = 2.0;
    synth[port].tones.push_back({0.8e6 * (port + 1), 2.0, 0.5});
    for (int n = 0; n < 10; n++) synth[port].pulses.push_back({(15.0 + 29.0 * n + 5.0 * port) * 1e-6, 6.0, 2e5});
  }
  uint64_t cycle = f.bench.cycle + 5;
  for (int k = 0; k < 4000; k++) {
    uint64_t period = 10 + (rng() % 4 == 0 ? rng() % 30 : 0);
    bool master_silent = k % 700 > 680;
    if (!master_silent) f.schedule[0][cycle] = synth[0].next();
    for (int port = 1; port < PORTS; port++) {
      int skew = port == 1 ? 2 : 7;
      drn::IqCode x = synth[port].next();
      if (k % 450 > 440 && port == 2) continue;
      f.schedule[port][cycle + skew] = x;
      if (rng() % 50 == 0) f.schedule[port][cycle + skew + 3 + rng() % 6] = synth[port].next();
    }
    if (rng() % 80 == 0) f.schedule[0][cycle + 4] = synth[0].next();
    cycle += period;
  }
  f.run_segment("clean irregular");
  check_clean_state(f);
  f.check_counters();
  for (int port = 0; port < PORTS; port++)
    f.check.expect(f.models[port].blanked_samples > 0 || port == 1, format("input %d blanked nothing", port));
  f.finish(results, "clean_irregular");
}

// two tones through the adaptive notches, zeros read back
void notch_tones(Fe &f, drn::Results &results) {
  f.reset();
  std::array<drn::SignalSynth, PORTS> synth{drn::SignalSynth(41), drn::SignalSynth(42), drn::SignalSynth(43)};
  for (int port = 0; port < PORTS; port++) {
    drn::FeConfig c;
    c.clean_enable = true;
    c.notch_enable = {port != 1, true};
    if (port == 2) {
      c.blank_enable = true;
      c.blank_settle = 100;
      c.notch_step = 8;
      c.notch_pole = 6;
    }
    clean_setup(f, port, c);
    synth[port].gain = 1.5;
    synth[port].tones.push_back({1.2e6, 2.5, 0.1});
    synth[port].tones.push_back({-4.0e6, 1.5, 0.7});
  }
  uint64_t start = f.bench.cycle + 5;
  for (int port = 0; port < PORTS; port++)
    f.periodic(port, start + 2 * port, 8000, 10, [&synth, port](int) { return synth[port].next(); });
  f.run_segment("notch");
  check_clean_state(f);
  const drn::Notch &fast = f.models[2].notches[0];
  f.check.expect(fast.w_i != 0 || fast.w_q != 0, "notch zero never moved");
  f.finish(results, "notch_tones");
}

// CLEAN_CTRL written while samples flow: the cleaned path switched on and off at chosen cycles against the ticks,
// every output against the model. BLANK_EN and NOTCH_EN change only in writes that set CLEAN_EN or leave it at 0.
// Without notches only the cleaned path and the blanker are switched.
void clean_switching(Fe &f, drn::Results &results, bool notches, const char *name) {
  f.reset();
  const uint32_t mask = notches ? 0xf : DRN_FE_CLEAN_EN | DRN_FE_BLANK_EN;
  const uint32_t presets[PORTS] = {0xe & mask, 0x2, 0x0};
  std::array<drn::SignalSynth, PORTS> synth{drn::SignalSynth(81), drn::SignalSynth(82), drn::SignalSynth(83)};
  for (int port = 0; port < PORTS; port++) {
    drn::FeConfig c;
    c.blank_settle = 200;
    c.notch_step = 10;
    c.blank_enable = presets[port] & DRN_FE_BLANK_EN;
    c.notch_enable = {bool(presets[port] & DRN_FE_NOTCH_EN(0)), bool(presets[port] & DRN_FE_NOTCH_EN(1))};
    clean_setup(f, port, c);
    synth[port].gain = 1.5;
    synth[port].tones.push_back({0.9e6 * (port + 1), 1.5, 0.2});
    for (int n = 0; n < 12; n++) synth[port].pulses.push_back({(40.0 + 43.0 * n + 7.0 * port) * 1e-6, 8.0, 2e5});
  }
  uint64_t start = f.bench.cycle + 6;
  const int count = 5000;
  for (int port = 0; port < PORTS; port++)
    f.periodic(port, start + port, count, 10, [&synth, port](int) { return synth[port].next(); });
  auto tick_cycle = [start](int k) { return start + 10 * uint64_t(k) + SAMPLE_DELAY + 1; };

  struct Switch {
    int port;
    int tick;
    int offset;
    uint32_t value;
  };
  // CLEAN_EN, BLANK_EN and the two NOTCH_EN bits in bits 0 to 3, each write answered 3 to 7 cycles after a tick so
  // that it is taken with the next sample
  const Switch switches[] = {
      {0, 300, 5, 0xf},  {1, 300, 7, 0x3},  {2, 350, 6, 0xd}, {1, 900, 3, 0x2},  {0, 1200, 5, 0xe},
      {2, 1400, 4, 0xc}, {1, 1700, 4, 0xa}, {0, 2100, 6, 0xf}, {2, 2500, 5, 0x4}, {1, 2900, 6, 0xb},
      {0, 3300, 3, 0xe}, {2, 3600, 7, 0x5}, {1, 4000, 5, 0xa}, {0, 4200, 7, 0xf},
  };
  for (const auto &change : switches) {
    uint64_t w = tick_cycle(change.tick) + change.offset;
    f.bench.step(w - 1 - f.bench.cycle);
    uint32_t value = change.value & mask;
    f.write(change.port, CLEAN_CTRL, value);
    f.changes[change.port].insert({w + 3, [value](drn::FeModel &m) {
                                     m.config.clean_enable = value & 1;
                                     m.config.blank_enable = (value >> 1) & 1;
                                     m.config.notch_enable = {bool((value >> 2) & 1), bool((value >> 3) & 1)};
                                   }});
  }
  f.run_segment(name);
  check_clean_state(f);
  f.finish(results, name);
}

// BLANK_EN and the NOTCH_EN bits switched while CLEAN_EN stays 1, and CLEAN_EN itself, by writes answered at every
// offset from 0 to 9 cycles after a tick, with clipped pulses and a tone: every output and the state registers
// against the model
void clean_field_switching(Fe &f, drn::Results &results) {
  std::mt19937 rng(18);
  f.reset();
  std::array<drn::SignalSynth, PORTS> synth{drn::SignalSynth(121), drn::SignalSynth(122), drn::SignalSynth(123)};
  for (int port = 0; port < PORTS; port++) {
    drn::FeConfig c;
    c.clean_enable = true;
    c.blank_enable = true;
    c.notch_enable = {true, port == 1};
    c.blank_settle = 150;
    c.notch_step = 9;
    clean_setup(f, port, c);
    f.write(port, STAT_LEN, 1000);
    f.models[port].config.stat_length = 1000;
    f.models[port].restart_stats();
    synth[port].gain = 2.0;
    synth[port].tones.push_back({-1.3e6 * (port + 1), 1.8, 0.4});
    for (int n = 0; n < 14; n++) synth[port].pulses.push_back({(30.0 + 31.0 * n + 3.0 * port) * 1e-6, 12.0, 1e5});
  }
  uint64_t start = f.bench.cycle + 6;
  const int count = 5000;
  for (int port = 0; port < PORTS; port++)
    f.periodic(port, start + port, count, 10, [&synth, port](int) { return synth[port].next(); });
  auto tick_cycle = [start](int k) { return start + 10 * uint64_t(k) + SAMPLE_DELAY + 1; };

  for (int n = 0; n < 40; n++) {
    int port = n % PORTS;
    int offset = n % 10;
    uint64_t w = tick_cycle(200 + 110 * n) + offset;
    // CLEAN_EN stays set in three writes of four
    uint32_t value = (rng() % 4 ? DRN_FE_CLEAN_EN : 0) | (rng() % 16) << 1;
    value &= 0xf;
    f.bench.step(w - 1 - f.bench.cycle);
    f.write(port, CLEAN_CTRL, value);
    f.check.expect(f.bench.cycle - 1 == w, format("CLEAN_CTRL write %d answered at %llu, wanted %llu", n,
                                                   (unsigned long long)(f.bench.cycle - 1), (unsigned long long)w));
    f.changes[port].insert({w + 3, [value](drn::FeModel &m) {
                              m.config.clean_enable = value & DRN_FE_CLEAN_EN;
                              m.config.blank_enable = value & DRN_FE_BLANK_EN;
                              m.config.notch_enable = {bool(value & DRN_FE_NOTCH_EN(0)), bool(value & DRN_FE_NOTCH_EN(1))};
                            }});
  }
  f.run_segment("field switching");
  check_clean_state(f);
  for (int port = 0; port < PORTS; port++) {
    uint32_t blanked = f.read(port, STAT_BLANK);
    f.check.expect(blanked == f.models[port].last_window.blanked,
                   format("input %d STAT_BLANK %u, expected %u", port, blanked, f.models[port].last_window.blanked));
  }
  f.finish(results, "clean_field_switching");
}

enum class ToneCase { full_scale, stepping, gone, fast };

// the largest adaptation step (STEP 0), or STEP 10, 7 and 4 for a steady tone, on both notches at three pole
// settings: every output against the model, the pole radius rho |w| from the zero registers at most rho, and no
// 2,000-sample chunk with more output power than twice the input power
void notch_bounded(Fe &f, drn::Results &results, ToneCase tone, const char *name) {
  f.reset();
  const int poles[PORTS] = {2, 4, 8};
  std::array<drn::SignalSynth, PORTS> synth{drn::SignalSynth(61), drn::SignalSynth(62), drn::SignalSynth(63)};
  for (int port = 0; port < PORTS; port++) {
    drn::FeConfig c;
    c.clean_enable = true;
    c.notch_enable = {true, true};
    c.notch_pole = poles[port];
    c.notch_step = tone == ToneCase::fast ? 10 - 3 * port : 0;
    clean_setup(f, port, c);
    synth[port].gain = tone == ToneCase::full_scale ? 1.0 : tone == ToneCase::fast ? 1.5 : 2.0;
    synth[port].tones.push_back({1.5e6, tone == ToneCase::full_scale ? 7.5 : 2.0, 0.0});
  }

  const int chunk = 2000;
  const int chunks = 10;
  // pole radius over rho, which the chapter bounds by 1
  double worst_radius = 0.0;
  double worst_gain = 0.0;
  for (int n = 0; n < chunks; n++) {
    uint64_t start = f.bench.cycle + 5;
    for (int port = 0; port < PORTS; port++) {
      auto &source = synth[port];
      if (tone == ToneCase::stepping && n % 2 == 0) source.tones[0].frequency_hz = n % 4 ? -2.3e6 : 1.5e6 + 0.4e6 * n;
      if (tone == ToneCase::gone && n == chunks / 2) source.tones.clear();
      f.periodic(port, start + port, chunk, 10, [&source](int) { return source.next(); });
    }
    f.run_segment(format("%s chunk %d", name, n));
    for (int port = 0; port < PORTS; port++) {
      for (int k = 0; k < 2; k++) {
        double zi = int32_t(f.read(port, uint16_t(NOTCH0_ZI + 8 * k))) / 65536.0;
        double zq = int32_t(f.read(port, uint16_t(NOTCH0_ZI + 8 * k + 4))) / 65536.0;
        worst_radius = std::max(worst_radius, std::hypot(zi, zq));
      }
      if (n > 0) worst_gain = std::max(worst_gain, f.seen_power[port] / std::max(f.input_power[port], 1.0));
    }
  }
  check_clean_state(f);
  f.check.expect(worst_radius <= 1.0, format("pole radius %.3f times rho", worst_radius));
  f.check.expect(worst_gain <= 2.0, format("output power %.2f times the input power", worst_gain));
  f.finish(results, name);
}

// dme pairs at random (poisson) spacing and 5 % duty, strong enough to clip: every pulse blanked within 1 us of
// its peak, counts against the model
void blank_dme_poisson(Fe &f, drn::Results &results) {
  f.reset();
  // input 2 sits at a gain where noise alone saturates about one sample in ten, and the clipped pulses reach only
  // about 6 times the mean power, so its threshold is 5 times the estimate
  const double gains[PORTS] = {1.0, 1.5, 3.0};
  const double amplitudes[PORTS] = {30.0, 12.0, 30.0};
  const uint32_t thresholds[PORTS] = {192, 192, 80};
  const int count = 200000;
  const double duration = count / drn::SignalSynth::SAMPLE_RATE;
  std::array<drn::SignalSynth, PORTS> synth{drn::SignalSynth(71), drn::SignalSynth(72), drn::SignalSynth(73)};
  std::mt19937 rng(74);
  // a pair is about 7 us above half amplitude, so 5 % duty is a mean rate of 7,143 pairs per second
  std::exponential_distribution<double> spacing(0.05 / 7e-6);
  std::vector<drn::PulsePair> pairs;
  for (double t = 20e-6; t < duration; t += 24e-6 + spacing(rng))
    pairs.push_back({t, 1.0, double(int(rng() % 2001) - 1000) * 1e3});
  for (int port = 0; port < PORTS; port++) {
    drn::FeConfig c;
    c.clean_enable = true;
    c.blank_enable = true;
    c.blank_settle = 300;
    c.blank_thresh = thresholds[port];
    clean_setup(f, port, c);
    f.write(port, STAT_LEN, 50000);
    f.models[port].config.stat_length = 50000;
    f.models[port].restart_stats();
    synth[port].gain = gains[port];
    synth[port].pulses = pairs;
    for (auto &pair : synth[port].pulses) pair.amplitude = amplitudes[port];
  }
  uint64_t start = f.bench.cycle + 5;
  for (int port = 0; port < PORTS; port++)
    f.periodic(port, start + port, count, 10, [&synth, port](int) { return synth[port].next(); });
  f.run_segment("dme poisson");
  check_clean_state(f);

  int close = 0;
  for (size_t n = 1; n < pairs.size(); n++)
    if (pairs[n].time_s - pairs[n - 1].time_s < 50e-6) close++;
  f.check.expect(close > 0, "no two pairs within 50 us");
  for (int port = 0; port < PORTS; port++) {
    uint32_t blanked = f.read(port, STAT_BLANK);
    f.check.expect(blanked == f.models[port].last_window.blanked,
                   format("input %d STAT_BLANK %u, expected %u", port, blanked, f.models[port].last_window.blanked));
    const auto &flags = f.blank_flags[port];
    int missed = 0;
    int peaks = 0;
    for (const auto &pair : pairs)
      for (double peak : {pair.time_s, pair.time_s + pair.spacing_s}) {
        size_t output = size_t(std::lround(peak * drn::SignalSynth::SAMPLE_RATE)) + 17;
        if (output + 61 >= flags.size()) continue;
        peaks++;
        bool blanked_near = false;
        for (size_t k = output - 61; k <= output + 61; k++) blanked_near = blanked_near || flags[k];
        if (!blanked_near) missed++;
      }
    size_t total = 0;
    for (uint8_t flag : flags) total += flag;
    f.check.expect(missed == 0, format("input %d: %d of %d pulses without a blanked sample near the peak", port, missed, peaks));
    f.check.expect(total < flags.size() * 3 / 20,
                   format("input %d: %zu of %zu samples blanked", port, total, flags.size()));
  }
  f.finish(results, "blank_dme_poisson");
}

// sample and snap_sample hold between their valid pulses, also across capture starts, with or without the
// blanker and notches
void outputs_held(Fe &f, drn::Results &results, bool clean, const char *name) {
  std::mt19937 rng(12);
  f.reset();
  for (int port = 0; clean && port < PORTS; port++) {
    drn::FeConfig c;
    c.clean_enable = true;
    c.blank_enable = port != 1;
    c.notch_enable = {port != 2, true};
    c.blank_settle = 100;
    c.blank_thresh = 48;
    clean_setup(f, port, c);
  }
  f.check_hold = true;
  uint64_t start = f.bench.cycle + 5;
  for (int port = 0; port < PORTS; port++) f.periodic(port, start + port, 3000, 10, random_codes(rng));
  for (int c = 0; c < 12; c++)
    f.captures[start + 10 * uint64_t(200 + 230 * c) + SAMPLE_DELAY + 1] = {c % 3, uint32_t(rng())};
  f.run_segment(name);
  f.check_hold = false;
  f.finish(results, name);
}

// reset while samples flow, registers in the first cycle after release, then a clean restart
void reset_mid_traffic(Fe &f, drn::Results &results) {
  std::mt19937 rng(9);
  f.reset();
  for (int port = 0; port < PORTS; port++) f.write(port, CTRL, 0x0341);
  uint64_t start = f.bench.cycle + 5;
  for (int port = 0; port < PORTS; port++) f.periodic(port, start + port, 500, 10, random_codes(rng));
  f.schedule[1][start + 2000] = IqCode{1, 1};
  f.bench.step(2503);
  f.bench.assert_reset();
  f.idle();
  for (auto &port : f.schedule) port.clear();
  f.bench.step(3);
  f.bench.top.rst_n = 1;
  f.clear_observed();
  for (int port = 0; port < PORTS; port++) {
    f.check.expect(f.read(port, ID) == DRN_ID_VALUE(DRN_REGION_FE0 + port), format("input %d ID right after reset", port));
    f.check.expect(f.read(port, CTRL) == 0xA1, "CTRL not reset");
    f.check.expect(f.read(port, DC_I) == 0 && f.read(port, EARLY) == 0 && f.read(port, STAT_SEQ) == 0,
                   "state kept over reset");
  }
  for (auto &model : f.models) model = drn::FeModel();
  f.any_accepted = {};
  f.totals = {};
  start = f.bench.cycle + 4;
  for (int port = 0; port < PORTS; port++) f.periodic(port, start + 3 * port, 600, 10, random_codes(rng));
  f.run_segment("after reset");
  f.check_counters();
  f.check_estimates();
  f.finish(results, "reset_mid_traffic");
}

// reset clears the outputs: nothing is presented and sample, snap_sample and the event pulses stay 0 until the
// first sample after reset
void expect_quiet(Fe &f, uint64_t cycles, const std::string &label) {
  auto &top = f.bench.top;
  for (uint64_t n = 0; n < cycles; n++) {
    f.bench.step();
    top.eval();
    bool quiet = top.sample_valid == 0 && top.snap_valid == 0 && top.sample == 0 && top.snap_sample == 0 &&
                 top.strobe == 0 && top.evt_sat == 0 && top.evt_blank_cap == 0;
    if (!f.check.expect(quiet, format("%s: outputs not cleared %llu cycles after reset (sample %03llx snap %03x)",
                                      label.c_str(), (unsigned long long)n, (unsigned long long)top.sample,
                                      unsigned(top.snap_sample))))
      break;
  }
}

// reset in mid-traffic with the blanker and both notches running, at three phases of the sample period, the
// cleaned path switched on again by the first access after reset, then every output against a fresh model
void reset_clean_traffic(Fe &f, drn::Results &results) {
  for (int phase = 0; phase < 3; phase++) {
    f.reset();
    std::array<drn::SignalSynth, PORTS> synth{drn::SignalSynth(101 + phase), drn::SignalSynth(104 + phase),
                                              drn::SignalSynth(107 + phase)};
    drn::FeConfig c;
    c.clean_enable = true;
    c.blank_enable = true;
    c.notch_enable = {true, true};
    c.blank_settle = 100;
    c.blank_thresh = 64;
    c.notch_step = 8;
    for (int port = 0; port < PORTS; port++) {
      clean_setup(f, port, c);
      synth[port].gain = 2.0;
      synth[port].tones.push_back({1.1e6 * (port + 1), 2.0, 0.3});
      for (int n = 0; n < 6; n++) synth[port].pulses.push_back({(20.0 + 35.0 * n) * 1e-6, 6.0, 1e5});
    }
    uint64_t start = f.bench.cycle + 5;
    for (int port = 0; port < PORTS; port++)
      f.periodic(port, start + port, 2000, 10, [&synth, port](int) { return synth[port].next(); });
    f.run_segment(format("phase %d before reset", phase));
    check_clean_state(f);

    // strobes still running when reset is asserted, 3 + 3 phase cycles after one of them
    uint64_t running = f.bench.cycle + 5;
    for (int port = 0; port < PORTS; port++)
      f.periodic(port, running + port, 40, 10, [&synth, port](int) { return synth[port].next(); });
    f.bench.step(running + 200 + 3 + 3 * phase - f.bench.cycle);
    f.bench.assert_reset();
    f.idle();
    for (auto &port : f.schedule) port.clear();
    f.bench.step(3);
    f.bench.top.rst_n = 1;
    f.clear_observed();
    for (auto &model : f.models) model = drn::FeModel();
    f.any_accepted = {};
    f.totals = {};
    f.sat_pulses = {};
    f.blank_pulses = {};
    drn::FeConfig defaults;
    for (int port = 0; port < PORTS; port++) {
      f.write(port, CLEAN_CTRL, DRN_FE_CLEAN_EN | DRN_FE_BLANK_EN | DRN_FE_NOTCH_EN(0) | DRN_FE_NOTCH_EN(1));
      drn::FeConfig &m = f.models[port].config;
      m.clean_enable = true;
      m.blank_enable = true;
      m.notch_enable = {true, true};
    }
    f.check.expect(f.read(0, BLANK_SETTLE) == defaults.blank_settle && f.read(1, NOTCH_CFG) == 0x0e04u,
                   "blanker or notch settings kept over reset");
    expect_quiet(f, 40, format("phase %d", phase));
    f.clear_observed();

    start = f.bench.cycle + 5;
    for (int port = 0; port < PORTS; port++)
      f.periodic(port, start + port, 6000, 10, [&synth, port](int) { return synth[port].next(); });
    f.run_segment(format("phase %d after reset", phase));
    check_clean_state(f);
    f.check_counters();
    f.check_estimates();
  }
  f.finish(results, "reset_clean_traffic");
}

// the synthesizer itself: carrier power against the noise, data signs, code doppler, pulses and clamping
void signal_synth(Fe &f, drn::Results &results) {
  auto codes = drn::load_codes("dv/tests/cases/codes.txt");
  const double cn0 = 45.0;
  const int per_ms = 61380;
  drn::Satellite sat;
  sat.code = codes[2];
  sat.cn0_dbhz = cn0;
  sat.doppler_hz = 1500.0;
  sat.code_phase_chips = 1234.25;
  sat.symbols = {0, 1, 1, 0, 1, 0, 0, 0, 1, 1};
  drn::SignalSynth synth(21);
  synth.satellites.push_back(sat);
  std::vector<uint8_t> chips = drn::code_chips(sat.code);

  // one 1 ms prompt per symbol, replica from the synthesizer's own phase laws
  double sum_power = 0.0;
  int sign_errors = 0;
  for (int ms = 0; ms < 10; ms++) {
    double acc_i = 0.0;
    double acc_q = 0.0;
    for (int n = 0; n < per_ms; n++) {
      synth.next();
      double t = double(synth.index - 1) / drn::SignalSynth::SAMPLE_RATE;
      double phase = drn::SignalSynth::code_phase(sat, t);
      long chip = long(std::fmod(phase, double(sat.code.length)));
      double replica = chips[size_t(chip)] ? -1.0 : 1.0;
      double angle = 6.283185307179586 * drn::SignalSynth::carrier_cycles(sat, t);
      acc_i += replica * (synth.last_i * std::cos(angle) + synth.last_q * std::sin(angle));
      acc_q += replica * (synth.last_q * std::cos(angle) - synth.last_i * std::sin(angle));
    }
    int sign = acc_i < 0 ? 1 : 0;
    if (sign != sat.symbols[size_t(ms)]) sign_errors++;
    sum_power += (acc_i * acc_i + acc_q * acc_q) / (double(per_ms) * per_ms);
  }
  // the prompt power per ms is A^2 plus 2 / N of noise
  double carrier = sum_power / 10.0 - 2.0 / per_ms;
  double measured = 10.0 * std::log10(carrier * drn::SignalSynth::SAMPLE_RATE / 2.0);
  f.check.expect(std::fabs(measured - cn0) < 1.0, format("C/N0 %.2f dB-Hz from the prompts, set %.1f", measured, cn0));
  f.check.expect(sign_errors == 0, format("%d data symbols with the wrong sign", sign_errors));

  // code doppler: 1.5 kHz at 1,207.14 MHz moves the code by 12.7 chips per second
  double drift = drn::SignalSynth::code_phase(sat, 1.0) - sat.code_phase_chips - drn::SignalSynth::CHIP_RATE;
  f.check.expect(std::fabs(drift - 1500.0 * 10.23e6 / 1207.14e6) < 1e-6, format("code doppler %.4f chips", drift));

  // a strong pulse pair clamps to the 4-bit range, and its peaks are 12 us apart
  drn::SignalSynth pulsed(22);
  pulsed.noise = false;
  pulsed.pulses.push_back({10e-6, 20.0, 0.0});
  int low = 0;
  int high = 0;
  for (int n = 0; n < 3000; n++) {
    drn::IqCode x = pulsed.next();
    if (x.i == 7) high++;
    if (x.i < -8 || x.i > 7 || x.q < -8 || x.q > 7) low++;
  }
  double peak_gap = 0.0;
  {
    drn::PulsePair pair{10e-6, 1.0, 0.0};
    double best = 0.0;
    for (double t = 18e-6; t < 26e-6; t += 1e-8) {
      double e = drn::SignalSynth::pulse_envelope(pair, t);
      if (e > best) {
        best = e;
        peak_gap = t - 10e-6;
      }
    }
  }
  f.check.expect(low == 0 && high > 100, format("pulse codes out of range %d, saturated %d", low, high));
  f.check.expect(std::fabs(peak_gap - 12e-6) < 0.1e-6, format("pulse spacing %.2f us", peak_gap * 1e6));
  f.finish(results, "signal_synth");
}

// a write of BLANK_CAPS in the cycle of a cap event leaves 1. The chapter does not tie the count to a cycle of
// evt_blank_cap, so the same run is repeated with a read or a write of the counter in each cycle around the first
// pulse: a write seen in a cycle must leave the model's total less what a read seen in that cycle returned
void blank_caps_write_same_cycle(Fe &f, drn::Results &results) {
  constexpr int PORT = 2;
  // cycles are counted from the first strobe, so every repetition sees the pulse at the same distance
  uint64_t start = 0;
  auto run = [&f, &start](int access, uint64_t at) {
    f.reset();
    drn::SignalSynth synth(36);
    drn::FeConfig c;
    c.clean_enable = true;
    c.blank_enable = true;
    c.blank_settle = 300;
    c.blank_cap = 64;
    c.blank_thresh = 96;
    for (int port = 0; port < PORTS; port++) clean_setup(f, port, c);
    synth.gain = 2.0;
    synth.tones.push_back({700e3, 8.0, 0.0});
    start = f.bench.cycle + 5;
    f.periodic(0, start, 3000, 10, [](int) { return IqCode{0, 0}; });
    f.periodic(1, start, 3000, 10, [](int) { return IqCode{0, 0}; });
    f.periodic(PORT, start, 3000, 10, [&synth](int) { return synth.next(); });
    uint32_t seen = 0;
    if (access) {
      f.bench.step(start + at - f.bench.cycle);
      if (access == 1) seen = f.read(PORT, BLANK_CAPS);
      else f.write(PORT, BLANK_CAPS, 0x7777);
    }
    f.run_segment("blank caps");
    return seen;
  };

  run(0, 0);
  uint32_t total = f.models[PORT].blank_caps;
  f.check.expect(f.blank_pulse_cycles[PORT].size() == total && total > 0,
                 format("%zu evt_blank_cap pulses, %u caps in the model", f.blank_pulse_cycles[PORT].size(), total));
  uint64_t pulse = total ? f.blank_pulse_cycles[PORT][0] - start : 0;
  bool before = false;
  bool after = false;
  for (int offset = -3; offset <= 1 && pulse; offset++) {
    uint64_t at = uint64_t(int64_t(pulse) + offset);
    uint32_t counted = run(1, at);
    f.check.expect(f.read(PORT, BLANK_CAPS) == total, "BLANK_CAPS after a read differs from the model");
    run(2, at);
    uint32_t left = f.read(PORT, BLANK_CAPS);
    f.check.expect(left + counted == total, format("BLANK_CAPS written at cycle %+d of the first pulse reads %u, "
                                                   "expected %u", offset, left, total - counted));
    before = before || counted == 0;
    after = after || counted == 1;
  }
  f.check.expect(before && after, "the counting edge lies outside the window");
  f.finish(results, "blank_caps_write_same_cycle");
}

// notch settings at the ends of their fields, each on both notches of one input: POLE 0 (no feedback) with STEP
// 31, POLE 15 with STEP 0 and a tone near full scale that saturates f, and POLE 15 with STEP 31 behind the blanker
// with clipped pulses. Every output and the zero registers against the model, over a tone that changes frequency
void notch_corners(Fe &f, drn::Results &results) {
  f.reset();
  struct Corner {
    int pole;
    int step;
    double amplitude;
  };
  const Corner corners[PORTS] = {{0, 31, 7.5}, {15, 0, 7.5}, {15, 31, 3.0}};
  std::array<drn::SignalSynth, PORTS> synth{drn::SignalSynth(141), drn::SignalSynth(142), drn::SignalSynth(143)};
  for (int port = 0; port < PORTS; port++) {
    drn::FeConfig c;
    c.clean_enable = true;
    c.notch_enable = {true, true};
    c.notch_pole = corners[port].pole;
    c.notch_step = corners[port].step;
    if (port == 2) {
      c.blank_enable = true;
      c.blank_settle = 100;
    }
    clean_setup(f, port, c);
    synth[port].gain = 1.0;
    synth[port].tones.push_back({2.1e6, corners[port].amplitude, 0.3});
    if (port == 2)
      for (int n = 0; n < 16; n++) synth[port].pulses.push_back({(30.0 + 47.0 * n) * 1e-6, 10.0, 2e5});
  }
  for (int chunk = 0; chunk < 4; chunk++) {
    uint64_t start = f.bench.cycle + 5;
    for (int port = 0; port < PORTS; port++) {
      auto &source = synth[port];
      if (chunk == 2) source.tones[0].frequency_hz = -0.7e6;
      f.periodic(port, start + port, 2500, 10, [&source](int) { return source.next(); });
    }
    f.run_segment(format("notch corners chunk %d", chunk));
  }
  check_clean_state(f);
  bool moved = false;
  for (int port = 0; port < PORTS; port++)
    for (const auto &notch : f.models[port].notches) moved = moved || notch.w_i != 0 || notch.w_q != 0;
  f.check.expect(moved, "no notch zero moved");
  f.finish(results, "notch_corners");
}

// steps until the access that starts next is answered in cycle w
void answer_at(Fe &f, uint64_t w) {
  if (w < f.bench.cycle + 1) throw std::runtime_error("answer cycle already passed");
  f.bench.step(w - 1 - f.bench.cycle);
}

// EARLY and STALE written around the cycle their strobe is handled, one cycle after the port saw it. A write
// answered in that cycle or before leaves 1, and one answered two cycles after it leaves 0. A write answered one cycle
// after it is seen in that cycle, and the page does not say which of the two cycles meets the event, so it may leave
// either. UNDERRUN has no cycle in the chapter, so a read shows whether the event has counted yet, and a write seen in
// the same cycle must leave 1 exactly when that read did not show it
void counter_write_alignment(Fe &f, drn::Results &results) {
  enum Kind { EARLY_STROBE, STALE_STROBE, UNDERRUN_TICK };
  struct Event {
    int port;
    uint16_t offset;
    uint64_t cycle;
  };
  // one event of each kind from a start cycle, with the cycle in which it counts for EARLY and STALE
  auto plan = [&f](Kind kind, uint64_t start) {
    if (kind == EARLY_STROBE) {
      f.periodic(0, start, 60, 10, [](int k) { return IqCode{k % 5 - 2, 1}; });
      f.schedule[0][start + 300 + 4] = IqCode{3, 3};
      return Event{0, EARLY, start + 304 + 1};
    }
    if (kind == STALE_STROBE) {
      f.periodic(0, start, 40, 20, [](int k) { return IqCode{k % 5 - 2, 1}; });
      f.schedule[1][start + 400 + 12] = IqCode{-3, 2};
      return Event{1, STALE, start + 412 + 1};
    }
    f.periodic(0, start, 60, 10, [](int k) { return IqCode{k % 5 - 2, 1}; });
    f.periodic(2, start + 3, 60, 10, [](int k) { return IqCode{k % 3, -1}; });
    f.schedule[2].erase(start + 3 + 300);
    return Event{2, UNDERRUN, start + 300 + SAMPLE_DELAY + 1};
  };
  // 0 runs the plan alone, 1 reads the counter and 2 writes it, the access answered k cycles from the event
  auto run = [&f, &plan](Kind kind, int access, int k, uint32_t &seen) {
    f.reset();
    Event event = plan(kind, f.bench.cycle + 5);
    seen = 0;
    if (access) {
      answer_at(f, uint64_t(int64_t(event.cycle) + k));
      if (access == 1) {
        seen = f.read(event.port, event.offset);
      } else {
        f.write(event.port, event.offset, 0);
      }
    }
    f.run_segment("counter write");
    return f.read(event.port, event.offset);
  };

  uint32_t seen = 0;
  for (Kind kind : {EARLY_STROBE, STALE_STROBE}) {
    const char *name = kind == EARLY_STROBE ? "EARLY" : "STALE";
    uint32_t total = run(kind, 0, 0, seen);
    f.check.expect(total == 1, format("%s %u after one event", name, total));
    for (int k = -1; k <= 2; k++) {
      uint32_t left = run(kind, 2, k, seen);
      bool open = k == 1 && left <= 1;
      uint32_t expect = k <= 0 ? 1 : 0;
      f.check.expect(open || left == expect,
                     format("%s written %+d cycles from the event reads %u, expected %u", name, k, left, expect));
    }
  }

  bool before = false;
  bool after = false;
  for (int k = -10; k <= 4; k++) {
    uint32_t counted = 0;
    run(UNDERRUN_TICK, 1, k, counted);
    uint32_t left = run(UNDERRUN_TICK, 2, k, seen);
    f.check.expect(left + counted == 1, format("UNDERRUN written %+d cycles from the tick reads %u after a read saw %u",
                                               k, left, counted));
    before = before || counted == 0;
    after = after || counted == 1;
  }
  f.check.expect(before && after, "the UNDERRUN counting edge lies outside the window");
  f.finish(results, "counter_write_alignment");
}

// statistics registers read back to back across window ends of 8 samples: every read returns the last window
// complete at its own time, so within one pass from STAT_SEQ to STAT_SEQ the values change at most once, from the
// window the first STAT_SEQ names to the one the last names
void stat_read_window_end(Fe &f, drn::Results &results) {
  constexpr uint32_t LENGTH = 8;
  constexpr int COUNT = 400;
  f.reset();
  f.write(0, STAT_LEN, LENGTH);
  f.models[0].config.stat_length = LENGTH;
  f.models[0].restart_stats();
  std::mt19937 rng(23);
  std::vector<IqCode> codes(COUNT);
  for (auto &code : codes) code = IqCode{int(rng() % 16) - 8, int(rng() % 16) - 8};
  uint64_t start = f.bench.cycle + 5;
  f.periodic(0, start, COUNT, 10, [&codes](int k) { return codes[size_t(k)]; });

  // register offset to its value for window w (1 is the first), from the chapter's sums over the codes
  auto window = [&codes](uint32_t w, uint16_t offset) -> uint32_t {
    if (w == 0) return 0;
    uint32_t total = 0;
    for (uint32_t n = (w - 1) * LENGTH; n < w * LENGTH; n++) {
      int i = codes[n].i;
      int q = codes[n].q;
      if (offset == STAT_MAG) total += uint32_t(std::abs(i) + std::abs(q));
      if (offset == STAT_POW) total += uint32_t(i * i + q * q);
      if (offset == STAT_SAT) total += i == -8 || i == 7 || q == -8 || q == 7;
      if (offset >= HIST_I && offset < HIST_I + 64) total += (i & 15) == (offset - HIST_I) / 4;
      if (offset >= HIST_Q && offset < HIST_Q + 64) total += (q & 15) == (offset - HIST_Q) / 4;
    }
    return total;
  };

  uint64_t end = start + 10 * (COUNT - 1) + 40;
  int passes = 0;
  int split = 0;
  while (f.bench.cycle < end) {
    std::vector<uint16_t> offsets{STAT_MAG, STAT_POW, STAT_SAT, STAT_BLANK, uint16_t(HIST_I + 4 * (passes % 16)),
                                  uint16_t(HIST_Q + 4 * ((passes + 5) % 16))};
    uint32_t first = f.read(0, STAT_SEQ);
    std::vector<uint32_t> values;
    for (uint16_t offset : offsets) values.push_back(f.read(0, offset));
    uint32_t last = f.read(0, STAT_SEQ);
    f.check.expect(last == first || last == first + 1, format("STAT_SEQ %u then %u in one pass", first, last));
    bool changed = false;
    bool old_seen = false;
    for (size_t r = 0; r < offsets.size(); r++) {
      uint32_t old_value = window(first, offsets[r]);
      uint32_t new_value = window(last, offsets[r]);
      bool is_old = values[r] == old_value && !changed;
      bool is_new = values[r] == new_value;
      f.check.expect(is_old || is_new, format("pass %d: offset 0x%03x reads %u between windows %u (%u) and %u (%u)",
                                              passes, offsets[r], values[r], first, old_value, last, new_value));
      if (old_value == new_value) continue;
      if (is_old) old_seen = true;
      if (!is_old && is_new) changed = true;
    }
    if (old_seen && changed) split++;
    passes++;
    f.bench.step(uint64_t(passes % 5));
  }
  f.check.expect(split > 0, "no window ended between the reads of one pass");
  f.run_segment("statistics reads");
  f.check.expect(f.read(0, STAT_SEQ) == COUNT / LENGTH && f.models[0].stat_seq == COUNT / LENGTH,
                 "STAT_SEQ after the last window");
  f.finish(results, "stat_read_window_end");
}

// blanker and notch settings written while they run, each at a sample where the old and the new setting give the
// same result, so the chapter's one sample period of uncertainty cannot show. Input 0 lowers BLANK_THRESH between
// quiet samples, so later pulses of 8 times the mean power are blanked and earlier ones are not. Input 1 changes the
// notch STEP in the middle of a long blank window, where the notch takes no step. Models switched three samples
// either side of the write must agree, and the design must match them
void clean_setting_live(Fe &f, drn::Results &results) {
  constexpr int COUNT = 3000;
  constexpr int PULSE = 1500;
  f.reset();
  drn::FeConfig quiet;
  quiet.clean_enable = true;
  quiet.blank_enable = true;
  quiet.blank_settle = 200;
  quiet.blank_thresh = 255;
  clean_setup(f, 0, quiet);
  drn::FeConfig tone = quiet;
  tone.blank_thresh = 192;
  tone.blank_post = 60;
  tone.notch_enable = {true, false};
  clean_setup(f, 1, tone);

  std::mt19937 rng(29);
  std::array<std::vector<IqCode>, 2> codes;
  for (int n = 0; n < COUNT; n++) {
    int a = int(rng() % 5) - 2;
    int b = int(rng() % 5) - 2;
    bool pulse = n % 300 == 200 && n >= 800;
    codes[0].push_back(pulse ? IqCode{4, 4} : IqCode{a, b});
    double phase = 2 * M_PI * 0.0371 * n;
    int i = std::clamp(int(std::lround(3.0 * std::cos(phase))) + int(rng() % 3) - 1, -6, 6);
    int q = std::clamp(int(std::lround(3.0 * std::sin(phase))) + int(rng() % 3) - 1, -6, 6);
    codes[1].push_back(n == PULSE ? IqCode{7, 7} : IqCode{i, q});
  }
  std::array<drn::FeModel, 2> base{f.models[0], f.models[1]};
  uint64_t start = f.bench.cycle + 5;
  for (int port = 0; port < 2; port++)
    f.periodic(port, start, COUNT, 10, [&codes, port](int k) { return codes[size_t(port)][size_t(k)]; });
  auto tick = [start](int n) { return start + 10 * uint64_t(n) + SAMPLE_DELAY + 1; };

  struct Live {
    int port;
    int sample;
    uint16_t offset;
    uint32_t value;
    std::function<void(drn::FeModel &)> change;
  };
  const Live changes[2] = {
      {0, 1500, BLANK_THRESH, 64, [](drn::FeModel &m) { m.config.blank_thresh = 64; }},
      {1, PULSE + 47, NOTCH_CFG, DRN_FE_NOTCH_CFG_WORD(4u, 9u), [](drn::FeModel &m) { m.config.notch_step = 9; }}};

  // the models switched around the write agree with each other and differ from one never switched
  auto offline = [&codes, &base](int port, int switch_at, const std::function<void(drn::FeModel &)> &change) {
    drn::FeModel m = base[size_t(port)];
    std::vector<int> out;
    for (int n = 0; n < COUNT; n++) {
      if (n == switch_at) change(m);
      drn::FeSampleOut o = m.process(codes[size_t(port)][size_t(n)].i, codes[size_t(port)][size_t(n)].q);
      out.insert(out.end(), {o.i, o.q, int(o.blank), int(o.snap), o.snap_i, o.snap_q});
    }
    for (const auto &notch : m.notches) out.insert(out.end(), {int(notch.w_i), int(notch.w_q)});
    return out;
  };
  for (const Live &live : changes) {
    uint64_t w = tick(live.sample) - 5;
    int first = live.sample;
    while (tick(first) < w + 3) first++;
    std::vector<int> reference = offline(live.port, first, live.change);
    for (int k = first - 3; k <= first + 3; k++)
      f.check.expect(offline(live.port, k, live.change) == reference,
                     format("input %d: switching the model at sample %d instead of %d changes the result", live.port,
                            k, first));
    f.check.expect(offline(live.port, -1, live.change) != reference,
                   format("input %d: the setting makes no difference", live.port));
    answer_at(f, w);
    f.write(live.port, live.offset, live.value);
    f.changes[size_t(live.port)].insert({w + 3, live.change});
  }
  f.run_segment("live settings");
  check_clean_state(f);
  f.finish(results, "clean_setting_live");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Fe fe;
  fe.bench.arm_watchdog(50'000'000);
  try {
    registers(fe, results);
    align_skew(fe, results);
    align_lag3_reset_phase(fe, results);
    align_ahead(fe, results);
    early_stale_underrun(fe, results);
    dc_requant(fe, results);
    statistics(fe, results);
    register_write_timing(fe, results);
    snapshot_path(fe, results);
    reset_mid_traffic(fe, results);
    reset_clean_traffic(fe, results);
    outputs_held(fe, results, false, "outputs_held");
    outputs_held(fe, results, true, "outputs_held_clean");
    clean_registers(fe, results);
    blank_pulses(fe, results);
    blank_cw_jammer(fe, results);
    blank_clip(fe, results);
    clean_irregular(fe, results);
    notch_tones(fe, results);
    notch_bounded(fe, results, ToneCase::full_scale, "notch_full_scale");
    notch_bounded(fe, results, ToneCase::stepping, "notch_tone_step");
    notch_bounded(fe, results, ToneCase::gone, "notch_tone_gone");
    notch_bounded(fe, results, ToneCase::fast, "notch_fast_step");
    blank_dme_poisson(fe, results);
    blank_caps_write_same_cycle(fe, results);
    clean_switching(fe, results, false, "clean_switching");
    clean_switching(fe, results, true, "clean_switching_notches");
    clean_field_switching(fe, results);
    signal_synth(fe, results);
    notch_corners(fe, results);
    counter_write_alignment(fe, results);
    stat_read_window_end(fe, results);
    clean_setting_live(fe, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  fe.bench.top.final();
  return 0;
}
