#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "drn_code.h"

namespace drn {

// per-slot state of drn_cgen, kept as arrays of stage bits
class CgenModel {
 public:
  static constexpr int STAGES = 14;

  explicit CgenModel(int slots) : slots_(slots) {}

  void load(int slot, const CodeParams &code);
  void advance(int slot);

  int chip(int slot) const;
  int index(int slot) const { return slots_[slot].index; }
  bool last(int slot) const { return slots_[slot].index == slots_[slot].code.length - 1; }
  bool loaded(int slot) const { return slots_[slot].loaded; }

  // one whole period from chip 0, for comparing against a table
  static std::vector<uint8_t> period(const CodeParams &code);

 private:
  using Register = std::array<uint8_t, STAGES>;

  struct Slot {
    CodeParams code;
    Register lfsr1{};
    Register lfsr2{};
    int index = 0;
    int run1 = 0;
    bool loaded = false;
  };

  static Register unpack(uint16_t value);
  static int masked_parity(const Register &bits, uint16_t mask);
  static void shift(Register &bits, uint16_t taps);

  std::vector<Slot> slots_;
};

}  // namespace drn
