#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <stdexcept>
#include <string>
#include <vector>

#include "verilated.h"

namespace drn {

// an agent drives inputs before the edge and samples handshakes at it
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive() = 0;
  virtual void sample() = 0;
  virtual void reset() {}
};

struct Watchdog : std::runtime_error {
  using std::runtime_error::runtime_error;
};

inline std::string format(const char *fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

class Results {
 public:
  void check(const std::string &name, bool ok, const std::string &why) {
    if (ok) {
      std::printf("PASS %s\n", name.c_str());
      passed++;
    } else {
      std::printf("FAIL %s: %s\n", name.c_str(), why.c_str());
      failed++;
    }
    std::fflush(stdout);
  }
  int passed = 0;
  int failed = 0;
};

// collects the first few failures of one test
class Checker {
 public:
  void fail(const std::string &why) {
    if (std::getenv("DRN_VERBOSE")) std::printf("  %s\n", why.c_str());
    if (reasons.size() < 3) reasons.push_back(why);
    count++;
  }
  bool expect(bool ok, const std::string &why) {
    if (!ok) fail(why);
    return ok;
  }
  bool ok() const { return count == 0; }
  std::string why() const {
    std::string text;
    for (const auto &reason : reasons) text += (text.empty() ? "" : "; ") + reason;
    if (count > reasons.size()) text += format(" (%zu failures)", count);
    return text;
  }
  std::vector<std::string> reasons;
  size_t count = 0;
};

template <class Top>
class Bench {
 public:
  Bench() {
    // assertion failures are counted per test instead of stopping the suite
    Verilated::fatalOnError(false);

    // a falling rst_n edge at time zero, so asynchronous resets take effect at once
    top.clk = 0;
    top.rst_n = 1;
    top.eval();
    top.rst_n = 0;
    top.eval();
  }

  void add(Agent &agent) { agents.push_back(&agent); }

  void step(uint64_t cycles = 1) {
    for (uint64_t n = 0; n < cycles; n++) {
      top.clk = 0;
      Verilated::threadContextp()->timeInc(5);
      top.eval();
      for (auto *agent : agents) agent->drive();
      if (before_edge) before_edge();
      top.eval();
      for (auto *agent : agents) agent->sample();
      if (at_edge) at_edge();
      top.clk = 1;
      Verilated::threadContextp()->timeInc(5);
      top.eval();
      cycle++;
      if (cycle > limit) throw Watchdog(format("cycle watchdog at %llu", (unsigned long long)cycle));
    }
  }

  // wait for a condition sampled before each edge, false on time-out
  bool wait_for(const std::function<bool()> &done, uint64_t cycles) {
    for (uint64_t n = 0; n < cycles; n++) {
      top.clk = 0;
      top.eval();
      if (done()) return true;
      step();
    }
    top.eval();
    return done();
  }

  void assert_reset() {
    top.rst_n = 0;
    for (auto *agent : agents) agent->reset();
  }

  void reset(uint64_t cycles = 4) {
    assert_reset();
    step(cycles);
    top.rst_n = 1;
  }

  // assertion failures reported by the design since the last call
  int new_errors() {
    int now = Verilated::threadContextp()->errorCount();
    int delta = now - errors_seen;
    errors_seen = now;
    return delta;
  }

  void arm_watchdog(uint64_t cycles) { limit = cycle + cycles; }

  Top top;
  uint64_t cycle = 0;
  uint64_t limit = ~0ull;
  std::function<void()> before_edge;
  std::function<void()> at_edge;

 private:
  std::vector<Agent *> agents;
  int errors_seen = 0;
};

}  // namespace drn
