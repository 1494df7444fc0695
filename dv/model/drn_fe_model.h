#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

namespace drn {

struct FeConfig {
  bool dc_enable = true;
  int dc_shift = 10;
  int requant_shift = 0;
  uint32_t if_word = 0;
  uint32_t stat_length = 61380;
  uint32_t sat_limit = 0xfffff;

  // blanker and notches
  bool clean_enable = false;
  bool blank_enable = false;
  std::array<bool, 2> notch_enable{};
  uint32_t blank_thresh = 192;
  int est_shift = 10;
  int slow_shift = 16;
  int blank_pre = 2;
  int blank_post = 8;
  uint32_t blank_resume = 64;
  uint32_t blank_cap = 1024;
  uint32_t blank_settle = 4096;
  uint32_t blank_clip = 12;
  int notch_pole = 4;
  int notch_step = 14;
};

struct Notch {
  int64_t f_i = 0;
  int64_t f_q = 0;
  int64_t w_i = 0;
  int64_t w_q = 0;
  // step found on the last sample, applied after the next one
  int64_t d_i = 0;
  int64_t d_q = 0;
};

// the CLEAN_CTRL fields, taken with one sample and governing the next
struct CleanCtrl {
  bool clean_enable = false;
  bool blank_enable = false;
  std::array<bool, 2> notch_enable{};
};

struct FeStats {
  uint32_t magnitude = 0;
  uint32_t power = 0;
  uint32_t saturated = 0;
  uint32_t blanked = 0;
  std::array<uint32_t, 16> hist_i{};
  std::array<uint32_t, 16> hist_q{};
};

struct FeSampleOut {
  int i = 0;
  int q = 0;
  bool blank = false;
  bool snap = false;
  int snap_i = 0;
  int snap_q = 0;
};

// one front end after alignment, one call per tick
class FeModel {
 public:
  FeConfig config;

  // restart the snapshot path on this sample, as a capture start in its tick does
  FeSampleOut process(int x_i, int x_q, bool restart = false, uint32_t restart_offset = 0);

  void set_dc_enable(bool enable);
  void restart_stats();

  // a sample whose tick meets a STAT_LEN write is left out of every window
  bool count_stats = true;

  // blanker and notch state as the registers show it
  uint64_t blank_estimate = 0;
  uint32_t blank_caps = 0;
  uint32_t cap_events = 0;
  uint64_t blanked_samples = 0;
  std::array<Notch, 2> notches;
  // the notches after the next output sample, whose input is already in the delay line
  std::array<Notch, 2> notches_ahead() const;

  int32_t dc_i = 0;
  int32_t dc_q = 0;
  uint32_t nco_offset = 0;
  uint32_t magnitude_estimate = 0;
  uint32_t threshold = 0;
  FeStats last_window;
  uint32_t stat_seq = 0;
  uint32_t sat_events = 0;
  uint64_t samples = 0;

  static int cos_table(int phase6);
  static int sin_table(int phase6);

 private:
  void update_stats(int x_i, int x_q, bool blank);
  int32_t remove_dc(int x, int32_t &dc) const;
  void clean(const CleanCtrl &governing, int64_t e_i, int64_t e_q, bool saturated, int64_t &c_i, int64_t &c_q,
             bool &blank);
  bool blank_decision(int64_t e_i, int64_t e_q, bool saturated);
  bool blanked(int64_t m) const;
  void notch(Notch &state, int64_t &u_i, int64_t &u_q, bool blank) const;
  int requantize(int32_t e) const;
  int quantize(int64_t y) const;

  FeStats window_;
  uint32_t window_count_ = 0;
  bool first_ = true;
  uint32_t phase_ = 0;
  int decimation_ = 0;
  bool primed_ = false;
  std::deque<std::pair<int64_t, int64_t>> history_;

  std::deque<std::pair<int64_t, int64_t>> delay_;
  // pulse sample and how far ahead of the output sample it reaches
  std::deque<std::pair<int64_t, int>> pulses_;
  CleanCtrl taken_;
  int64_t entered_ = 0;
  uint32_t settle_count_ = 0;
  uint32_t saturated_run_ = 0;
  // rate of saturated samples, 24 fraction bits
  int64_t saturation_rate_ = 0;
  uint32_t run_ = 0;
  int gap_ = 0;
  bool suspended_ = false;
};

// strobe pairing of up to three ports to the master windows, in port cycles
struct AlignTick {
  uint64_t cycle = 0;
  std::array<bool, 3> paired{};
  std::array<uint64_t, 3> strobe_cycle{};
};

class FeAlignModel {
 public:
  explicit FeAlignModel(int ports) : ports_(ports) {}

  // strobes seen at the ports, in cycle order
  void strobe(int port, uint64_t cycle);
  void finish();

  std::vector<AlignTick> ticks;
  std::array<uint32_t, 3> early{};
  std::array<uint32_t, 3> stale{};
  std::array<uint32_t, 3> underrun{};

 private:
  int ports_;
  std::array<bool, 3> any_{};
  std::array<uint64_t, 3> last_accepted_{};
  std::map<uint64_t, std::size_t> tick_at_;
  std::vector<std::pair<int, uint64_t>> pending_;
};

}  // namespace drn
