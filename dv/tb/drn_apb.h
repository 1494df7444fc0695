#pragma once

#include <cstdint>

#include "drn_bench.h"

namespace drn {

struct ApbResult {
  bool done = false;
  bool error = false;
  uint32_t data = 0;
  int waits = 0;
};

// APB4 master on a top with psel .. pslverr ports
template <class Top>
class ApbDriver {
 public:
  explicit ApbDriver(Bench<Top> &bench, int timeout = 16) : bench_(bench), timeout_(timeout) { idle(); }

  void idle() {
    auto &top = bench_.top;
    top.psel = 0;
    top.penable = 0;
    top.pwrite = 0;
    top.paddr = 0;
    top.pwdata = 0;
    top.pstrb = 0;
    top.pprot = 0;
  }

  ApbResult read(uint16_t addr) { return transfer(false, addr, 0, 0xf); }
  ApbResult write(uint16_t addr, uint32_t data, uint8_t strb = 0xf) { return transfer(true, addr, data, strb); }

  // setup phase in the current cycle, access phase until pready or time-out
  ApbResult transfer(bool write, uint16_t addr, uint32_t data, uint8_t strb) {
    auto &top = bench_.top;
    ApbResult result;
    top.psel = 1;
    top.penable = 0;
    top.pwrite = write;
    top.paddr = addr;
    top.pwdata = data;
    top.pstrb = strb;
    top.pprot = 0;
    bench_.step();
    top.penable = 1;
    for (int cycle = 0; cycle <= timeout_; cycle++) {
      // only the access phase's first cycle has inputs that changed since the last edge
      if (cycle == 0) {
        top.clk = 0;
        top.eval();
      }
      if (top.pready) {
        result.done = true;
        result.error = top.pslverr;
        result.data = top.prdata;
        result.waits = cycle;
        bench_.step();
        break;
      }
      bench_.step();
    }
    idle();
    return result;
  }

 private:
  Bench<Top> &bench_;
  int timeout_;
};

}  // namespace drn
