#pragma once

#include <cstdint>
#include <cstring>
#include <initializer_list>
#include <stdexcept>
#include <string>
#include <utility>
#include <vector>

#include "verilated.h"

namespace drn {

// a packed vector of any width, bit 0 in the low bit of word 0
class Bits {
 public:
  explicit Bits(int width = 0) : width_(width), words_((width + 31) / 32 + 1, 0) {}

  int width() const { return width_; }

  void put(int lsb, int width, uint64_t value) {
    for (int b = 0; b < width; b++) set(lsb + b, (value >> b) & 1);
  }
  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int b = 0; b < width; b++) value |= uint64_t(bit(lsb + b)) << b;
    return value;
  }
  int64_t get_signed(int lsb, int width) const {
    uint64_t value = get(lsb, width);
    if (width < 64 && (value >> (width - 1)) & 1) value |= ~0ull << width;
    return int64_t(value);
  }
  void set(int index, bool value) {
    uint32_t mask = 1u << (index % 32);
    words_[index / 32] = value ? (words_[index / 32] | mask) : (words_[index / 32] & ~mask);
  }
  bool bit(int index) const { return (words_[index / 32] >> (index % 32)) & 1; }
  uint32_t word(int index) const { return words_[index]; }
  uint32_t &word(int index) { return words_[index]; }

 private:
  int width_;
  std::vector<uint32_t> words_;
};

// field offsets of a packed struct, first declared field at the top
class Layout {
 public:
  Layout(std::initializer_list<std::pair<const char *, int>> fields) {
    for (const auto &field : fields) width_ += field.second;
    int top = width_;
    for (const auto &field : fields) {
      top -= field.second;
      names_.push_back(field.first);
      lsbs_.push_back(top);
      widths_.push_back(field.second);
    }
  }
  int width() const { return width_; }
  int lsb(const std::string &name) const { return lsbs_[index(name)]; }
  int width(const std::string &name) const { return widths_.at(index(name)); }

  Bits make() const { return Bits(width_); }
  void put(Bits &bits, const std::string &name, uint64_t value) const {
    int i = index(name);
    bits.put(lsbs_[i], widths_[i], value);
  }
  uint64_t get(const Bits &bits, const std::string &name) const {
    int i = index(name);
    return bits.get(lsbs_[i], widths_[i]);
  }
  int64_t get_signed(const Bits &bits, const std::string &name) const {
    int i = index(name);
    return bits.get_signed(lsbs_[i], widths_[i]);
  }

 private:
  int index(const std::string &name) const {
    for (size_t i = 0; i < names_.size(); i++)
      if (name == names_[i]) return int(i);
    throw std::runtime_error("no field " + name);
  }
  int width_ = 0;
  std::vector<std::string> names_;
  std::vector<int> lsbs_;
  std::vector<int> widths_;
};

// copies between Bits and the port types Verilator generates
inline void to_port(CData &port, const Bits &bits) { port = CData(bits.word(0)); }
inline void to_port(SData &port, const Bits &bits) { port = SData(bits.word(0)); }
inline void to_port(IData &port, const Bits &bits) { port = bits.word(0); }
inline void to_port(QData &port, const Bits &bits) { port = QData(bits.word(0)) | (QData(bits.word(1)) << 32); }
template <std::size_t N>
void to_port(VlWide<N> &port, const Bits &bits) {
  for (std::size_t i = 0; i < N; i++) port[i] = bits.word(int(i));
}

inline Bits from_port(const CData &port, int width) {
  Bits bits(width);
  bits.word(0) = port;
  return bits;
}
inline Bits from_port(const SData &port, int width) {
  Bits bits(width);
  bits.word(0) = port;
  return bits;
}
inline Bits from_port(const IData &port, int width) {
  Bits bits(width);
  bits.word(0) = port;
  return bits;
}
inline Bits from_port(const QData &port, int width) {
  Bits bits(width);
  bits.word(0) = uint32_t(port);
  bits.word(1) = uint32_t(port >> 32);
  return bits;
}
template <std::size_t N>
Bits from_port(const VlWide<N> &port, int width) {
  Bits bits(width);
  for (std::size_t i = 0; i < N && int(i) * 32 < width; i++) bits.word(int(i)) = port[i];
  return bits;
}

// drn_pkg records, fields in declaration order
inline const Layout &code_layout() {
  static const Layout layout{{"taps1", 14}, {"taps2", 14}, {"init1", 14}, {"init2", 14},
                             {"out1", 14},  {"out2", 14},  {"trunc1", 14}, {"length", 14}};
  return layout;
}

inline const Layout &reg_req_layout() {
  static const Layout layout{{"valid", 1}, {"write", 1}, {"addr", 12}, {"wdata", 32}};
  return layout;
}

inline const Layout &reg_rsp_layout() {
  static const Layout layout{{"ready", 1}, {"error", 1}, {"rdata", 32}};
  return layout;
}

inline const Layout &symbol_layout() {
  static const Layout layout{{"channel", 7}, {"gen", 8}, {"prompt", 24}, {"lock", 2}, {"epoch_count", 64}};
  return layout;
}

inline const Layout &chan_init_layout() {
  static const Layout layout{{"channel", 7}, {"gen", 8}, {"prn", 6}};
  return layout;
}

inline const Layout &slip_layout() {
  static const Layout layout{{"channel", 7}, {"gen", 8}};
  return layout;
}

inline const Layout &job_layout() {
  static const Layout layout{{"channel", 7},  {"gen", 8},     {"seq", 16},     {"position", 10},
                             {"polarity", 1}, {"status", 12}, {"rx_count", 64}};
  return layout;
}

inline const Layout &cw_rd_req_layout() {
  static const Layout layout{{"channel", 7}, {"seq", 16}, {"position", 10}, {"symbol", 8}, {"last", 1}};
  return layout;
}

// llr[5] is the top field, llr[k] sits at bits 6k + 1 .. 6k + 6
inline const Layout &cw_rd_rsp_layout() {
  static const Layout layout{{"llr5", 6}, {"llr4", 6}, {"llr3", 6}, {"llr2", 6},
                             {"llr1", 6}, {"llr0", 6}, {"intact", 1}};
  return layout;
}

inline const Layout &frame_layout() {
  static const Layout layout{{"channel", 7},    {"gen", 8},        {"seq", 16},       {"polarity", 1},
                             {"status", 12},    {"rx_count", 64},  {"iterations", 6}, {"converged", 1},
                             {"bits", 486}};
  return layout;
}

inline const Layout &frame_result_layout() {
  static const Layout layout{{"channel", 7}, {"gen", 8}, {"pass", 1}};
  return layout;
}

inline const Layout &msg_entry_layout() {
  static const Layout layout{{"payload", 512}, {"reserved", 320}, {"rx_count", 64}, {"seq", 16},
                             {"flags", 8},     {"iterations", 8}, {"sow", 32},      {"status", 16},
                             {"msg_type", 8},  {"prn", 8},        {"gen", 8},       {"channel", 8},
                             {"marker", 16}};
  return layout;
}

inline const Layout &meas_layout() {
  static const Layout layout{{"channel", 7},          {"gen", 8},         {"active", 1},
                             {"last", 1},             {"count", 64},      {"offset", 64},
                             {"epoch", 32},           {"chip", 14},       {"code_fraction", 32},
                             {"carrier_cycles", 32},  {"carrier_fraction", 32},
                             {"carrier_word", 32},    {"cn0", 8},         {"lock", 2}};
  return layout;
}

inline const Layout &chan_cmd_layout() {
  static const Layout layout{{"op", 2},           {"channel", 7},      {"input_sel", 2},     {"prn", 6},
                             {"code", 112},       {"carrier_word", 32}, {"code_word", 32},   {"start_count", 64},
                             {"code_fraction", 32}, {"spacing", 2}};
  return layout;
}

inline const Layout &cmd_done_layout() {
  static const Layout layout{{"channel", 7}, {"status", 3}, {"host", 1}};
  return layout;
}

}  // namespace drn
