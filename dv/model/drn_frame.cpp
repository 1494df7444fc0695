#include "drn_frame.h"

#include <fstream>
#include <sstream>
#include <stdexcept>

#include "drn_crc.h"

namespace drn {

namespace {

void put_field(Bits486 &bits, int first, int width, uint32_t value) {
  for (int b = 0; b < width; b++) bits[first + b] = (value >> (width - 1 - b)) & 1;
}

uint32_t get_field(const Bits486 &bits, int first, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; b++) value = (value << 1) | (bits[first + b] & 1);
  return value;
}

}  // namespace

void set_crc(Bits486 &bits) { put_field(bits, CRC_SPAN_BITS, 24, crc24q(bits, CRC_SPAN_BITS)); }

bool crc_ok(const Bits486 &bits) { return get_field(bits, CRC_SPAN_BITS, 24) == crc24q(bits, CRC_SPAN_BITS); }

int message_type(const Bits486 &bits) { return int(get_field(bits, 0, 6)); }

uint32_t message_sow(const Bits486 &bits) { return get_field(bits, 6, 20); }

Message make_message(int type, uint32_t sow, std::mt19937 &rng) {
  Message message;
  message.type = type;
  message.sow = sow;
  message.bits.assign(MESSAGE_BITS, 0);
  put_field(message.bits, 0, 6, uint32_t(type));
  put_field(message.bits, 6, 20, sow);
  for (int b = 26; b < CRC_SPAN_BITS; b++) message.bits[b] = rng() & 1;
  set_crc(message.bits);
  return message;
}

Symbols bits_to_symbols(const std::vector<uint8_t> &bits) {
  Symbols symbols(bits.size() / 6, 0);
  for (size_t k = 0; k < symbols.size(); k++)
    for (int b = 0; b < 6; b++) symbols[k] = uint8_t((symbols[k] << 1) | (bits[6 * k + b] & 1));
  return symbols;
}

std::vector<uint8_t> symbols_to_bits(const Symbols &symbols) {
  std::vector<uint8_t> bits(symbols.size() * 6);
  for (size_t k = 0; k < symbols.size(); k++)
    for (int b = 0; b < 6; b++) bits[6 * k + b] = (symbols[k] >> (5 - b)) & 1;
  return bits;
}

std::vector<uint8_t> frame_bits(uint16_t status, const Symbols &codeword) {
  std::vector<uint8_t> bits;
  bits.reserve(FRAME_SYMBOLS);
  for (int b = 15; b >= 0; b--) bits.push_back((SYNC_PATTERN >> b) & 1);
  for (int b = 11; b >= 0; b--) bits.push_back((status >> b) & 1);
  auto data = symbols_to_bits(codeword);
  bits.insert(bits.end(), data.begin(), data.end());
  return bits;
}

std::vector<CaseCodeword> load_codewords(const std::string &path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  std::vector<CaseCodeword> codewords;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    CaseCodeword codeword;
    int crc = 0;
    std::string hex;
    fields >> codeword.kind >> crc >> hex;
    if (!fields || hex.size() != 2 * LDPC_N) throw std::runtime_error("bad codeword line in " + path);
    codeword.crc_ok = crc != 0;
    for (int k = 0; k < LDPC_N; k++) codeword.symbols.push_back(uint8_t(std::stoi(hex.substr(2 * k, 2), nullptr, 16)));
    codewords.push_back(codeword);
  }
  return codewords;
}

}  // namespace drn
