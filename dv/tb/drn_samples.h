#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <random>

#include "drn_bench.h"

namespace drn {

struct IqSample {
  int i = 0;
  int q = 0;
};

// one sample per 10 cycles on each of up to three ports, each with its own skew
template <class Top, int Ports>
class SampleDriver : public Agent {
 public:
  explicit SampleDriver(Bench<Top> &bench) : bench_(bench) {
    for (int port = 0; port < Ports; port++) {
      skew[port] = 0;
      enabled[port] = true;
      index[port] = 0;
    }
  }

  void drive() override {
    auto &top = bench_.top;
    uint32_t valid = 0;
    uint32_t i_bits = 0;
    uint32_t q_bits = 0;
    if (running && top.rst_n) {
      for (int port = 0; port < Ports; port++) {
        if (!enabled[port] || (phase_ + 10 - skew[port]) % 10 != 0) continue;
        IqSample s = source ? source(port, index[port]) : IqSample{};
        valid |= 1u << port;
        i_bits |= uint32_t(s.i & 0xf) << (4 * port);
        q_bits |= uint32_t(s.q & 0xf) << (4 * port);
        index[port]++;
        sent++;
      }
    }
    top.in_valid = valid;
    top.in_i = i_bits;
    top.in_q = q_bits;
  }

  void sample() override { phase_ = (phase_ + 1) % 10; }

  void reset() override { phase_ = 0; }

  std::array<int, Ports> skew;
  std::array<bool, Ports> enabled;
  std::array<uint64_t, Ports> index;
  std::function<IqSample(int, uint64_t)> source;
  bool running = false;
  uint64_t sent = 0;

 private:
  Bench<Top> &bench_;
  int phase_ = 0;
};

}  // namespace drn
