#pragma once

#include <cstdint>

#include "drn_bench.h"
#include "drn_pack.h"

namespace drn {

struct RegResult {
  bool done = false;
  bool error = false;
  uint32_t data = 0;
  int cycles = 0;
};

// internal register bus of one unit: request held until reg_rsp.ready
template <class Top>
class RegBus {
 public:
  explicit RegBus(Bench<Top> &bench, int timeout = 16) : bench_(bench), timeout_(timeout) { idle(); }

  void idle() {
    Bits request = reg_req_layout().make();
    to_port(bench_.top.reg_req, request);
  }

  RegResult read(uint16_t offset) { return access(false, offset, 0); }
  RegResult write(uint16_t offset, uint32_t data) { return access(true, offset, data); }

  RegResult access(bool write, uint16_t offset, uint32_t data) {
    const Layout &req = reg_req_layout();
    const Layout &rsp = reg_rsp_layout();
    Bits request = req.make();
    req.put(request, "valid", 1);
    req.put(request, "write", write);
    req.put(request, "addr", offset & 0xffc);
    req.put(request, "wdata", data);
    to_port(bench_.top.reg_req, request);
    RegResult result;
    for (int cycle = 0; cycle <= timeout_; cycle++) {
      bench_.top.clk = 0;
      bench_.top.eval();
      Bits response = from_port(bench_.top.reg_rsp, rsp.width());
      if (rsp.get(response, "ready")) {
        result.done = true;
        result.error = rsp.get(response, "error");
        result.data = uint32_t(rsp.get(response, "rdata"));
        result.cycles = cycle;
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
