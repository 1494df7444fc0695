#include "drn_fe_model.h"

#include <algorithm>
#include <cstdlib>

namespace drn {

namespace {

const int QUARTER[16] = {127, 126, 123, 120, 115, 109, 102, 94, 85, 76, 65, 54, 43, 31, 19, 6};

int64_t floor_shift(int64_t value, int shift) { return value >> shift; }

}  // namespace

int FeModel::cos_table(int phase6) {
  int quadrant = (phase6 >> 4) & 3;
  int j = phase6 & 15;
  switch (quadrant) {
    case 0: return QUARTER[j];
    case 1: return -QUARTER[15 - j];
    case 2: return -QUARTER[j];
    default: return QUARTER[15 - j];
  }
}

int FeModel::sin_table(int phase6) {
  int quadrant = (phase6 >> 4) & 3;
  int j = phase6 & 15;
  switch (quadrant) {
    case 0: return QUARTER[15 - j];
    case 1: return QUARTER[j];
    case 2: return -QUARTER[15 - j];
    default: return -QUARTER[j];
  }
}

void FeModel::set_dc_enable(bool enable) {
  config.dc_enable = enable;
  if (!enable) {
    dc_i = 0;
    dc_q = 0;
  }
}

void FeModel::restart_stats() {
  window_ = FeStats();
  window_count_ = 0;
}

int32_t FeModel::remove_dc(int x, int32_t &dc) const {
  int32_t e = x * 4096 - dc;
  if (config.dc_enable) dc += int32_t(floor_shift(e, config.dc_shift));
  return e;
}

int FeModel::requantize(int32_t e) const {
  int s = config.requant_shift;
  int64_t r = floor_shift(int64_t(e) + (int64_t(1) << (11 - s)), 12 - s);
  if (r > 7) r = 7;
  if (r < -7) r = -7;
  return int(r);
}

int FeModel::quantize(int64_t y) const {
  int64_t a = y < 0 ? -y : y;
  bool big = a >= int64_t(threshold);
  if (y >= 0) return big ? 1 : 0;
  return big ? -2 : -1;
}

void FeModel::update_stats(int x_i, int x_q, bool blank) {
  window_.magnitude += uint32_t(std::abs(x_i) + std::abs(x_q));
  window_.power += uint32_t(x_i * x_i + x_q * x_q);
  if (x_i == -8 || x_i == 7 || x_q == -8 || x_q == 7) window_.saturated++;
  if (blank) window_.blanked++;
  window_.hist_i[x_i & 15]++;
  window_.hist_q[x_q & 15]++;
  window_count_++;
  uint32_t length = config.stat_length ? config.stat_length : 1;
  if (window_count_ >= length) {
    last_window = window_;
    stat_seq = (stat_seq + 1) & 0xffff;
    if (window_.saturated > config.sat_limit) sat_events++;
    restart_stats();
  }
}

namespace {

int64_t saturate(int64_t value, int bits) {
  int64_t high = (int64_t(1) << (bits - 1)) - 1;
  int64_t low = -(int64_t(1) << (bits - 1));
  return value > high ? high : value < low ? low : value;
}

}  // namespace

bool FeModel::blank_decision(int64_t e_i, int64_t e_q, bool saturated) {
  int64_t a_i = floor_shift(e_i, 6);
  int64_t a_q = floor_shift(e_q, 6);
  uint64_t power = uint64_t(a_i * a_i + a_q * a_q);
  bool over = power * 4096 > blank_estimate * config.blank_thresh;
  saturated_run_ = saturated ? std::min(saturated_run_ + 1, 255u) : 0;
  bool clipped = config.blank_clip != 0 && saturated_run_ >= config.blank_clip;
  bool rare = saturated && config.blank_clip != 0 && saturation_rate_ * 64 < (int64_t(1) << 24);
  if (!clipped) saturation_rate_ += floor_shift((int64_t(saturated) << 24) - saturation_rate_, 14);
  bool armed = settle_count_ >= config.blank_settle;
  if (settle_count_ < 65535) settle_count_++;
  bool candidate = armed && (over || clipped || rare);

  bool pulse = false;
  if (!candidate) {
    if (uint32_t(gap_) >= config.blank_resume) {
      run_ = 0;
      gap_ = 0;
      suspended_ = false;
    } else {
      gap_++;
    }
  } else {
    gap_ = 0;
    if (!suspended_ && run_ == config.blank_cap) {
      suspended_ = true;
      blank_caps++;
      cap_events++;
    } else if (!suspended_) {
      pulse = true;
      run_++;
    }
  }

  int shift = pulse ? config.slow_shift : config.est_shift;
  int64_t step = floor_shift(int64_t(power * 256) - int64_t(blank_estimate), shift);
  blank_estimate = uint64_t(int64_t(blank_estimate) + step);
  return pulse;
}

void FeModel::notch(Notch &n, int64_t &u_i, int64_t &u_q, bool blank) const {
  int k = config.notch_pole;
  int64_t p_i = floor_shift(n.f_i * n.w_i - n.f_q * n.w_q, 16);
  int64_t p_q = floor_shift(n.f_i * n.w_q + n.f_q * n.w_i, 16);
  int64_t l_i = floor_shift(p_i, k);
  int64_t l_q = floor_shift(p_q, k);
  int64_t v_i = saturate(u_i - l_i, 17);
  int64_t v_q = saturate(u_q - l_q, 17);
  int64_t g_i = n.f_i * v_i + n.f_q * v_q;
  int64_t g_q = n.f_i * v_q - n.f_q * v_i;
  n.f_i = saturate(u_i + (p_i - l_i), 24);
  n.f_q = saturate(u_q + (p_q - l_q), 24);

  // the step of the previous sample, kept only inside the unit circle
  int64_t t_i = saturate(n.w_i + n.d_i, 18);
  int64_t t_q = saturate(n.w_q + n.d_q, 18);
  if (t_i * t_i + t_q * t_q <= (int64_t(1) << 32)) {
    n.w_i = t_i;
    n.w_q = t_q;
  }
  n.d_i = blank ? 0 : floor_shift(g_i, 8 + config.notch_step);
  n.d_q = blank ? 0 : floor_shift(g_q, 8 + config.notch_step);
  u_i = v_i;
  u_q = v_q;
}

// blanker decision on the entering sample, window and notches on the one 17 samples older, all under the
// CLEAN_CTRL value taken with the sample before
bool FeModel::blanked(int64_t m) const {
  for (const auto &[pulse, reach] : pulses_)
    if (pulse >= m - config.blank_post && pulse <= m + reach) return true;
  return false;
}

void FeModel::clean(const CleanCtrl &governing, int64_t e_i, int64_t e_q, bool saturated, int64_t &c_i, int64_t &c_q,
                    bool &blank) {
  int64_t j = entered_++;
  delay_.push_back({e_i, e_q});
  if (delay_.size() > 18) delay_.pop_front();
  bool blanking = governing.clean_enable && governing.blank_enable;
  if (!blanking) {
    blank_estimate = 0;
    settle_count_ = 0;
    saturated_run_ = 0;
    saturation_rate_ = 0;
    run_ = 0;
    gap_ = 0;
    suspended_ = false;
    pulses_.clear();
  } else if (blank_decision(e_i, e_q, saturated)) {
    // a clipped pulse reaches back over its saturated row, as far as the delay line holds
    bool clipped = config.blank_clip != 0 && saturated_run_ >= config.blank_clip;
    int reach = clipped ? std::max(config.blank_pre, std::min(int(saturated_run_) - 1, 15)) : config.blank_pre;
    pulses_.push_back({j, reach});
  }
  for (int k = 0; k < 2; k++)
    if (!governing.clean_enable || !governing.notch_enable[k]) notches[k] = Notch();
  if (!governing.clean_enable) {
    c_i = e_i;
    c_q = e_q;
    blank = false;
    return;
  }

  int64_t m = j - 17;
  int64_t u_i = 0;
  int64_t u_q = 0;
  if (m >= 0) {
    u_i = delay_.front().first;
    u_q = delay_.front().second;
  }
  while (!pulses_.empty() && pulses_.front().first < m - config.blank_post) pulses_.pop_front();
  blank = blanked(m);
  if (blank) {
    u_i = 0;
    u_q = 0;
  }
  for (int k = 0; k < 2; k++)
    if (governing.notch_enable[k]) notch(notches[k], u_i, u_q, blank);
  c_i = u_i;
  c_q = u_q;
}

std::array<Notch, 2> FeModel::notches_ahead() const {
  std::array<Notch, 2> ahead = notches;
  for (int k = 0; k < 2; k++)
    if (!taken_.clean_enable || !taken_.notch_enable[k]) ahead[k] = Notch();
  if (!taken_.clean_enable) return ahead;
  int64_t m = entered_ - 17;
  int64_t u_i = 0;
  int64_t u_q = 0;
  int64_t oldest = entered_ - int64_t(delay_.size());
  if (m >= 0 && m >= oldest) {
    u_i = delay_[size_t(m - oldest)].first;
    u_q = delay_[size_t(m - oldest)].second;
  }
  bool blank = taken_.blank_enable && blanked(m);
  if (blank) {
    u_i = 0;
    u_q = 0;
  }
  for (int k = 0; k < 2; k++)
    if (taken_.notch_enable[k]) notch(ahead[k], u_i, u_q, blank);
  return ahead;
}

FeSampleOut FeModel::process(int x_i, int x_q, bool restart, uint32_t restart_offset) {
  FeSampleOut out;

  // dc removal, cleaning and correlator output
  int64_t e_i = remove_dc(x_i, dc_i);
  int64_t e_q = remove_dc(x_q, dc_q);
  bool blank = false;
  bool saturated = x_i == -8 || x_i == 7 || x_q == -8 || x_q == 7;
  CleanCtrl governing = taken_;
  taken_ = CleanCtrl{config.clean_enable, config.blank_enable, config.notch_enable};
  clean(governing, e_i, e_q, saturated, e_i, e_q, blank);
  out.i = requantize(int32_t(e_i));
  out.q = requantize(int32_t(e_q));
  out.blank = blank;
  if (blank) blanked_samples++;

  // statistics on the aligned codes, with the blank flag of the same tick
  if (count_stats) update_stats(x_i, x_q, blank);

  // snapshot nco, first sample after reset counts as a restart with no offset
  if (first_) {
    restart = true;
    restart_offset = 0;
    first_ = false;
  }
  if (restart) {
    nco_offset = restart_offset;
    phase_ = 0;
    decimation_ = 0;
    primed_ = false;
    history_.clear();
  }
  int phase6 = int(phase_ >> 26);
  int c = cos_table(phase6);
  int s = sin_table(phase6);
  int64_t m_i = floor_shift(e_i, 8);
  int64_t m_q = floor_shift(e_q, 8);
  history_.push_back({m_i * c + m_q * s, m_q * c - m_i * s});
  if (history_.size() > 5) history_.pop_front();

  if (decimation_ == 1) {
    if (primed_ && history_.size() == 5) {
      static const int weight[5] = {1, 2, 3, 2, 1};
      int64_t y_i = 0;
      int64_t y_q = 0;
      for (int k = 0; k < 5; k++) {
        y_i += weight[k] * history_[k].first;
        y_q += weight[k] * history_[k].second;
      }
      out.snap = true;
      out.snap_i = quantize(y_i);
      out.snap_q = quantize(y_q);
      int64_t total = (y_i < 0 ? -y_i : y_i) + (y_q < 0 ? -y_q : y_q);
      int64_t step = floor_shift(total * 256 - int64_t(magnitude_estimate), 10);
      magnitude_estimate = uint32_t(int64_t(magnitude_estimate) + step) & 0x7fffffffu;
      threshold = (magnitude_estimate >> 9) + (magnitude_estimate >> 11);
    }
    primed_ = true;
  }
  decimation_ = (decimation_ + 1) % 3;
  phase_ += config.if_word + nco_offset;
  samples++;
  return out;
}

void FeAlignModel::strobe(int port, uint64_t cycle) {
  if (any_[port] && cycle - last_accepted_[port] < 10) {
    early[port]++;
    return;
  }
  any_[port] = true;
  last_accepted_[port] = cycle;
  if (port == 0) {
    AlignTick tick;
    tick.cycle = cycle;
    tick.paired[0] = true;
    tick.strobe_cycle[0] = cycle;
    tick_at_[cycle] = ticks.size();
    ticks.push_back(tick);
  }
  pending_.push_back({port, cycle});
}

// pairs every accepted strobe once all strobes are known
void FeAlignModel::finish() {
  for (const auto &[port, cycle] : pending_) {
    if (port == 0) continue;
    auto window = tick_at_.upper_bound(cycle);
    if (window == tick_at_.begin()) {
      stale[port]++;
      continue;
    }
    --window;
    if (cycle - window->first > 9) {
      stale[port]++;
      continue;
    }
    AlignTick &tick = ticks[window->second];
    tick.paired[port] = true;
    tick.strobe_cycle[port] = cycle;
  }
  pending_.clear();
  for (auto &tick : ticks)
    for (int port = 1; port < ports_; port++)
      if (!tick.paired[port]) underrun[port]++;
}

}  // namespace drn
