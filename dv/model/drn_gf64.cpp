#include "drn_gf64.h"

#include <stdexcept>

namespace drn {

namespace {

struct Tables {
  uint8_t exp[126];
  int log[64];
  Tables() {
    uint8_t value = 1;
    for (int power = 0; power < 63; power++) {
      exp[power] = value;
      exp[power + 63] = value;
      log[value] = power;
      value <<= 1;
      if (value & 0x40) value ^= 0x43;
    }
    log[0] = -1;
  }
};

const Tables &tables() {
  static const Tables instance;
  return instance;
}

}  // namespace

uint8_t Gf64::mul(uint8_t a, uint8_t b) {
  if (!a || !b) return 0;
  const auto &t = tables();
  return t.exp[t.log[a] + t.log[b]];
}

uint8_t Gf64::inv(uint8_t a) {
  if (!a) throw std::domain_error("inverse of zero in GF(64)");
  const auto &t = tables();
  return t.exp[(63 - t.log[a]) % 63];
}

int Gf64::log(uint8_t a) { return tables().log[a & 63]; }

uint8_t Gf64::exp(int power) { return tables().exp[((power % 63) + 63) % 63]; }

}  // namespace drn
