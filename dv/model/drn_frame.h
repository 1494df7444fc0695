#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

namespace drn {

constexpr int FRAME_SYMBOLS = 1000;
constexpr int SYNC_SYMBOLS = 16;
constexpr int STATUS_SYMBOLS = 12;
constexpr int CODEWORD_OFFSET = SYNC_SYMBOLS + STATUS_SYMBOLS;
constexpr int CODEWORD_BITS = 972;
constexpr int MESSAGE_BITS = 486;
constexpr int CRC_SPAN_BITS = 462;
constexpr uint16_t SYNC_PATTERN = 0xEB90;
constexpr uint32_t SOW_LIMIT = 604800;
constexpr int LDPC_N = 162;
constexpr int LDPC_K = 81;

using Bits486 = std::vector<uint8_t>;
using Symbols = std::vector<uint8_t>;

struct Message {
  int type = 0;
  uint32_t sow = 0;
  Bits486 bits;
};

// message bits with a valid crc-24q over the first 462
Message make_message(int type, uint32_t sow, std::mt19937 &rng);
void set_crc(Bits486 &bits);
bool crc_ok(const Bits486 &bits);
int message_type(const Bits486 &bits);
uint32_t message_sow(const Bits486 &bits);

// bit 6k is the most significant bit of symbol k
Symbols bits_to_symbols(const std::vector<uint8_t> &bits);
std::vector<uint8_t> symbols_to_bits(const Symbols &symbols);

// 1,000 hard symbols of a frame: sync, status (first symbol in bit 11), codeword
std::vector<uint8_t> frame_bits(uint16_t status, const Symbols &codeword);

// one codeword of dv/tests/cases/ldpc_codewords.txt
struct CaseCodeword {
  std::string kind;
  bool crc_ok = false;
  Symbols symbols;
};
std::vector<CaseCodeword> load_codewords(const std::string &path);

}  // namespace drn
