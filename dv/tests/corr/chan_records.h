#pragma once

#include <cstdint>

#include "drn_corr_model.h"
#include "drn_bench.h"
#include "drn_pack.h"
#include "drn_trk_model.h"

namespace drn {

inline const Layout &tick_layout() {
  static const Layout layout{{"valid", 1}, {"count", 64}};
  return layout;
}

inline const Layout &epoch_layout() {
  static const Layout layout{{"valid", 1}, {"count", 64}, {"offset", 64}};
  return layout;
}

inline const Layout &mbox_layout() {
  static const Layout layout{{"op", 2},           {"channel", 7},       {"gen", 8},         {"input_sel", 2},
                             {"code", 112},       {"carrier_word", 32}, {"code_word", 32},  {"start_count", 64},
                             {"code_fraction", 32}, {"spacing", 2},     {"cn0", 8},         {"lock", 2}};
  return layout;
}

inline const Layout &mbox_ack_layout() {
  static const Layout layout{{"channel", 7}, {"gen", 8}, {"op", 2}, {"late", 1}};
  return layout;
}

inline const Layout &dump_layout() {
  static const Layout layout{{"channel", 7}, {"gen", 8},     {"ie", 24},      {"qe", 24},         {"ip", 24},
                             {"qp", 24},     {"il", 24},     {"ql", 24},      {"inoise", 24},     {"qnoise", 24},
                             {"ip_half", 24}, {"qp_half", 24}, {"epoch", 32}, {"epoch_count", 64}, {"blanked", 14}};
  return layout;
}

inline const Layout &handover_layout() {
  static const Layout layout{{"status", 2},   {"channel", 7},     {"gen", 8},          {"input_sel", 2},
                             {"prn", 6},      {"code", 112},      {"code_phase", 15}, {"code_fine", 3},  {"doppler", 32},
                             {"capture_count", 64}, {"age", 32},  {"peak", 32},        {"second", 32},
                             {"floor", 32}};
  return layout;
}

inline const Layout &research_layout() {
  static const Layout layout{{"channel", 7}, {"gen", 8},           {"input_sel", 2}, {"prn", 6},
                             {"code", 112},  {"centre_phase", 15}, {"doppler", 32},  {"phase_count", 64}};
  return layout;
}

inline uint64_t code_bits(const CodeParams &code, int part) {
  // taps1 is the top field, length the bottom one
  const uint64_t fields[8] = {code.taps1, code.taps2, code.init1, code.init2,
                              code.out1,  code.out2,  uint64_t(code.trunc1), uint64_t(code.length)};
  uint64_t low = 0;
  uint64_t high = 0;
  for (int f = 0; f < 8; f++) {
    int lsb = 14 * (7 - f);
    for (int b = 0; b < 14; b++) {
      uint64_t bit = (fields[f] >> b) & 1;
      int pos = lsb + b;
      if (pos < 64)
        low |= bit << pos;
      else
        high |= bit << (pos - 64);
    }
  }
  return part ? high : low;
}

inline void put_code(const Layout &layout, Bits &bits, const CodeParams &code) {
  int lsb = layout.lsb("code");
  bits.put(lsb, 64, code_bits(code, 0));
  bits.put(lsb + 64, 48, code_bits(code, 1));
}

inline CodeParams get_code(const Layout &layout, const Bits &bits) {
  int lsb = layout.lsb("code");
  CodeParams code;
  auto field = [&](int f) { return uint16_t(bits.get(lsb + 14 * (7 - f), 14)); };
  code.taps1 = field(0);
  code.taps2 = field(1);
  code.init1 = field(2);
  code.init2 = field(3);
  code.out1 = field(4);
  code.out2 = field(5);
  code.trunc1 = field(6);
  code.length = field(7);
  return code;
}

inline Bits pack_mbox(const MboxWord &w) {
  const Layout &l = mbox_layout();
  Bits b = l.make();
  l.put(b, "op", w.op);
  l.put(b, "channel", w.channel);
  l.put(b, "gen", w.gen);
  l.put(b, "input_sel", w.input);
  put_code(l, b, w.code);
  l.put(b, "carrier_word", w.carrier_word);
  l.put(b, "code_word", w.code_word);
  l.put(b, "start_count", w.start_count);
  l.put(b, "code_fraction", w.code_fraction);
  l.put(b, "spacing", w.spacing);
  l.put(b, "cn0", w.cn0);
  l.put(b, "lock", w.lock);
  return b;
}

inline MboxWord unpack_mbox(const Bits &b) {
  const Layout &l = mbox_layout();
  MboxWord w;
  w.op = int(l.get(b, "op"));
  w.channel = int(l.get(b, "channel"));
  w.gen = int(l.get(b, "gen"));
  w.input = int(l.get(b, "input_sel"));
  w.code = get_code(l, b);
  w.carrier_word = uint32_t(l.get(b, "carrier_word"));
  w.code_word = uint32_t(l.get(b, "code_word"));
  w.start_count = l.get(b, "start_count");
  w.code_fraction = uint32_t(l.get(b, "code_fraction"));
  w.spacing = int(l.get(b, "spacing"));
  w.cn0 = int(l.get(b, "cn0"));
  w.lock = int(l.get(b, "lock"));
  return w;
}

inline bool same_code(const CodeParams &a, const CodeParams &b) {
  return a.taps1 == b.taps1 && a.taps2 == b.taps2 && a.init1 == b.init1 && a.init2 == b.init2 && a.out1 == b.out1 &&
         a.out2 == b.out2 && a.trunc1 == b.trunc1 && a.length == b.length;
}

inline std::string describe(const MboxWord &w) {
  return format("op %d ch %d gen %d in %d cw %08x kw %08x S %llu frac %08x sp %d cn0 %d lock %d", w.op, w.channel,
                w.gen, w.input, w.carrier_word, w.code_word, (unsigned long long)w.start_count, w.code_fraction,
                w.spacing, w.cn0, w.lock);
}

inline bool same_mbox(const MboxWord &a, const MboxWord &b) {
  return a.op == b.op && a.channel == b.channel && a.gen == b.gen && a.input == b.input && same_code(a.code, b.code) &&
         a.carrier_word == b.carrier_word && a.code_word == b.code_word && a.start_count == b.start_count &&
         a.code_fraction == b.code_fraction && a.spacing == b.spacing && a.cn0 == b.cn0 && a.lock == b.lock;
}

inline Bits pack_dump(const CorrDump &d) {
  const Layout &l = dump_layout();
  Bits b = l.make();
  l.put(b, "channel", d.channel);
  l.put(b, "gen", d.gen);
  l.put(b, "ie", uint32_t(d.ie));
  l.put(b, "qe", uint32_t(d.qe));
  l.put(b, "ip", uint32_t(d.ip));
  l.put(b, "qp", uint32_t(d.qp));
  l.put(b, "il", uint32_t(d.il));
  l.put(b, "ql", uint32_t(d.ql));
  l.put(b, "inoise", uint32_t(d.inoise));
  l.put(b, "qnoise", uint32_t(d.qnoise));
  l.put(b, "ip_half", uint32_t(d.ip_half));
  l.put(b, "qp_half", uint32_t(d.qp_half));
  l.put(b, "epoch", d.epoch);
  l.put(b, "epoch_count", d.epoch_count);
  l.put(b, "blanked", uint32_t(d.blanked));
  return b;
}

inline CorrDump unpack_dump(const Bits &b) {
  const Layout &l = dump_layout();
  CorrDump d;
  d.channel = int(l.get(b, "channel"));
  d.gen = int(l.get(b, "gen"));
  d.ie = int32_t(l.get_signed(b, "ie"));
  d.qe = int32_t(l.get_signed(b, "qe"));
  d.ip = int32_t(l.get_signed(b, "ip"));
  d.qp = int32_t(l.get_signed(b, "qp"));
  d.il = int32_t(l.get_signed(b, "il"));
  d.ql = int32_t(l.get_signed(b, "ql"));
  d.inoise = int32_t(l.get_signed(b, "inoise"));
  d.qnoise = int32_t(l.get_signed(b, "qnoise"));
  d.ip_half = int32_t(l.get_signed(b, "ip_half"));
  d.qp_half = int32_t(l.get_signed(b, "qp_half"));
  d.epoch = uint32_t(l.get(b, "epoch"));
  d.epoch_count = l.get(b, "epoch_count");
  d.blanked = int(l.get(b, "blanked"));
  return d;
}

inline bool same_dump(const CorrDump &a, const CorrDump &b) {
  return a.channel == b.channel && a.gen == b.gen && a.ie == b.ie && a.qe == b.qe && a.ip == b.ip && a.qp == b.qp &&
         a.il == b.il && a.ql == b.ql && a.inoise == b.inoise && a.qnoise == b.qnoise && a.ip_half == b.ip_half &&
         a.qp_half == b.qp_half && a.epoch == b.epoch && a.epoch_count == b.epoch_count && a.blanked == b.blanked;
}

inline std::string describe(const CorrDump &d) {
  return format("ch %d gen %d E %u at %llu e %d,%d p %d,%d l %d,%d n %d,%d h %d,%d b %d", d.channel, d.gen, d.epoch,
                (unsigned long long)d.epoch_count, d.ie, d.qe, d.ip, d.qp, d.il, d.ql, d.inoise, d.qnoise, d.ip_half,
                d.qp_half, d.blanked);
}

}  // namespace drn
