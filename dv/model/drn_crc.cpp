#include "drn_crc.h"

namespace drn {

uint32_t crc24q(const std::vector<uint8_t> &bits, size_t count) {
  uint32_t crc = 0;
  for (size_t n = 0; n < count; n++) {
    uint32_t top = ((crc >> 23) & 1) ^ (bits[n] & 1);
    crc = (crc << 1) & 0xFFFFFF;
    if (top) crc ^= CRC24Q_POLY;
  }
  return crc;
}

}  // namespace drn
