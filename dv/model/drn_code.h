#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace drn {

// drn_code_t: two Fibonacci LFSRs shifting towards bit 0
struct CodeParams {
  int prn = 0;
  uint16_t taps1 = 0;
  uint16_t taps2 = 0;
  uint16_t init1 = 0;
  uint16_t init2 = 0;
  uint16_t out1 = 0;
  uint16_t out2 = 0;
  int trunc1 = 0;
  int length = 0;
  uint32_t first_chips = 0;
  int ones = 0;
};

std::vector<uint8_t> code_chips(const CodeParams &code);
std::vector<CodeParams> load_codes(const std::string &path);

}  // namespace drn
