#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace drn {

struct FsyncJob {
  int channel = 0;
  int gen = 0;
  uint16_t seq = 0;
  int position = 0;
  int polarity = 0;
  uint16_t status = 0;
  uint64_t rx_count = 0;
  int64_t first_count = 0;
};

struct FsyncRead {
  std::array<int, 6> llr{};
  bool intact = false;
};

struct FsyncCounters {
  uint32_t stale = 0;
  uint32_t sync = 0;
  uint32_t slip = 0;
  uint32_t miss_loss = 0;
  uint32_t fail_loss = 0;
  uint32_t job_drop = 0;
  uint32_t invalid = 0;
};

// frame sync of every channel, one call per accepted event
class FsyncModel {
 public:
  explicit FsyncModel(int channels);

  int soft_shift = 0;
  int miss_limit = 1;
  int fail_limit = 1;

  static int soft_symbol(int32_t prompt, int shift);

  void start(int channel, int gen);
  void symbol(int channel, int gen, int32_t prompt, uint64_t epoch_count);
  void result(int channel, int gen, bool pass);
  FsyncRead read(int channel, uint16_t seq, int position, int symbol, bool last);

  std::deque<FsyncJob> jobs;
  struct Slip {
    int channel;
    int gen;
  };
  std::deque<Slip> slips;
  int syncs = 0;
  FsyncCounters counters;

  struct Candidate {
    bool open = false;
    int index = 0;
    int polarity = 0;
    int64_t opened = 0;
    uint16_t status = 0;
  };

  struct Channel {
    bool started = false;
    int gen = 0;
    int64_t count = 0;
    uint16_t history = 0;
    bool synced = false;
    int polarity = 0;
    int position = 0;
    int missed = 0;
    int failed = 0;
    int excluded = -1;
    std::array<Candidate, 4> candidates;
    std::array<int8_t, 1000> pending{};
    std::array<int8_t, 1000> ram{};
    std::vector<uint64_t> epochs;
    std::vector<uint16_t> frame_status;
    bool job_valid = false;
    uint16_t job_seq = 0;
    int64_t job_invalid_at = 0;
  };

  const Channel &channel(int index) const { return channels_[index]; }

 private:
  void queue_job(Channel &ch, int channel, int64_t first, int polarity, uint16_t status, uint64_t epoch_now);
  std::vector<Channel> channels_;
};

}  // namespace drn
