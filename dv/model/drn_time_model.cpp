#include "drn_time_model.h"

namespace drn {

bool TimeModel::busy(uint64_t cycle_index) const {
  return pending_ && cycle_index >= arm_cycle_ && cycle_index < arm_cycle_ + BUSY_CYCLES;
}

bool TimeModel::armed(uint64_t cycle_index) const {
  return pending_ && cycle_index >= arm_cycle_ + BUSY_CYCLES;
}

void TimeModel::arm(uint64_t at, int64_t new_offset, uint64_t answer_cycle) {
  pending_ = true;
  adjust_at_ = at;
  adjust_offset_ = new_offset;
  arm_cycle_ = answer_cycle;
}

void TimeModel::cancel() { pending_ = false; }

void TimeModel::cancel_at(uint64_t answer_cycle) {
  cancel_pending_ = true;
  cancel_cycle_ = answer_cycle;
}

void TimeModel::set_epochs(bool enable, uint64_t next, uint64_t period) {
  epoch_enable = enable;
  epoch_next = next;
  epoch_period = period;
}

void TimeModel::set_pps(bool enable, uint32_t delay, uint32_t width) {
  pps_enable_ = enable;
  pps_delay_ = delay;
  pps_width_ = width;
}

bool TimeModel::pop_event() {
  if (events.empty()) return false;
  events.pop_front();
  return true;
}

void TimeModel::on_tick(uint64_t count) {
  // adjustment first, so the pps test of this sample already uses it
  if (pending_ && now + 1 >= arm_cycle_ + BUSY_CYCLES && count >= adjust_at_) {
    pending_ = false;
    if (cancel_pending_ && cancel_cycle_ <= now + COMMIT_CYCLES) {
      cancel_pending_ = false;
    } else {
      offset = adjust_offset_;
      adjustments_applied++;
    }
  }

  // R(c) = c + offset as a signed value, so a negative receiver time is a whole second too
  int64_t residue = offset % int64_t(SAMPLES_PER_SECOND);
  if (residue < 0) residue += int64_t(SAMPLES_PER_SECOND);
  uint64_t receiver = count % SAMPLES_PER_SECOND + uint64_t(residue);
  if (pps_enable_ && receiver % SAMPLES_PER_SECOND == 0) {
    rise_pending_ = true;
    rise_at_ = now + pps_delay_ + 3;
  }

  if (epoch_enable) {
    uint64_t target = count + 2;
    if (epoch_next == target) {
      int64_t recorded = armed(now) && adjust_at_ <= epoch_next ? adjust_offset_ : offset;
      announcements_.push_back({now + 2, EventStamp{epoch_next, 0}});
      announcement_offsets_.push_back({now + 2, recorded});
      epoch_next += epoch_period;
    } else if (epoch_next < target) {
      epoch_skips++;
      epoch_next += epoch_period;
    }
  }
}

void TimeModel::cycle(bool sample_valid, bool event_level) {
  if (cancel_pending_ && now >= cancel_cycle_) {
    cancel_pending_ = false;
    pending_ = false;
  }
  tick_valid = previous_valid_;
  epoch_valid = false;
  pps_event = false;
  event_stamped = false;
  if (tick_valid) {
    tick_count = samples++;
    on_tick(tick_count);
    seen_tick_ = true;
    last_tick_cycle_ = now;
  }
  previous_valid_ = sample_valid;

  if (!announcements_.empty() && announcements_.front().first == now) {
    epoch_valid = true;
    epoch_count = announcements_.front().second.count;
    epoch_offset = announcement_offsets_.front().second;
    announcements_.pop_front();
    announcement_offsets_.pop_front();
  }

  if (rise_pending_ && rise_at_ == now) {
    rise_pending_ = false;
    pps_event = true;
    high_until_ = now + pps_width_;
  }
  pps_out = now < high_until_;

  if (event_level && !previous_event_) {
    EventStamp stamp;
    stamp.count = seen_tick_ ? tick_count : 0;
    stamp.phase = seen_tick_ ? int(now - last_tick_cycle_ > 15 ? 15 : now - last_tick_cycle_) : 15;
    if (events.size() < EVENT_DEPTH) {
      events.push_back(stamp);
      event_stamped = true;
    } else {
      event_overflows++;
    }
  }
  previous_event_ = event_level;
  now++;
}

}  // namespace drn
