#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "drn_frame.h"

namespace drn {

constexpr int LDPC_ROWS = 81;
constexpr int LDPC_ROW_WEIGHT = 4;

struct CheckEntry {
  int column = 0;
  uint8_t coeff = 0;
};

using CheckRow = std::array<CheckEntry, LDPC_ROW_WEIGHT>;

class LdpcCode {
 public:
  static LdpcCode load(const std::string &path);

  bool syndrome_zero(const Symbols &codeword) const;
  Symbols encode(const Symbols &message) const;

  std::array<CheckRow, LDPC_ROWS> rows;

  // edges of each column as (row, slot in row)
  std::vector<std::vector<std::pair<int, int>>> columns;

 private:
  void index_columns();
  void invert_parity();
  std::vector<std::vector<uint8_t>> parity_inverse_;
};

// channel bit to log-likelihood ratio log P(0) / P(1)
std::vector<double> awgn_llrs(const std::vector<uint8_t> &bits, double ebn0_db, double rate, std::mt19937 &rng,
                              std::vector<double> *received = nullptr);

struct DecodeResult {
  Symbols symbols;
  int iterations = 0;
  bool converged = false;
};

// floating-point belief propagation in the Walsh-Hadamard domain, used as the
// reference for the frame error rate of the fixed-point decoder
DecodeResult decode_float(const LdpcCode &code, const std::vector<double> &bit_llrs, int max_iterations);

}  // namespace drn
