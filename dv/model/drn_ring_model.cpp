#include "drn_ring_model.h"

#include <cstdio>

namespace drn {

void RingModel::configure(uint64_t base, int size_log2) {
  uint64_t bytes = uint64_t(beats_) * 8;
  base_ = base & ~(bytes - 1);
  size_log2_ = size_log2;
}

void RingModel::reset_ring() {
  draining = false;
  slot_ = 0;
  issue_index = 0;
  write_index = 0;
  read_index = 0;
  halted = false;
}

// the failed entry and every later outstanding one are gone, so issue restarts at W
void RingModel::resume_after_error() {
  draining = false;
  issue_index = write_index;
  slot_ = write_index;
  halted = false;
}

void RingModel::offered(uint64_t tag, const std::vector<uint64_t> &beats) {
  offered_[tag] = beats;
  by_data_[beats] = tag;
  offered_count++;
}

uint64_t RingModel::tag_of(const std::vector<uint64_t> &data) const {
  auto found = by_data_.find(data);
  return found == by_data_.end() ? ~0ull : found->second;
}

bool RingModel::passes_watermark(uint16_t watermark) const {
  return watermark <= 1 || uint16_t(write_index - read_index) >= watermark;
}

void RingModel::burst(uint64_t addr, const std::vector<uint64_t> &data, bool okay) {
  char text[160];
  uint64_t bytes = uint64_t(beats_) * 8;
  uint64_t expect = base_ + uint64_t(slot_ & ((1u << size_log2_) - 1)) * bytes;
  if (addr != expect) {
    std::snprintf(text, sizeof text, "ring %d burst %llu at %llx, expected %llx (I %u)", ring_,
                  (unsigned long long)issued, (unsigned long long)addr, (unsigned long long)expect, slot_);
    error(text);
  }
  if (uint16_t(slot_ - read_index) >= (1u << size_log2_)) {
    std::snprintf(text, sizeof text, "ring %d issued entry %u on a full ring (R %u)", ring_, slot_, read_index);
    error(text);
  }
  uint64_t tag = tag_of(data);
  if (tag == ~0ull) {
    std::snprintf(text, sizeof text, "ring %d burst %llu carries data of no offered entry", ring_,
                  (unsigned long long)issued);
    error(text);
  } else {
    if (any_issued_ && tag <= last_issued_tag_) {
      std::snprintf(text, sizeof text, "ring %d entry %llu issued after entry %llu", ring_, (unsigned long long)tag,
                    (unsigned long long)last_issued_tag_);
      error(text);
    }
    last_issued_tag_ = tag;
    any_issued_ = true;
  }
  slot_++;
  issued++;

  // bursts retired while draining were granted before the error
  if (draining) {
    bus_drops++;
  } else if (okay) {
    issue_index++;
    write_index++;
    published++;
    published_tags.push_back(tag);
  } else {
    draining = true;
    halted = true;
    bus_drops++;
    issue_index = write_index;
  }
}

}  // namespace drn
