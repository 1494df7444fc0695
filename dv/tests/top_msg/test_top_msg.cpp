#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vdrn_top_small.h"
#include "drn_frame.h"
#include "drn_ldpc_code.h"
#include "drn_ldpc_model.h"
#include "drn_msg_model.h"
#include "drn_pack.h"
#include "drn_top_cases.h"
#include "drn_top_env.h"
#include "verilated.h"

namespace {

using Top = Vdrn_top_small;
using drn::format;

constexpr int NUM_CHANNELS = 20;
constexpr int CODE_LENGTH = 511;
constexpr uint64_t SYMBOL_SAMPLES = 6 * CODE_LENGTH;
constexpr int SPACING = 3;
constexpr int STREAM_SYMBOLS = 4096;

// noise of the soft symbols of the noisy frame, in soft units around an amplitude of 10 (about 3 dB Eb/N0)
constexpr double NOISY_SIGMA = 7.0;
constexpr int NOISY_INDEX = 49;

constexpr uint64_t MSG_BASE = 0x200000;
constexpr int MSG_SIZE_LOG2 = 2;

// one channel per case, each on its own satellite
constexpr int GOOD_CHANNEL = 2;
constexpr int CRC_CHANNEL = 5;
constexpr int MASK_CHANNEL = 11;
constexpr int SOW_CHANNEL = 14;
constexpr int RETASK_CHANNEL = 17;

using Frame = drn::CaseFrame;

struct Channel {
  int channel = 0;
  int satellite = 0;
  int gen = 0;
  long first_symbol = 0;
  uint64_t start = 0;
};

struct Expected {
  drn::MsgEntry entry;
  uint64_t order = 0;
};

struct MessageBench {
  drn::TopEnv<Top, 1> env;
  drn::LdpcCode code = drn::LdpcCode::load("dv/tests/cases/ldpc_h.txt");
  drn::EmsDecoder decoder{code};
  drn::MsgModel model{NUM_CHANNELS};
  std::vector<drn::CodeParams> codes = drn::load_codes("dv/tests/cases/codes.txt");
  std::mt19937 rng{21};
  std::vector<Expected> released;
  std::map<int, Channel> channels;
  int iterations = 0;
  bool converged = false;

  drn::FsyncBackdoor fsync{env.bench.top};

  drn::SignalSynth &synth() { return env.synths[0]; }
  drn::Satellite &sat(int n) { return synth().satellites[size_t(n)]; }

  Frame make_frame(int type, uint32_t sow, bool crc_good) { return drn::make_frame(code, rng, type, sow, crc_good); }
  std::vector<uint8_t> next_frame_bits() { return drn::next_frame_bits(rng); }
  drn::Bits read_state(int channel) { return fsync.read_state(channel); }
  int next_index(int channel) { return fsync.next_index(channel); }

  void preload(int channel, int index, uint16_t seq, const Frame &frame, uint64_t rx_count, bool candidate) {
    fsync.preload(channel, index, seq, frame, rx_count, candidate);
  }

  void plan_stream(const Channel &ch, int from, const Frame &frame, const std::vector<uint8_t> &after) {
    drn::plan_stream(sat(ch.satellite), ch.first_symbol, from, frame, after);
  }

  // expected decoder and message outcome of a preloaded frame
  drn::MsgDecision expect(int channel, int gen, uint16_t seq, const Frame &frame, uint64_t rx_count) {
    return expect_values(channel, gen, seq, frame, rx_count, drn::stored_codeword(frame, 0));
  }

  drn::MsgDecision expect_values(int channel, int gen, uint16_t seq, const Frame &frame, uint64_t rx_count,
                                 const std::vector<std::array<int, 6>> &values) {
    auto result = decoder.decode(values, false);
    drn::DecodedFrame decoded;
    decoded.channel = channel;
    decoded.gen = gen;
    decoded.seq = seq;
    decoded.polarity = 0;
    decoded.status = frame.status;
    decoded.rx_count = rx_count;
    decoded.iterations = result.iterations;
    decoded.converged = result.converged;
    decoded.bits = result.bits;
    iterations = result.iterations;
    converged = result.converged;
    auto decision = model.decide(decoded);
    if (decision.outcome == drn::MsgOutcome::Released) released.push_back({decision.entry, released.size()});
    return decision;
  }

  // the ring of a preloaded frame rewritten with the given soft value per frame symbol wherever the frame's codeword
  // is already stored, and the codeword as the decoder will read it: the staged symbol and the arriving ones keep
  // the full-scale values that the tracked signal gives
  std::vector<std::array<int, 6>> overwrite_soft(int channel, int index, const Frame &frame,
                                                 const std::vector<int> &soft) {
    const int position = index + drn::ARRIVING;
    const int staged = drn::FRAME_SYMBOLS - drn::ARRIVING - 1;
    auto value_of = [&](int symbol) {
      return symbol >= drn::CODEWORD_OFFSET && symbol < staged ? soft[size_t(symbol)]
                                                               : drn::soft_symbol(frame.bits[size_t(symbol)]);
    };
    for (int word = 0; word < 125; word++) {
      if (word == index / 8) continue;
      uint64_t value = 0;
      for (int k = 0; k < 8; k++) {
        int symbol = (8 * word + k - position + 2000) % 1000;
        value |= uint64_t(value_of(symbol) & 63) << (6 * k);
      }
      fsync.write_ring_word(channel, word, value);
    }
    std::vector<std::array<int, 6>> values(drn::LDPC_N);
    for (int m = 0; m < drn::LDPC_N; m++)
      for (int b = 0; b < 6; b++) values[size_t(m)][size_t(5 - b)] = value_of(drn::CODEWORD_OFFSET + 6 * m + b);
    return values;
  }

  uint32_t read(uint16_t addr) { return env.read(addr); }
  void write(uint16_t addr, uint32_t data) { env.write(addr, data); }

  Channel start_channel(int channel, int satellite) {
    Channel ch;
    ch.channel = channel;
    ch.satellite = satellite;
    uint32_t before = DRN_TRK_CHAN_GEN(env.chan_status(channel));
    auto started = env.host_start(channel, 0, sat(satellite), SPACING, env.count() + 2000);
    ch.start = started.start;
    ch.first_symbol = started.first_symbol;
    ch.gen = int(DRN_TRK_CHAN_GEN(env.chan_status(channel)));
    if (DRN_HOST_CMD_STATUS_CODE(started.status) != DRN_CMD_OK)
      env.setup.fail(format("start of channel %d: status %08x", channel, started.status));
    if (ch.gen != int((before + 1) & 0xff))
      env.setup.fail(format("channel %d generation %d after %u", channel, ch.gen, before));
    model.start(channel, ch.gen, sat(satellite).code.prn);
    channels[channel] = ch;
    return ch;
  }
};

drn::MsgEntry read_entry(MessageBench &b, uint64_t slot, bool &zero_tail) {
  return drn::read_message_entry(b.env.axi, MSG_BASE, slot, zero_tail);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  MessageBench b;
  b.env.bench.settle_falling_edge = false;
  auto &env = b.env;
  env.bench.arm_watchdog(6000000);

  // six satellites on input 0, each with its own symbol stream
  const int prns[] = {1, 2, 3, 4, 6, 7};
  for (int n = 0; n < 6; n++) {
    drn::Satellite satellite;
    satellite.code = drn::short_code(b.codes[size_t(prns[n] - 1)], CODE_LENGTH);
    satellite.cn0_dbhz = 54.0;
    satellite.doppler_hz = 0.0;
    satellite.code_doppler = false;
    satellite.code_phase_chips = 97.0 * n + 13.4;
    // the replica's first local-oscillator entry sits at 11.25 degrees
    satellite.carrier_phase_cycles = 1.0 / 32.0;
    satellite.symbols.resize(STREAM_SYMBOLS);
    for (auto &symbol : satellite.symbols) symbol = uint8_t(b.rng() & 1);
    b.synth().satellites.push_back(satellite);
  }
  drn::AxiConfig axi;
  axi.aw_ready_percent = 70;
  axi.w_ready_percent = 80;
  axi.b_delay_max = 24;
  axi.seed = 4;
  env.axi.configure(axi);

  Frame good, bad_crc, fill, old_task, new_task, noisy;
  std::vector<uint8_t> noisy_next;
  std::vector<int> noisy_soft(drn::FRAME_SYMBOLS, 0);
  int noisy_iterations = 0;
  bool noisy_converged = false;
  std::vector<Frame> week(6);
  std::vector<uint8_t> good_next, bad_next, fill_next, old_next, new_next;
  std::vector<std::vector<uint8_t>> week_next(6);
  drn::MsgDecision crc_decision, fill_decision;
  Channel good_ch, crc_ch, mask_ch, sow_ch, retask_ch;
  uint32_t retask_old_gen = 0;
  const uint32_t ring_size = 1u << MSG_SIZE_LOG2;

  // preloads run between two symbols, when the channel's next ring index is reached
  struct Preload {
    int channel;
    int index;
    uint16_t seq;
    const Frame *frame;
    bool candidate;
    bool done;
    uint64_t rx;
  };
  std::vector<Preload> preloads;
  drn::Checker preload_check;
  auto service = [&] {
    for (auto &load : preloads) {
      if (load.done) continue;
      int index = b.next_index(load.channel);
      if (index < load.index) continue;
      load.done = true;
      if (!preload_check.expect(index == load.index, format("channel %d passed ring index %d before its preload",
                                                            load.channel, load.index)))
        continue;
      load.rx = env.count();
      b.preload(load.channel, load.index, load.seq, *load.frame, load.rx, load.candidate);
      if (load.frame == &noisy) {
        auto values = b.overwrite_soft(load.channel, load.index, noisy, noisy_soft);
        b.expect_values(load.channel, b.channels[load.channel].gen, load.seq, noisy, load.rx, values);
        noisy_iterations = b.iterations;
        noisy_converged = b.converged;
        continue;
      }
      if (load.frame == &old_task || load.frame == &week[4]) continue;
      auto decision = b.expect(load.channel, b.channels[load.channel].gen, load.seq, *load.frame, load.rx);
      if (load.channel == CRC_CHANNEL) crc_decision = decision;
      if (load.channel == MASK_CHANNEL) fill_decision = decision;
    }
  };
  auto run_until = [&](const std::function<bool()> &done, uint64_t cycles) {
    return env.run_until(
        [&] {
          service();
          return done();
        },
        cycles, 1000);
  };
  auto all_done = [&] {
    return std::all_of(preloads.begin(), preloads.end(), [](const Preload &load) { return load.done; });
  };

  std::vector<drn::MsgEntry> seen;
  auto compare = [&](drn::Checker &check, const drn::MsgEntry &want) {
    const drn::MsgEntry *entry = nullptr;
    for (const auto &candidate : seen)
      if (candidate.channel == want.channel && candidate.seq == want.seq) entry = &candidate;
    if (!check.expect(entry != nullptr, format("no entry for channel %d seq %u", want.channel, want.seq))) return;
    std::string diff = drn::entry_diff(*entry, want);
    check.expect(diff.empty(), format("channel %d seq %u:%s", want.channel, want.seq, diff.c_str()));
  };
  auto model_entry = [&](int channel, uint16_t seq) -> const drn::MsgEntry * {
    for (const auto &expected : b.released)
      if (expected.entry.channel == channel && expected.entry.seq == seq) return &expected.entry;
    return nullptr;
  };
  auto read_ring = [&](uint64_t first, uint64_t last, bool &tails_ok) {
    seen.clear();
    tails_ok = true;
    for (uint64_t n = first; n < last; n++) {
      bool zero_tail = false;
      seen.push_back(read_entry(b, n % ring_size, zero_tail));
      tails_ok = tails_ok && zero_tail;
    }
  };

  try {
    // setup
    {
      drn::Checker check;
      env.start();
      check.expect(env.bench.new_errors() == 0, "assertion failed in reset");
      env.load_ldpc_table("dv/tests/cases/ldpc_h.txt", check);
      env.configure_ring(DRN_HOST_MSG_RING, MSG_BASE, MSG_SIZE_LOG2);
      env.write(DRN_HOST_IRQ_ENABLE, (1u << DRN_NUM_IRQ) - 1);

      // loop settings for 0.05 ms integrations: the half-period prompts are 0 on a code this short, so the FLL
      // is off, and C/N0 reads 13 dB low, so the code lock threshold is 0
      for (uint16_t reg : {DRN_TRK_FLL_W0, DRN_TRK_FLL_A0, DRN_TRK_FLL_W1, DRN_TRK_FLL_A1})
        env.write(uint16_t(DRN_TRK_BASE + reg), 0);
      env.write(DRN_TRK_BASE + DRN_TRK_CL_THRESH, 0);
      env.write(DRN_FSYNC_BASE + DRN_FSYNC_SOFT_SHIFT, 0);
      env.write(DRN_MSG_BASE + DRN_MSG_TYPE_MASK_HI, 0x7fffffffu);
      b.model.type_mask = ~(1ull << 63);

      // decoder disabled so that the first jobs wait in its queue
      env.write(DRN_LDPC_BASE + DRN_LDPC_CTRL, 0);

      good = b.make_frame(10, 100000, true);
      bad_crc = b.make_frame(30, 100001, false);
      fill = b.make_frame(63, 100002, true);
      week[0] = b.make_frame(4, drn::SOW_LIMIT - 1, true);
      week[1] = b.make_frame(4, 0, true);
      week[2] = b.make_frame(4, 7, true);
      week[3] = b.make_frame(4, 20, true);
      week[4] = b.make_frame(4, 21, true);
      week[5] = b.make_frame(4, 22, true);
      old_task = b.make_frame(34, 555, true);
      new_task = b.make_frame(10, 556, true);
      good_next = b.next_frame_bits();
      bad_next = b.next_frame_bits();
      fill_next = b.next_frame_bits();
      for (auto &next : week_next) next = b.next_frame_bits();
      old_next = b.next_frame_bits();
      new_next = b.next_frame_bits();
      noisy = b.make_frame(4, 23, true);
      noisy_next = b.next_frame_bits();
      std::mt19937 noise(49);
      std::normal_distribution<double> normal(0.0, NOISY_SIGMA);
      for (size_t k = 0; k < noisy_soft.size(); k++) {
        double value = (noisy.bits[k] ? -10.0 : 10.0) + normal(noise);
        noisy_soft[k] = int(std::max(-31.0, std::min(31.0, std::nearbyint(value))));
      }

      // the sync pattern inside the following frame's status and codeword, at positions 17 to 32
      for (int k = 0; k < 16; k++) good_next[size_t(17 + k)] = (drn::SYNC_PATTERN >> (15 - k)) & 1;
      // a half-cycle slip at the start of the following frame, so its sync arrives inverted
      for (auto &bit : fill_next) bit ^= 1;

      good_ch = b.start_channel(GOOD_CHANNEL, 0);
      b.plan_stream(good_ch, 1, good, good_next);
      crc_ch = b.start_channel(CRC_CHANNEL, 1);
      b.plan_stream(crc_ch, 1, bad_crc, bad_next);
      mask_ch = b.start_channel(MASK_CHANNEL, 2);
      b.plan_stream(mask_ch, 1, fill, fill_next);
      sow_ch = b.start_channel(SOW_CHANNEL, 3);
      for (int k = 0; k < 6; k++) b.plan_stream(sow_ch, 1 + 8 * k, week[size_t(k)], week_next[size_t(k)]);
      b.plan_stream(sow_ch, NOISY_INDEX, noisy, noisy_next);
      retask_ch = b.start_channel(RETASK_CHANNEL, 4);
      b.plan_stream(retask_ch, 1, old_task, old_next);
      retask_old_gen = uint32_t(retask_ch.gen);

      // the bad-CRC channel is searching with a candidate, so its frame is confirmed by the next sync
      preloads = {{GOOD_CHANNEL, 1, 40, &good, false, false, 0},     {CRC_CHANNEL, 1, 41, &bad_crc, true, false, 0},
                  {MASK_CHANNEL, 1, 42, &fill, false, false, 0},     {SOW_CHANNEL, 1, 43, &week[0], false, false, 0},
                  {RETASK_CHANNEL, 1, 44, &old_task, false, false, 0}};
      env.finish(check, results, "setup");
    }

    // every job waits in the queue of the disabled decoder
    {
      drn::Checker check;
      bool loaded = run_until(all_done, 3 * 10 * SYMBOL_SAMPLES);
      check.expect(loaded, "a channel sent no first symbol");
      env.progress("preloaded");
      bool queued = run_until([&] { return b.read(DRN_LDPC_BASE + DRN_LDPC_JOBS) >= 4; }, 12 * 10 * SYMBOL_SAMPLES);
      uint32_t jobs = b.read(DRN_LDPC_BASE + DRN_LDPC_JOBS);
      uint32_t decoded = b.read(DRN_LDPC_BASE + DRN_LDPC_DECODED);
      check.expect(queued && jobs == 4 && decoded == 0, format("%u jobs taken, %u decoded", jobs, decoded));
      for (const auto &why : preload_check.reasons) check.fail(why);
      preload_check = drn::Checker();
      env.finish(check, results, "preload_and_queue");
    }

    // the retask bumps the generation, so the waiting job is stale when the decoder takes it
    {
      drn::Checker check;
      retask_ch = b.start_channel(RETASK_CHANNEL, 5);
      check.expect(uint32_t(retask_ch.gen) == ((retask_old_gen + 1) & 0xff),
                   format("generation %d after %u", retask_ch.gen, retask_old_gen));
      b.plan_stream(retask_ch, 1, new_task, new_next);
      preloads.push_back({RETASK_CHANNEL, 1, 7, &new_task, false, false, 0});
      env.enable_decoder(check);
      bool dropped = run_until([&] { return b.read(DRN_LDPC_BASE + DRN_LDPC_DROP_STALE) >= 1; }, 10 * SYMBOL_SAMPLES);
      uint32_t stale = b.read(DRN_LDPC_BASE + DRN_LDPC_DROP_STALE);
      uint32_t invalid = b.read(DRN_LDPC_BASE + DRN_LDPC_DROP_INVALID);
      check.expect(dropped && stale == 1 && invalid == 0, format("DROP_STALE %u DROP_INVALID %u", stale, invalid));
      env.irq_path(check, DRN_IRQ_LDPC_DROP);
      env.finish(check, results, "retask_stale_job");
    }

    // frames two and three of the SOW channel, then a full ring of four
    preloads.push_back({SOW_CHANNEL, 9, 44, &week[1], false, false, 0});
    preloads.push_back({SOW_CHANNEL, 17, 45, &week[2], false, false, 0});
    bool fifth = run_until([&] { return b.read(DRN_MSG_BASE + DRN_MSG_RELEASE_COUNT) >= 5; }, 30 * 10 * SYMBOL_SAMPLES);
    env.bench.step(3000);
    env.progress("five released");
    bool tails_ok = true;
    read_ring(0, ring_size, tails_ok);

    {
      drn::Checker check;
      const drn::MsgEntry *want = model_entry(GOOD_CHANNEL, 40);
      if (check.expect(want != nullptr, "the model released no entry for the good frame")) compare(check, *want);
      check.expect(tails_ok, "an entry has a bad marker or nonzero reserved bits");
      env.finish(check, results, "message_entry");
    }

    {
      drn::Checker check;
      check.expect(crc_decision.outcome == drn::MsgOutcome::CrcFail, "model did not fail the CRC");
      for (const auto &entry : seen) {
        check.expect(entry.channel != CRC_CHANNEL, format("entry of the bad-CRC channel, seq %u", entry.seq));
        check.expect(drn::crc_ok(entry.bits), format("entry of channel %d fails the CRC", entry.channel));
      }
      uint32_t crc = b.read(DRN_MSG_BASE + DRN_MSG_DROP_CRC_COUNT);
      uint32_t syncs = b.read(DRN_FSYNC_BASE + DRN_FSYNC_SYNC_COUNT);
      uint32_t state = b.read(uint16_t(DRN_FSYNC_BASE + DRN_FSYNC_CHAN_STATE(CRC_CHANNEL)));
      check.expect(crc == 1 && crc == b.model.counters.crc, format("DROP_CRC_COUNT %u, model %u", crc, b.model.counters.crc));
      check.expect(syncs == 1 && (state & DRN_FSYNC_CHAN_SYNCED),
                   format("candidate not confirmed: SYNC_COUNT %u, channel state %08x", syncs, state));
      env.irq_path(check, DRN_IRQ_MSG_DROP);
      env.irq_path(check, DRN_IRQ_FRAME_SYNC);
      env.finish(check, results, "bad_crc_dropped");
    }

    {
      drn::Checker check;
      check.expect(fill_decision.outcome == drn::MsgOutcome::Masked, "model did not mask type 63");
      for (const auto &entry : seen) check.expect(entry.type != 63, format("type 63 entry from channel %d", entry.channel));
      uint32_t masked = b.read(DRN_MSG_BASE + DRN_MSG_DROP_MASKED_COUNT);
      check.expect(masked == 1 && masked == b.model.counters.masked,
                   format("DROP_MASKED_COUNT %u, model %u", masked, b.model.counters.masked));
      env.finish(check, results, "type_63_masked");
    }

    {
      drn::Checker check;
      const drn::MsgEntry *want = model_entry(RETASK_CHANNEL, 7);
      if (check.expect(want != nullptr, "the model released no entry for the new task")) {
        check.expect(want->prn == 7 && want->gen == retask_ch.gen, "model entry of the new task");
        compare(check, *want);
      }
      for (const auto &entry : seen)
        check.expect(!(entry.channel == RETASK_CHANNEL && entry.gen == int(retask_old_gen)), "entry of the old task");
      env.finish(check, results, "retask_new_prn");
    }

    {
      drn::Checker check;
      uint32_t offered = b.read(DRN_HOST_MSG_RING + DRN_RING_OFFERED);
      uint32_t published = b.read(DRN_HOST_MSG_RING + DRN_RING_PUBLISHED);
      uint32_t dropped = b.read(DRN_HOST_MSG_RING + DRN_RING_DROPPED);
      uint32_t full = b.read(DRN_HOST_MSG_RING + DRN_RING_DROP_FULL);
      uint32_t released = b.read(DRN_MSG_BASE + DRN_MSG_RELEASE_COUNT);
      uint32_t written = b.read(DRN_HOST_MSG_RING + DRN_RING_WRITE) & DRN_RING_INDEX_MASK;
      std::printf("  message ring: released %u offered %u published %u dropped %u (full %u)\n", released, offered,
                  published, dropped, full);
      check.expect(fifth && released == 5 && b.released.size() == 5,
                   format("RELEASE_COUNT %u, model %zu", released, b.released.size()));
      check.expect(offered == 5 && published == ring_size && written == ring_size,
                   format("offered %u published %u write %u", offered, published, written));
      check.expect(dropped == 1 && full == 1, format("dropped %u, on a full ring %u", dropped, full));
      std::map<uint64_t, int> writes;
      for (const auto &burst : env.axi.log) writes[burst.addr]++;
      for (const auto &[addr, times] : writes)
        check.expect(times == 1 && addr >= MSG_BASE && addr < MSG_BASE + ring_size * DRN_MSG_ENTRY_BYTES,
                     format("address %llx written %d times", (unsigned long long)addr, times));
      for (uint16_t seq : {43, 44}) {
        const drn::MsgEntry *want = model_entry(SOW_CHANNEL, seq);
        if (check.expect(want != nullptr, format("no model entry for SOW frame %u", seq))) compare(check, *want);
      }
      for (const auto &entry : seen) check.expect(!(entry.channel == SOW_CHANNEL && entry.seq == 45),
                                                  "the frame released on a full ring is in memory");
      env.finish(check, results, "message_ring_full");
    }

    // software frees the ring, and frame four wraps to slot 0
    env.write(DRN_HOST_MSG_RING + DRN_RING_READ, ring_size);
    preloads.push_back({SOW_CHANNEL, 25, 46, &week[3], false, false, 0});
    bool sixth = run_until([&] { return (b.read(DRN_HOST_MSG_RING + DRN_RING_WRITE) & DRN_RING_INDEX_MASK) > ring_size; },
                           12 * 10 * SYMBOL_SAMPLES);
    read_ring(ring_size, ring_size + 1, tails_ok);

    {
      drn::Checker check;
      check.expect(sixth, "no entry after the ring was freed");
      for (uint16_t seq : {45, 46}) {
        const drn::MsgEntry *want = model_entry(SOW_CHANNEL, seq);
        if (check.expect(want != nullptr && (want->flags & 1), format("model entry of SOW frame %u without a jump", seq)) &&
            seq == 46)
          compare(check, *want);
      }
      uint32_t jumps = b.read(DRN_MSG_BASE + DRN_MSG_SOW_JUMP_COUNT);
      check.expect(jumps == 2 && jumps == b.model.counters.sow_jump,
                   format("SOW_JUMP_COUNT %u, model %u", jumps, b.model.counters.sow_jump));
      check.expect(tails_ok, "the wrapped entry has a bad marker or nonzero reserved bits");
      env.irq_path(check, DRN_IRQ_MSG_RING);
      env.finish(check, results, "sow_week_end_and_jump");
    }

    // frame five waits in the disabled decoder and is flushed, with an access in the next cycle
    {
      drn::Checker check;
      uint32_t jobs = b.read(DRN_LDPC_BASE + DRN_LDPC_JOBS);
      uint32_t decoded = b.read(DRN_LDPC_BASE + DRN_LDPC_DECODED);
      env.write(DRN_LDPC_BASE + DRN_LDPC_CTRL, 0);
      preloads.push_back({SOW_CHANNEL, 33, 47, &week[4], false, false, 0});
      bool queued = run_until([&] { return b.read(DRN_LDPC_BASE + DRN_LDPC_JOBS) > jobs; }, 12 * 10 * SYMBOL_SAMPLES);
      auto flush = env.apb.write(DRN_LDPC_BASE + DRN_LDPC_COMMAND, DRN_LDPC_COMMAND_FLUSH);
      auto next = env.apb.read(DRN_LDPC_BASE + DRN_LDPC_STATUS);
      check.expect(queued, "frame five never reached the decoder queue");
      check.expect(flush.done && !flush.error && next.done && !next.error, "flush or the access after it failed");
      env.bench.step(200);
      uint32_t flushed = b.read(DRN_LDPC_BASE + DRN_LDPC_DROP_FLUSH);
      check.expect(flushed == 1, format("DROP_FLUSH %u", flushed));
      env.enable_decoder(check);
      env.bench.step(2000);
      check.expect(b.read(DRN_LDPC_BASE + DRN_LDPC_DECODED) == decoded, "the flushed job was decoded");
      for (const auto &why : preload_check.reasons) check.fail(why);
      preload_check = drn::Checker();
      env.finish(check, results, "decoder_flush_queued_job");
    }

    // frame six is answered SLVERR: its entry is dropped and the ring halts
    {
      drn::Checker check;
      const uint16_t ring = DRN_HOST_MSG_RING;
      size_t issued = env.axi.log.size();
      env.axi.response_for = [issued, &env](const drn::AxiBurst &) {
        return env.axi.log.size() == issued ? uint8_t(drn::AXI_SLVERR) : uint8_t(drn::AXI_OKAY);
      };
      preloads.push_back({SOW_CHANNEL, 41, 48, &week[5], false, false, 0});
      bool halted = run_until([&] { return b.read(ring + DRN_RING_STATUS) & DRN_RING_STATUS_HALTED; },
                              12 * 10 * SYMBOL_SAMPLES);
      env.axi.response_for = nullptr;
      uint32_t written = b.read(ring + DRN_RING_WRITE) & DRN_RING_INDEX_MASK;
      uint32_t bus = b.read(ring + DRN_RING_DROP_BUS);
      uint32_t offered = b.read(ring + DRN_RING_OFFERED);
      uint32_t published = b.read(ring + DRN_RING_PUBLISHED);
      uint32_t dropped = b.read(ring + DRN_RING_DROPPED);
      check.expect(halted, "message ring not halted by SLVERR");
      check.expect(written == ring_size + 1 && bus == 1 && offered == 7 && published == 5 && dropped == 2,
                   format("write %u DROP_BUS %u offered %u published %u dropped %u", written, bus, offered, published,
                          dropped));
      check.expect(b.read(DRN_MSG_BASE + DRN_MSG_RELEASE_COUNT) == b.released.size(), "RELEASE_COUNT differs from the model");
      env.irq_path(check, DRN_IRQ_MSG_HALT);
      env.write(ring + DRN_RING_CTRL, DRN_RING_CTRL_ENABLE | DRN_RING_CTRL_RESUME);
      bool running = run_until([&] { return b.read(ring + DRN_RING_STATUS) & DRN_RING_STATUS_RUNNING; }, 20000);
      check.expect(running, "message ring not running after the resume");
      env.finish(check, results, "message_ring_bus_error");
    }

    // a frame of noisy soft symbols, which the decoder needs several iterations for
    {
      drn::Checker check;
      uint32_t released_before = b.read(DRN_MSG_BASE + DRN_MSG_RELEASE_COUNT);
      preloads.push_back({SOW_CHANNEL, NOISY_INDEX, 49, &noisy, false, false, 0});
      bool released = run_until([&] { return b.read(DRN_MSG_BASE + DRN_MSG_RELEASE_COUNT) > released_before; },
                                12 * 10 * SYMBOL_SAMPLES);
      env.bench.step(3000);
      uint32_t written = b.read(DRN_HOST_MSG_RING + DRN_RING_WRITE) & DRN_RING_INDEX_MASK;
      bool tails = true;
      read_ring(written - 1, written, tails);
      std::printf("  noisy frame: model decodes in %d iterations (converged %d)\n", noisy_iterations, noisy_converged);
      check.expect(released, "the noisy frame was not released");
      check.expect(noisy_converged && noisy_iterations > 1,
                   format("model: %d iterations, converged %d; more than one expected", noisy_iterations,
                          noisy_converged));
      const drn::MsgEntry *want = model_entry(SOW_CHANNEL, 49);
      if (check.expect(want != nullptr, "the model released no entry for the noisy frame")) {
        compare(check, *want);
        check.expect(want->bits == noisy.message, "the model's entry does not carry the sent message");
      }
      for (const auto &entry : seen)
        check.expect(entry.channel == SOW_CHANNEL && entry.seq == 49 && entry.iterations > 1,
                     format("entry of channel %d seq %u with %d iterations", entry.channel, entry.seq,
                            entry.iterations));
      check.expect(tails, "the noisy frame's entry has a bad marker or nonzero reserved bits");
      for (const auto &why : preload_check.reasons) check.fail(why);
      preload_check = drn::Checker();
      env.finish(check, results, "noisy_soft_symbols");
    }

    // the sync pattern inside the good channel's data has passed, the slipped channel's inverted sync too
    run_until([&] { return b.next_index(GOOD_CHANNEL) >= 5 + 34; }, 30 * 10 * SYMBOL_SAMPLES);
    env.progress("sync pattern passed");

    {
      drn::Checker check;
      uint32_t state = b.read(uint16_t(DRN_FSYNC_BASE + DRN_FSYNC_CHAN_STATE(GOOD_CHANNEL)));
      uint32_t syncs = b.read(DRN_FSYNC_BASE + DRN_FSYNC_SYNC_COUNT);
      uint32_t misses = b.read(DRN_FSYNC_BASE + DRN_FSYNC_MISS_LOSS_COUNT);
      check.expect(b.next_index(GOOD_CHANNEL) >= 5 + 34, "good channel did not reach ring index 39");
      check.expect((state & DRN_FSYNC_CHAN_SYNCED) && !(state & DRN_FSYNC_CHAN_POLARITY) && ((state >> 4) & 7) == 0,
                   format("good channel state %08x after the sync pattern in its data", state));
      check.expect(syncs == 1 && misses == 0, format("SYNC_COUNT %u MISS_LOSS_COUNT %u", syncs, misses));
      auto raw_state = b.read_state(GOOD_CHANNEL);
      check.expect(drn::fsync_state_layout().get(raw_state, "sync_index") == 5 + 15 && drn::fsync_state_layout().get(raw_state, "missed") == 0,
                   format("sync index %llu missed %llu", (unsigned long long)drn::fsync_state_layout().get(raw_state, "sync_index"),
                          (unsigned long long)drn::fsync_state_layout().get(raw_state, "missed")));
      env.finish(check, results, "sync_in_data");
    }

    {
      drn::Checker check;
      uint32_t state = b.read(uint16_t(DRN_FSYNC_BASE + DRN_FSYNC_CHAN_STATE(MASK_CHANNEL)));
      uint32_t slips = b.read(DRN_FSYNC_BASE + DRN_FSYNC_SLIP_COUNT);
      uint32_t trk_slips = b.read(DRN_TRK_BASE + DRN_TRK_SLIPS);
      check.expect((state & DRN_FSYNC_CHAN_SYNCED) && (state & DRN_FSYNC_CHAN_POLARITY),
                   format("slipped channel state %08x", state));
      check.expect(slips == 1 && trk_slips == 1, format("SLIP_COUNT %u, tracking SLIPS %u", slips, trk_slips));
      uint32_t channel = env.chan_status(MASK_CHANNEL);
      check.expect((channel & DRN_TRK_CHAN_ACTIVE) && (channel & DRN_TRK_CHAN_SENSE),
                   format("slipped channel tracking status %08x, SENSE expected", channel));
      env.irq_path(check, DRN_IRQ_SLIP);
      env.finish(check, results, "inverted_sync_slip");
    }
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  }
  env.progress("end");
  env.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
