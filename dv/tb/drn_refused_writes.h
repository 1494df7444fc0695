#pragma once

#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "drn_apb.h"
#include "drn_bench.h"
#include "drn_regs.h"

namespace drn {

// Writes all ones to every read-only register of a build and to every register that is refused in
// a state reached right after reset, expects pslverr and reads back the value from before the write.
// Samples must be stopped, because the counters and estimates then hold their values.
template <class Top>
class RefusedWrites {
 public:
  RefusedWrites(ApbDriver<Top> &apb, int channels, int inputs) : apb_(apb), channels_(channels), inputs_(inputs) {}

  // one verdict per region, given by the caller
  void each(const std::function<void(const char *, Checker &)> &close) {
    for (const auto &[name, body] : regions()) {
      Checker check;
      (this->*body)(check);
      close(name, check);
    }
    summary();
  }

 private:
  using Body = void (RefusedWrites::*)(Checker &);

  static constexpr uint32_t ALL_ONES = 0xFFFFFFFFu;
  static constexpr int LDPC_TABLE_ENTRIES = 324;

  // values loaded before the state that refuses them, so that a write that clears is seen too
  static constexpr uint32_t RING_BASE_LO = 0x5A5A5A00u;
  static constexpr uint32_t RING_BASE_HI = 0xA5u;
  static constexpr uint32_t RING_SIZE = 9u;
  static constexpr uint32_t ADJ_AT_LO = 0x13579BDFu;
  static constexpr uint32_t ADJ_AT_HI = 0x02468ACEu;
  static constexpr uint32_t ADJ_OFFSET_LO = 0x0F0F0F0Fu;
  static constexpr uint32_t ADJ_OFFSET_HI = 0x00F000F0u;
  static constexpr uint32_t EPOCH_NEXT_LO = 0x2468ACE0u;
  static constexpr uint32_t EPOCH_NEXT_HI = 0x01357900u;
  // BUSY lasts 67 cycles after the arming write
  static constexpr int ARM_POLLS = 40;

  std::vector<std::pair<const char *, Body>> regions() {
    return {{"host", &RefusedWrites::host},   {"rings", &RefusedWrites::rings}, {"time", &RefusedWrites::time},
            {"fe", &RefusedWrites::fe},       {"snap", &RefusedWrites::snap},   {"acq", &RefusedWrites::acq},
            {"corr", &RefusedWrites::corr},   {"trk", &RefusedWrites::trk},     {"fsync", &RefusedWrites::fsync},
            {"ldpc", &RefusedWrites::ldpc},   {"msg", &RefusedWrites::msg}};
  }

  void summary() {
    std::string text;
    for (const auto &[name, count] : counts_) text += format("%s%s %d", text.empty() ? "" : ", ", name, count);
    std::printf("  refused writes: %s\n", text.c_str());
    std::fflush(stdout);
    counts_.clear();
  }

  void count(const char *region, int registers) { counts_.emplace_back(region, registers); }

  uint32_t get(Checker &check, uint16_t addr) {
    auto result = apb_.read(addr);
    check.expect(result.done && !result.error,
                 format("read %04x: done %d pslverr %d", addr, result.done, result.error));
    return result.data;
  }

  void set(Checker &check, uint16_t addr, uint32_t data) {
    auto result = apb_.write(addr, data);
    check.expect(result.done && !result.error,
                 format("write %04x = %08x: done %d pslverr %d", addr, data, result.done, result.error));
  }

  void expect_error(Checker &check, uint16_t addr, const ApbResult &write) {
    check.expect(write.done && write.error,
                 format("write %04x = ffffffff: done %d pslverr %d, 1 expected", addr, write.done, write.error));
  }

  // all ones written, pslverr expected and the old value read back
  void refused(Checker &check, uint16_t addr) {
    auto before = apb_.read(addr);
    auto write = apb_.write(addr, ALL_ONES);
    auto after = apb_.read(addr);
    written_++;
    if (!check.expect(before.done && !before.error,
                      format("read %04x before the write: done %d pslverr %d", addr, before.done, before.error)))
      return;
    expect_error(check, addr, write);
    check.expect(after.done && !after.error && after.data == before.data,
                 format("%04x reads %08x (pslverr %d) after the write, %08x before", addr, after.data, after.error,
                        before.data));
  }

  // a write-only register, its effect seen through another
  void refused_through(Checker &check, uint16_t addr, uint16_t seen) {
    uint32_t before = get(check, seen);
    auto write = apb_.write(addr, ALL_ONES);
    uint32_t after = get(check, seen);
    written_++;
    expect_error(check, addr, write);
    check.expect(after == before, format("%04x reads %08x after the write of %04x, %08x before", seen, after, addr,
                                         before));
  }

  void common(Checker &check, uint32_t base) {
    refused(check, uint16_t(base + DRN_ID));
    refused(check, uint16_t(base + DRN_VERSION));
  }

  void host(Checker &check) {
    int start = written_;
    common(check, DRN_HOST_BASE);
    for (uint16_t offset : {DRN_HOST_HW_CONFIG, DRN_HOST_BUS_TIMEOUTS, DRN_HOST_IRQ_STATUS, DRN_HOST_CMD_STATUS})
      refused(check, uint16_t(DRN_HOST_BASE + offset));
    count("host", written_ - start);
  }

  void rings(Checker &check) {
    int start = written_;
    for (uint16_t block : {DRN_HOST_MSG_RING, DRN_HOST_MEAS_RING}) {
      for (uint16_t offset :
           {DRN_RING_STATUS, DRN_RING_ISSUE, DRN_RING_WRITE, DRN_RING_OFFERED, DRN_RING_PUBLISHED, DRN_RING_DROPPED,
            DRN_RING_DROP_FULL, DRN_RING_DROP_OFF, DRN_RING_DROP_FIFO, DRN_RING_DROP_BUS, DRN_RING_DROP_OVERRUN})
        refused(check, uint16_t(block + offset));

      // base and size while the ring is enabled
      const uint16_t kept[] = {DRN_RING_BASE_LO, DRN_RING_BASE_HI, DRN_RING_SIZE};
      const uint32_t loaded[] = {RING_BASE_LO, RING_BASE_HI, RING_SIZE};
      uint32_t ctrl = get(check, block + DRN_RING_CTRL);
      check.expect(!(ctrl & DRN_RING_CTRL_ENABLE), format("ring %03x enabled before the test, CTRL %08x", block, ctrl));
      uint32_t saved[3];
      for (int n = 0; n < 3; n++) {
        saved[n] = get(check, uint16_t(block + kept[n]));
        set(check, uint16_t(block + kept[n]), loaded[n]);
      }
      set(check, block + DRN_RING_CTRL, DRN_RING_CTRL_ENABLE);
      ctrl = get(check, block + DRN_RING_CTRL);
      check.expect(ctrl & DRN_RING_CTRL_ENABLE, format("ring %03x not enabled, CTRL %08x", block, ctrl));
      for (uint16_t offset : kept) refused(check, uint16_t(block + offset));
      set(check, block + DRN_RING_CTRL, 0);
      for (int n = 0; n < 3; n++) set(check, uint16_t(block + kept[n]), saved[n]);
    }
    count("rings", written_ - start);
  }

  void time(Checker &check) {
    int start = written_;
    common(check, DRN_TIME_BASE);
    for (uint16_t offset : {DRN_TIME_COUNT_LO, DRN_TIME_COUNT_HI, DRN_TIME_OFFSET_LO, DRN_TIME_OFFSET_HI,
                            DRN_TIME_EVT_STATUS, DRN_TIME_EVT_COUNT_LO, DRN_TIME_EVT_COUNT_HI, DRN_TIME_EVT_PHASE})
      refused(check, uint16_t(DRN_TIME_BASE + offset));

    // pop of an empty event FIFO
    uint32_t stamps = get(check, DRN_TIME_BASE + DRN_TIME_EVT_STATUS);
    check.expect(stamps == 0, format("EVT_STATUS %08x before the pop, empty expected", stamps));
    refused_through(check, DRN_TIME_BASE + DRN_TIME_EVT_POP, DRN_TIME_BASE + DRN_TIME_EVT_STATUS);

    // adjustment registers while armed
    const uint16_t adjust[] = {DRN_TIME_ADJ_AT_LO, DRN_TIME_ADJ_AT_HI, DRN_TIME_ADJ_OFFSET_LO,
                               DRN_TIME_ADJ_OFFSET_HI};
    const uint32_t loaded[] = {ADJ_AT_LO, ADJ_AT_HI, ADJ_OFFSET_LO, ADJ_OFFSET_HI};
    uint32_t adj_ctrl = get(check, DRN_TIME_BASE + DRN_TIME_ADJ_CTRL);
    check.expect(adj_ctrl == 0, format("ADJ_CTRL %08x before the test, idle expected", adj_ctrl));
    uint32_t saved[4];
    for (int n = 0; n < 4; n++) {
      saved[n] = get(check, uint16_t(DRN_TIME_BASE + adjust[n]));
      set(check, uint16_t(DRN_TIME_BASE + adjust[n]), loaded[n]);
    }
    set(check, DRN_TIME_BASE + DRN_TIME_ADJ_CTRL, DRN_TIME_ADJ_CTRL_ARM);
    for (int poll = 0; poll < ARM_POLLS && adj_ctrl != DRN_TIME_ADJ_CTRL_ARMED; poll++)
      adj_ctrl = get(check, DRN_TIME_BASE + DRN_TIME_ADJ_CTRL);
    check.expect(adj_ctrl == DRN_TIME_ADJ_CTRL_ARMED, format("ADJ_CTRL %08x after the arming write", adj_ctrl));
    for (uint16_t offset : adjust) refused(check, uint16_t(DRN_TIME_BASE + offset));
    set(check, DRN_TIME_BASE + DRN_TIME_ADJ_CTRL, DRN_TIME_ADJ_CTRL_CANCEL);
    adj_ctrl = get(check, DRN_TIME_BASE + DRN_TIME_ADJ_CTRL);
    check.expect(adj_ctrl == 0, format("ADJ_CTRL %08x after the cancel", adj_ctrl));
    for (int n = 0; n < 4; n++) set(check, uint16_t(DRN_TIME_BASE + adjust[n]), saved[n]);

    // next epoch while epochs are on, placed far ahead so that none is announced or skipped
    uint32_t epoch_ctrl = get(check, DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL);
    check.expect(epoch_ctrl == 0, format("EPOCH_CTRL %08x before the test, off expected", epoch_ctrl));
    uint32_t next_lo = get(check, DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_LO);
    uint32_t next_hi = get(check, DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_HI);
    set(check, DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_LO, EPOCH_NEXT_LO);
    set(check, DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_HI, EPOCH_NEXT_HI);
    set(check, DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, DRN_TIME_EPOCH_EN);
    refused(check, DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_LO);
    refused(check, DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_HI);
    set(check, DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, 0);
    set(check, DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_LO, next_lo);
    set(check, DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_HI, next_hi);
    count("time", written_ - start);
  }

  void fe(Checker &check) {
    int start = written_;
    for (int input = 0; input < inputs_; input++) {
      const uint32_t base = DRN_FE_BASE(uint32_t(input));
      common(check, base);
      for (uint16_t offset : {DRN_FE_NCO_OFFSET, DRN_FE_DC_I, DRN_FE_DC_Q, DRN_FE_SNAP_MAG, DRN_FE_SNAP_THRESH,
                              DRN_FE_STAT_SEQ, DRN_FE_STAT_MAG, DRN_FE_STAT_POW, DRN_FE_STAT_SAT, DRN_FE_STAT_BLANK,
                              DRN_FE_BLANK_EST, DRN_FE_NOTCH0_ZI, DRN_FE_NOTCH0_ZQ, DRN_FE_NOTCH1_ZI,
                              DRN_FE_NOTCH1_ZQ})
        refused(check, uint16_t(base + offset));
      for (uint32_t code = 0; code < 16; code++) {
        refused(check, uint16_t(base + DRN_FE_HIST_I(code)));
        refused(check, uint16_t(base + DRN_FE_HIST_Q(code)));
      }
    }
    count("fe", written_ - start);
  }

  void snap(Checker &check) {
    int start = written_;
    common(check, DRN_SNAP_BASE);
    for (uint16_t offset : {DRN_SNAP_STATUS, DRN_SNAP_START_LO, DRN_SNAP_START_HI, DRN_SNAP_NCO, DRN_SNAP_LENGTH,
                            DRN_SNAP_AGE, DRN_SNAP_PRN_LO, DRN_SNAP_PRN_HI})
      refused(check, uint16_t(DRN_SNAP_BASE + offset));
    count("snap", written_ - start);
  }

  void acq(Checker &check) {
    int start = written_;
    common(check, DRN_ACQ_BASE);
    for (uint16_t offset :
         {DRN_ACQ_STATUS, DRN_ACQ_CYCLES, DRN_ACQ_SEARCHES, DRN_ACQ_DROPS, DRN_ACQ_RESULT, DRN_ACQ_RESULT_PHASE,
          DRN_ACQ_RESULT_DOPPLER, DRN_ACQ_RESULT_PEAK, DRN_ACQ_RESULT_SECOND, DRN_ACQ_RESULT_FLOOR,
          DRN_ACQ_RESULT_COUNT_LO, DRN_ACQ_RESULT_COUNT_HI, DRN_ACQ_RESULT_AGE, DRN_ACQ_RESULT_FINE})
      refused(check, uint16_t(DRN_ACQ_BASE + offset));

    // SUBMIT together with FLUSH
    refused_through(check, DRN_ACQ_BASE + DRN_ACQ_CMD, DRN_ACQ_BASE + DRN_ACQ_STATUS);
    count("acq", written_ - start);
  }

  void corr(Checker &check) {
    int start = written_;
    common(check, DRN_CORR_BASE);
    refused(check, DRN_CORR_BASE + DRN_CORR_CONFIG);
    for (int channel = 0; channel < channels_; channel++) {
      refused(check, uint16_t(DRN_CORR_BASE + DRN_CORR_CHAN_STATUS(uint32_t(channel))));
      refused(check, uint16_t(DRN_CORR_BASE + DRN_CORR_CHAN_EPOCH(uint32_t(channel))));
    }
    count("corr", written_ - start);
  }

  void trk(Checker &check) {
    int start = written_;
    common(check, DRN_TRK_BASE);
    for (int channel = 0; channel < channels_; channel++)
      refused(check, uint16_t(DRN_TRK_BASE + DRN_TRK_CHAN_STATUS(uint32_t(channel))));
    count("trk", written_ - start);
  }

  void fsync(Checker &check) {
    int start = written_;
    common(check, DRN_FSYNC_BASE);
    for (int channel = 0; channel < channels_; channel++)
      refused(check, uint16_t(DRN_FSYNC_BASE + DRN_FSYNC_CHAN_STATE(uint32_t(channel))));

    // a shift above 23
    refused(check, DRN_FSYNC_BASE + DRN_FSYNC_SOFT_SHIFT);
    count("fsync", written_ - start);
  }

  void ldpc(Checker &check) {
    int start = written_;
    common(check, DRN_LDPC_BASE);
    for (uint16_t offset : {DRN_LDPC_STATUS, DRN_LDPC_JOBS, DRN_LDPC_DECODED, DRN_LDPC_CONVERGED, DRN_LDPC_DROP_FULL,
                            DRN_LDPC_DROP_STALE, DRN_LDPC_DROP_INVALID, DRN_LDPC_DROP_FLUSH, DRN_LDPC_LAST_CYCLES,
                            DRN_LDPC_LAST_RESULT})
      refused(check, uint16_t(DRN_LDPC_BASE + offset));

    // an iteration limit of 63
    refused(check, DRN_LDPC_BASE + DRN_LDPC_CONFIG);

    // column 255 in every table entry, which is open while the decoder is disabled and idle
    uint32_t ctrl = get(check, DRN_LDPC_BASE + DRN_LDPC_CTRL);
    uint32_t status = get(check, DRN_LDPC_BASE + DRN_LDPC_STATUS);
    check.expect(!(ctrl & DRN_LDPC_CTRL_ENABLE) && !(status & (DRN_LDPC_STATUS_BUSY | DRN_LDPC_STATUS_CHECKING)),
                 format("decoder CTRL %08x STATUS %08x, table closed", ctrl, status));
    for (int entry = 0; entry < LDPC_TABLE_ENTRIES; entry++)
      refused(check, uint16_t(DRN_LDPC_BASE + DRN_LDPC_TABLE(uint32_t(entry))));
    count("ldpc", written_ - start);
  }

  void msg(Checker &check) {
    int start = written_;
    common(check, DRN_MSG_BASE);
    count("msg", written_ - start);
  }

  ApbDriver<Top> &apb_;
  int channels_;
  int inputs_;
  int written_ = 0;
  std::vector<std::pair<const char *, int>> counts_;
};

}  // namespace drn
