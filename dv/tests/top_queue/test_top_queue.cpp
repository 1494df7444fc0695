#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vdrn_top_small.h"
#include "drn_frame.h"
#include "drn_ldpc_code.h"
#include "drn_ldpc_model.h"
#include "drn_msg_model.h"
#include "drn_ring_model.h"
#include "drn_top_cases.h"
#include "drn_top_env.h"
#include "verilated.h"

namespace {

using Top = Vdrn_top_small;
using drn::format;

constexpr int NUM_CHANNELS = 20;
constexpr int CODE_LENGTH = 511;
constexpr uint64_t SYMBOL_CYCLES = 10 * 6 * CODE_LENGTH;
constexpr int SPACING = 3;
constexpr int STREAM_SYMBOLS = 4096;

constexpr uint64_t MSG_BASE = 0x300000;
constexpr int MSG_SIZE_LOG2 = 5;
constexpr int MSG_FIFO_DEPTH = 4;

// channels below this one complete a second frame while the decoder is off
constexpr int SECOND_CHANNELS = 10;

// rounds of preloads, in ring indices after a channel's first preload, which is at an index of 1 mod 8. A frame
// preloaded at index i ends at i + 3, its job is queued at i + 6, and the word holding its first codeword symbol
// is rewritten at i + 38.
constexpr int SECOND_OFFSET = 16;
constexpr int OVERWRITE_OFFSET = 38;
constexpr int THIRD_OFFSET = 48;
constexpr int FOURTH_OFFSET = 80;

// channels that complete a fourth frame after AXI is released, three of them with a second frame
constexpr int FOURTH_FIRST = 7;
constexpr int FOURTH_CHANNELS = 6;

struct Preload {
  int channel = 0;
  int index = 0;
  uint16_t seq = 0;
  drn::CaseFrame frame;
  int round = 0;
  bool done = false;
  uint64_t rx = 0;
  uint64_t cycle = 0;
};

struct QueueBench {
  drn::TopEnv<Top, 1> env;
  drn::LdpcCode code = drn::LdpcCode::load("dv/tests/cases/ldpc_h.txt");
  drn::EmsDecoder decoder{code};
  drn::MsgModel model{NUM_CHANNELS};
  drn::RingModel ring{drn::RING_MSG, 16};
  std::vector<drn::CodeParams> codes = drn::load_codes("dv/tests/cases/codes.txt");
  std::mt19937 rng{93};
  drn::FsyncBackdoor fsync{env.bench.top};

  std::vector<int> gens = std::vector<int>(NUM_CHANNELS, 0);
  std::vector<long> first_symbols = std::vector<long>(NUM_CHANNELS, 0);
  std::vector<int> first_index = std::vector<int>(NUM_CHANNELS, 0);
  std::vector<Preload> preloads;
  drn::Checker preload_check;

  // model entries in release order, each tagged by its position for the ring model
  std::vector<drn::MsgEntry> released;

  drn::Satellite &sat(int channel) { return env.synths[0].satellites[size_t(channel)]; }
  uint32_t read(uint16_t addr) { return env.read(addr); }

  void plan(int channel, int index, uint16_t seq, int round) {
    Preload load;
    load.channel = channel;
    load.index = index;
    load.seq = seq;
    load.round = round;
    uint32_t sow = uint32_t(1000 * channel + seq);
    load.frame = drn::make_frame(code, rng, 10 + channel, sow, true);
    drn::plan_stream(sat(channel), first_symbols[size_t(channel)], index, load.frame, drn::next_frame_bits(rng));
    preloads.push_back(load);
  }

  void expect(const Preload &load) {
    auto result = decoder.decode(drn::stored_codeword(load.frame, 0), false);
    drn::DecodedFrame decoded;
    decoded.channel = load.channel;
    decoded.gen = gens[size_t(load.channel)];
    decoded.seq = load.seq;
    decoded.polarity = 0;
    decoded.status = load.frame.status;
    decoded.rx_count = load.rx;
    decoded.iterations = result.iterations;
    decoded.converged = result.converged;
    decoded.bits = result.bits;
    auto decision = model.decide(decoded);
    if (decision.outcome == drn::MsgOutcome::Released) released.push_back(decision.entry);
  }

  // preloads run between two symbols, when the channel's next ring index is reached
  void service() {
    for (auto &load : preloads) {
      if (load.done) continue;
      int index = fsync.next_index(load.channel);
      if (index < load.index) continue;
      load.done = true;
      if (!preload_check.expect(index == load.index, format("channel %d passed ring index %d before its preload",
                                                            load.channel, load.index)))
        continue;
      load.rx = env.count();
      load.cycle = env.bench.cycle;
      fsync.preload(load.channel, load.index, load.seq, load.frame, load.rx, false);
    }
  }

  bool run_until(const std::function<bool()> &done, uint64_t cycles, uint64_t poll) {
    return env.run_until(
        [&] {
          service();
          return done();
        },
        cycles, poll);
  }

  bool all_done() {
    return std::all_of(preloads.begin(), preloads.end(), [](const Preload &load) { return load.done; });
  }

  bool all_past(int offset) {
    for (int channel = 0; channel < NUM_CHANNELS; channel++)
      if (fsync.next_index(channel) <= first_index[size_t(channel)] + offset) return false;
    return true;
  }
};

// the entry as drn_host must write it, beat k holding bits 64k + 63 to 64k
std::vector<uint64_t> entry_beats(const drn::MsgEntry &entry) {
  std::vector<uint64_t> beats(16, 0);
  beats[0] = uint64_t(DRN_MSG_MARKER) | uint64_t(entry.channel) << 16 | uint64_t(entry.gen) << 24 |
             uint64_t(entry.prn) << 32 | uint64_t(entry.type) << 40 | uint64_t(entry.status) << 48;
  beats[1] = uint64_t(entry.sow) | uint64_t(entry.iterations) << 32 | uint64_t(entry.flags) << 40 |
             uint64_t(entry.seq) << 48;
  beats[2] = entry.rx_count;
  for (int i = 0; i < drn::MESSAGE_BITS; i++) {
    int f = 511 - i;
    if (entry.bits[size_t(i)]) beats[size_t(8 + f / 64)] |= 1ull << (f % 64);
  }
  return beats;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  QueueBench b;
  b.env.bench.settle_falling_edge = false;
  auto &env = b.env;
  env.bench.arm_watchdog(5000000);

  // one satellite per channel, code epochs spread over the code period
  for (int n = 0; n < NUM_CHANNELS; n++) {
    drn::Satellite satellite;
    satellite.code = drn::short_code(b.codes[size_t(n)], CODE_LENGTH);
    satellite.cn0_dbhz = 54.0;
    satellite.doppler_hz = 0.0;
    satellite.code_doppler = false;
    satellite.code_phase_chips = 25.5 * n + 13.4;
    // the replica's first local-oscillator entry sits at 11.25 degrees
    satellite.carrier_phase_cycles = 1.0 / 32.0;
    satellite.symbols.resize(STREAM_SYMBOLS);
    for (auto &symbol : satellite.symbols) symbol = uint8_t(b.rng() & 1);
    env.synths[0].satellites.push_back(satellite);
  }

  const uint16_t ring = DRN_HOST_MSG_RING;
  const uint16_t ldpc = DRN_LDPC_BASE;
  uint32_t late_jobs = 0;

  try {
    // setup
    {
      drn::Checker check;
      env.start();
      check.expect(env.bench.new_errors() == 0, "assertion failed in reset");
      env.load_ldpc_table("dv/tests/cases/ldpc_h.txt", check);
      env.configure_ring(ring, MSG_BASE, MSG_SIZE_LOG2);
      b.ring.configure(MSG_BASE, MSG_SIZE_LOG2);
      env.write(DRN_HOST_IRQ_ENABLE, (1u << DRN_NUM_IRQ) - 1);

      // loop settings of the short-code suites
      for (uint16_t reg : {DRN_TRK_FLL_W0, DRN_TRK_FLL_A0, DRN_TRK_FLL_W1, DRN_TRK_FLL_A1})
        env.write(uint16_t(DRN_TRK_BASE + reg), 0);
      env.write(DRN_TRK_BASE + DRN_TRK_CL_THRESH, 0);
      env.write(DRN_FSYNC_BASE + DRN_FSYNC_SOFT_SHIFT, 0);
      env.write(DRN_MSG_BASE + DRN_MSG_TYPE_MASK_HI, 0x7fffffffu);
      b.model.type_mask = ~(1ull << 63);
      env.write(ldpc + DRN_LDPC_CTRL, 0);

      for (int channel = 0; channel < NUM_CHANNELS; channel++) {
        auto started = env.host_start(channel, 0, b.sat(channel), SPACING, env.count() + 2000);
        b.first_symbols[size_t(channel)] = started.first_symbol;
        b.gens[size_t(channel)] = int(DRN_TRK_CHAN_GEN(env.chan_status(channel)));
        check.expect(DRN_HOST_CMD_STATUS_CODE(started.status) == DRN_CMD_OK,
                     format("start of channel %d: status %08x", channel, started.status));
        b.model.start(channel, b.gens[size_t(channel)], b.sat(channel).code.prn);
      }

      // first preloads a few symbols ahead, aligned so that every channel is preloaded within eight symbols
      for (int channel = 0; channel < NUM_CHANNELS; channel++) {
        int index = b.fsync.next_index(channel) + 3;
        index += (1 - index % 8 + 8) % 8;
        b.first_index[size_t(channel)] = index;
        uint16_t third = uint16_t(channel < SECOND_CHANNELS ? 42 : 41);
        b.plan(channel, index, 40, 1);
        if (channel < SECOND_CHANNELS) b.plan(channel, index + SECOND_OFFSET, 41, 2);
        b.plan(channel, index + THIRD_OFFSET, third, 3);
        if (channel >= FOURTH_FIRST && channel < FOURTH_FIRST + FOURTH_CHANNELS)
          b.plan(channel, index + FOURTH_OFFSET, uint16_t(third + 1), 4);
      }
      env.finish(check, results, "setup");
    }

    // every channel synced, one job each in the queue of the disabled decoder
    {
      drn::Checker check;
      auto first_done = [&] {
        for (const auto &load : b.preloads)
          if (!load.done && load.index == b.first_index[size_t(load.channel)]) return false;
        return true;
      };
      bool loaded = b.run_until(first_done, 20 * SYMBOL_CYCLES, 1000);
      check.expect(loaded, "a channel never reached its first preload");
      bool queued = b.run_until([&] { return b.read(ldpc + DRN_LDPC_JOBS) >= NUM_CHANNELS; }, 12 * SYMBOL_CYCLES,
                                1000);
      env.progress("first frames queued");
      uint32_t jobs = b.read(ldpc + DRN_LDPC_JOBS);
      uint32_t status = b.read(ldpc + DRN_LDPC_STATUS);
      uint32_t syncs = 0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++)
        if (b.read(uint16_t(DRN_FSYNC_BASE + DRN_FSYNC_CHAN_STATE(channel))) & DRN_FSYNC_CHAN_SYNCED) syncs++;
      check.expect(queued && jobs == NUM_CHANNELS && DRN_LDPC_STATUS_QUEUE_COUNT(status) == NUM_CHANNELS,
                   format("JOBS %u, queue count %u", jobs, DRN_LDPC_STATUS_QUEUE_COUNT(status)));
      check.expect(syncs == NUM_CHANNELS, format("%u channels synced", syncs));
      for (const auto &why : b.preload_check.reasons) check.fail(why);
      b.preload_check = drn::Checker();
      env.finish(check, results, "one_job_per_channel_queued");
    }

    // a second frame on half the channels finds the queue full
    {
      drn::Checker check;
      auto second_done = [&] {
        for (const auto &load : b.preloads)
          if (!load.done && load.index == b.first_index[size_t(load.channel)] + SECOND_OFFSET) return false;
        return true;
      };
      bool loaded = b.run_until(second_done, 30 * SYMBOL_CYCLES, 1000);
      bool dropped = b.run_until([&] { return b.read(ldpc + DRN_LDPC_DROP_FULL) >= SECOND_CHANNELS; },
                                 12 * SYMBOL_CYCLES, 1000);
      uint32_t jobs = b.read(ldpc + DRN_LDPC_JOBS);
      uint32_t full = b.read(ldpc + DRN_LDPC_DROP_FULL);
      uint32_t status = b.read(ldpc + DRN_LDPC_STATUS);
      uint32_t fifo = b.read(DRN_FSYNC_BASE + DRN_FSYNC_JOB_DROP_COUNT);
      check.expect(loaded && dropped, "second frames not preloaded or not dropped");
      check.expect(jobs == NUM_CHANNELS + SECOND_CHANNELS && full == SECOND_CHANNELS &&
                       DRN_LDPC_STATUS_QUEUE_COUNT(status) == NUM_CHANNELS,
                   format("JOBS %u DROP_FULL %u queue count %u", jobs, full, DRN_LDPC_STATUS_QUEUE_COUNT(status)));
      check.expect(fifo == 0, format("frame sync JOB_DROP_COUNT %u", fifo));
      for (const auto &why : b.preload_check.reasons) check.fail(why);
      b.preload_check = drn::Checker();
      env.irq_path(check, DRN_IRQ_LDPC_DROP);
      env.finish(check, results, "queue_full_drops");
    }

    // the other channels rewrite the first codeword's word, then the decoder finds every queued job invalid
    {
      drn::Checker check;
      bool past = b.run_until([&] { return b.all_past(OVERWRITE_OFFSET); }, 40 * SYMBOL_CYCLES, 1000);
      check.expect(past, "a channel did not pass the first codeword's word");
      check.expect(std::none_of(b.preloads.begin(), b.preloads.end(), [](const Preload &load) {
        return load.round == 3 && load.done;
      }), "a third frame was preloaded before the decoder was enabled");
      env.progress("first codewords overwritten");
      drn::AxiConfig held;
      held.aw_ready_percent = 0;
      held.w_ready_percent = 0;
      env.axi.configure(held);
      env.enable_decoder(check);
      bool drained = b.run_until([&] { return b.read(ldpc + DRN_LDPC_DROP_INVALID) >= NUM_CHANNELS; },
                                 4 * SYMBOL_CYCLES, 500);
      env.bench.step(1000);
      uint32_t invalid = b.read(ldpc + DRN_LDPC_DROP_INVALID);
      uint32_t fsync_invalid = b.read(DRN_FSYNC_BASE + DRN_FSYNC_INVALID_COUNT);
      uint32_t decoded = b.read(ldpc + DRN_LDPC_DECODED);
      uint32_t stale = b.read(ldpc + DRN_LDPC_DROP_STALE);
      uint32_t status = b.read(ldpc + DRN_LDPC_STATUS);
      check.expect(drained && invalid == NUM_CHANNELS && fsync_invalid == NUM_CHANNELS,
                   format("DROP_INVALID %u, frame sync INVALID_COUNT %u", invalid, fsync_invalid));
      check.expect(decoded == 0 && stale == 0 && DRN_LDPC_STATUS_QUEUE_COUNT(status) == 0,
                   format("DECODED %u DROP_STALE %u queue count %u", decoded, stale,
                          DRN_LDPC_STATUS_QUEUE_COUNT(status)));
      env.irq_path(check, DRN_IRQ_LDPC_DROP);
      env.finish(check, results, "overwritten_jobs_invalid");
    }

    // with AXI held off, a third frame on every channel is decoded and the ring's entry FIFO drops the overflow
    {
      drn::Checker check;
      auto third_done = [&] {
        for (const auto &load : b.preloads)
          if (!load.done && load.round == 3) return false;
        return true;
      };
      bool loaded = b.run_until(third_done, 40 * SYMBOL_CYCLES, 200);
      check.expect(loaded, "third frames not preloaded");

      // release order is job order, which follows the preload order
      std::vector<const Preload *> order;
      for (const auto &load : b.preloads)
        if (load.round == 3 && load.done) order.push_back(&load);
      std::stable_sort(order.begin(), order.end(),
                       [](const Preload *x, const Preload *y) { return x->cycle < y->cycle; });
      for (size_t k = 1; k < order.size(); k++)
        if (order[k]->cycle == order[k - 1]->cycle)
          check.fail(format("channels %d and %d preloaded in one poll", order[k - 1]->channel, order[k]->channel));
      for (const auto *load : order) b.expect(*load);
      for (size_t k = 0; k < b.released.size(); k++) b.ring.offered(k, entry_beats(b.released[k]));

      uint32_t expected_jobs = 2 * NUM_CHANNELS + SECOND_CHANNELS;
      bool decoded_all = b.run_until(
          [&] {
            return b.read(ldpc + DRN_LDPC_DECODED) + b.read(ldpc + DRN_LDPC_DROP_INVALID) >= 2 * NUM_CHANNELS;
          },
          40 * SYMBOL_CYCLES, 2000);
      env.bench.step(2000);
      env.progress("third frames decoded");
      uint32_t jobs = b.read(ldpc + DRN_LDPC_JOBS);
      uint32_t decoded = b.read(ldpc + DRN_LDPC_DECODED);
      uint32_t invalid = b.read(ldpc + DRN_LDPC_DROP_INVALID);
      late_jobs = invalid - NUM_CHANNELS;
      uint32_t released = b.read(DRN_MSG_BASE + DRN_MSG_RELEASE_COUNT);
      uint32_t offered = b.read(ring + DRN_RING_OFFERED);
      uint32_t fifo = b.read(ring + DRN_RING_DROP_FIFO);
      uint32_t published = b.read(ring + DRN_RING_PUBLISHED);
      uint32_t status = b.read(ring + DRN_RING_STATUS);
      uint32_t last = b.read(ldpc + DRN_LDPC_LAST_CYCLES);
      std::printf("  decoded %u, late jobs invalid %u, last job %u cycles, released %u, offered %u, FIFO drops %u\n",
                  decoded, late_jobs, last, released, offered, fifo);
      check.expect(decoded_all && jobs == expected_jobs && decoded == NUM_CHANNELS && late_jobs == 0,
                   format("JOBS %u DECODED %u, %u late jobs invalid", jobs, decoded, late_jobs));
      check.expect(released == b.released.size() && released == b.model.counters.release && offered == released,
                   format("RELEASE_COUNT %u OFFERED %u, model %zu", released, offered, b.released.size()));
      uint32_t kept = std::min<uint32_t>(released, MSG_FIFO_DEPTH + 1);
      check.expect(fifo == released - kept && published == 0,
                   format("DROP_FIFO %u PUBLISHED %u with %u released", fifo, published, released));
      check.expect(DRN_RING_STATUS_OUTSTANDING(status) == std::min<uint32_t>(released, 1) &&
                       DRN_RING_STATUS_QUEUED(status) == kept - std::min<uint32_t>(released, 1),
                   format("ring status %08x", status));
      check.expect(env.axi.log.empty() && env.axi.memory.empty(), "memory written while AXI was held off");
      for (const auto &why : b.preload_check.reasons) check.fail(why);
      b.preload_check = drn::Checker();
      env.finish(check, results, "ring_fifo_drops_while_held");
    }

    // AXI released: the granted entry and the four in the FIFO land in order
    {
      drn::Checker check;
      drn::AxiConfig open;
      open.aw_ready_percent = 70;
      open.w_ready_percent = 80;
      open.b_delay_max = 24;
      open.seed = 9;
      env.axi.configure(open);
      uint32_t kept = std::min<uint32_t>(uint32_t(b.released.size()), MSG_FIFO_DEPTH + 1);
      bool landed = b.run_until([&] { return b.read(ring + DRN_RING_PUBLISHED) >= kept; }, 200000, 500);
      env.bench.step(2000);
      for (const auto &burst : env.axi.log) b.ring.burst(burst.addr, burst.data, burst.resp == drn::AXI_OKAY);
      uint32_t offered = b.read(ring + DRN_RING_OFFERED);
      uint32_t published = b.read(ring + DRN_RING_PUBLISHED);
      uint32_t dropped = b.read(ring + DRN_RING_DROPPED);
      uint32_t fifo = b.read(ring + DRN_RING_DROP_FIFO);
      uint32_t written = b.read(ring + DRN_RING_WRITE) & DRN_RING_INDEX_MASK;
      uint32_t status = b.read(ring + DRN_RING_STATUS);
      check.expect(landed && published == kept && written == kept && b.ring.published == kept,
                   format("PUBLISHED %u WRITE %u, ring model %llu, expected %u", published, written,
                          (unsigned long long)b.ring.published, kept));
      check.expect(offered == published + dropped && dropped == fifo,
                   format("OFFERED %u PUBLISHED %u DROPPED %u DROP_FIFO %u", offered, published, dropped, fifo));
      check.expect(DRN_RING_STATUS_OUTSTANDING(status) == 0 && DRN_RING_STATUS_QUEUED(status) == 0,
                   format("ring status %08x", status));
      for (const auto &error : b.ring.errors) check.fail(error);
      for (size_t k = 0; k < b.ring.published_tags.size(); k++)
        check.expect(b.ring.published_tags[k] == k, format("slot %zu holds release %llu", k,
                                                           (unsigned long long)b.ring.published_tags[k]));
      env.irq_path(check, DRN_IRQ_MSG_RING);
      env.finish(check, results, "ring_resumes_in_order");
    }

    // frames after the overload are decoded, released and written behind the five that were kept
    {
      drn::Checker check;
      size_t fed = env.axi.log.size();
      size_t before = b.released.size();
      auto fourth_done = [&] { return b.all_done(); };
      bool loaded = b.run_until(fourth_done, 50 * SYMBOL_CYCLES, 200);
      check.expect(loaded, "fourth frames not preloaded");
      std::vector<const Preload *> order;
      for (const auto &load : b.preloads)
        if (load.round == 4 && load.done) order.push_back(&load);
      std::stable_sort(order.begin(), order.end(),
                       [](const Preload *x, const Preload *y) { return x->cycle < y->cycle; });
      for (const auto *load : order) b.expect(*load);
      for (size_t k = before; k < b.released.size(); k++) b.ring.offered(k, entry_beats(b.released[k]));
      uint32_t kept = std::min<uint32_t>(uint32_t(before), MSG_FIFO_DEPTH + 1);
      uint32_t total = kept + uint32_t(b.released.size() - before);
      bool landed = b.run_until([&] { return b.read(ring + DRN_RING_PUBLISHED) >= total; }, 12 * SYMBOL_CYCLES, 1000);
      env.bench.step(2000);
      env.progress("fourth frames landed");
      for (size_t k = fed; k < env.axi.log.size(); k++) {
        const auto &burst = env.axi.log[k];
        b.ring.burst(burst.addr, burst.data, burst.resp == drn::AXI_OKAY);
      }
      uint32_t published = b.read(ring + DRN_RING_PUBLISHED);
      uint32_t fifo = b.read(ring + DRN_RING_DROP_FIFO);
      uint32_t decoded = b.read(ldpc + DRN_LDPC_DECODED);
      check.expect(b.released.size() == before + FOURTH_CHANNELS,
                   format("model released %zu of %d fourth frames", b.released.size() - before, FOURTH_CHANNELS));
      check.expect(landed && published == total && b.ring.published == total,
                   format("PUBLISHED %u, ring model %llu, expected %u", published, (unsigned long long)b.ring.published,
                          total));
      check.expect(decoded == NUM_CHANNELS + FOURTH_CHANNELS && fifo == before - kept,
                   format("DECODED %u DROP_FIFO %u", decoded, fifo));
      for (const auto &error : b.ring.errors) check.fail(error);
      for (size_t k = kept; k < b.ring.published_tags.size(); k++)
        check.expect(b.ring.published_tags[k] == before + k - kept,
                     format("slot %zu holds release %llu", k, (unsigned long long)b.ring.published_tags[k]));
      env.finish(check, results, "frames_after_overload_land");
    }

    // what landed is intact and current
    {
      drn::Checker check;
      std::map<uint64_t, int> writes;
      for (const auto &burst : env.axi.log) writes[burst.addr]++;
      uint32_t kept = std::min<uint32_t>(NUM_CHANNELS, MSG_FIFO_DEPTH + 1);
      std::vector<const drn::MsgEntry *> expected;
      for (uint32_t k = 0; k < kept && k < b.released.size(); k++) expected.push_back(&b.released[k]);
      for (size_t k = NUM_CHANNELS; k < b.released.size(); k++) expected.push_back(&b.released[k]);
      uint64_t end = MSG_BASE + expected.size() * DRN_MSG_ENTRY_BYTES;
      for (const auto &[addr, times] : writes)
        check.expect(times == 1 && addr >= MSG_BASE && addr < end,
                     format("address %llx written %d times", (unsigned long long)addr, times));
      for (uint32_t slot = 0; slot < expected.size(); slot++) {
        bool zero_tail = false;
        auto entry = drn::read_message_entry(env.axi, MSG_BASE, slot, zero_tail);
        const auto &want = *expected[slot];
        std::string diff = drn::entry_diff(entry, want);
        check.expect(diff.empty(), format("slot %u, channel %d seq %u:%s", slot, want.channel, want.seq, diff.c_str()));
        check.expect(zero_tail, format("slot %u has a bad marker or nonzero reserved bits", slot));
        check.expect(drn::crc_ok(entry.bits), format("slot %u fails its CRC", slot));
        bool current = entry.channel >= 0 && entry.channel < NUM_CHANNELS &&
                       entry.gen == int(DRN_TRK_CHAN_GEN(env.chan_status(entry.channel)));
        check.expect(current, format("slot %u carries channel %d generation %d", slot, entry.channel, entry.gen));
      }
      env.finish(check, results, "landed_entries_match_model");
    }

    // every job ends in one counter, every frame in one message outcome
    {
      drn::Checker check;
      env.bench.step(2000);
      uint32_t jobs = b.read(ldpc + DRN_LDPC_JOBS);
      uint32_t sum = b.read(ldpc + DRN_LDPC_DECODED) + b.read(ldpc + DRN_LDPC_DROP_FULL) +
                     b.read(ldpc + DRN_LDPC_DROP_STALE) + b.read(ldpc + DRN_LDPC_DROP_INVALID) +
                     b.read(ldpc + DRN_LDPC_DROP_FLUSH);
      uint32_t status = b.read(ldpc + DRN_LDPC_STATUS);
      check.expect(!(status & DRN_LDPC_STATUS_BUSY) && DRN_LDPC_STATUS_QUEUE_COUNT(status) == 0 && jobs == sum,
                   format("JOBS %u against %u ended, status %08x", jobs, sum, status));
      uint32_t converged = b.read(ldpc + DRN_LDPC_CONVERGED);
      check.expect(converged == b.read(ldpc + DRN_LDPC_DECODED), format("CONVERGED %u", converged));
      uint32_t invalid = b.read(ldpc + DRN_LDPC_DROP_INVALID);
      uint32_t fsync_invalid = b.read(DRN_FSYNC_BASE + DRN_FSYNC_INVALID_COUNT);
      check.expect(invalid == fsync_invalid, format("DROP_INVALID %u, frame sync INVALID_COUNT %u", invalid,
                                                    fsync_invalid));
      const auto &counters = b.model.counters;
      struct Count {
        const char *name;
        uint16_t addr;
        uint32_t want;
      };
      for (const auto &count : {Count{"RELEASE_COUNT", DRN_MSG_RELEASE_COUNT, counters.release},
                                Count{"DROP_STALE_COUNT", DRN_MSG_DROP_STALE_COUNT, counters.stale},
                                Count{"DROP_NOCONV_COUNT", DRN_MSG_DROP_NOCONV_COUNT, counters.noconv},
                                Count{"DROP_CRC_COUNT", DRN_MSG_DROP_CRC_COUNT, counters.crc},
                                Count{"DROP_SOW_COUNT", DRN_MSG_DROP_SOW_COUNT, counters.sow},
                                Count{"DROP_MASKED_COUNT", DRN_MSG_DROP_MASKED_COUNT, counters.masked},
                                Count{"SOW_JUMP_COUNT", DRN_MSG_SOW_JUMP_COUNT, counters.sow_jump}}) {
        uint32_t seen = b.read(uint16_t(DRN_MSG_BASE + count.addr));
        check.expect(seen == count.want, format("%s %u, model %u", count.name, seen, count.want));
      }
      env.finish(check, results, "counts_balance");
    }
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  }
  env.progress("end");
  env.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
