#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "drn_code.h"

namespace drn {

enum MboxOp { MBOX_NONE = 0, MBOX_START = 1, MBOX_STOP = 2, MBOX_UPDATE = 3 };

struct MboxWord {
  int op = MBOX_NONE;
  int channel = 0;
  int gen = 0;
  int input = 0;
  CodeParams code;
  uint32_t carrier_word = 0;
  uint32_t code_word = 0;
  uint64_t start_count = 0;
  uint32_t code_fraction = 0;
  int spacing = 0;
  int cn0 = 0;
  int lock = 0;
};

struct MboxAck {
  int channel = 0;
  int gen = 0;
  int op = 0;
  bool late = false;
};

struct CorrDump {
  int channel = 0;
  int gen = 0;
  int32_t ie = 0, qe = 0, ip = 0, qp = 0, il = 0, ql = 0, inoise = 0, qnoise = 0;
  int32_t ip_half = 0, qp_half = 0;
  uint32_t epoch = 0;
  uint64_t epoch_count = 0;
  int blanked = 0;
};

struct MeasEntry {
  int channel = 0;
  int gen = 0;
  bool active = false;
  bool last = false;
  uint64_t count = 0;
  int64_t offset = 0;
  uint32_t epoch = 0;
  int chip = 0;
  uint32_t code_fraction = 0;
  uint32_t carrier_cycles = 0;
  uint32_t carrier_fraction = 0;
  uint32_t carrier_word = 0;
  int cn0 = 0;
  int lock = 0;
};

struct CorrSample {
  int i = 0;
  int q = 0;
  bool blank = false;
};

enum SlotState { SLOT_IDLE = 0, SLOT_ARMED = 1, SLOT_RUNNING = 2 };

// every slot of every engine, one sample at a time
class CorrModel {
 public:
  static const std::array<int, 16> COS;
  static const std::array<int, 16> SIN;
  static constexpr int HALF_CHIP = 5115;

  CorrModel(int channels, int inputs);

  void reset();

  // entries[c] is applied before channel c processes this sample (null for none)
  void process(uint64_t count, const std::vector<CorrSample> &inputs, const std::vector<const MboxWord *> &entries,
               bool measure = false, int64_t offset = 0);

  int state(int channel) const { return slots_[channel].state; }
  int gen(int channel) const { return slots_[channel].gen; }
  uint32_t epoch(int channel) const { return slots_[channel].E; }
  bool adv(int channel) const { return slots_[channel].adv; }
  int filled(int channel) const { return slots_[channel].filled; }
  bool noise_chip() const { return (noise_ >> 22) & 1; }

  std::vector<CorrDump> dumps;
  std::vector<MboxAck> acks;
  std::vector<MeasEntry> meas;
  // carrier sense of each channel as its slot samples it while latching a measurement
  std::vector<bool> carrier_sense;
  uint32_t discard_count = 0;
  uint32_t late_count = 0;

 private:
  struct Mark {
    bool chip = false;
    bool epoch = false;
    bool half = false;
  };

  struct Slot {
    int state = SLOT_IDLE;
    int gen = 0;
    int input = 0;
    int spacing = 1;
    uint64_t start = 0;
    uint32_t theta = 0;
    uint32_t cycles = 0;
    uint32_t carrier_word = 0;
    uint32_t code_word = 0;
    bool pending = false;
    uint32_t pending_carrier = 0;
    uint32_t pending_code = 0;
    uint32_t phi = 0;
    uint32_t E = 0;
    int cn0 = 0;
    int lock = 0;
    std::array<Mark, 6> history{};
    bool adv = false;
    int filled = 0;
    std::array<int32_t, 8> acc{};
    int32_t ip_half = 0;
    int32_t qp_half = 0;
    int blanked = 0;
    int chip = 0;
    std::vector<uint8_t> chips;
  };

  bool apply(int channel, const MboxWord &entry, uint64_t count);
  void run(int channel, uint64_t count, const CorrSample &sample, bool noise, bool measure, MeasEntry &latch);

  int channels_;
  int inputs_;
  uint32_t noise_ = 0x7fffff;
  std::vector<Slot> slots_;
};

}  // namespace drn
