#include "drn_fsync_model.h"

#include <cstdlib>

namespace drn {

namespace {

constexpr uint16_t SYNC = 0xEB90;
constexpr int RING = 1000;
constexpr uint64_t RX_LOW_MASK = (1ull << 26) - 1;

int ring_index(int64_t count) { return int(count % RING); }

}  // namespace

FsyncModel::FsyncModel(int channels) : channels_(channels) {}

int FsyncModel::soft_symbol(int32_t prompt, int shift) {
  int64_t magnitude = std::llabs(int64_t(prompt));
  int64_t rounded = shift == 0 ? magnitude : (magnitude + (int64_t(1) << (shift - 1))) >> shift;
  int q = int(rounded > 31 ? 31 : rounded);
  return prompt < 0 ? -q : q;
}

void FsyncModel::start(int channel, int gen) {
  Channel &ch = channels_[channel];
  auto ram = ch.ram;
  ch = Channel();
  ch.started = true;
  ch.gen = gen;

  // the stored last-sync index restarts at 0, which shows as P = 985 until the first sync
  ch.position = RING - 15;
  ch.ram = ram;
}

void FsyncModel::queue_job(Channel &ch, int channel, int64_t first, int polarity, uint16_t status,
                           uint64_t epoch_now) {
  FsyncJob job;
  job.channel = channel;
  job.gen = ch.gen;
  job.seq = uint16_t((first / RING) & 0xffff);
  job.position = ring_index(first);
  job.polarity = polarity;
  job.status = status;
  job.first_count = first;
  uint64_t low = ch.epochs[first] & RX_LOW_MASK;
  job.rx_count = epoch_now - ((epoch_now - low) & RX_LOW_MASK);
  jobs.push_back(job);

  // the first codeword word is written again one lap later
  int64_t first_codeword = first + 28;
  int64_t word_end = first_codeword - (ring_index(first_codeword) & 7) + 7;
  ch.job_valid = true;
  ch.job_seq = job.seq;
  ch.job_invalid_at = word_end + RING;
}

void FsyncModel::symbol(int channel, int gen, int32_t prompt, uint64_t epoch_count) {
  Channel &ch = channels_[channel];
  if (!ch.started || ch.gen != gen) {
    counters.stale++;
    return;
  }
  int64_t n = ch.count++;
  int index = ring_index(n);
  int soft = soft_symbol(prompt, soft_shift);
  ch.epochs.push_back(epoch_count);
  ch.pending[index] = int8_t(soft);
  ch.history = uint16_t((ch.history << 1) | (soft < 0 ? 1 : 0));
  bool upright = ch.history == SYNC;
  bool inverted = ch.history == uint16_t(~SYNC);

  // ring word write and the invalidation it causes
  if ((index & 7) == 7) {
    for (int k = index - 7; k <= index; k++) ch.ram[k] = ch.pending[k];
    if (ch.job_valid && n >= ch.job_invalid_at) ch.job_valid = false;
  }

  if (ch.frame_status.size() < size_t(n + 1)) ch.frame_status.resize(n + 1, 0);

  if (!ch.synced) {
    // candidate status symbols at frame position 27
    for (auto &candidate : ch.candidates) {
      if (candidate.open && n == candidate.opened + 12)
        candidate.status = uint16_t((ch.history ^ (candidate.polarity ? 0xfff : 0)) & 0xfff);
    }

    // check a candidate opened one frame ago
    bool confirmed = false;
    for (auto &candidate : ch.candidates) {
      if (!candidate.open || candidate.index != index || n != candidate.opened + RING) continue;
      bool match = candidate.polarity ? inverted : upright;
      if (match) {
        confirmed = true;
        ch.synced = true;
        ch.polarity = candidate.polarity;
        ch.position = ring_index(n - 15);
        ch.missed = 0;
        ch.failed = 0;
        counters.sync++;
        syncs++;
        Candidate done = candidate;
        for (auto &other : ch.candidates) other.open = false;
        queue_job(ch, channel, n - 1015, done.polarity, done.status, epoch_count);
      } else {
        candidate.open = false;
      }
      break;
    }

    // open a candidate
    if (!confirmed && (upright || inverted) && n >= 15 && index != ch.excluded) {
      int open = 0;
      for (const auto &candidate : ch.candidates) open += candidate.open;
      if (open < 4) {
        for (auto &candidate : ch.candidates) {
          if (candidate.open) continue;
          candidate.open = true;
          candidate.index = index;
          candidate.polarity = inverted ? 1 : 0;
          candidate.opened = n;
          candidate.status = 0;
          break;
        }
      }
    }
    return;
  }

  // synced: sync position, status, job
  if (index == (ch.position + 15) % RING) {
    bool own = ch.polarity ? inverted : upright;
    bool other = ch.polarity ? upright : inverted;
    if (own) {
      ch.missed = 0;
    } else if (other) {
      ch.polarity ^= 1;
      ch.missed = 0;
      counters.slip++;
      slips.push_back({channel, ch.gen});
    } else if (++ch.missed >= miss_limit) {
      ch.synced = false;
      ch.missed = 0;
      ch.failed = 0;
      for (auto &candidate : ch.candidates) candidate.open = false;
      counters.miss_loss++;
      return;
    }
  }
  if (index == (ch.position + 27) % RING && n >= 27)
    ch.frame_status[n - 27] = uint16_t((ch.history ^ (ch.polarity ? 0xfff : 0)) & 0xfff);
  int last = (ch.position + RING - 1) % RING;
  if (index == (last | 7)) {
    int64_t first = n - (index - last) - 999;
    if (first >= 0) queue_job(ch, channel, first, ch.polarity, ch.frame_status[first], epoch_count);
  }
}

void FsyncModel::result(int channel, int gen, bool pass) {
  if (channel >= int(channels_.size())) return;
  Channel &ch = channels_[channel];
  if (!ch.started || ch.gen != gen || !ch.synced) return;
  if (pass) {
    ch.failed = 0;
    return;
  }
  if (++ch.failed >= fail_limit) {
    ch.synced = false;
    ch.failed = 0;
    ch.missed = 0;
    ch.excluded = (ch.position + 15) % RING;
    for (auto &candidate : ch.candidates) candidate.open = false;
    counters.fail_loss++;
  }
}

FsyncRead FsyncModel::read(int channel, uint16_t seq, int position, int symbol, bool last) {
  FsyncRead out;
  bool in_range = channel < int(channels_.size()) && symbol < 162 && position < RING;
  if (in_range) {
    const Channel &ch = channels_[channel];
    out.intact = ch.started && ch.job_valid && ch.job_seq == seq;
    for (int b = 0; b < 6; b++) out.llr[5 - b] = ch.ram[(position + 28 + 6 * symbol + b) % RING];
  }
  if (last && !out.intact) counters.invalid++;
  return out;
}

}  // namespace drn
