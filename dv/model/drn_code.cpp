#include "drn_code.h"

#include <fstream>
#include <sstream>
#include <stdexcept>

namespace drn {

namespace {

int parity(uint32_t value) { return __builtin_popcount(value) & 1; }

int top_bit(uint16_t taps) { return taps ? 31 - __builtin_clz(taps) : 0; }

}  // namespace

// the feedback enters at the highest tap position, LFSR 1 reloads after trunc1 chips
std::vector<uint8_t> code_chips(const CodeParams &code) {
  std::vector<uint8_t> chips(code.length);
  uint16_t state1 = code.init1;
  uint16_t state2 = code.init2;
  int run1 = 0;
  for (int index = 0; index < code.length; index++) {
    chips[index] = uint8_t(parity(state1 & code.out1) ^ parity(state2 & code.out2));
    run1++;
    if (run1 == code.trunc1) {
      state1 = code.init1;
      run1 = 0;
    } else {
      state1 = uint16_t((state1 >> 1) | (parity(state1 & code.taps1) << top_bit(code.taps1)));
    }
    state2 = uint16_t((state2 >> 1) | (parity(state2 & code.taps2) << top_bit(code.taps2)));
  }
  return chips;
}

std::vector<CodeParams> load_codes(const std::string &path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  std::vector<CodeParams> codes;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    CodeParams code;
    fields >> code.prn >> std::hex >> code.taps1 >> code.taps2 >> code.init1 >> code.init2 >> code.out1 >> code.out2 >>
        std::dec >> code.trunc1 >> code.length >> std::hex >> code.first_chips >> std::dec >> code.ones;
    if (!fields) throw std::runtime_error("bad code line in " + path);
    codes.push_back(code);
  }
  return codes;
}

}  // namespace drn
