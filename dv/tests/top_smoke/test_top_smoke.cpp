#include <cstdint>
#include <cstdio>
#include <random>
#include <set>
#include <cstdlib>

#include "Vdrn_top_small.h"
#include "drn_code.h"
#include "drn_apb.h"
#include "drn_axi.h"
#include "drn_bench.h"
#include "drn_regs.h"
#include "drn_samples.h"
#include "drn_refused_writes.h"
#include "drn_reset_ports.h"
#include "verilated.h"

namespace {

using Top = Vdrn_top_small;
using drn::format;

constexpr int NUM_REGIONS = 16;
constexpr int NUM_CHANNELS = 20;
constexpr int NUM_INPUTS = 1;
constexpr uint16_t UNMAPPED_OFFSET = 0xFFC;

bool region_present(int region) {
  // front ends 1 and 2 are absent on the small build
  return region < int(DRN_NUM_REGIONS) && region != int(DRN_REGION_FE1) && region != int(DRN_REGION_FE2);
}

struct Smoke {
  drn::Bench<Top> bench;
  drn::ApbDriver<Top> apb{bench};
  drn::SampleDriver<Top, 1> samples{bench};
  drn::AxiSlave<Top> axi{bench, drn::AxiConfig{}};
  std::mt19937 rng{7};

  Smoke() {
    bench.settle_falling_edge = false;
    bench.add(samples);
    bench.add(axi);
    bench.top.event_in = 0;
    samples.source = [this](int, uint64_t) { return drn::IqSample{int(rng() % 16) - 8, int(rng() % 16) - 8}; };
  }

  void start() {
    bench.reset(8);
    bench.step(4);
    bench.new_errors();
  }
};

void id_registers(Smoke &s, drn::Results &results) {
  drn::Checker check;
  s.start();
  for (int region = 0; region < NUM_REGIONS; region++) {
    uint16_t base = uint16_t(DRN_REGION_BASE(uint32_t(region)));
    auto id = s.apb.read(base + DRN_ID);
    auto version = s.apb.read(base + DRN_VERSION);
    auto unmapped = s.apb.read(base + UNMAPPED_OFFSET);
    if (!id.done || !version.done || !unmapped.done) {
      check.fail(format("region %d: no pready within the wait-state limit", region));
      continue;
    }
    if (region_present(region)) {
      check.expect(!id.error && id.data == DRN_ID_VALUE(uint32_t(region)),
                   format("region %d id %08x err %d", region, id.data, id.error));
      check.expect(!version.error && version.data == DRN_REGION_VERSION(uint32_t(region)),
                   format("region %d version %08x err %d", region, version.data, version.error));
      check.expect(id.waits >= 1 && id.waits <= 8, format("region %d id took %d wait states", region, id.waits));
    } else {
      check.expect(id.error && version.error, format("absent region %d answered without pslverr", region));
    }
    check.expect(unmapped.error, format("region %d offset %03x answered without pslverr", region, UNMAPPED_OFFSET));
  }
  check.expect(s.bench.new_errors() == 0, "assertion failed in the design");
  results.check("id_registers", check.ok(), check.why());
}

void read_only_and_strobes(Smoke &s, drn::Results &results) {
  drn::Checker check;
  s.start();
  for (int region : {0, 1, 9, 10, 11}) {
    uint16_t base = uint16_t(DRN_REGION_BASE(uint32_t(region)));
    auto write = s.apb.write(base + DRN_ID, 0x12345678);
    auto partial = s.apb.write(base + DRN_VERSION, 0xffffffff, 0x3);
    auto id = s.apb.read(base + DRN_ID);
    check.expect(write.done && write.error, format("region %d id write not refused", region));
    check.expect(partial.done && partial.error, format("region %d pstrb 3 write not refused", region));
    check.expect(id.done && !id.error && id.data == DRN_ID_VALUE(uint32_t(region)),
                 format("region %d id reads %08x after the refused write", region, id.data));
  }
  check.expect(s.bench.new_errors() == 0, "assertion failed in the design");
  results.check("read_only_and_strobes", check.ok(), check.why());
}

// all ones into every read-only register, one verdict per region, with samples stopped
void refused_writes(Smoke &s, drn::Results &results) {
  s.start();
  drn::RefusedWrites<Top> refused(s.apb, NUM_CHANNELS, NUM_INPUTS);
  refused.each([&](const char *region, drn::Checker &check) {
    check.expect(s.bench.new_errors() == 0, "assertion failed in the design");
    results.check(format("refused_writes_%s", region), check.ok(), check.why());
  });
}

// reset asserted during an APB access phase with samples running
void reset_mid_traffic(Smoke &s, drn::Results &results) {
  drn::Checker check;
  s.start();
  s.samples.running = true;
  s.bench.step(200);
  for (int round = 0; round < 3; round++) {
    auto &top = s.bench.top;
    top.psel = 1;
    top.penable = 0;
    top.pwrite = 0;
    top.paddr = DRN_REGION_BASE(DRN_REGION_FSYNC);
    s.bench.step();
    top.penable = 1;
    s.bench.assert_reset();
    s.bench.step(1 + round);
    s.apb.idle();
    for (int cycle = 0; cycle < 6; cycle++) {
      std::string bad = drn::quiet_outputs(s.bench.top);
      check.expect(bad.empty(), format("round %d: active in reset:%s", round, bad.c_str()));
      s.bench.step();
    }
    top.rst_n = 1;
    std::string bad = drn::quiet_outputs(s.bench.top);
    check.expect(bad.empty(), format("round %d: active in the first cycle of rst_n high:%s", round, bad.c_str()));
    s.bench.step(5 + 7 * round);
    for (int region : {0, 1, 2, 10}) {
      auto id = s.apb.read(uint16_t(DRN_REGION_BASE(uint32_t(region))));
      check.expect(id.done && !id.error && id.data == DRN_ID_VALUE(uint32_t(region)),
                   format("round %d: region %d id after reset %08x done %d", round, region, id.data, id.done));
    }
  }
  s.samples.running = false;
  check.expect(s.axi.errors.empty(), s.axi.errors.empty() ? "" : s.axi.errors.front());
  check.expect(s.bench.new_errors() == 0, "assertion failed in the design");
  results.check("reset_mid_traffic", check.ok(), check.why());
}

// ports around the release cycle, and a read set up in it
void release_cycle(Smoke &s, drn::Results &results) {
  drn::Checker check;
  s.samples.running = true;
  drn::check_release_cycle(s.bench, s.apb, check);
  s.samples.running = false;
  check.expect(s.axi.errors.empty(), s.axi.errors.empty() ? "" : s.axi.errors.front());
  check.expect(s.bench.new_errors() == 0, "assertion failed in the design");
  results.check("release_cycle", check.ok(), check.why());
}

// setup phase in the first cycle after rst_n rises
void first_cycle_access(Smoke &s, drn::Results &results) {
  drn::Checker check;
  for (int region : {0, 10, 11, 9}) {
    s.bench.assert_reset();
    s.samples.running = true;
    s.bench.step(6);
    s.bench.top.rst_n = 1;
    auto id = s.apb.read(uint16_t(DRN_REGION_BASE(uint32_t(region))));
    check.expect(id.done && !id.error && id.data == DRN_ID_VALUE(uint32_t(region)),
                 format("region %d first-cycle read %08x done %d err %d", region, id.data, id.done, id.error));
  }
  s.bench.assert_reset();
  s.bench.step(6);
  s.bench.top.rst_n = 1;
  auto write = s.apb.write(DRN_HOST_BASE + DRN_ID, 0);
  check.expect(write.done && write.error, "first-cycle write to the id register not refused");
  s.samples.running = false;
  check.expect(s.bench.new_errors() == 0, "assertion failed in the design");
  results.check("first_cycle_access", check.ok(), check.why());
}

// the team's code table against the code generator model
void code_table(drn::Results &results) {
  drn::Checker check;
  auto codes = drn::load_codes("dv/tests/cases/codes.txt");
  check.expect(codes.size() == 63, format("%zu codes in the table", codes.size()));
  std::set<uint16_t> states;
  for (const auto &code : codes) {
    auto chips = drn::code_chips(code);
    uint32_t head = 0;
    int ones = 0;
    for (int n = 0; n < 32; n++) head = (head << 1) | chips[n];
    for (auto chip : chips) ones += chip;
    check.expect(head == code.first_chips && ones == code.ones, format("prn %d chips differ from the table", code.prn));
    check.expect(std::abs(2 * ones - code.length) <= 24, format("prn %d unbalanced by %d", code.prn, 2 * ones - code.length));
    check.expect(states.insert(code.init2).second, format("prn %d repeats an initial state", code.prn));
  }

  // both feedback polynomials give the full period of 8,191
  if (!codes.empty()) {
    for (uint16_t taps : {codes[0].taps1, codes[0].taps2}) {
      uint16_t state = 1;
      int top = 31 - __builtin_clz(taps);
      int period = 0;
      do {
        state = uint16_t((state >> 1) | ((__builtin_popcount(state & taps) & 1) << top));
        period++;
      } while (state != 1 && period < 20000);
      check.expect(period == 8191, format("taps %04x give a period of %d", taps, period));
    }
  }
  results.check("code_table", check.ok(), check.why());
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Smoke smoke;
  smoke.bench.arm_watchdog(2000000);
  try {
    code_table(results);
    id_registers(smoke, results);
    read_only_and_strobes(smoke, results);
    refused_writes(smoke, results);
    reset_mid_traffic(smoke, results);
    release_cycle(smoke, results);
    first_cycle_access(smoke, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  }
  smoke.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
