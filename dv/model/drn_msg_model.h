#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace drn {

struct DecodedFrame {
  int channel = 0;
  int gen = 0;
  uint16_t seq = 0;
  int polarity = 0;
  uint16_t status = 0;
  uint64_t rx_count = 0;
  int iterations = 0;
  bool converged = true;
  std::vector<uint8_t> bits;  // message bit order, 486 bits
};

struct MsgEntry {
  int channel = 0;
  int gen = 0;
  int prn = 0;
  int type = 0;
  uint32_t sow = 0;
  uint16_t status = 0;
  int iterations = 0;
  int flags = 0;
  uint16_t seq = 0;
  uint64_t rx_count = 0;
  std::vector<uint8_t> bits;
};

enum class MsgOutcome { Stale, NoConvergence, CrcFail, SowRange, Masked, Released };

struct MsgDecision {
  MsgOutcome outcome = MsgOutcome::Stale;
  bool pass = false;
  bool drop_event = false;
  MsgEntry entry;
};

struct MsgCounters {
  uint32_t release = 0;
  uint32_t stale = 0;
  uint32_t noconv = 0;
  uint32_t crc = 0;
  uint32_t sow = 0;
  uint32_t masked = 0;
  uint32_t sow_jump = 0;
};

class MsgModel {
 public:
  explicit MsgModel(int channels) : channels_(channels) {}

  void start(int channel, int gen, int prn);
  MsgDecision decide(const DecodedFrame &frame);

  uint64_t type_mask = ~0ull;
  MsgCounters counters;

 private:
  struct Channel {
    bool started = false;
    int gen = 0;
    int prn = 0;
    bool reference = false;
    uint32_t ref_sow = 0;
    uint16_t ref_seq = 0;
  };
  std::vector<Channel> channels_;
};

}  // namespace drn
