#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "drn_ldpc_code.h"

namespace drn {

// bit-exact model of the fixed-point extended min-sum decoder of drn_ldpc
class EmsDecoder {
 public:
  struct Entry {
    uint8_t symbol = 0;
    uint8_t metric = 0;
  };
  struct List {
    std::array<Entry, 16> entries;
    uint8_t max = 0;
  };
  using Dense = std::array<uint8_t, 64>;

  struct Result {
    Symbols decisions;
    std::vector<uint8_t> bits;  // message bit order, 486 bits
    int iterations = 0;
    bool converged = false;
  };

  explicit EmsDecoder(const LdpcCode &code);

  int offset = 3;
  int limit = 32;

  // soft[v][b] as read back from drn_fsync, b = 5 for the most significant bit
  Result decode(const std::vector<std::array<int, 6>> &soft, bool polarity) const;

  static List select(const Dense &metrics);
  Dense expand(const List &list) const;

 private:
  const LdpcCode &code_;
  std::array<int, 324> partner_;
  std::array<bool, 324> second_;
};

// the job queue of drn_ldpc, stepped once per cycle. Occupancy is that of the start of the cycle, so a job
// arriving while the head is taken from a full queue is dropped
class LdpcQueueModel {
 public:
  explicit LdpcQueueModel(int depth) : depth_(depth) {}

  // returns true when the arriving job is queued
  bool step(bool arrive, int id, bool take);

  std::deque<int> jobs;
  std::vector<int> taken;
  uint32_t arrivals = 0;
  uint32_t drop_full = 0;

 private:
  int depth_;
};

// soft values as drn_fsync stores them for a received codeword
std::vector<std::array<int, 6>> soft_from_received(const std::vector<double> &received, double scale);

}  // namespace drn
