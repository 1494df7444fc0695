#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vdrn_top_small.h"
#include "drn_frame.h"
#include "drn_ldpc_code.h"
#include "drn_ldpc_model.h"
#include "drn_msg_model.h"
#include "drn_top_cases.h"
#include "drn_top_env.h"
#include "verilated.h"

namespace {

using Top = Vdrn_top_small;
using drn::format;

constexpr double SAMPLE_RATE = drn::SignalSynth::SAMPLE_RATE;
constexpr double NCO_HZ = SAMPLE_RATE / 4294967296.0;
constexpr int NUM_CHANNELS = 20;
constexpr int SPACING = 3;
constexpr int SNAP_GROUP_DELAY = 2;
constexpr uint32_t HALF_BIN = 21866;
constexpr int STREAM_SYMBOLS = 4096;

// the acquisition searches whole 10,230-chip codes only, so the re-search cases track at 1 ms
constexpr int CODE_LENGTH = 10230;
constexpr uint64_t CODE_PERIOD = drn::SAMPLES_PER_MS;
constexpr int SLIP_LENGTH = 511;
constexpr uint64_t SLIP_PERIOD = 6 * SLIP_LENGTH;
constexpr double CN0_DBHZ = 54.0;
constexpr double SLIP_CN0_DBHZ = 63.0;
constexpr double ABSENT_DBHZ = -300.0;

constexpr int RETURN_CHANNEL = 3;
constexpr int SLIP_CHANNEL = 8;
constexpr int LOST_CHANNEL = 15;
constexpr int SIDEBAND_CHANNEL = 6;
constexpr int RELEASE_CHANNEL = 12;
constexpr int OLD_DOPPLER_CHANNEL = 17;
constexpr int SHORT_CHANNEL = 18;

// a loss on the first update below 40 dB-Hz, from C/N0 estimated on single dumps
constexpr uint32_t CL_THRESH = 160;
constexpr uint32_t CL_LIMIT = 1;
constexpr uint32_t HO_MARGIN = 3069;
constexpr uint32_t RESEARCH_ALPHA = 0x1400;
constexpr uint32_t RESEARCH_BETA = 0x0180;

// a satellite that returns at the frequency its channel held
constexpr int OLD_DOPPLER_SATELLITE = 2;
constexpr double OLD_DOPPLER_HZ = 1843.7;
constexpr uint32_t QUARTER_BIN = 10933;
constexpr uint64_t OLD_DOPPLER_EPOCH_PERIOD = 12276;
constexpr double START_TOLERANCE_CHIPS = 0.25;

// a host-started channel on a code that acquisition cannot search
constexpr int SHORT_SATELLITE = 3;
constexpr int SHORT_LENGTH = 1023;
constexpr uint32_t OUTCOME_REJECTED = 4;

constexpr uint64_t MSG_BASE = 0x200000;
constexpr int MSG_SIZE_LOG2 = 2;
constexpr uint64_t MEAS_BASE = 0x100000;
constexpr int MEAS_SIZE_LOG2 = 10;

constexpr uint32_t LOCKED = DRN_TRK_CHAN_CODE_LOCK | DRN_TRK_CHAN_PHASE_LOCK;

struct MeasEntry {
  int marker = 0;
  int channel = 0;
  int gen = 0;
  int lock = 0;
  int chip = 0;
  uint64_t count = 0;
  uint32_t fraction = 0;
  int64_t carrier = 0;
  uint32_t word = 0;

  double carrier_cycles() const { return double(carrier) / 4294967296.0; }
  double word_hz() const { return double(int32_t(word)) * NCO_HZ; }
};

struct TrackBench {
  drn::TopEnv<Top, 1> env;
  std::vector<drn::CodeParams> codes = drn::load_codes("dv/tests/cases/codes.txt");
  drn::LdpcCode code = drn::LdpcCode::load("dv/tests/cases/ldpc_h.txt");
  drn::EmsDecoder decoder{code};
  drn::MsgModel model{NUM_CHANNELS};
  drn::FsyncBackdoor fsync{env.bench.top};
  std::mt19937 rng{33};

  // synthesizer changes that take effect from a given sample on
  struct Change {
    uint64_t sample;
    std::function<void()> apply;
    bool done;
  };
  std::vector<Change> changes;
  std::function<void()> service;

  TrackBench() {
    env.bench.at_edge = [this] {
      for (auto &change : changes)
        if (!change.done && env.synths[0].index >= change.sample) {
          change.apply();
          change.done = true;
        }
    };
  }

  drn::Satellite &sat(int n) { return env.synths[0].satellites[size_t(n)]; }

  bool run_until(const std::function<bool()> &done, uint64_t cycles, uint64_t poll = 1000) {
    return env.run_until(
        [&] {
          if (service) service();
          return done();
        },
        cycles, poll);
  }

  uint32_t raw() { return env.read(DRN_HOST_IRQ_RAW); }

  // first sample of the code period that carries symbol m
  static uint64_t symbol_sample(const drn::Satellite &s, long m) {
    double t = (double(m) * s.code.length - s.code_phase_chips) / drn::SignalSynth::CHIP_RATE;
    return uint64_t(std::ceil(t * SAMPLE_RATE - 1e-6));
  }

  std::vector<MeasEntry> meas_entries() {
    std::vector<MeasEntry> entries;
    uint32_t written = env.read(DRN_HOST_MEAS_RING + DRN_RING_WRITE) & DRN_RING_INDEX_MASK;
    for (uint32_t n = 0; n < written && n < (1u << MEAS_SIZE_LOG2); n++) {
      uint64_t addr = MEAS_BASE + uint64_t(n) * DRN_MEAS_ENTRY_BYTES;
      uint64_t beat[6];
      for (int k = 0; k < 6; k++) {
        auto found = env.axi.memory.find(addr + 8 * uint64_t(k));
        beat[k] = found == env.axi.memory.end() ? 0 : found->second;
      }
      MeasEntry entry;
      entry.marker = int(beat[0] & 0xffff);
      entry.channel = int((beat[0] >> 16) & 0xff);
      entry.gen = int((beat[0] >> 24) & 0xff);
      entry.lock = int((beat[0] >> 40) & 3);
      entry.chip = int((beat[0] >> 48) & 0x3fff);
      entry.count = beat[1];
      entry.fraction = uint32_t(beat[3] >> 32);
      entry.carrier = int64_t(beat[4]);
      entry.word = uint32_t(beat[5]);
      entries.push_back(entry);
    }
    return entries;
  }

  void epochs(uint64_t first, uint64_t period) {
    env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_PERIOD, uint32_t(period));
    env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_LO, uint32_t(first));
    env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_NEXT_HI, uint32_t(first >> 32));
    env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, DRN_TIME_EPOCH_EN);
  }

  drn::HostStart start(int channel, const drn::Satellite &s, drn::Checker &check) {
    auto started = env.host_start(channel, 0, s, SPACING, env.count() + 2000);
    check.expect(DRN_HOST_CMD_STATUS_CODE(started.status) == DRN_CMD_OK,
                 format("start of channel %d: status %08x", channel, started.status));
    return started;
  }
};

drn::Satellite satellite(const TrackBench &b, int prn, int length, double phase_chips, std::mt19937 &rng) {
  drn::Satellite s;
  s.code = drn::short_code(b.codes[size_t(prn - 1)], length);
  s.cn0_dbhz = CN0_DBHZ;
  s.code_doppler = false;
  s.code_phase_chips = phase_chips;
  // the replica's first local-oscillator entry sits at 11.25 degrees
  s.carrier_phase_cycles = 1.0 / 32.0;
  s.symbols.resize(STREAM_SYMBOLS);
  for (auto &symbol : s.symbols) symbol = uint8_t(rng() & 1);
  return s;
}

// code phase in half-chips of the first sample of a capture, in the convention of the handover record
double capture_phase(const drn::Satellite &s, uint64_t count) {
  const int length = s.code.length;
  double chips = drn::SignalSynth::code_phase(s, double(count) / SAMPLE_RATE);
  double to_epoch = std::fmod(length - std::fmod(chips, length), double(length)) * 6.0;
  return (to_epoch - SNAP_GROUP_DELAY) / 3.0;
}

// start sample of a handover start, from the conversion rules of the tracking chapter
uint64_t handover_start(uint64_t capture, uint32_t code_phase, int code_fine, uint32_t doppler, uint64_t now) {
  int64_t d = std::clamp<int64_t>(int32_t(doppler), -(1 << 23), (1 << 23) - 1);
  int64_t shortening = d * 798980;
  shortening = shortening >= 0 ? (shortening + 128) >> 8 : -((-shortening + 127) >> 8);
  uint64_t period = (61380ull << 32) - uint64_t(shortening);
  uint64_t e0 = capture + 3 * uint64_t(code_phase) + uint64_t(int64_t(code_fine)) + SNAP_GROUP_DELAY;
  int64_t r = int32_t(uint32_t(now + HO_MARGIN - e0));
  uint64_t n = 0;
  while (__int128(n) * period < __int128(r) << 32) n++;
  uint64_t acc = n * period;
  return e0 + (acc >> 32) + ((acc & 0xffffffffu) != 0) - SPACING;
}

// a record names the first input sample of chip 0 within one sample either way, and the first entry after the
// handover start has a start error within a quarter chip of 0
void start_on_truth(drn::Checker &check, const drn::Satellite &s, uint64_t capture, uint32_t phase, int fine, uint64_t start,
                    const std::vector<MeasEntry> &entries) {
  int64_t sample = int64_t(capture) + 3 * int64_t(phase) + fine + SNAP_GROUP_DELAY;
  int64_t offset = sample - drn::epoch_near(s, sample).first;
  std::printf("  record %lld samples from the first sample of chip 0\n", (long long)offset);
  check.expect(std::llabs(offset) <= 1,
               format("phase %u names a sample %lld from the first sample of chip 0", phase, (long long)offset));
  if (!check.expect(!entries.empty(), "no entry after the handover")) return;
  const auto &entry = entries.front();
  double error = drn::replica_error(s, entry.chip, entry.fraction, entry.count, SPACING);
  std::printf("  first entry after the start at %llu: start error %+.3f chip, %+.3f from the record\n",
              (unsigned long long)entry.count, error, drn::record_start_error(s, sample));
  check.expect(entry.count >= start && std::fabs(error) <= START_TOLERANCE_CHIPS,
               format("first entry at %llu (start %llu): start error %+.3f chip", (unsigned long long)entry.count,
                      (unsigned long long)start, error));
}

// the slip case: a channel on a 511-chip PRN, two preloaded frames and a 180 degree step of its carrier
struct SlipCase {
  int satellite = 0;
  drn::HostStart started;
  int gen = 0;
  drn::CaseFrame first, after;
  std::vector<uint8_t> first_next, after_next;
  uint64_t step_sample = 0;
  uint64_t sync_end = 0;
  double phase_before = 0.0;
  int stage = 0;
  int polarity_seen = -1;
  std::vector<drn::MsgEntry> expected;
  drn::Checker preload_check;

  drn::MsgDecision expect(TrackBench &b, uint16_t seq, const drn::CaseFrame &frame, uint64_t rx, int polarity) {
    auto result = b.decoder.decode(drn::stored_codeword(frame, polarity), polarity != 0);
    drn::DecodedFrame decoded;
    decoded.channel = SLIP_CHANNEL;
    decoded.gen = gen;
    decoded.seq = seq;
    decoded.polarity = polarity;
    decoded.status = frame.status;
    decoded.rx_count = rx;
    decoded.iterations = result.iterations;
    decoded.converged = result.converged;
    decoded.bits = result.bits;
    auto decision = b.model.decide(decoded);
    if (decision.outcome == drn::MsgOutcome::Released) expected.push_back(decision.entry);
    return decision;
  }

  // preloads between two symbols, when the channel's next ring index is reached
  void service(TrackBench &b) {
    if (stage > 1) return;
    const int index = stage == 0 ? 1 : 25;
    int next = b.fsync.next_index(SLIP_CHANNEL);
    if (next < index) return;
    if (!preload_check.expect(next == index, format("slip channel passed ring index %d before its preload", index))) {
      stage = 2;
      return;
    }
    uint64_t rx = b.env.count();
    if (stage == 0) {
      b.fsync.preload(SLIP_CHANNEL, index, 40, first, rx, false, 0);
      expect(b, 40, first, rx, 0);
    } else {
      // the polarity is the one the slip left in the channel state
      polarity_seen = int(drn::fsync_state_layout().get(b.fsync.read_state(SLIP_CHANNEL), "polarity"));
      b.fsync.preload(SLIP_CHANNEL, index, 42, after, rx, false, polarity_seen);
      expect(b, 42, after, rx, polarity_seen);
    }
    stage++;
  }
};

void slip_setup(TrackBench &b, SlipCase &slip, drn::Checker &check) {
  auto &s = b.sat(slip.satellite);
  slip.first = drn::make_frame(b.code, b.rng, 10, 200000, true);
  slip.first_next = drn::next_frame_bits(b.rng);
  slip.after = drn::make_frame(b.code, b.rng, 12, 200002, true);
  slip.after_next = drn::next_frame_bits(b.rng);

  slip.started = b.start(SLIP_CHANNEL, s, check);
  slip.gen = int(DRN_TRK_CHAN_GEN(b.env.chan_status(SLIP_CHANNEL)));
  b.model.start(SLIP_CHANNEL, slip.gen, s.code.prn);
  long first = slip.started.first_symbol;
  drn::plan_stream(s, first, 1, slip.first, slip.first_next);
  drn::plan_stream(s, first, 25, slip.after, slip.after_next);

  // the carrier turns by half a cycle a quarter into symbol 5, the first sync symbol of the next frame, so the
  // sync arrives inverted and symbol 5 is already inverted at half amplitude
  slip.step_sample = TrackBench::symbol_sample(s, first + 5) + SLIP_PERIOD / 4;
  slip.sync_end = TrackBench::symbol_sample(s, first + 21);
  slip.phase_before = s.carrier_phase_cycles;
  int n = slip.satellite;
  b.changes.push_back({slip.step_sample, [&b, n] { b.sat(n).carrier_phase_cycles += 0.5; }, false});
}

void slip_checks(TrackBench &b, SlipCase &slip, drn::Results &results) {
  auto &env = b.env;
  const auto &s = b.sat(slip.satellite);

  {
    drn::Checker check;
    for (const auto &why : slip.preload_check.reasons) check.fail(why);
    uint32_t status = env.chan_status(SLIP_CHANNEL);
    uint32_t state = env.read(uint16_t(DRN_FSYNC_BASE + DRN_FSYNC_CHAN_STATE(SLIP_CHANNEL)));
    uint32_t slips = env.read(DRN_FSYNC_BASE + DRN_FSYNC_SLIP_COUNT);
    uint32_t trk_slips = env.read(DRN_TRK_BASE + DRN_TRK_SLIPS);
    uint32_t misses = env.read(DRN_FSYNC_BASE + DRN_FSYNC_MISS_LOSS_COUNT);
    std::printf("  slip channel: status %08x, frame sync state %08x, slips %u and %u\n", status, state, slips,
                trk_slips);
    check.expect(slip.stage == 2 && slip.polarity_seen == 1,
                 format("preloads done %d, polarity after the slip %d", slip.stage, slip.polarity_seen));
    check.expect(slips == 1 && trk_slips == 1, format("SLIP_COUNT %u, tracking SLIPS %u", slips, trk_slips));
    check.expect((state & DRN_FSYNC_CHAN_SYNCED) && (state & DRN_FSYNC_CHAN_POLARITY) && misses == 0,
                 format("frame sync state %08x, MISS_LOSS_COUNT %u", state, misses));
    check.expect((status & DRN_TRK_CHAN_ACTIVE) && (status & DRN_TRK_CHAN_SENSE) && (status & LOCKED) == LOCKED &&
                     int(DRN_TRK_CHAN_GEN(status)) == slip.gen,
                 format("tracking status %08x, active, locked and SENSE expected", status));
    env.irq_path(check, DRN_IRQ_SLIP);
    env.finish(check, results, "carrier_step_slip");
  }

  // carrier phase of the entries against the synthesizer, before and after the step
  {
    drn::Checker check;
    double reference = 0.0;
    int before = 0, raw_after = 0, corrected = 0, bad = 0;
    uint64_t last_raw = 0, first_corrected = 0, late_count = 0;
    double late_offset = 0.0;
    bool order = true;
    for (const auto &entry : b.meas_entries()) {
      if (entry.channel != SLIP_CHANNEL || entry.gen != slip.gen || entry.count < slip.started.start + SLIP_PERIOD)
        continue;
      double truth = slip.phase_before + s.doppler_hz * double(entry.count) / SAMPLE_RATE +
                     (entry.count >= slip.step_sample ? 0.5 : 0.0);
      double offset = drn::wrap(entry.carrier_cycles() - truth, 1.0);
      if (!late_count && entry.count > slip.sync_end + 200) {
        late_count = entry.count;
        late_offset = offset;
      }
      if (entry.count < slip.step_sample) {
        if (before == 0) reference = offset;
        before++;
        if (std::fabs(drn::wrap(offset - reference, 1.0)) > 0.05) bad++;
      } else if (std::fabs(drn::wrap(offset - reference, 1.0)) <= 0.05) {
        if (!first_corrected) first_corrected = entry.count;
        corrected++;
      } else if (std::fabs(drn::wrap(offset - reference - 0.5, 1.0)) <= 0.05) {
        if (first_corrected) order = false;
        last_raw = entry.count;
        raw_after++;
      } else {
        bad++;
      }
    }
    std::printf("  carrier phase entries: %d before the step, %d after it uncorrected, %d corrected, %d off\n",
                before, raw_after, corrected, bad);
    std::printf("  phase minus truth %.3f cycle before the step, %.3f at %llu after the slip\n", reference, late_offset,
                (unsigned long long)late_count);
    check.expect(before >= 3 && raw_after >= 3 && corrected >= 3 && bad == 0 && order,
                 format("%d entries before, %d uncorrected, %d corrected, %d off, in order %d", before, raw_after,
                        corrected, bad, order));
    check.expect(first_corrected > slip.sync_end && last_raw < slip.sync_end + 200,
                 format("last uncorrected entry at %llu, first corrected at %llu, sync ends at %llu",
                        (unsigned long long)last_raw, (unsigned long long)first_corrected,
                        (unsigned long long)slip.sync_end));
    env.finish(check, results, "slip_phase_correction");
  }

  {
    drn::Checker check;
    const uint32_t ring_size = 1u << MSG_SIZE_LOG2;
    uint32_t written = env.read(DRN_HOST_MSG_RING + DRN_RING_WRITE) & DRN_RING_INDEX_MASK;
    uint32_t released = env.read(DRN_MSG_BASE + DRN_MSG_RELEASE_COUNT);
    check.expect(slip.expected.size() == 2, format("%zu entries expected from the model", slip.expected.size()));
    check.expect(written == slip.expected.size() && released == slip.expected.size(),
                 format("write index %u, RELEASE_COUNT %u", written, released));
    for (uint32_t n = 0; n < written && n < ring_size; n++) {
      bool zero_tail = false;
      auto entry = drn::read_message_entry(env.axi, MSG_BASE, n, zero_tail);
      check.expect(zero_tail, format("entry %u has a bad marker or nonzero reserved bits", n));
      if (n >= slip.expected.size()) continue;
      std::string diff = drn::entry_diff(entry, slip.expected[n]);
      check.expect(diff.empty(), format("entry %u:%s", n, diff.c_str()));
    }
    if (slip.expected.size() == 2)
      check.expect(slip.expected[0].flags == 0 && slip.expected[1].flags == 2,
                   format("model flags %d and %d", slip.expected[0].flags, slip.expected[1].flags));
    env.finish(check, results, "message_after_slip");
  }
}

// the re-search cases: channel 3 loses its satellite, which comes back for the re-search, and channel 15 loses
// one that never comes back
void research_cases(TrackBench &b, drn::Results &results) {
  auto &env = b.env;
  SlipCase slip;
  int returning = 0, lost = 1;
  slip.satellite = 2;
  drn::HostStart returning_start, lost_start;
  int returning_gen = 0, lost_gen = 0;

  {
    drn::Checker check;
    returning_start = b.start(RETURN_CHANNEL, b.sat(returning), check);
    returning_gen = int(DRN_TRK_CHAN_GEN(env.chan_status(RETURN_CHANNEL)));
    lost_start = b.start(LOST_CHANNEL, b.sat(lost), check);
    lost_gen = int(DRN_TRK_CHAN_GEN(env.chan_status(LOST_CHANNEL)));

    // the decoder table is loaded while the 1 ms channels run up to their first dumps
    env.load_ldpc_table("dv/tests/cases/ldpc_h.txt", check);
    env.configure_ring(DRN_HOST_MSG_RING, MSG_BASE, MSG_SIZE_LOG2);
    slip_setup(b, slip, check);
    b.epochs(slip.started.start + 1500, SLIP_PERIOD);
    b.service = [&] { slip.service(b); };
    bool locked = b.run_until(
        [&] {
          return (env.chan_status(RETURN_CHANNEL) & LOCKED) == LOCKED &&
                 (env.chan_status(LOST_CHANNEL) & LOCKED) == LOCKED;
        },
        5 * drn::CYCLES_PER_MS);
    env.progress("locked");
    check.expect(locked, format("status %08x and %08x", env.chan_status(RETURN_CHANNEL), env.chan_status(LOST_CHANNEL)));
    env.finish(check, results, "track_before_loss");
  }

  // the slip case ends before the losses, and its channel is stopped
  b.run_until([&] { return slip.stage == 2 && b.fsync.next_index(SLIP_CHANNEL) >= 50; }, 3 * drn::CYCLES_PER_MS);
  env.progress("slip case done");
  b.service = nullptr;
  slip_checks(b, slip, results);
  env.write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_STOP, uint32_t(SLIP_CHANNEL)));
  env.wait_command();

  // both satellites leave the samples, channel 15's one update later, so that its re-search queues second
  uint64_t removed = env.synths[0].index;
  b.sat(returning).cn0_dbhz = ABSENT_DBHZ;
  b.changes.push_back({removed + CODE_PERIOD, [&b, lost] { b.sat(lost).cn0_dbhz = ABSENT_DBHZ; }, false});
  uint64_t loss_count = 0;

  {
    drn::Checker check;
    bool lost_lock = b.run_until([&] { return !(env.chan_status(RETURN_CHANNEL) & DRN_TRK_CHAN_ACTIVE); },
                                 3 * drn::CYCLES_PER_MS);
    loss_count = env.count();
    env.bench.step(200);

    // the satellite returns a quarter bin above the channel's frequency, where the refinement lands exactly
    b.sat(returning).cn0_dbhz = CN0_DBHZ;
    b.sat(returning).doppler_hz = QUARTER_BIN * NCO_HZ;
    uint32_t status = env.chan_status(RETURN_CHANNEL);
    double updates = double(loss_count - removed) / double(CODE_PERIOD);
    std::printf("  loss of channel %d %.1f updates after the removal, status %08x\n", RETURN_CHANNEL, updates, status);
    check.expect(lost_lock, "no loss of lock within 3 ms");
    check.expect(updates <= 3, format("loss %.1f updates after the removal", updates));
    check.expect(int(DRN_TRK_CHAN_GEN(status)) == ((returning_gen + 1) & 0xff) && !(status & LOCKED) &&
                     DRN_TRK_STATUS_ATTEMPTS(status) == 1 && !(status & DRN_TRK_STATUS_LOSS),
                 format("status %08x after the loss, generation %d before", status, returning_gen));
    check.expect(env.read(DRN_TRK_BASE + DRN_TRK_LOSSES) == 1 && env.read(DRN_TRK_BASE + DRN_TRK_RELEASES) == 0,
                 "LOSSES 1 and RELEASES 0 expected");
    check.expect(!(b.raw() & (1u << DRN_IRQ_CHAN_RELEASED)), "release raised for a channel with an attempt left");
    env.irq_path(check, DRN_IRQ_LOCK_LOST);
    env.finish(check, results, "loss_on_signal_removal");
  }

  uint32_t result = 0, phase = 0, doppler = 0;
  int fine = 0;
  uint64_t capture = 0, age = 0, start = 0;
  double placement = 0.0;
  {
    drn::Checker check;
    bool done = b.run_until([&] { return env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES) >= 1; }, 5 * drn::CYCLES_PER_MS);
    env.progress("re-search done");
    result = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT);
    phase = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_PHASE) & 0x7fff;
    fine = int32_t(env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_FINE));
    doppler = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_DOPPLER);
    capture = uint64_t(env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_HI)) << 32 |
              env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_LO);
    age = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_AGE);

    // the replica of the handover start begins on the returning carrier, because the 10 Hz loop takes tens of
    // milliseconds to pull in an arbitrary phase
    start = handover_start(capture, phase, fine, doppler, capture + age);
    bool ambiguous = handover_start(capture, phase, fine, doppler, capture + age + 16) != start;
    auto &s = b.sat(returning);
    s.carrier_phase_cycles = 1.0 / 32.0 - s.doppler_hz * double(start) / SAMPLE_RATE;

    const int period = 2 * CODE_LENGTH;
    double truth = capture_phase(s, capture);
    double error = drn::wrap(double(phase) - truth, period);
    // the prompt starts on the record's sample, so it is off the signal by the record's own error
    placement = drn::record_start_error(s, int64_t(capture) + 3 * int64_t(phase) + fine + SNAP_GROUP_DELAY);
    double offset_hz = double(int32_t(doppler - QUARTER_BIN)) * NCO_HZ;
    std::printf("  re-search: result %08x phase %u (truth %.1f mod %d) doppler %u (%.2f Hz from the old one) capture "
                "%llu age %llu, start expected at %llu\n",
                result, phase, truth, period, doppler, offset_hz, (unsigned long long)capture,
                (unsigned long long)age, (unsigned long long)start);
    check.expect(done, "no search finished within 5 ms of the loss");
    check.expect(DRN_ACQ_OUTCOME(result) == DRN_ACQ_OUTCOME_FOUND && (result & DRN_ACQ_RESULT_HANDED_OVER) &&
                     (result & DRN_ACQ_RESULT_RESEARCH),
                 format("result %08x, FOUND, HANDED_OVER and RESEARCH expected", result));
    check.expect(DRN_ACQ_RESULT_PRN(result) == uint32_t(s.code.prn) && DRN_ACQ_RESULT_CHANNEL(result) == RETURN_CHANNEL,
                 format("result prn %u channel %u", DRN_ACQ_RESULT_PRN(result), DRN_ACQ_RESULT_CHANNEL(result)));
    check.expect(std::fabs(error) <= 2, format("phase %u, truth %.1f half-chips modulo %d", phase, truth, period));
    check.expect(std::fabs(offset_hz) <= 10, format("doppler word %u, %.2f Hz from a quarter bin up", doppler,
                                                    offset_hz));
    check.expect(capture > loss_count && capture < loss_count + 2 * drn::SAMPLES_PER_MS,
                 format("capture %llu, loss at %llu", (unsigned long long)capture, (unsigned long long)loss_count));
    check.expect(!ambiguous, "the start sample depends on the conversion's latch");
    env.irq_path(check, DRN_IRQ_ACQ_DONE);
    env.irq_path(check, DRN_IRQ_ACQ_HANDOVER);
    env.finish(check, results, "research_handover");
  }

  uint64_t restart = 0;
  {
    drn::Checker check;
    const uint32_t gen = uint32_t(returning_gen + 2) & 0xff;
    bool active = b.run_until(
        [&] {
          uint32_t status = env.chan_status(RETURN_CHANNEL);
          return (status & DRN_TRK_CHAN_ACTIVE) && DRN_TRK_CHAN_GEN(status) == gen;
        },
        2 * drn::CYCLES_PER_MS);
    restart = env.count();
    bool code_lock = b.run_until([&] { return env.chan_status(RETURN_CHANNEL) & DRN_TRK_CHAN_CODE_LOCK; },
                                 5 * drn::CYCLES_PER_MS);
    env.progress("code lock after the handover");
    uint32_t status = env.chan_status(RETURN_CHANNEL);
    check.expect(active && code_lock, format("status %08x after the handover", status));
    check.expect(DRN_TRK_STATUS_ATTEMPTS(status) == 1 || (status & DRN_TRK_CHAN_PHASE_LOCK),
                 format("status %08x: the handover start keeps the attempt count until phase lock", status));
    check.expect(env.read(DRN_TRK_BASE + DRN_TRK_HO_DISCARDED) == 0 && env.read(DRN_TRK_BASE + DRN_TRK_HO_TOO_OLD) == 0,
                 "handover discarded");
    check.expect(!(b.raw() & (1u << DRN_IRQ_START_FAIL)), "armed start failed");
    env.finish(check, results, "research_tracks");
  }

  {
    drn::Checker check;
    bool locked = b.run_until([&] { return (env.chan_status(RETURN_CHANNEL) & LOCKED) == LOCKED; },
                              2 * drn::CYCLES_PER_MS);
    uint32_t status = env.chan_status(RETURN_CHANNEL);
    env.progress("phase lock after the handover");
    check.expect(locked && DRN_TRK_STATUS_ATTEMPTS(status) == 0,
                 format("status %08x, phase lock and the attempt count cleared expected", status));
    env.finish(check, results, "research_phase_lock");
  }

  // channel 15's satellite never returns: both re-searches find nothing, the first one is retried and the second
  // one releases the channel with its outcome in CHAN_STATUS
  {
    drn::Checker check;
    const uint32_t prn = uint32_t(b.sat(lost).code.prn);
    auto not_found = [&](uint32_t result) {
      return DRN_ACQ_OUTCOME(result) == DRN_ACQ_OUTCOME_NOT_FOUND && !(result & DRN_ACQ_RESULT_HANDED_OVER) &&
             (result & DRN_ACQ_RESULT_RESEARCH) && DRN_ACQ_RESULT_CHANNEL(result) == LOST_CHANNEL &&
             DRN_ACQ_RESULT_PRN(result) == prn;
    };
    bool done = b.run_until([&] { return env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES) >= 2; }, 6 * drn::CYCLES_PER_MS);
    env.progress("second re-search done");
    uint32_t second = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT);
    uint32_t status = env.chan_status(LOST_CHANNEL);
    uint64_t second_capture = uint64_t(env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_HI)) << 32 |
                              env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_LO);
    std::printf("  re-search of channel %d: result %08x, capture %llu, status %08x\n", LOST_CHANNEL, second,
                (unsigned long long)second_capture, status);
    check.expect(done, "no second search finished");
    check.expect(not_found(second), format("result %08x, NOT_FOUND of a re-search for channel %d expected", second,
                                           LOST_CHANNEL));
    check.expect(!(status & (DRN_TRK_CHAN_ACTIVE | DRN_TRK_STATUS_RELEASED)) && DRN_TRK_STATUS_ATTEMPTS(status) == 2 &&
                     DRN_TRK_STATUS_OUTCOME(status) == DRN_TRK_STATUS_OUTCOME_NOT_FOUND &&
                     int(DRN_TRK_CHAN_GEN(status)) == ((lost_gen + 1) & 0xff),
                 format("status %08x, inactive with two attempts and outcome NOT_FOUND expected", status));
    env.irq_path(check, DRN_IRQ_LOCK_LOST);
    env.irq_path(check, DRN_IRQ_ACQ_DONE);

    bool retried = b.run_until([&] { return env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES) >= 3; }, 6 * drn::CYCLES_PER_MS);
    env.progress("third re-search done");
    uint32_t third = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT);
    status = env.chan_status(LOST_CHANNEL);
    uint32_t drops = env.read(DRN_ACQ_BASE + DRN_ACQ_DROPS);
    std::printf("  retry of channel %d: result %08x, status %08x\n", LOST_CHANNEL, third, status);
    check.expect(retried, "no retry of the re-search finished");
    check.expect(not_found(third), format("retry result %08x, NOT_FOUND of a re-search for channel %d expected", third,
                                          LOST_CHANNEL));
    check.expect(!(status & DRN_TRK_CHAN_ACTIVE) && (status & DRN_TRK_STATUS_RELEASED) &&
                     DRN_TRK_STATUS_ATTEMPTS(status) == 2 &&
                     DRN_TRK_STATUS_OUTCOME(status) == DRN_TRK_STATUS_OUTCOME_NOT_FOUND &&
                     !(status & (DRN_TRK_STATUS_RESEARCH | DRN_TRK_STATUS_LOSS)) &&
                     int(DRN_TRK_CHAN_GEN(status)) == ((lost_gen + 1) & 0xff),
                 format("status %08x, released with outcome NOT_FOUND expected", status));
    check.expect(drops == 0, format("DROPS %08x", drops));
    env.irq_path(check, DRN_IRQ_CHAN_RELEASED);

    // nothing follows: no handover and no further search
    env.bench.step(300000);
    uint32_t raw = b.raw();
    uint32_t searches = env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES);
    uint32_t acq_status = env.read(DRN_ACQ_BASE + DRN_ACQ_STATUS);
    check.expect(!(raw & ((1u << DRN_IRQ_ACQ_HANDOVER) | (1u << DRN_IRQ_START_FAIL))),
                 format("IRQ_RAW %05x after the searches that found nothing", raw));
    check.expect(searches == 3 && !(acq_status & DRN_ACQ_STATUS_BUSY),
                 format("SEARCHES %u, acquisition STATUS %08x", searches, acq_status));
    check.expect(env.read(DRN_TRK_BASE + DRN_TRK_LOSSES) == 2 && env.read(DRN_TRK_BASE + DRN_TRK_RELEASES) == 1 &&
                     env.read(DRN_TRK_BASE + DRN_TRK_HO_DISCARDED) == 0,
                 "LOSSES 2, RELEASES 1 and no discarded handover expected");
    check.expect(!(env.chan_status(LOST_CHANNEL) & DRN_TRK_CHAN_ACTIVE), "channel 15 active again");
    env.finish(check, results, "research_not_found");
  }

  {
    drn::Checker check;
    const auto &s = b.sat(returning);
    int compared = 0, before = 0;
    for (const auto &entry : b.meas_entries()) {
      if (entry.marker != DRN_MEAS_MARKER) check.fail(format("entry of channel %d marker %04x", entry.channel, entry.marker));
      if (entry.channel != RETURN_CHANNEL) continue;
      bool old = entry.gen == returning_gen && entry.count < removed;
      bool restarted = entry.gen == ((returning_gen + 2) & 0xff) && entry.count > std::max(restart, start) + CODE_PERIOD;
      if (!old && !restarted) continue;
      double prompt = entry.chip + entry.fraction / 4294967296.0 - SPACING / 6.0;
      double truth = std::fmod(drn::SignalSynth::code_phase(s, double(entry.count) / SAMPLE_RATE), CODE_LENGTH);
      double code_error = drn::wrap(prompt - truth, CODE_LENGTH);
      double doppler_error = entry.word_hz() - (old ? 0.0 : s.doppler_hz);
      if (entry.count < returning_start.start + CODE_PERIOD) continue;
      (old ? before : compared)++;
      double want = old ? 0.0 : placement;
      check.expect(std::fabs(code_error - want) <= (old ? 0.25 : 0.1),
                   format("epoch %llu: code phase off by %.3f chips, %.3f expected", (unsigned long long)entry.count,
                          code_error, want));
      check.expect(std::fabs(doppler_error) <= 25, format("epoch %llu: carrier off by %.1f Hz",
                                                          (unsigned long long)entry.count, doppler_error));
    }
    std::printf("  channel %d entries compared: %d before the loss, %d after the handover\n", RETURN_CHANNEL, before,
                compared);
    check.expect(before >= 4 && compared >= 4, format("%d and %d entries compared", before, compared));
    env.finish(check, results, "research_entries");
  }

  {
    drn::Checker check;
    const int gen = (returning_gen + 2) & 0xff;
    std::vector<MeasEntry> entries;
    for (const auto &entry : b.meas_entries())
      if (entry.channel == RETURN_CHANNEL && entry.gen == gen) entries.push_back(entry);
    start_on_truth(check, b.sat(returning), capture, phase, fine, start, entries);
    env.finish(check, results, "research_start_on_truth");
  }
}

// channel 12 loses its satellite, which comes back for the re-search only, so the handover start loses lock
// again with the one attempt of MAX_ATTEMPTS spent
struct ReleaseCase {
  int satellite = 1;
  int gen = 0;
  int stage = 0;
  uint64_t removed = 0;
  uint32_t lost_status = 0, result = 0, restart_status = 0, released_status = 0;
  uint32_t losses_at_release = 0;
  bool done() const { return stage == 5; }

  void service(TrackBench &b) {
    auto &env = b.env;
    auto &s = b.sat(satellite);
    uint32_t status = stage < 5 ? env.chan_status(RELEASE_CHANNEL) : 0;
    switch (stage) {
      case 0:
        if (!(status & DRN_TRK_CHAN_CODE_LOCK)) return;
        removed = env.synths[0].index;
        s.cn0_dbhz = ABSENT_DBHZ;
        break;
      case 1:
        if (status & DRN_TRK_CHAN_ACTIVE) return;
        lost_status = status;
        s.cn0_dbhz = CN0_DBHZ;
        s.doppler_hz = HALF_BIN * NCO_HZ;
        break;
      case 2:
        if (env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES) < 1) return;
        result = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT);
        s.cn0_dbhz = ABSENT_DBHZ;
        break;
      case 3:
        if (!(status & DRN_TRK_CHAN_ACTIVE)) return;
        restart_status = status;
        break;
      case 4:
        if (env.read(DRN_TRK_BASE + DRN_TRK_RELEASES) < 1) return;
        released_status = status;
        losses_at_release = env.read(DRN_TRK_BASE + DRN_TRK_LOSSES);
        break;
    }
    stage++;
  }
};

// channel 17 tracks from the start and loses its satellite after the release case. The satellite comes back at
// once at its old Doppler, which a grid with the half-bin offset of a host search would put between two bins.
void old_doppler_cases(TrackBench &b, drn::Results &results, int gen) {
  auto &env = b.env;
  auto &s = b.sat(OLD_DOPPLER_SATELLITE);
  const int channel = OLD_DOPPLER_CHANNEL;
  const uint32_t searches = env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES);
  const uint32_t losses = env.read(DRN_TRK_BASE + DRN_TRK_LOSSES);
  const uint32_t releases = env.read(DRN_TRK_BASE + DRN_TRK_RELEASES);
  uint64_t loss = 0;

  {
    drn::Checker check;
    uint32_t status = env.chan_status(channel);
    check.expect((status & DRN_TRK_CHAN_ACTIVE) && (status & LOCKED) == LOCKED && int(DRN_TRK_CHAN_GEN(status)) == gen,
                 format("status %08x before the removal", status));
    env.write(DRN_TRK_BASE + DRN_TRK_FL_CONFIRM, 0);
    uint64_t removed = env.count();
    s.cn0_dbhz = ABSENT_DBHZ;
    bool lost = b.run_until([&] { return !(env.chan_status(channel) & DRN_TRK_CHAN_ACTIVE); }, 3 * drn::CYCLES_PER_MS);
    loss = env.count();
    env.bench.step(200);
    s.cn0_dbhz = CN0_DBHZ;
    status = env.chan_status(channel);
    std::printf("  channel %d lost %.1f updates after the removal, status %08x\n", channel,
                double(loss - removed) / double(CODE_PERIOD), status);
    check.expect(lost, "no loss of lock within 3 ms");
    check.expect(int(DRN_TRK_CHAN_GEN(status)) == ((gen + 1) & 0xff) && !(status & LOCKED) &&
                     DRN_TRK_STATUS_ATTEMPTS(status) == 1,
                 format("status %08x after the loss, generation %d before", status, gen));
    check.expect(env.read(DRN_TRK_BASE + DRN_TRK_LOSSES) == losses + 1 &&
                     env.read(DRN_TRK_BASE + DRN_TRK_RELEASES) == releases,
                 "one more loss and no release expected");
    env.finish(check, results, "old_doppler_loss");
  }

  uint32_t phase = 0;
  int fine = 0;
  uint64_t capture = 0, start = 0;
  {
    drn::Checker check;
    bool done = b.run_until([&] { return env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES) > searches; },
                            5 * drn::CYCLES_PER_MS);
    env.progress("re-search at the old Doppler done");
    uint32_t result = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT);
    phase = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_PHASE) & 0x7fff;
    fine = int32_t(env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_FINE));
    uint32_t doppler = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_DOPPLER);
    capture = uint64_t(env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_HI)) << 32 |
              env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_COUNT_LO);
    uint64_t age = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT_AGE);

    // carrier placed on the replica at the start sample, and epochs from just after it
    start = handover_start(capture, phase, fine, doppler, capture + age);
    bool ambiguous = handover_start(capture, phase, fine, doppler, capture + age + 16) != start;
    s.carrier_phase_cycles = 1.0 / 32.0 - s.doppler_hz * double(start) / SAMPLE_RATE;
    b.epochs(std::max(start + 600, env.count() + 1000), OLD_DOPPLER_EPOCH_PERIOD);

    double truth = capture_phase(s, capture);
    double error = drn::wrap(double(phase) - truth, 2 * CODE_LENGTH);
    int64_t doppler_error = int64_t(int32_t(doppler - drn::carrier_word(OLD_DOPPLER_HZ)));
    std::printf("  re-search: result %08x phase %u (truth %.1f) doppler %u, %.1f Hz from the satellite, capture %llu "
                "age %llu, start expected at %llu\n",
                result, phase, truth, doppler, double(doppler_error) * NCO_HZ, (unsigned long long)capture,
                (unsigned long long)age, (unsigned long long)start);
    check.expect(done, "no search finished within 5 ms of the loss");
    check.expect(DRN_ACQ_OUTCOME(result) == DRN_ACQ_OUTCOME_FOUND && (result & DRN_ACQ_RESULT_HANDED_OVER) &&
                     (result & DRN_ACQ_RESULT_RESEARCH),
                 format("result %08x, FOUND, HANDED_OVER and RESEARCH expected", result));
    check.expect(DRN_ACQ_RESULT_PRN(result) == uint32_t(s.code.prn) &&
                     DRN_ACQ_RESULT_CHANNEL(result) == uint32_t(channel),
                 format("result prn %u channel %u", DRN_ACQ_RESULT_PRN(result), DRN_ACQ_RESULT_CHANNEL(result)));
    check.expect(std::fabs(error) <= 2, format("phase %u, %.1f half-chips from the truth", phase, error));
    check.expect(std::llabs(doppler_error) <= QUARTER_BIN,
                 format("doppler word %u, %.1f Hz from the satellite's %.1f Hz", doppler,
                        double(doppler_error) * NCO_HZ, OLD_DOPPLER_HZ));
    check.expect(capture > loss && capture < loss + 2 * drn::SAMPLES_PER_MS,
                 format("capture %llu, loss at %llu", (unsigned long long)capture, (unsigned long long)loss));
    check.expect(!ambiguous, "the start sample depends on the conversion's latch");
    env.finish(check, results, "old_doppler_handover");
  }

  uint64_t locked_at = 0;
  {
    drn::Checker check;
    const uint32_t restarted = uint32_t(gen + 2) & 0xff;
    bool active = b.run_until(
        [&] {
          uint32_t status = env.chan_status(channel);
          return (status & DRN_TRK_CHAN_ACTIVE) && DRN_TRK_CHAN_GEN(status) == restarted;
        },
        2 * drn::CYCLES_PER_MS);
    bool code_lock = active && b.run_until([&] { return env.chan_status(channel) & DRN_TRK_CHAN_CODE_LOCK; },
                                           5 * drn::CYCLES_PER_MS);
    bool locked = code_lock && b.run_until([&] { return (env.chan_status(channel) & LOCKED) == LOCKED; },
                                           3 * drn::CYCLES_PER_MS);
    locked_at = locked ? env.count() : 0;
    env.progress("lock after the handover at the old Doppler");
    uint32_t status = env.chan_status(channel);
    check.expect(active && code_lock, format("status %08x after the handover", status));
    check.expect(locked && DRN_TRK_STATUS_ATTEMPTS(status) == 0,
                 format("status %08x, phase lock and the attempt count cleared expected", status));
    check.expect(env.read(DRN_TRK_BASE + DRN_TRK_HO_DISCARDED) == 0 && env.read(DRN_TRK_BASE + DRN_TRK_HO_TOO_OLD) == 0,
                 "handover discarded");
    check.expect(!(b.raw() & (1u << DRN_IRQ_START_FAIL)), "armed start failed");
    env.finish(check, results, "old_doppler_relock");
  }

  env.run_ms(1.0);
  env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, 0);
  std::vector<MeasEntry> entries;
  for (const auto &entry : b.meas_entries())
    if (entry.channel == channel && entry.gen == ((gen + 2) & 0xff)) entries.push_back(entry);

  {
    drn::Checker check;
    start_on_truth(check, s, capture, phase, fine, start, entries);
    env.finish(check, results, "old_doppler_start_on_truth");
  }

  // carrier words from phase lock on
  {
    drn::Checker check;
    int compared = 0;
    for (const auto &entry : entries) {
      if (!locked_at || entry.count < locked_at) continue;
      double error = entry.word_hz() - OLD_DOPPLER_HZ;
      check.expect(std::fabs(error) <= 25, format("epoch %llu: carrier off by %.1f Hz", (unsigned long long)entry.count,
                                                  error));
      compared++;
    }
    std::printf("  channel %d: %zu entries after the handover, %d after phase lock\n", channel, entries.size(),
                compared);
    check.expect(compared >= 4, format("%d entries after phase lock", compared));
    env.finish(check, results, "old_doppler_carrier");
  }
}

// channel 18 on PRN 19 cut to 1,023 chips loses lock. Its re-search is rejected when it leaves the acquisition
// queue, without a code fill, capture or handover, and the rejected record releases the channel at once with the
// outcome REJECTED in its status and the attempt count of the loss.
void short_code_research(TrackBench &b, drn::Results &results) {
  auto &env = b.env;
  auto &s = b.sat(SHORT_SATELLITE);
  const int channel = SHORT_CHANNEL;
  drn::Checker check;
  const uint32_t searches = env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES);
  const uint32_t losses = env.read(DRN_TRK_BASE + DRN_TRK_LOSSES);
  const uint32_t releases = env.read(DRN_TRK_BASE + DRN_TRK_RELEASES);
  const uint32_t captures = env.read(DRN_SNAP_BASE + DRN_SNAP_CAPTURES);
  const uint32_t drops = env.read(DRN_ACQ_BASE + DRN_ACQ_DROPS);
  env.write(DRN_HOST_IRQ_RAW, 1u << DRN_IRQ_ACQ_HANDOVER);

  s.cn0_dbhz = CN0_DBHZ;
  b.start(channel, s, check);
  const int gen = int(DRN_TRK_CHAN_GEN(env.chan_status(channel)));
  bool locked = b.run_until([&] { return env.chan_status(channel) & DRN_TRK_CHAN_CODE_LOCK; }, drn::CYCLES_PER_MS);
  s.cn0_dbhz = ABSENT_DBHZ;
  bool lost = locked && b.run_until([&] { return !(env.chan_status(channel) & DRN_TRK_CHAN_ACTIVE); },
                                    drn::CYCLES_PER_MS);
  uint32_t lost_status = env.chan_status(channel);
  bool done = lost && b.run_until([&] { return env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES) > searches; },
                                  drn::CYCLES_PER_MS / 2, 200);
  env.progress("short-code re-search done");
  uint32_t result = env.read(DRN_ACQ_BASE + DRN_ACQ_RESULT);
  uint32_t cycles = env.read(DRN_ACQ_BASE + DRN_ACQ_CYCLES);

  // nothing follows: no capture, handover or further search
  env.bench.step(drn::CYCLES_PER_MS / 5);
  uint32_t status = env.chan_status(channel);
  std::printf("  short-code channel: status %08x after the loss, result %08x, CYCLES %u, status %08x later\n",
              lost_status, result, cycles, status);
  check.expect(locked && lost, format("code lock %d, loss %d, status %08x", locked, lost, lost_status));
  check.expect(int(DRN_TRK_CHAN_GEN(lost_status)) == ((gen + 1) & 0xff) && DRN_TRK_STATUS_ATTEMPTS(lost_status) == 1,
               format("status %08x after the loss, generation %d before", lost_status, gen));
  check.expect(done, "no search result within 0.5 ms of the loss");
  check.expect(DRN_ACQ_OUTCOME(result) == OUTCOME_REJECTED && (result & DRN_ACQ_RESULT_RESEARCH) &&
                   !(result & DRN_ACQ_RESULT_HANDED_OVER) && DRN_ACQ_RESULT_CHANNEL(result) == uint32_t(channel),
               format("result %08x, REJECTED re-search for channel %d expected", result, channel));
  check.expect(cycles == 1, format("CYCLES %u, 1 expected", cycles));
  check.expect(env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES) == searches + 1 &&
                   env.read(DRN_SNAP_BASE + DRN_SNAP_CAPTURES) == captures &&
                   env.read(DRN_ACQ_BASE + DRN_ACQ_DROPS) == drops &&
                   !(env.read(DRN_ACQ_BASE + DRN_ACQ_STATUS) & DRN_ACQ_STATUS_BUSY),
               format("SEARCHES %u, CAPTURES %u, DROPS %08x after the rejection",
                      env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES), env.read(DRN_SNAP_BASE + DRN_SNAP_CAPTURES),
                      env.read(DRN_ACQ_BASE + DRN_ACQ_DROPS)));
  check.expect(!(b.raw() & (1u << DRN_IRQ_ACQ_HANDOVER)), "handover interrupt raised");
  check.expect(!(status & DRN_TRK_CHAN_ACTIVE) && DRN_TRK_STATUS_ATTEMPTS(status) == 1 &&
                   (status & DRN_TRK_STATUS_RELEASED) &&
                   DRN_TRK_STATUS_OUTCOME(status) == DRN_TRK_STATUS_OUTCOME_REJECTED &&
                   !(status & (DRN_TRK_STATUS_RESEARCH | DRN_TRK_STATUS_LOSS | DRN_TRK_STATUS_OUTSTANDING)) &&
                   int(DRN_TRK_CHAN_GEN(status)) == ((gen + 1) & 0xff),
               format("status %08x, released with one attempt and outcome REJECTED expected", status));
  check.expect(env.read(DRN_TRK_BASE + DRN_TRK_LOSSES) == losses + 1 &&
                   env.read(DRN_TRK_BASE + DRN_TRK_RELEASES) == releases + 1,
               "one more loss and one more release expected");
  env.irq_path(check, DRN_IRQ_CHAN_RELEASED);
  env.finish(check, results, "short_code_research_rejected");
}

// a channel started 500 Hz below its satellite on a whole 1 ms code, where the Costas loop holds the sideband
void sideband_cases(TrackBench &b, drn::Results &results) {
  auto &env = b.env;
  drn::Checker check;
  auto &s = b.sat(0);
  const int fl_confirm = 1;
  env.write(DRN_TRK_BASE + DRN_TRK_FL_CONFIRM, uint32_t(fl_confirm));

  drn::Satellite offset = s;
  offset.doppler_hz = -500.0;
  auto started = b.start(SIDEBAND_CHANNEL, offset, check);
  int sideband_gen = int(DRN_TRK_CHAN_GEN(env.chan_status(SIDEBAND_CHANNEL)));
  ReleaseCase release;
  b.start(RELEASE_CHANNEL, b.sat(release.satellite), check);
  release.gen = int(DRN_TRK_CHAN_GEN(env.chan_status(RELEASE_CHANNEL)));
  auto &returning = b.sat(OLD_DOPPLER_SATELLITE);
  auto returning_start = b.start(OLD_DOPPLER_CHANNEL, returning, check);
  returning.carrier_phase_cycles = 1.0 / 32.0 - returning.doppler_hz * double(returning_start.start) / SAMPLE_RATE;
  int returning_gen = int(DRN_TRK_CHAN_GEN(env.chan_status(OLD_DOPPLER_CHANNEL)));
  const uint64_t period = CODE_PERIOD;
  const uint64_t first = started.start + SPACING + period / 2;
  b.epochs(first, period);

  // one entry in the middle of every integration
  const int integrations = 8;
  const int pl_confirm = 2;
  uint64_t lock_rise = 0;
  b.service = [&] { release.service(b); };
  b.run_until(
      [&] {
        if (!lock_rise && (env.chan_status(SIDEBAND_CHANNEL) & DRN_TRK_CHAN_PHASE_LOCK)) lock_rise = env.count();
        if (env.count() > first + (integrations - 1) * period + 2000)
          env.write(DRN_TIME_BASE + DRN_TIME_EPOCH_CTRL, 0);
        return release.done() && env.count() > first + (integrations - 1) * period + 2000;
      },
      14 * drn::CYCLES_PER_MS, 5000);
  b.service = nullptr;
  env.progress("sideband and release");

  // update u closes at the end of integration u. Its lock bits apply at once and its words at the next code
  // epoch, so entries of integration u + 1 show its lock and those of integration u + 2 its carrier word.
  int lock_update = lock_rise ? int((lock_rise - started.start - SPACING) / period) - 1 : -1;
  int step_update = lock_update + fl_confirm;
  std::vector<MeasEntry> entries;
  for (const auto &entry : b.meas_entries())
    if (entry.channel == SIDEBAND_CHANNEL) entries.push_back(entry);
  for (size_t k = 0; k < entries.size(); k++)
    std::printf("  integration %zu: carrier %.1f Hz, lock %d\n", k, entries[k].word_hz(), entries[k].lock);
  std::printf("  phase lock seen at count %llu, update %d\n", (unsigned long long)lock_rise, lock_update);
  check.expect(lock_update == 1 + pl_confirm,
               format("phase lock declared at update %d on the sideband, %d expected", lock_update, 1 + pl_confirm));
  check.expect(entries.size() == size_t(integrations), format("%zu entries", entries.size()));
  for (int k = 0; k < int(entries.size()) && lock_update >= 0; k++) {
    double want = k <= step_update + 1 ? -500.0 : 0.0;
    double error = entries[size_t(k)].word_hz() - (want + s.doppler_hz);
    check.expect(std::fabs(error) <= 25, format("integration %d: carrier %.1f Hz, %.1f Hz expected", k,
                                                entries[size_t(k)].word_hz(), want));
    if (k > lock_update && k <= step_update + 1) {
      bool locked = entries[size_t(k)].lock & 2;
      check.expect(locked == (k <= step_update), format("integration %d: lock %d", k, entries[size_t(k)].lock));
    }
  }
  uint32_t status = env.chan_status(SIDEBAND_CHANNEL);
  check.expect((status & DRN_TRK_CHAN_ACTIVE) && int(DRN_TRK_CHAN_GEN(status)) == sideband_gen,
               format("status %08x after the step", status));
  env.finish(check, results, "sideband_false_lock");

  drn::Checker bound;
  uint32_t searches_before = env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES);
  env.bench.step(300000);
  uint32_t searches = env.read(DRN_ACQ_BASE + DRN_ACQ_SEARCHES);
  uint32_t raw = b.raw();
  uint32_t final_status = env.chan_status(RELEASE_CHANNEL);
  std::printf("  release case: stage %d, after the loss %08x, re-search %08x, handover start %08x, release %08x\n",
              release.stage, release.lost_status, release.result, release.restart_status, release.released_status);
  bound.expect(release.done(), format("release case stopped at stage %d", release.stage));
  bound.expect(DRN_TRK_STATUS_ATTEMPTS(release.lost_status) == 1 &&
                   int(DRN_TRK_CHAN_GEN(release.lost_status)) == ((release.gen + 1) & 0xff),
               format("status %08x after the first loss", release.lost_status));
  bound.expect(DRN_ACQ_OUTCOME(release.result) == DRN_ACQ_OUTCOME_FOUND &&
                   (release.result & DRN_ACQ_RESULT_HANDED_OVER) && (release.result & DRN_ACQ_RESULT_RESEARCH) &&
                   DRN_ACQ_RESULT_CHANNEL(release.result) == RELEASE_CHANNEL,
               format("re-search result %08x", release.result));
  bound.expect(DRN_TRK_STATUS_ATTEMPTS(release.restart_status) == 1 &&
                   int(DRN_TRK_CHAN_GEN(release.restart_status)) == ((release.gen + 2) & 0xff),
               format("status %08x after the handover start", release.restart_status));
  bound.expect(!(final_status & DRN_TRK_CHAN_ACTIVE) && DRN_TRK_STATUS_ATTEMPTS(final_status) == 1 &&
                   !(final_status & (DRN_TRK_STATUS_RESEARCH | DRN_TRK_STATUS_LOSS)) &&
                   (final_status & DRN_TRK_STATUS_RELEASED) &&
                   DRN_TRK_STATUS_OUTCOME(final_status) == DRN_TRK_STATUS_OUTCOME_FOUND &&
                   int(DRN_TRK_CHAN_GEN(final_status)) == ((release.gen + 3) & 0xff),
               format("status %08x after the release", final_status));
  bound.expect(release.losses_at_release == 2 && env.read(DRN_TRK_BASE + DRN_TRK_RELEASES) == 1,
               format("LOSSES %u at the release, RELEASES %u", release.losses_at_release,
                      env.read(DRN_TRK_BASE + DRN_TRK_RELEASES)));
  bound.expect(searches == 1 && searches_before == 1 && !(env.read(DRN_ACQ_BASE + DRN_ACQ_STATUS) & DRN_ACQ_STATUS_BUSY),
               format("SEARCHES %u, no re-search after the release expected", searches));
  bound.expect(!(raw & (1u << DRN_IRQ_START_FAIL)), format("IRQ_RAW %05x", raw));
  env.irq_path(bound, DRN_IRQ_LOCK_LOST);
  env.irq_path(bound, DRN_IRQ_CHAN_RELEASED);
  env.finish(bound, results, "research_release");

  old_doppler_cases(b, results, returning_gen);
  short_code_research(b, results);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const bool sideband = Verilated::commandArgsPlusMatch("sideband")[0] != 0;
  drn::Results results;
  TrackBench b;
  b.env.bench.settle_falling_edge = false;
  auto &env = b.env;
  env.bench.arm_watchdog(sideband ? 16000000 : 8500000);

  if (sideband) {
    // a whole 10,230-chip code, 1 ms updates, the carrier placed so that the sideband's prompt sits on the I axis
    drn::Satellite s = satellite(b, 5, CODE_LENGTH, 9207.3, b.rng);
    s.carrier_phase_cycles = 1.0 / 32.0 - 0.25;
    env.synths[0].satellites.push_back(s);
    env.synths[0].satellites.push_back(satellite(b, 9, CODE_LENGTH, 9002.4, b.rng));
    drn::Satellite returning = satellite(b, 13, CODE_LENGTH, 8801.9, b.rng);
    returning.doppler_hz = OLD_DOPPLER_HZ;
    returning.code_doppler = true;
    env.synths[0].satellites.push_back(returning);
    drn::Satellite short_code = satellite(b, 19, SHORT_LENGTH, 600.3, b.rng);
    short_code.cn0_dbhz = ABSENT_DBHZ;
    env.synths[0].satellites.push_back(short_code);
  } else {
    // code epochs 0.10 ms and 0.12 ms after sample 0, so that the first starts come early
    env.synths[0].satellites.push_back(satellite(b, 3, CODE_LENGTH, 9207.3, b.rng));
    env.synths[0].satellites.push_back(satellite(b, 7, CODE_LENGTH, 9002.4, b.rng));
    env.synths[0].satellites.push_back(satellite(b, 11, SLIP_LENGTH, 200.2, b.rng));
    // the slip channel reads C/N0 13 dB low on its 0.05 ms dumps
    env.synths[0].satellites.back().cn0_dbhz = SLIP_CN0_DBHZ;
  }
  drn::AxiConfig axi;
  axi.aw_ready_percent = 70;
  axi.w_ready_percent = 80;
  axi.b_delay_max = 24;
  axi.seed = 6;
  env.axi.configure(axi);

  try {
    {
      drn::Checker check;
      env.start();
      check.expect(env.bench.new_errors() == 0, "assertion failed in reset");
      env.configure_ring(DRN_HOST_MEAS_RING, MEAS_BASE, MEAS_SIZE_LOG2);
      env.write(DRN_FSYNC_BASE + DRN_FSYNC_SOFT_SHIFT, 0);

      // no FLL, because the half-period prompts are 0 on the 511-chip code of the slip case and the sideband
      // has to be left to the false-lock detector, and lock detectors on single dumps, so that lock and loss are
      // declared within a few 1 ms updates. Phase lock needs two updates where noise alone must not reach it.
      for (uint16_t reg : {DRN_TRK_FLL_W0, DRN_TRK_FLL_A0, DRN_TRK_FLL_W1, DRN_TRK_FLL_A1})
        env.write(uint16_t(DRN_TRK_BASE + reg), 0);
      env.write(DRN_TRK_BASE + DRN_TRK_FILTER, DRN_TRK_FILTER_WORD(0u, 0u, sideband ? 0u : 6u));
      env.write(DRN_TRK_BASE + DRN_TRK_PL_CONFIRM, sideband ? 2 : 1);
      env.write(DRN_TRK_BASE + DRN_TRK_CL_THRESH, CL_THRESH);
      env.write(DRN_TRK_BASE + DRN_TRK_CL_LIMIT, CL_LIMIT);
      env.write(DRN_TRK_BASE + DRN_TRK_FL_CONFIRM, 0);
      env.write(DRN_TRK_BASE + DRN_TRK_MAX_ATTEMPTS, sideband ? 1 : 2);
      env.write(DRN_TRK_BASE + DRN_TRK_HO_MARGIN, HO_MARGIN);
      env.write(DRN_ACQ_BASE + DRN_ACQ_RESEARCH, 1);
      env.write(DRN_ACQ_BASE + DRN_ACQ_RESEARCH_THRESH, DRN_ACQ_REQ_THRESH_WORD(RESEARCH_ALPHA, RESEARCH_BETA));
      env.finish(check, results, "setup");
    }
    if (sideband)
      sideband_cases(b, results);
    else
      research_cases(b, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  }
  env.progress("end");
  env.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
