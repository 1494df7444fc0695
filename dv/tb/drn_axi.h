#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "drn_bench.h"

namespace drn {

enum : uint8_t { AXI_OKAY = 0, AXI_EXOKAY = 1, AXI_SLVERR = 2, AXI_DECERR = 3 };

struct AxiBurst {
  uint64_t ordinal = 0;
  uint64_t addr = 0;
  int id = 0;
  int beats = 0;
  std::vector<uint64_t> data;
  uint8_t resp = AXI_OKAY;
  uint64_t aw_cycle = 0;
  uint64_t b_cycle = 0;
};

struct AxiConfig {
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int b_valid_percent = 100;
  int b_delay_min = 0;
  int b_delay_max = 0;
  std::set<int> burst_beats{8, 16};
  int max_outstanding = 4;
  uint32_t seed = 1;
};

// AXI4 write-slave memory with back-pressure, error injection and protocol checks
template <class Top>
class AxiSlave : public Agent {
 public:
  AxiSlave(Bench<Top> &bench, const AxiConfig &config) : bench_(bench), config_(config), rng_(config.seed) {
    reset();
  }

  void configure(const AxiConfig &config) {
    config_ = config;
    rng_.seed(config.seed);
  }

  void reset() override {
    aw_queue_.clear();
    w_beats_.clear();
    w_closed_.clear();
    responses_.clear();
    b_active_ = false;
    aw_held_ = false;
    w_held_ = false;
    outstanding_ = 0;
    auto &top = bench_.top;
    top.awready = 0;
    top.wready = 0;
    top.bvalid = 0;
    top.bresp = 0;
    top.bid = 0;
  }

  void drive() override {
    auto &top = bench_.top;
    top.awready = percent(config_.aw_ready_percent);
    top.wready = percent(config_.w_ready_percent);
    if (!b_active_ && !responses_.empty() && responses_.front().ready_cycle <= bench_.cycle &&
        percent(config_.b_valid_percent)) {
      b_active_ = true;
    }
    if (b_active_) {
      const auto &burst = log[responses_.front().index];
      top.bvalid = 1;
      top.bid = burst.id;
      top.bresp = burst.resp;
    } else {
      top.bvalid = 0;
      top.bid = 0;
      top.bresp = 0;
    }
  }

  void sample() override {
    auto &top = bench_.top;
    if (!top.rst_n) {
      if (top.awvalid || top.wvalid || top.bready) error("valid or bready high in reset");
      return;
    }

    // address channel
    if (aw_held_ && !(top.awvalid && top.awaddr == held_aw_.addr && int(top.awlen) + 1 == held_aw_.beats))
      error(format("awvalid dropped or payload changed before awready at cycle %llu", ull(bench_.cycle)));
    if (top.awvalid && top.awready) {
      AxiBurst burst;
      burst.ordinal = aw_count++;
      burst.addr = top.awaddr;
      burst.id = top.awid;
      burst.beats = int(top.awlen) + 1;
      burst.aw_cycle = bench_.cycle;
      if (top.awburst != 1) error("awburst is not INCR");
      if (top.awsize != 3) error("awsize is not 8 bytes");
      if (!config_.burst_beats.count(burst.beats)) error(format("unexpected burst length %d", burst.beats));
      if (burst.addr % (uint64_t(burst.beats) * 8)) error(format("burst at %llx not aligned to its size", ull(burst.addr)));
      if ((burst.addr & 0xfff) + uint64_t(burst.beats) * 8 > 0x1000) error("burst crosses 4 KB");
      aw_queue_.push_back(burst);
      outstanding_++;
      if (outstanding_ > max_outstanding_seen) max_outstanding_seen = outstanding_;
      if (outstanding_ > config_.max_outstanding) error(format("%d bursts outstanding", outstanding_));
      aw_held_ = false;
    } else if (top.awvalid) {
      aw_held_ = true;
      held_aw_.addr = top.awaddr;
      held_aw_.beats = int(top.awlen) + 1;
    } else {
      aw_held_ = false;
    }

    // data channel
    if (w_held_ && !(top.wvalid && top.wdata == held_w_data_ && top.wlast == held_w_last_))
      error(format("wvalid dropped or data changed before wready at cycle %llu", ull(bench_.cycle)));
    if (top.wvalid && top.wready) {
      if (top.wstrb != 0xff) error("wstrb is not all ones");
      w_beats_.push_back(top.wdata);
      if (top.wlast) {
        w_closed_.push_back(w_beats_);
        w_beats_.clear();
      }
      w_held_ = false;
      beats_accepted++;
    } else if (top.wvalid) {
      w_held_ = true;
      held_w_data_ = top.wdata;
      held_w_last_ = top.wlast;
    } else {
      w_held_ = false;
    }
    match_bursts();

    // response channel
    if (b_active_ && top.bready) {
      auto &burst = log[responses_.front().index];
      burst.b_cycle = bench_.cycle;
      if (burst.resp == AXI_OKAY) {
        for (int beat = 0; beat < burst.beats; beat++) memory[burst.addr + 8 * beat] = burst.data[beat];
      }
      responses_.pop_front();
      b_active_ = false;
      outstanding_--;
      responses_done++;
    }
  }

  // protocol errors, the first 20 described
  std::vector<std::string> errors;
  std::map<uint64_t, uint64_t> memory;
  std::vector<AxiBurst> log;
  std::function<uint8_t(const AxiBurst &)> response_for;
  int max_outstanding_seen = 0;
  uint64_t aw_count = 0;
  uint64_t beats_accepted = 0;
  uint64_t responses_done = 0;

  int outstanding() const { return outstanding_; }
  bool idle() const { return aw_queue_.empty() && w_beats_.empty() && w_closed_.empty() && responses_.empty(); }

 private:
  struct Pending {
    size_t index;
    uint64_t ready_cycle;
  };

  static unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

  bool percent(int value) { return int(rng_() % 100) < value; }

  void error(const std::string &text) {
    if (errors.size() < 20) errors.push_back(text);
  }

  void match_bursts() {
    while (!aw_queue_.empty() && !w_closed_.empty()) {
      AxiBurst burst = aw_queue_.front();
      aw_queue_.pop_front();
      auto beats = w_closed_.front();
      w_closed_.pop_front();
      if (int(beats.size()) != burst.beats)
        error(format("wlast after %zu beats of a %d-beat burst", beats.size(), burst.beats));
      beats.resize(burst.beats, 0);
      burst.data = beats;
      burst.resp = response_for ? response_for(burst) : AXI_OKAY;
      log.push_back(burst);
      int span = config_.b_delay_max - config_.b_delay_min + 1;
      uint64_t delay = config_.b_delay_min + (span > 0 ? rng_() % span : 0);
      responses_.push_back({log.size() - 1, bench_.cycle + 1 + delay});
    }
    // a burst still open must not run past its length
    if (!aw_queue_.empty() && w_closed_.empty() && int(w_beats_.size()) >= aw_queue_.front().beats)
      error("burst runs past its length without wlast");
  }

  Bench<Top> &bench_;
  AxiConfig config_;
  std::mt19937 rng_;
  std::deque<AxiBurst> aw_queue_;
  std::vector<uint64_t> w_beats_;
  std::deque<std::vector<uint64_t>> w_closed_;
  std::deque<Pending> responses_;
  bool b_active_ = false;
  bool aw_held_ = false;
  AxiBurst held_aw_;
  bool w_held_ = false;
  uint64_t held_w_data_ = 0;
  bool held_w_last_ = false;
  int outstanding_ = 0;
};

}  // namespace drn
