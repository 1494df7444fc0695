#pragma once

#include <cstdint>
#include <vector>

namespace drn {

struct SnapRequest {
  int input = 0;
  int prn = 0;
  int noncoh = 1;
  uint32_t nco_offset = 0;
  bool fresh = false;
};

struct SnapDescription {
  bool valid = false;
  int input = 0;
  int noncoh = 0;
  uint32_t length = 0;
  uint32_t nco_offset = 0;
  uint64_t start = 0;
};

// drn_snap at the transaction level: description, reuse decision and the sample store
class SnapModel {
 public:
  static constexpr uint32_t STORE = 229376;
  static constexpr uint32_t SAMPLES_PER_MS = 20460;
  static constexpr uint32_t PARTIAL = 1023;

  explicit SnapModel(int inputs = 3) : inputs_(inputs), store_(STORE, -1) {}

  static uint32_t capture_length(int noncoh);
  SnapRequest normalize(SnapRequest request) const;

  uint64_t age(uint64_t count) const;
  bool reusable(const SnapRequest &request, uint64_t count) const;

  // a served request: reuse sets the prn bit, a new capture clears the description first
  bool decide(const SnapRequest &request, uint64_t count);
  void capture_start(uint64_t start_count);
  void capture_sample(int value);
  void capture_end();
  void clear();
  // an IF_WORD write of one input: its description is cleared, and a capture of it in progress completes invalid
  // with the map cleared
  void if_write(int input);
  // an abort loses the word being filled, whose lanes keep their old contents
  void abort();

  // expected replay samples, -1 where the store was never written
  std::vector<int> replay(uint32_t start, uint32_t length) const;

  SnapDescription description;
  uint64_t prn_map = 0;
  uint32_t max_age = 30690000;
  uint32_t captures = 0;
  uint32_t reuses = 0;
  bool capturing = false;

 private:
  int inputs_;
  std::vector<int> store_;
  std::vector<int> word_;
  SnapRequest pending_;
  uint32_t written_ = 0;
  uint64_t start_ = 0;
  bool if_changed_ = false;
};

}  // namespace drn
