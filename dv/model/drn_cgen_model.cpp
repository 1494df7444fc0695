#include "drn_cgen_model.h"

namespace drn {

CgenModel::Register CgenModel::unpack(uint16_t value) {
  Register bits{};
  for (int stage = 0; stage < STAGES; stage++) bits[stage] = (value >> stage) & 1;
  return bits;
}

int CgenModel::masked_parity(const Register &bits, uint16_t mask) {
  int sum = 0;
  for (int stage = 0; stage < STAGES; stage++)
    if ((mask >> stage) & 1) sum ^= bits[stage];
  return sum;
}

// fibonacci step towards stage 0, feedback into the highest tap
void CgenModel::shift(Register &bits, uint16_t taps) {
  int highest = -1;
  for (int stage = 0; stage < STAGES; stage++)
    if ((taps >> stage) & 1) highest = stage;
  int feedback = masked_parity(bits, taps);
  for (int stage = 0; stage < STAGES - 1; stage++) bits[stage] = bits[stage + 1];
  bits[STAGES - 1] = 0;
  if (highest >= 0) bits[highest] = uint8_t(feedback);
}

void CgenModel::load(int slot, const CodeParams &code) {
  Slot &state = slots_[slot];
  state.code = code;
  state.lfsr1 = unpack(code.init1);
  state.lfsr2 = unpack(code.init2);
  state.index = 0;
  state.run1 = 0;
  state.loaded = true;
}

void CgenModel::advance(int slot) {
  Slot &state = slots_[slot];
  if (state.index == state.code.length - 1) {
    load(slot, state.code);
    return;
  }
  state.index++;
  state.run1++;
  if (state.run1 == state.code.trunc1) {
    state.lfsr1 = unpack(state.code.init1);
    state.run1 = 0;
  } else {
    shift(state.lfsr1, state.code.taps1);
  }
  shift(state.lfsr2, state.code.taps2);
}

int CgenModel::chip(int slot) const {
  const Slot &state = slots_[slot];
  return masked_parity(state.lfsr1, state.code.out1) ^ masked_parity(state.lfsr2, state.code.out2);
}

std::vector<uint8_t> CgenModel::period(const CodeParams &code) {
  CgenModel model(1);
  model.load(0, code);
  std::vector<uint8_t> chips(code.length);
  for (int n = 0; n < code.length; n++) {
    chips[n] = uint8_t(model.chip(0));
    model.advance(0);
  }
  return chips;
}

}  // namespace drn
