#include "drn_corr_model.h"

#include <algorithm>

namespace drn {

namespace {

constexpr int32_t ACC_MAX = (1 << 23) - 1;
constexpr int32_t ACC_MIN = -(1 << 23);
constexpr int BLANK_MAX = 16383;

int32_t saturate(int64_t value) { return int32_t(std::min<int64_t>(ACC_MAX, std::max<int64_t>(ACC_MIN, value))); }

int weight(bool chip) { return chip ? -1 : 1; }

}  // namespace

const std::array<int, 16> CorrModel::COS = {7, 6, 4, 1, -1, -4, -6, -7, -7, -6, -4, -1, 1, 4, 6, 7};
const std::array<int, 16> CorrModel::SIN = {1, 4, 6, 7, 7, 6, 4, 1, -1, -4, -6, -7, -7, -6, -4, -1};

CorrModel::CorrModel(int channels, int inputs) : channels_(channels), inputs_(inputs), slots_(channels) {}

void CorrModel::reset() {
  for (auto &slot : slots_) slot = Slot{};
  noise_ = 0x7fffff;
  dumps.clear();
  acks.clear();
  meas.clear();
  discard_count = 0;
  late_count = 0;
}

bool CorrModel::apply(int channel, const MboxWord &entry, uint64_t count) {
  Slot &slot = slots_[channel];
  MboxAck ack{channel, entry.gen, entry.op, false};
  bool changed = false;

  switch (entry.op) {
    case MBOX_START:
      changed = true;
      if (entry.start_count <= count) {
        slot.state = SLOT_IDLE;
        slot.gen = entry.gen;
        ack.late = true;
        late_count++;
        break;
      }
      slot = Slot{};
      slot.chips = code_chips(entry.code);
      if (slot.chips.empty()) slot.chips.push_back(0);
      slot.state = SLOT_ARMED;
      slot.gen = entry.gen;
      slot.input = entry.input;
      slot.spacing = entry.spacing ? entry.spacing : 1;
      slot.start = entry.start_count;
      slot.carrier_word = entry.carrier_word;
      slot.code_word = entry.code_word;
      slot.phi = entry.code_fraction;
      slot.cn0 = entry.cn0;
      slot.lock = entry.lock;
      break;
    case MBOX_STOP:
      changed = true;
      slot.state = SLOT_IDLE;
      slot.gen = entry.gen;
      break;
    case MBOX_UPDATE:
      if (slot.state != SLOT_IDLE && entry.gen == slot.gen) {
        slot.cn0 = entry.cn0;
        slot.lock = entry.lock;
        slot.pending = true;
        slot.pending_carrier = entry.carrier_word;
        slot.pending_code = entry.code_word;
      } else {
        discard_count++;
      }
      break;
    default:
      discard_count++;
      break;
  }

  acks.push_back(ack);
  return changed;
}

void CorrModel::run(int channel, uint64_t count, const CorrSample &sample, bool noise, bool measure,
                    MeasEntry &latch) {
  Slot &slot = slots_[channel];
  int d = slot.spacing;

  // taps and pending words
  const Mark prompt = slot.filled >= d ? slot.history[d - 1] : Mark{};
  const Mark late = slot.filled >= 2 * d ? slot.history[2 * d - 1] : Mark{};
  const Mark prompt_mark = slot.history[d - 1];
  if (prompt_mark.epoch && slot.pending) {
    slot.carrier_word = slot.pending_carrier;
    slot.code_word = slot.pending_code;
    slot.pending = false;
  }

  // carrier wipe-off
  int k = int(slot.theta >> 28);
  int c = COS[k];
  int s = SIN[k];
  int wiped_i = sample.blank ? 0 : sample.i * c + sample.q * s;
  int wiped_q = sample.blank ? 0 : sample.q * c - sample.i * s;

  // code chip and marks
  bool early_chip = slot.chips[slot.chip];
  bool epoch_mark = slot.adv && slot.chip == 0;
  bool half_mark = slot.adv && slot.chip == HALF_CHIP;

  // tap terms
  std::array<int, 8> term{};
  term[0] = weight(early_chip) * wiped_i;
  term[1] = weight(early_chip) * wiped_q;
  if (slot.filled >= d) {
    term[2] = weight(prompt.chip) * wiped_i;
    term[3] = weight(prompt.chip) * wiped_q;
  }
  if (slot.filled >= 2 * d) {
    term[4] = weight(late.chip) * wiped_i;
    term[5] = weight(late.chip) * wiped_q;
  }
  term[6] = weight(noise) * wiped_i;
  term[7] = weight(noise) * wiped_q;

  // dump or half latch, then accumulate
  if (prompt_mark.epoch) {
    CorrDump dump;
    dump.channel = channel;
    dump.gen = slot.gen;
    dump.ie = slot.acc[0];
    dump.qe = slot.acc[1];
    dump.ip = slot.acc[2];
    dump.qp = slot.acc[3];
    dump.il = slot.acc[4];
    dump.ql = slot.acc[5];
    dump.inoise = slot.acc[6];
    dump.qnoise = slot.acc[7];
    dump.ip_half = slot.ip_half;
    dump.qp_half = slot.qp_half;
    dump.epoch = slot.E;
    dump.epoch_count = count;
    dump.blanked = slot.blanked;
    dumps.push_back(dump);
    slot.acc.fill(0);
    slot.ip_half = 0;
    slot.qp_half = 0;
    slot.blanked = 0;
  } else if (prompt_mark.half) {
    slot.ip_half = slot.acc[2];
    slot.qp_half = slot.acc[3];
  }
  for (int a = 0; a < 8; a++) slot.acc[a] = saturate(int64_t(slot.acc[a]) + term[a]);
  if (sample.blank) slot.blanked = std::min(slot.blanked + 1, BLANK_MAX);

  if (measure) {
    latch.active = true;
    latch.epoch = slot.E;
    latch.chip = slot.chip;
    latch.code_fraction = slot.phi;
    // half a cycle added to the 64-bit phase {K, theta}
    bool sense = channel < int(carrier_sense.size()) && carrier_sense[channel];
    latch.carrier_cycles = slot.cycles + (sense && (slot.theta >> 31));
    latch.carrier_fraction = slot.theta ^ (uint32_t(sense) << 31);
    latch.carrier_word = slot.carrier_word;
    latch.cn0 = slot.cn0;
    latch.lock = slot.lock;
  }

  // oscillators
  uint64_t theta_sum = uint64_t(slot.theta) + slot.carrier_word;
  uint32_t carry1 = uint32_t(theta_sum >> 32);
  slot.theta = uint32_t(theta_sum);
  slot.cycles = slot.cycles + carry1 - (slot.carrier_word >> 31);
  uint64_t phi_sum = uint64_t(slot.phi) + slot.code_word;
  bool carry2 = (phi_sum >> 32) != 0;
  slot.phi = uint32_t(phi_sum);
  if (carry2) {
    if (slot.chip == int(slot.chips.size()) - 1) {
      slot.chip = 0;
      slot.E++;
    } else {
      slot.chip++;
    }
  }
  slot.adv = carry2;

  // history
  for (int j = 5; j > 0; j--) slot.history[j] = slot.history[j - 1];
  slot.history[0] = Mark{early_chip, epoch_mark, half_mark};
  slot.filled = std::min(slot.filled + 1, 6);
}

void CorrModel::process(uint64_t count, const std::vector<CorrSample> &inputs,
                        const std::vector<const MboxWord *> &entries, bool measure, int64_t offset) {
  bool noise = noise_chip();

  for (int channel = 0; channel < channels_; channel++) {
    Slot &slot = slots_[channel];
    bool changed = false;
    if (channel < int(entries.size()) && entries[channel]) changed = apply(channel, *entries[channel], count);

    MeasEntry latch;
    latch.channel = channel;
    latch.count = count;
    latch.offset = offset;
    latch.last = channel == channels_ - 1;

    if (slot.state == SLOT_ARMED && !changed && count >= slot.start) slot.state = SLOT_RUNNING;
    if (slot.state == SLOT_RUNNING) {
      int input = slot.input < inputs_ ? slot.input : 0;
      run(channel, count, inputs[input], noise, measure, latch);
    }

    latch.gen = slot.gen;
    if (measure) meas.push_back(latch);
  }

  uint32_t feedback = ((noise_ >> 22) ^ (noise_ >> 17)) & 1;
  noise_ = ((noise_ << 1) | feedback) & 0x7fffff;
}

}  // namespace drn
