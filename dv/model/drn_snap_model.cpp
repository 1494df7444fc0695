#include "drn_snap_model.h"

namespace drn {

uint32_t SnapModel::capture_length(int noncoh) { return uint32_t(noncoh + 1) * SAMPLES_PER_MS + PARTIAL; }

SnapRequest SnapModel::normalize(SnapRequest request) const {
  if (request.noncoh > 10) request.noncoh = 10;
  if (request.input >= inputs_) request.input = 0;
  return request;
}

uint64_t SnapModel::age(uint64_t count) const {
  uint64_t value = count - description.start;
  return value > 0xffffffffull ? 0xffffffffull : value;
}

bool SnapModel::reusable(const SnapRequest &raw, uint64_t count) const {
  SnapRequest request = normalize(raw);
  return description.valid && !request.fresh && request.input == description.input &&
         request.nco_offset == description.nco_offset && request.noncoh <= description.noncoh &&
         age(count) <= max_age && !((prn_map >> request.prn) & 1);
}

bool SnapModel::decide(const SnapRequest &raw, uint64_t count) {
  SnapRequest request = normalize(raw);
  if (reusable(request, count)) {
    prn_map |= uint64_t(1) << request.prn;
    reuses++;
    return true;
  }
  clear();
  pending_ = request;
  capturing = true;
  if_changed_ = false;
  return false;
}

void SnapModel::capture_start(uint64_t start_count) {
  start_ = start_count;
  written_ = 0;
  word_.clear();
  prn_map = uint64_t(1) << pending_.prn;
}

// a word reaches the store with its 64th sample or the capture's last one
void SnapModel::capture_sample(int value) {
  uint32_t length = capture_length(pending_.noncoh);
  if (!capturing || written_ >= length) return;
  word_.push_back(value);
  written_++;
  if (written_ % 64 == 0 || written_ == length) {
    uint32_t first = written_ - uint32_t(word_.size());
    for (uint32_t lane = 0; lane < uint32_t(word_.size()); lane++) store_[first + lane] = word_[lane];
    word_.clear();
  }
}

void SnapModel::capture_end() {
  capturing = false;
  captures++;
  if (if_changed_) {
    prn_map = 0;
    return;
  }
  description.valid = true;
  description.input = pending_.input;
  description.noncoh = pending_.noncoh;
  description.length = capture_length(pending_.noncoh);
  description.nco_offset = pending_.nco_offset;
  description.start = start_;
}

void SnapModel::if_write(int input) {
  if (description.valid && description.input == input) clear();
  if (capturing && pending_.input == input) if_changed_ = true;
}

void SnapModel::clear() {
  description = SnapDescription();
  prn_map = 0;
  capturing = false;
}

void SnapModel::abort() {
  word_.clear();
  clear();
}

std::vector<int> SnapModel::replay(uint32_t start, uint32_t length) const {
  std::vector<int> samples(length);
  for (uint32_t k = 0; k < length; k++) samples[k] = store_[(start + k) % STORE];
  return samples;
}

}  // namespace drn
