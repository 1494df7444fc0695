#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace drn {

constexpr uint32_t CRC24Q_POLY = 0x864CFB;

// bits in transmission order, no reflection, zero initial value
uint32_t crc24q(const std::vector<uint8_t> &bits, size_t count);

}  // namespace drn
