#include <cstdio>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include "Vdrn_tb_common.h"
#include "drn_bench.h"
#include "verilated.h"

namespace {

struct Bench {
  ~Bench() { drn::write_coverage(); }
  Vdrn_tb_common top;
  uint64_t cycle = 0;
  void step() {
    top.clk = 0;
    top.eval();
    top.clk = 1;
    top.eval();
    cycle++;
  }
  void reset() {
    top.rst_n = 0;
    top.flush = 0;
    top.push_valid = 0;
    top.pop_ready = 0;
    top.skid_in_valid = 0;
    top.skid_out_ready = 0;
    top.request = 0;
    top.advance = 0;
    top.ram_en = 0;
    step();
    step();
    top.rst_n = 1;
  }
};

int failures = 0;

void report(const char *name, bool ok, const char *why = "") {
  if (ok) {
    std::printf("PASS %s\n", name);
  } else {
    std::printf("FAIL %s: %s\n", name, why);
    failures++;
  }
}

void fifo_random(Bench &b, unsigned seed) {
  std::mt19937 rng(seed);
  std::deque<uint16_t> model;
  bool ok = true;
  b.reset();
  for (int i = 0; i < 20000 && ok; i++) {
    bool push = rng() % 3 != 0;
    bool pop = rng() % 3 != 0;
    bool flush = rng() % 500 == 0;
    uint16_t data = rng();
    b.top.push_valid = push;
    b.top.push_data = data;
    b.top.pop_ready = pop;
    b.top.flush = flush;
    b.top.eval();
    if (b.top.count != model.size()) ok = false;
    if (b.top.push_ready != (model.size() < 5)) ok = false;
    if (b.top.pop_valid != !model.empty()) ok = false;
    if (!model.empty() && b.top.pop_data != model.front()) ok = false;
    bool did_pop = pop && !model.empty();
    bool did_push = push && model.size() < 5;
    b.step();
    if (flush) {
      model.clear();
    } else {
      if (did_pop) model.pop_front();
      if (did_push) model.push_back(data);
    }
  }
  report("fifo_random", ok, "fifo state differs from the queue model");
}

void skid_random(Bench &b, unsigned seed) {
  std::mt19937 rng(seed);
  std::deque<uint16_t> sent;
  uint16_t next = 0;
  bool ok = true;
  b.reset();
  for (int i = 0; i < 20000 && ok; i++) {
    b.top.skid_in_valid = rng() % 4 != 0;
    b.top.skid_in_data = next;
    b.top.skid_out_ready = rng() % 3 != 0;
    b.top.eval();
    bool accepted = b.top.skid_in_valid && b.top.skid_in_ready;
    bool delivered = b.top.skid_out_valid && b.top.skid_out_ready;
    if (delivered) {
      if (sent.empty() || sent.front() != b.top.skid_out_data) ok = false;
      if (!sent.empty()) sent.pop_front();
    }
    if (accepted) {
      sent.push_back(next);
      next++;
    }
    if (sent.size() > 2) ok = false;
    b.step();
  }
  report("skid_order", ok && next > 5000, "skid buffer lost, reordered or stalled data");
}

void arb_fair(Bench &b, unsigned seed) {
  std::mt19937 rng(seed);
  bool ok = true;
  int last = 4;
  b.reset();
  for (int i = 0; i < 5000 && ok; i++) {
    unsigned req = rng() % 32;
    b.top.request = req;
    b.top.advance = rng() % 2;
    b.top.eval();
    int expect = -1;
    for (int s = 1; s <= 5; s++) {
      int c = (last + s) % 5;
      if (req & (1u << c)) {
        expect = c;
        break;
      }
    }
    if (expect < 0) {
      if (b.top.grant_valid || b.top.grant) ok = false;
    } else {
      if (!b.top.grant_valid || b.top.grant_index != expect || b.top.grant != (1u << expect)) ok = false;
      if (b.top.advance) last = expect;
    }
    b.step();
  }
  report("arbiter_round_robin", ok, "grant differs from the round-robin order");
}

void mult_latency(Bench &b, unsigned seed) {
  std::mt19937 rng(seed);
  bool ok = true;
  std::deque<int64_t> pipe;
  b.reset();
  for (int i = 0; i < 5000 && ok; i++) {
    int16_t a = rng();
    int16_t bb = int16_t(rng() << 4) >> 4;
    b.top.mult_a = uint16_t(a);
    b.top.mult_b = uint16_t(bb) & 0xfff;
    b.step();
    pipe.push_back(int64_t(a) * bb);
    if (pipe.size() > 2) {
      pipe.pop_front();
    }
    if (i >= 2) {
      int64_t got = int64_t(uint64_t(b.top.mult_p) << 36) >> 36;
      if (got != pipe.front()) ok = false;
    }
  }
  report("mult_two_stage", ok, "product or latency differs");
}

void ram_random(Bench &b, unsigned seed) {
  std::mt19937 rng(seed);
  std::map<unsigned, uint32_t> model;
  bool ok = true;
  int checked = 0;
  b.reset();
  for (int i = 0; i < 20000 && ok; i++) {
    unsigned addr = rng() % 300;
    bool we = rng() % 2;
    uint32_t data = rng() & 0xfffff;
    b.top.ram_en = 1;
    b.top.ram_we = we;
    b.top.ram_addr = addr;
    b.top.ram_wdata = data;
    b.step();
    b.top.ram_en = 0;
    if (we) {
      model[addr] = data;
    } else if (model.count(addr)) {
      b.top.eval();
      if (b.top.ram_rdata != model[addr]) ok = false;
      checked++;
    }
  }
  report("ram_sp_random", ok && checked > 1000, "read data differs from the written word");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  fifo_random(bench, 1);
  skid_random(bench, 2);
  arb_fair(bench, 3);
  mult_latency(bench, 4);
  ram_random(bench, 5);
  bench.top.final();
  return 0;
}
