#pragma once

#include <cstdint>

namespace drn {

// GF(64) over x^6 + x + 1, bit i of a symbol is the coefficient of alpha^i
class Gf64 {
 public:
  static uint8_t add(uint8_t a, uint8_t b) { return a ^ b; }
  static uint8_t mul(uint8_t a, uint8_t b);
  static uint8_t inv(uint8_t a);
  static uint8_t div(uint8_t a, uint8_t b) { return mul(a, inv(b)); }
  static int log(uint8_t a);
  static uint8_t exp(int power);
};

}  // namespace drn
