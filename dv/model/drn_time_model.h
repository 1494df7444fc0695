#pragma once

#include <cstdint>
#include <deque>

namespace drn {

struct EventStamp {
  uint64_t count = 0;
  int phase = 0;
};

// drn_time cycle by cycle, with register effects entered at the cycle in which the write was answered
class TimeModel {
 public:
  static constexpr uint64_t SAMPLES_PER_SECOND = 61380000;
  static constexpr int BUSY_CYCLES = 67;
  static constexpr int EVENT_DEPTH = 4;

  void reset() { *this = TimeModel(); }

  // one clock cycle with the inputs sampled at its closing edge
  void cycle(bool sample_valid, bool event_level);

  void arm(uint64_t at, int64_t new_offset, uint64_t answer_cycle);
  void cancel();
  // a cancel answered in a given cycle, which wins over an adjustment applying in that cycle
  void cancel_at(uint64_t answer_cycle);
  void set_epochs(bool enable, uint64_t next, uint64_t period);
  void set_pps(bool enable, uint32_t delay, uint32_t width);
  bool busy(uint64_t cycle_index) const;
  bool armed(uint64_t cycle_index) const;
  bool pop_event();

  // outputs of the cycle just processed
  bool tick_valid = false;
  uint64_t tick_count = 0;
  bool epoch_valid = false;
  uint64_t epoch_count = 0;
  int64_t epoch_offset = 0;
  bool pps_out = false;
  bool pps_event = false;
  bool event_stamped = false;

  // state visible through registers
  uint64_t now = 0;
  int64_t offset = 0;
  uint64_t epoch_next = 0;
  uint64_t epoch_period = 6138000;
  bool epoch_enable = false;
  uint32_t epoch_skips = 0;
  std::deque<EventStamp> events;
  uint32_t event_overflows = 0;
  uint64_t samples = 0;
  uint64_t adjustments_applied = 0;

 private:
  void on_tick(uint64_t count);

  bool previous_valid_ = false;
  bool previous_event_ = false;
  bool seen_tick_ = false;
  uint64_t last_tick_cycle_ = 0;

  bool pending_ = false;
  uint64_t adjust_at_ = 0;
  int64_t adjust_offset_ = 0;
  uint64_t arm_cycle_ = 0;
  // an adjustment is committed this many cycles after its tick, and a cancel answered until then drops it
  static constexpr uint64_t COMMIT_CYCLES = 2;
  bool cancel_pending_ = false;
  uint64_t cancel_cycle_ = 0;

  std::deque<std::pair<uint64_t, EventStamp>> announcements_;
  std::deque<std::pair<uint64_t, int64_t>> announcement_offsets_;

  bool pps_enable_ = false;
  uint32_t pps_delay_ = 0;
  uint32_t pps_width_ = 61380000;
  bool rise_pending_ = false;
  uint64_t rise_at_ = 0;
  uint64_t high_until_ = 0;
};

}  // namespace drn
