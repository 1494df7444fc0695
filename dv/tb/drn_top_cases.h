#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vdrn_top_small.h"
#include "Vdrn_top_small___024root.h"
#include "drn_axi.h"
#include "drn_bench.h"
#include "drn_frame.h"
#include "drn_ldpc_code.h"
#include "drn_ldpc_model.h"
#include "drn_msg_model.h"
#include "drn_pack.h"
#include "drn_regs.h"
#include "drn_signal.h"

namespace drn {

constexpr int SOFT_MAX = 31;
// codeword symbols of a preloaded frame that still arrive as samples
constexpr int ARRIVING = 4;

inline uint64_t low26(int64_t value) { return uint64_t(value) & ((1ull << 26) - 1); }

inline const Layout &fsync_state_layout() {
  static const Layout layout{{"index", 10},    {"lap", 16},        {"staging", 42}, {"history", 16},
                             {"synced", 1},    {"polarity", 1},    {"sync_index", 10}, {"missed", 4},
                             {"failed", 4},    {"excluded", 1},    {"excluded_index", 10}, {"status", 12},
                             {"epoch_start", 26}, {"epoch_prev", 26}, {"candidates", 200}};
  return layout;
}

// a frame as software will see it, with the hard symbols the satellite sends
struct CaseFrame {
  std::vector<uint8_t> message;
  uint16_t status = 0;
  std::vector<uint8_t> bits;
};

inline CaseFrame make_frame(const LdpcCode &code, std::mt19937 &rng, int type, uint32_t sow, bool crc_good) {
  CaseFrame frame;
  Message message = make_message(type, sow, rng);
  frame.message = message.bits;
  if (!crc_good) frame.message[200] ^= 1;
  frame.status = uint16_t(rng() & 0xfff);
  auto codeword = code.encode(bits_to_symbols(frame.message));
  frame.bits = frame_bits(frame.status, codeword);
  return frame;
}

// the frame that follows: sync and status, then a random codeword
inline std::vector<uint8_t> next_frame_bits(std::mt19937 &rng) {
  Symbols codeword(LDPC_N);
  for (auto &symbol : codeword) symbol = uint8_t(rng() & 63);
  return frame_bits(uint16_t(rng() & 0xfff), codeword);
}

inline int soft_symbol(uint8_t bit) { return bit ? -SOFT_MAX : SOFT_MAX; }

// symbols from channel count `from` on: the frame's last codeword symbols, then `after`
inline void plan_stream(Satellite &sat, long first_symbol, int from, const CaseFrame &frame,
                        const std::vector<uint8_t> &after) {
  auto &symbols = sat.symbols;
  long base = first_symbol + from;
  for (int k = 0; k < ARRIVING; k++) symbols[size_t(base + k)] = frame.bits[size_t(FRAME_SYMBOLS - ARRIVING + k)];
  for (size_t k = 0; k < after.size() && base + ARRIVING + long(k) < long(symbols.size()); k++)
    symbols[size_t(base + ARRIVING + long(k))] = after[k];
}

// codeword soft values as the decoder reads them from a ring stored with the given polarity
inline std::vector<std::array<int, 6>> stored_codeword(const CaseFrame &frame, int polarity) {
  std::vector<std::array<int, 6>> values(LDPC_N);
  for (int m = 0; m < LDPC_N; m++)
    for (int b = 0; b < 6; b++)
      values[size_t(m)][size_t(5 - b)] = soft_symbol(frame.bits[size_t(CODEWORD_OFFSET + 6 * m + b)] ^ polarity);
  return values;
}

// frame sync RAMs of the small build, written through the wrappers' backdoor
class FsyncBackdoor {
 public:
  explicit FsyncBackdoor(Vdrn_top_small &top) : top_(top) {}

  Bits read_state(int channel) {
    auto &word = root()->drn_top_small__DOT__u_top__DOT__u_fsync__DOT__u_chan__DOT__u_state__DOT__g_flops__DOT__mem[channel];
    Bits bits = fsync_state_layout().make();
    for (int w = 0; w < 12; w++) bits.word(w) = word[w];
    return bits;
  }

  void write_state(int channel, const Bits &bits) {
    auto &word = root()->drn_top_small__DOT__u_top__DOT__u_fsync__DOT__u_chan__DOT__u_state__DOT__g_flops__DOT__mem[channel];
    for (int w = 0; w < 12; w++) word[w] = bits.word(w) & (w == 11 ? 0x7ffffffu : 0xffffffffu);
  }

  int next_index(int channel) { return int(fsync_state_layout().get(read_state(channel), "index")); }

  void write_ring_word(int channel, int word, uint64_t value) {
    auto &even = root()->drn_top_small__DOT__u_top__DOT__u_fsync__DOT__u_ring__DOT__u_even__DOT__g_flops__DOT__mem;
    auto &odd = root()->drn_top_small__DOT__u_top__DOT__u_fsync__DOT__u_ring__DOT__u_odd__DOT__g_flops__DOT__mem;
    int addr = 64 * channel + word / 2;
    if (word == 124 || word % 2 == 0) even[addr] = value;
    if (word == 124 || word % 2 == 1) odd[addr] = value;
  }

  void write_delay(int channel, int64_t count, uint64_t epoch) {
    auto &delay = root()->drn_top_small__DOT__u_top__DOT__u_fsync__DOT__u_chan__DOT__u_delay__DOT__g_flops__DOT__mem;
    delay[16 * channel + int(count % 16)] = uint32_t(low26(int64_t(epoch)));
  }

  // synced on a frame at position i + 4 whose last four codeword symbols are still to arrive, or searching with
  // one candidate at that frame's sync. Written between two symbols at the channel's next ring index i, with
  // i = 1 mod 8 so that exactly one symbol is staged. The ring holds the symbols as a channel of the given
  // polarity stores them.
  void preload(int channel, int index, uint16_t seq, const CaseFrame &frame, uint64_t rx_count, bool candidate,
               int polarity = 0) {
    const Layout &layout = fsync_state_layout();
    const int position = index + ARRIVING;
    auto symbol_at = [&](int ring_index) {
      return uint8_t(frame.bits[size_t((ring_index - position + 2000) % 1000)] ^ polarity);
    };

    Bits state = layout.make();
    layout.put(state, "index", uint64_t(index));
    layout.put(state, "lap", uint64_t(uint16_t(seq + 1)));
    uint64_t staging = 0;
    int word_start = index & ~7;
    for (int k = 0; k < index - word_start; k++)
      staging |= uint64_t(soft_symbol(symbol_at(word_start + k)) & 63) << (6 * k);
    layout.put(state, "staging", staging);
    uint64_t history = 0;
    for (int back = 1; back <= 16; back++) history |= uint64_t(symbol_at((index - back + 1000) % 1000)) << (back - 1);
    layout.put(state, "history", history);
    if (candidate) {
      // candidate_t: valid, polarity, index, status, epoch; entry 0 in the low bits
      uint64_t entry = 1ull << 49 | uint64_t(polarity) << 48 | uint64_t((position + 15) % 1000) << 38 |
                       uint64_t(frame.status) << 26 | low26(int64_t(rx_count));
      layout.put(state, "candidates", entry);
    } else {
      layout.put(state, "synced", 1);
      layout.put(state, "polarity", uint64_t(polarity));
      layout.put(state, "sync_index", uint64_t((position + 15) % 1000));
    }
    layout.put(state, "status", frame.status);
    layout.put(state, "epoch_start", low26(int64_t(rx_count)));
    layout.put(state, "epoch_prev", low26(int64_t(rx_count) - 1000 * int64_t(symbol_samples)));
    write_state(channel, state);

    for (int word = 0; word < 125; word++) {
      if (word == index / 8) continue;
      uint64_t value = 0;
      for (int k = 0; k < 8; k++) value |= uint64_t(soft_symbol(symbol_at(8 * word + k)) & 63) << (6 * k);
      write_ring_word(channel, word, value);
    }

    // epochs of the last 16 symbol counts, spaced as the symbols are
    int64_t next_count = int64_t(uint16_t(seq + 1)) * 1000 + index;
    int64_t first = next_count + ARRIVING - 1000;
    for (int64_t n = next_count - 16; n < next_count; n++)
      write_delay(channel, n, uint64_t(int64_t(rx_count) + (n - first) * int64_t(symbol_samples)));
  }

  // samples per symbol of the preloaded channels
  uint64_t symbol_samples = 6 * 511;

 private:
  Vdrn_top_small &top_;
  Vdrn_top_small___024root *root() { return top_.rootp; }
};

// message ring entry `slot` from the slave's memory, and whether its marker and reserved bits are right
template <class Top>
MsgEntry read_message_entry(const AxiSlave<Top> &axi, uint64_t base, uint64_t slot, bool &zero_tail) {
  uint64_t addr = base + slot * DRN_MSG_ENTRY_BYTES;
  uint64_t beat[16];
  for (int k = 0; k < 16; k++) {
    auto found = axi.memory.find(addr + 8 * uint64_t(k));
    beat[k] = found == axi.memory.end() ? 0xdeadbeefdeadbeefull : found->second;
  }
  MsgEntry entry;
  entry.channel = int((beat[0] >> 16) & 0xff);
  entry.gen = int((beat[0] >> 24) & 0xff);
  entry.prn = int((beat[0] >> 32) & 0xff);
  entry.type = int((beat[0] >> 40) & 0xff);
  entry.status = uint16_t((beat[0] >> 48) & 0xffff);
  entry.sow = uint32_t(beat[1]);
  entry.iterations = int((beat[1] >> 32) & 0xff);
  entry.flags = int((beat[1] >> 40) & 0xff);
  entry.seq = uint16_t(beat[1] >> 48);
  entry.rx_count = beat[2];
  entry.bits.resize(MESSAGE_BITS);
  for (int i = 0; i < MESSAGE_BITS; i++) {
    int f = 511 - i;
    entry.bits[size_t(i)] = uint8_t((beat[8 + f / 64] >> (f % 64)) & 1);
  }
  zero_tail = (beat[0] & 0xffff) == DRN_MSG_MARKER && !(beat[3] | beat[4] | beat[5] | beat[6] | beat[7]) &&
              !(beat[8] & ((1ull << 26) - 1));
  return entry;
}

inline std::string entry_diff(const MsgEntry &seen, const MsgEntry &want) {
  std::string text;
  auto field = [&](const char *name, uint64_t a, uint64_t b) {
    if (a != b) text += format(" %s %llu/%llu", name, (unsigned long long)a, (unsigned long long)b);
  };
  field("channel", uint64_t(seen.channel), uint64_t(want.channel));
  field("gen", uint64_t(seen.gen), uint64_t(want.gen));
  field("prn", uint64_t(seen.prn), uint64_t(want.prn));
  field("type", uint64_t(seen.type), uint64_t(want.type));
  field("status", seen.status, want.status);
  field("sow", seen.sow, want.sow);
  field("iterations", uint64_t(seen.iterations), uint64_t(want.iterations));
  field("flags", uint64_t(seen.flags), uint64_t(want.flags));
  field("seq", seen.seq, want.seq);
  field("rx_count", seen.rx_count, want.rx_count);
  if (seen.bits != want.bits) text += " payload";
  return text.empty() ? text : " (seen/expected)" + text;
}

}  // namespace drn
