#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace drn {

constexpr int RING_MSG = 0;
constexpr int RING_MEAS = 1;

// expected behaviour of one ring of the host ring writer, fed with what the
// bus and the register interface show, in order
class RingModel {
 public:
  RingModel(int ring, int entry_beats) : ring_(ring), beats_(entry_beats) {}

  // software side
  void configure(uint64_t base, int size_log2);
  void write_read_index(uint16_t value) { read_index = value; }
  void reset_ring();
  void resume_after_error();

  // an entry accepted at the input, with its beats as they must reach memory
  void offered(uint64_t tag, const std::vector<uint64_t> &beats);

  // one burst of this ring in issue order, with the response it got
  void burst(uint64_t addr, const std::vector<uint64_t> &data, bool okay);

  uint16_t issue_index = 0;
  uint16_t write_index = 0;
  uint16_t read_index = 0;
  bool draining = false;
  bool halted = false;
  uint64_t issued = 0;
  uint64_t published = 0;
  uint64_t bus_drops = 0;
  uint64_t offered_count = 0;
  std::vector<uint64_t> published_tags;
  std::vector<std::string> errors;

  uint64_t tag_of(const std::vector<uint64_t> &data) const;

  // advance interrupt test on the W and R now held
  bool passes_watermark(uint16_t watermark) const;

 private:
  void error(const std::string &text) {
    if (errors.size() < 10) errors.push_back(text);
  }
  int ring_;
  int beats_;
  uint64_t base_ = 0;
  int size_log2_ = 0;
  std::map<uint64_t, std::vector<uint64_t>> offered_;
  std::map<std::vector<uint64_t>, uint64_t> by_data_;
  uint64_t last_issued_tag_ = 0;
  bool any_issued_ = false;
  uint16_t slot_ = 0;
};

}  // namespace drn
