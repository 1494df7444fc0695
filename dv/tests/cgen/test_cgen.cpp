#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "Vdrn_tb_cgen.h"
#include "drn_bench.h"
#include "drn_cgen_model.h"
#include "drn_code.h"
#include "drn_pack.h"
#include "verilated.h"

namespace {

using Top = Vdrn_tb_cgen;
using drn::CgenModel;
using drn::CodeParams;
using drn::format;

constexpr int SLOTS = 10;

drn::Bits pack_code(const CodeParams &code) {
  const drn::Layout &layout = drn::code_layout();
  drn::Bits bits = layout.make();
  layout.put(bits, "taps1", code.taps1);
  layout.put(bits, "taps2", code.taps2);
  layout.put(bits, "init1", code.init1);
  layout.put(bits, "init2", code.init2);
  layout.put(bits, "out1", code.out1);
  layout.put(bits, "out2", code.out2);
  layout.put(bits, "trunc1", uint64_t(code.trunc1));
  layout.put(bits, "length", uint64_t(code.length));
  return bits;
}

class Cgen {
 public:
  Cgen() : slots(SLOTS), single(1) {
    codes = drn::load_codes("dv/tests/cases/codes.txt");
    idle();
  }

  void idle() {
    auto &top = bench.top;
    top.slot = 0;
    top.load = 0;
    top.advance = 0;
    top.single_load = 0;
    top.single_advance = 0;
  }

  void reset() {
    idle();
    bench.reset();
    slots = CgenModel(SLOTS);
    single = CgenModel(1);
    slot_codes.assign(SLOTS, CodeParams{});
    bench.new_errors();
  }

  // present the slot with its own parameters, so a design that reads them live or latched agrees
  void present(int slot, bool load, bool advance, const CodeParams *code = nullptr) {
    auto &top = bench.top;
    if (code) slot_codes[slot] = *code;
    top.slot = slot;
    top.load = load;
    top.advance = advance;
    drn::to_port(top.code, pack_code(slot_codes[slot]));
  }

  void check_slot(int slot, uint64_t step) {
    auto &top = bench.top;
    top.clk = 0;
    top.eval();
    if (!slots.loaded(slot)) return;
    check.expect(top.chip == slots.chip(slot) && top.index == slots.index(slot) && top.last == slots.last(slot),
                 format("slot %d step %llu: chip %d index %d last %d, expected %d %d %d", slot,
                        (unsigned long long)step, top.chip, top.index, top.last, slots.chip(slot),
                        slots.index(slot), slots.last(slot)));
  }

  void present_single(bool load, bool advance, const CodeParams &code) {
    auto &top = bench.top;
    top.single_load = load;
    top.single_advance = advance;
    drn::to_port(top.single_code, pack_code(code));
  }

  void check_single(uint64_t step) {
    auto &top = bench.top;
    top.clk = 0;
    top.eval();
    if (!single.loaded(0)) return;
    check.expect(top.single_chip == single.chip(0) && top.single_index == single.index(0) &&
                     top.single_last == single.last(0),
                 format("single step %llu: chip %d index %d last %d, expected %d %d %d", (unsigned long long)step,
                        top.single_chip, top.single_index, top.single_last, single.chip(0), single.index(0),
                        single.last(0)));
  }

  void finish(drn::Results &results, const std::string &name) {
    int errors = bench.new_errors();
    if (errors) check.fail(format("%d assertion failures", errors));
    results.check(name, check.ok(), check.why());
    check = drn::Checker();
    idle();
  }

  drn::Bench<Top> bench;
  CgenModel slots;
  CgenModel single;
  std::vector<CodeParams> slot_codes = std::vector<CodeParams>(SLOTS);
  std::vector<CodeParams> codes;
  drn::Checker check;
};

// the model against the table's own chips and against the shared code model
void model_table(Cgen &c, drn::Results &results) {
  for (const auto &code : c.codes) {
    std::vector<uint8_t> chips = CgenModel::period(code);
    uint32_t head = 0;
    int ones = 0;
    for (int n = 0; n < 32; n++) head = (head << 1) | chips[n];
    for (uint8_t chip : chips) ones += chip;
    c.check.expect(head == code.first_chips && ones == code.ones,
                   format("prn %d: head %08x ones %d, table %08x %d", code.prn, head, ones, code.first_chips,
                          code.ones));
    c.check.expect(chips == drn::code_chips(code), format("prn %d differs from drn_code", code.prn));
  }
  c.check.expect(c.codes.size() == 63, format("%zu codes in the table", c.codes.size()));
  c.finish(results, "model_table");
}

// acquisition use: one slot, one chip per cycle, two whole periods and a reload
void single_slot(Cgen &c, drn::Results &results) {
  c.reset();
  std::mt19937 rng(11);
  for (int prn : {1, 2, 30, 63}) {
    const CodeParams &code = c.codes[prn - 1];
    c.present_single(true, false, code);
    c.bench.step();
    c.single.load(0, code);
    bool gaps = prn == 30;
    for (uint64_t step = 0; step < 2 * 10230 + 40; step++) {
      bool advance = !gaps || rng() % 4 != 0;
      c.present_single(false, advance, code);
      c.check_single(step);
      c.bench.step();
      if (advance) c.single.advance(0);
    }
  }
  c.present_single(false, false, c.codes[0]);
  c.finish(results, "single_slot_prns");
}

// correlator use: slot s in cycle s of every period, each slot with its own prn and chip rate
void slots_interleaved(Cgen &c, drn::Results &results) {
  c.reset();
  std::mt19937 rng(23);
  std::vector<int> prn(SLOTS);
  std::vector<unsigned> rate(SLOTS);
  for (int s = 0; s < SLOTS; s++) {
    prn[s] = 1 + int(rng() % 63);
    rate[s] = 40 + rng() % 61;
  }
  uint64_t visits = 0;
  uint64_t lasts = 0;
  for (uint64_t period = 0; period < 24000; period++) {
    for (int s = 0; s < SLOTS; s++) {
      bool load = period == 0 || (period % 7919 == 0 && s == int(period % SLOTS));
      if (load && period) prn[s] = 1 + int(rng() % 63);
      bool advance = !load && rng() % 100 < rate[s];
      c.present(s, load, advance, load ? &c.codes[prn[s] - 1] : nullptr);
      c.check_slot(s, visits);
      if (c.slots.loaded(s) && c.slots.last(s)) lasts++;
      c.bench.step();
      if (load) c.slots.load(s, c.codes[prn[s] - 1]);
      if (advance) c.slots.advance(s);
      visits++;
    }
  }
  c.check.expect(lasts > 20, format("only %llu visits on the last chip", (unsigned long long)lasts));
  c.finish(results, "slots_interleaved");
}

// random slot order, where spaced keeps a slot from being selected in the cycle after its own advance or load
void random_order(Cgen &c, drn::Results &results, bool spaced) {
  c.reset();
  std::mt19937 rng(37);
  for (int s = 0; s < SLOTS; s++) {
    c.present(s, true, false, &c.codes[(s * 7) % 63]);
    c.bench.step();
    c.slots.load(s, c.codes[(s * 7) % 63]);
  }
  int previous = -1;
  bool previous_acted = false;
  for (uint64_t step = 0; step < 300000; step++) {
    int s = rng() % 3 == 0 && previous >= 0 ? previous : int(rng() % SLOTS);
    if (spaced && s == previous && previous_acted) s = (s + 1 + int(rng() % (SLOTS - 1))) % SLOTS;
    bool may_act = !(s == previous && previous_acted);
    bool load = may_act && rng() % 5000 == 0;
    bool advance = may_act && !load && rng() % 3 != 0;
    const CodeParams *code = load ? &c.codes[rng() % 63] : nullptr;
    c.present(s, load, advance, code);
    c.check_slot(s, step);
    c.bench.step();
    if (load) c.slots.load(s, *code);
    if (advance) c.slots.advance(s);
    previous = s;
    previous_acted = load || advance;
  }
  c.finish(results, spaced ? "random_slot_order" : "read_after_advance");
}

// short codes, 14-stage registers, several output taps, truncation before, at and after the length
void truncation_length(Cgen &c, drn::Results &results) {
  c.reset();
  std::vector<CodeParams> custom;
  CodeParams a;
  a.taps1 = 0x2803;
  a.taps2 = 0x3021;
  a.init1 = 0x2aaa;
  a.init2 = 0x1555;
  a.out1 = 0x0013;
  a.out2 = 0x0500;
  a.trunc1 = 1000;
  a.length = 3001;
  custom.push_back(a);
  CodeParams b = c.codes[4];
  b.trunc1 = 16383;
  b.length = 5000;
  custom.push_back(b);
  CodeParams d = c.codes[9];
  d.trunc1 = 777;
  d.length = 777;
  custom.push_back(d);
  CodeParams e = c.codes[20];
  e.trunc1 = 3;
  e.length = 11;
  custom.push_back(e);
  CodeParams f = c.codes[40];
  f.length = 16383;
  f.trunc1 = 8191;
  custom.push_back(f);
  CodeParams g = a;
  g.taps1 = 0x0009;
  g.taps2 = 0x0003;
  g.init1 = 0x000f;
  g.init2 = 0x0005;
  g.out1 = 0x000f;
  g.out2 = 0x0002;
  g.trunc1 = 2;
  g.length = 2;
  custom.push_back(g);

  // single slot runs each code for two periods
  for (const auto &code : custom) {
    c.present_single(true, false, code);
    c.bench.step();
    c.single.load(0, code);
    for (uint64_t step = 0; step < uint64_t(2 * code.length + 5); step++) {
      c.present_single(false, true, code);
      c.check_single(step);
      c.bench.step();
      c.single.advance(0);
    }
  }

  // the same codes side by side in the slotted generator
  std::mt19937 rng(41);
  for (int s = 0; s < SLOTS; s++) {
    const CodeParams &code = custom[s % custom.size()];
    c.present(s, true, false, &code);
    c.bench.step();
    c.slots.load(s, code);
  }
  for (uint64_t step = 0; step < 2 * 16383 * 10 + 100; step++) {
    int s = int(step % SLOTS);
    bool advance = rng() % 8 != 0;
    c.present(s, false, advance);
    c.check_slot(s, step);
    c.bench.step();
    if (advance) c.slots.advance(s);
  }
  c.present_single(false, false, custom[0]);
  c.finish(results, "truncation_length");
}

// a reload in mid-code restarts at chip 0 with the new parameters
void reload_mid_code(Cgen &c, drn::Results &results) {
  c.reset();
  std::mt19937 rng(53);
  for (int s = 0; s < SLOTS; s++) {
    c.present(s, true, false, &c.codes[s]);
    c.bench.step();
    c.slots.load(s, c.codes[s]);
  }
  for (uint64_t step = 0; step < 400000; step++) {
    int s = int(step % SLOTS);
    bool load = rng() % 3000 == 0;
    bool advance = !load;
    const CodeParams *code = load ? &c.codes[rng() % 63] : nullptr;
    c.present(s, load, advance, code);
    c.check_slot(s, step);
    c.bench.step();
    if (load) c.slots.load(s, *code);
    if (advance) c.slots.advance(s);
  }
  c.finish(results, "reload_mid_code");
}

// reset while every slot runs, then a load in the first cycle after release
void reset_mid_code(Cgen &c, drn::Results &results) {
  c.reset();
  for (int s = 0; s < SLOTS; s++) {
    c.present(s, true, false, &c.codes[s + 20]);
    c.bench.step();
    c.slots.load(s, c.codes[s + 20]);
  }
  for (uint64_t step = 0; step < 5000; step++) {
    c.present(int(step % SLOTS), false, true);
    c.bench.step();
  }
  c.bench.assert_reset();
  c.idle();
  c.bench.step(3);
  c.bench.top.rst_n = 1;
  c.slots = CgenModel(SLOTS);
  c.single = CgenModel(1);
  for (int s = 0; s < SLOTS; s++) {
    c.present(s, true, false, &c.codes[s + 40]);
    c.present_single(s == 0, false, c.codes[50]);
    c.bench.step();
    c.slots.load(s, c.codes[s + 40]);
  }
  c.single.load(0, c.codes[50]);
  for (uint64_t step = 0; step < 30000; step++) {
    int s = int(step % SLOTS);
    c.present(s, false, true);
    c.present_single(false, true, c.codes[50]);
    c.check_slot(s, step);
    c.check_single(step);
    c.bench.step();
    c.slots.advance(s);
    c.single.advance(0);
  }
  c.present_single(false, false, c.codes[50]);
  c.finish(results, "reset_mid_code");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Cgen cgen;
  cgen.bench.arm_watchdog(20'000'000);
  try {
    model_table(cgen, results);
    single_slot(cgen, results);
    slots_interleaved(cgen, results);
    random_order(cgen, results, true);
    random_order(cgen, results, false);
    truncation_length(cgen, results);
    reload_mid_code(cgen, results);
    reset_mid_code(cgen, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  cgen.bench.top.final();
  return 0;
}
