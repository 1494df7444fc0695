#pragma once

#include <cstdint>
#include <string>

#include "drn_apb.h"
#include "drn_bench.h"
#include "drn_regs.h"

namespace drn {

// ports that must be low in reset and in the release cycle
template <class Top>
std::string quiet_outputs(Top &top) {
  top.eval();
  std::string bad;
  if (top.pready) bad += " pready";
  if (top.awvalid) bad += " awvalid";
  if (top.wvalid) bad += " wvalid";
  if (top.bready) bad += " bready";
  if (top.pps_out) bad += " pps_out";
  if (top.irq) bad += " irq";
  return bad;
}

// the second edge with rst_n high starts the release cycle
constexpr int CYCLES_TO_RELEASE = 2;

// ports cycle by cycle from the rise of rst_n to three cycles after the release cycle, then a time region read
// whose setup phase is the release cycle
template <class Top>
void check_release_cycle(Bench<Top> &bench, ApbDriver<Top> &apb, Checker &check) {
  bench.reset(6);
  for (int cycle = -CYCLES_TO_RELEASE; cycle <= 3; cycle++) {
    if (cycle > -CYCLES_TO_RELEASE) bench.step();
    std::string bad = quiet_outputs(bench.top);
    if (cycle <= 0)
      check.expect(bad.empty(), format("release cycle %+d: active:%s", cycle, bad.c_str()));
    else
      check.expect(bench.top.bready, format("release cycle %+d: bready low", cycle));
  }

  bench.reset(6);
  bench.step(CYCLES_TO_RELEASE);
  auto id = apb.read(uint16_t(DRN_TIME_BASE + DRN_ID));
  check.expect(id.done && !id.error && id.waits == 2 && id.data == DRN_ID_VALUE(DRN_REGION_TIME),
               format("read set up in the release cycle: done %d error %d after %d wait states, ID %08x", id.done,
                      id.error, id.waits, id.data));
}

}  // namespace drn
