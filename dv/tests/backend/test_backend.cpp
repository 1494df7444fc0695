#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vdrn_tb_backend.h"
#include "drn_bench.h"
#include "drn_frame.h"
#include "drn_fsync_model.h"
#include "drn_ldpc_code.h"
#include "drn_ldpc_model.h"
#include "drn_msg_model.h"
#include "drn_pack.h"
#include "drn_regbus.h"
#include "drn_regs.h"
#include "verilated.h"

namespace {

using Top = Vdrn_tb_backend;
using drn::Bits;
using drn::format;

constexpr int CHANNELS = 20;
constexpr uint64_t SYMBOL_CYCLES = 96;
constexpr uint64_t SAMPLES_PER_SYMBOL = 61380;
constexpr int SOFT_SHIFT = 10;
constexpr int CLEAN_AMPLITUDE = 24 << SOFT_SHIFT;
constexpr int DATA_AMPLITUDE = 10 << SOFT_SHIFT;
constexpr double DATA_NOISE = 0.6;

enum Region { FSYNC = 0, LDPC = 1, MSG = 2 };

// prompts of one channel, with noise on the codeword symbols only
struct Stream {
  int channel = 0;
  int gen = 1;
  int prn = 1;
  std::vector<int32_t> prompts;
  uint64_t epoch = 0;
};

struct Event {
  bool start = false;
  int channel = 0;
  int gen = 0;
  int prn = 0;
  int32_t prompt = 0;
  uint64_t epoch = 0;
};

struct Result {
  int channel = 0;
  int gen = 0;
  bool pass = false;
};

class Backend : public drn::Agent {
 public:
  Backend()
      : regs(bench), code(drn::LdpcCode::load("dv/tests/cases/ldpc_h.txt")), decoder(code), fsync(CHANNELS),
        msg(CHANNELS) {
    bench.add(*this);
    codewords = drn::load_codewords("dv/tests/cases/ldpc_codewords.txt");
    gens.fill(0);
    idle();
  }

  void idle() {
    auto &top = bench.top;
    top.sym_valid = 0;
    top.init_valid = 0;
    top.entry_ready = 1;
    top.reg_sel = FSYNC;
    put_gens();
  }

  void put_gens() {
    Bits value(CHANNELS * 8);
    for (int c = 0; c < CHANNELS; c++) value.put(8 * c, 8, uint64_t(gens[c]));
    drn::to_port(bench.top.chan_gen, value);
  }

  void drive() override {
    auto &top = bench.top;
    top.sym_valid = 0;
    top.init_valid = 0;
    top.entry_ready = entry_ready_percent >= 100 || int(rng() % 100) < entry_ready_percent;
    current_.clear();
    while (!events.empty() && events.begin()->first <= bench.cycle) {
      const Event &event = events.begin()->second;
      if (event.start && !top.init_valid) {
        Bits init = drn::chan_init_layout().make();
        drn::chan_init_layout().put(init, "channel", event.channel);
        drn::chan_init_layout().put(init, "gen", event.gen);
        drn::chan_init_layout().put(init, "prn", event.prn);
        drn::to_port(top.init, init);
        top.init_valid = 1;
        gens[event.channel] = event.gen;
      } else if (!event.start && !top.sym_valid) {
        Bits sym = drn::symbol_layout().make();
        drn::symbol_layout().put(sym, "channel", event.channel);
        drn::symbol_layout().put(sym, "gen", event.gen);
        drn::symbol_layout().put(sym, "prompt", uint64_t(event.prompt) & 0xffffff);
        drn::symbol_layout().put(sym, "lock", 3);
        drn::symbol_layout().put(sym, "epoch_count", event.epoch);
        drn::to_port(top.sym, sym);
        top.sym_valid = 1;
      } else {
        break;
      }
      current_.push_back(event);
      events.erase(events.begin());
    }
    put_gens();
  }

  void sample() override {
    auto &top = bench.top;
    if (!top.rst_n) return;

    // starts, then the result of this cycle, then symbols, as drn_fsync orders them
    for (const auto &event : current_)
      if (event.start) {
        fsync.start(event.channel, event.gen);
        msg.start(event.channel, event.gen, event.prn);
      }
    if (top.result_valid) {
      const auto &layout = drn::frame_result_layout();
      Bits seen = drn::from_port(top.result, layout.width());
      if (results_due.empty()) {
        check.fail("result the model does not expect");
      } else {
        const Result &expect = results_due.front();
        check.expect(int(layout.get(seen, "channel")) == expect.channel && int(layout.get(seen, "gen")) == expect.gen &&
                         bool(layout.get(seen, "pass")) == expect.pass,
                     format("result ch %d pass %d, model ch %d pass %d", int(layout.get(seen, "channel")),
                            int(layout.get(seen, "pass")), expect.channel, expect.pass));
        fsync.result(expect.channel, expect.gen, expect.pass);
        results_due.pop_front();
      }
      results_seen++;
    }
    for (const auto &event : current_)
      if (!event.start) {
        fsync.symbol(event.channel, event.gen, event.prompt, event.epoch);
        while (!fsync.jobs.empty()) {
          decode_job(fsync.jobs.front());
          fsync.jobs.pop_front();
        }
      }

    if (top.job_valid) {
      const auto &layout = drn::job_layout();
      Bits seen = drn::from_port(top.job, layout.width());
      if (jobs_due.empty()) {
        check.fail("job the model does not expect");
      } else {
        const auto &expect = jobs_due.front();
        check.expect(int(layout.get(seen, "channel")) == expect.channel && layout.get(seen, "seq") == expect.seq &&
                         int(layout.get(seen, "position")) == expect.position &&
                         int(layout.get(seen, "polarity")) == expect.polarity &&
                         layout.get(seen, "status") == expect.status && layout.get(seen, "rx_count") == expect.rx_count,
                     format("job ch %d seq %u differs from the model", expect.channel, expect.seq));
        jobs_due.pop_front();
      }
    }

    if (top.entry_valid && top.entry_ready) {
      Bits seen = drn::from_port(top.entry, drn::msg_entry_layout().width());
      if (entries_due.empty()) {
        check.fail("entry the model does not expect");
      } else {
        compare_entry(seen, entries_due.front());
        entries_due.pop_front();
      }
      entries_seen++;
    }
  }

  // the model chain for one job: codeword read, decoder, message check
  void decode_job(const drn::FsyncJob &job) {
    jobs_due.push_back(job);
    jobs_model++;
    std::vector<std::array<int, 6>> soft(drn::LDPC_N);
    bool intact = true;
    for (int m = 0; m < drn::LDPC_N; m++) {
      auto read = fsync.read(job.channel, job.seq, job.position, m, m == drn::LDPC_N - 1);
      intact = intact && read.intact;
      soft[m] = read.llr;
    }
    check.expect(intact, format("model codeword of ch %d seq %u not intact at its job", job.channel, job.seq));
    auto decoded = decoder.decode(soft, job.polarity);
    converged_model += decoded.converged;

    drn::DecodedFrame frame;
    frame.channel = job.channel;
    frame.gen = job.gen;
    frame.seq = job.seq;
    frame.polarity = job.polarity;
    frame.status = job.status;
    frame.rx_count = job.rx_count;
    frame.iterations = decoded.iterations;
    frame.converged = decoded.converged;
    frame.bits = decoded.bits;
    auto decision = msg.decide(frame);
    results_due.push_back({job.channel, job.gen, decision.pass});
    if (decision.outcome == drn::MsgOutcome::Released) entries_due.push_back(decision.entry);
  }

  void compare_entry(const Bits &seen, const drn::MsgEntry &expect) {
    const auto &layout = drn::msg_entry_layout();
    bool same = layout.get(seen, "marker") == DRN_MSG_MARKER && int(layout.get(seen, "channel")) == expect.channel &&
                int(layout.get(seen, "gen")) == expect.gen && int(layout.get(seen, "prn")) == expect.prn &&
                int(layout.get(seen, "msg_type")) == expect.type && layout.get(seen, "sow") == expect.sow &&
                layout.get(seen, "status") == expect.status &&
                int(layout.get(seen, "iterations")) == expect.iterations &&
                int(layout.get(seen, "flags")) == expect.flags && layout.get(seen, "seq") == expect.seq &&
                layout.get(seen, "rx_count") == expect.rx_count;
    int lsb = layout.lsb("payload");
    int wrong = 0;
    for (int i = 0; i < drn::MESSAGE_BITS; i++) wrong += seen.bit(lsb + 511 - i) != expect.bits[i];
    check.expect(same && wrong == 0,
                 format("entry ch %d seq %u: type %d sow %u iterations %d flags %d, model type %d sow %u iterations %d "
                        "flags %d, %d payload bits differ",
                        expect.channel, expect.seq, int(layout.get(seen, "msg_type")), unsigned(layout.get(seen, "sow")),
                        int(layout.get(seen, "iterations")), int(layout.get(seen, "flags")), expect.type, expect.sow,
                        expect.iterations, expect.flags, wrong));
  }

  void reset() override {
    events.clear();
    current_.clear();
  }

  drn::RegResult access(Region region, bool write, uint16_t offset, uint32_t data = 0) {
    bench.top.reg_sel = region;
    auto result = regs.access(write, offset, data);
    if (!result.done || result.error)
      check.fail(format("register %03x of region %d %s", offset, int(region), write ? "not writable" : "not readable"));
    return result;
  }
  uint32_t reg(Region region, uint16_t offset) { return access(region, false, offset).data; }

  bool enable_decoder() {
    for (int e = 0; e < 4 * drn::LDPC_ROWS; e++) {
      const auto &entry = code.rows[e / 4][e % 4];
      access(LDPC, true, DRN_LDPC_TABLE(e), DRN_LDPC_TABLE_ENTRY(entry.column, entry.coeff));
    }
    access(LDPC, true, DRN_LDPC_CTRL, DRN_LDPC_CTRL_ENABLE);
    for (int n = 0; n < 100; n++) {
      bench.step(8);
      uint32_t status = reg(LDPC, DRN_LDPC_STATUS);
      if (status & DRN_LDPC_STATUS_CHECKING) continue;
      return (status & DRN_LDPC_STATUS_TABLE_READY) && !(status & DRN_LDPC_STATUS_TABLE_ERROR);
    }
    return false;
  }

  void begin(int miss_limit, int fail_limit, uint64_t type_mask) {
    idle();
    bench.reset(6);
    bench.step(2);
    check = drn::Checker();
    fsync = drn::FsyncModel(CHANNELS);
    fsync.soft_shift = SOFT_SHIFT;
    fsync.miss_limit = miss_limit;
    fsync.fail_limit = fail_limit;
    msg = drn::MsgModel(CHANNELS);
    msg.type_mask = type_mask;
    jobs_due.clear();
    results_due.clear();
    entries_due.clear();
    jobs_model = 0;
    converged_model = 0;
    results_seen = 0;
    entries_seen = 0;
    bench.new_errors();
    access(FSYNC, true, DRN_FSYNC_SOFT_SHIFT, SOFT_SHIFT);
    access(FSYNC, true, DRN_FSYNC_LIMITS, DRN_FSYNC_LIMITS_WORD(uint32_t(miss_limit), uint32_t(fail_limit)));
    access(MSG, true, DRN_MSG_TYPE_MASK_LO, uint32_t(type_mask));
    access(MSG, true, DRN_MSG_TYPE_MASK_HI, uint32_t(type_mask >> 32));
    check.expect(enable_decoder(), "decoder table check did not pass");
  }

  // frames of galois codewords after a lead-in of random symbols, closed by one more sync and status
  Stream make_stream(int channel, int gen, int lead, const std::vector<int> &frames, bool inverted) {
    Stream stream;
    stream.channel = channel;
    stream.gen = gen;
    stream.prn = channel + 7;
    stream.epoch = (uint64_t(rng()) << 6) + 777;
    std::normal_distribution<double> noise(0.0, DATA_NOISE);
    auto clean = [&](int bit) { return bit ? -CLEAN_AMPLITUDE : CLEAN_AMPLITUDE; };
    for (int n = 0; n < lead; n++) stream.prompts.push_back(clean(rng() & 1));
    for (int index : frames) {
      auto bits = drn::frame_bits(uint16_t(rng() & 0xfff), codewords[index].symbols);
      for (int n = 0; n < drn::FRAME_SYMBOLS; n++) {
        if (n < drn::CODEWORD_OFFSET) {
          stream.prompts.push_back(clean(bits[n]));
        } else {
          double value = (bits[n] ? -1.0 : 1.0) + noise(rng);
          stream.prompts.push_back(int32_t(std::lround(value * DATA_AMPLITUDE)));
        }
      }
    }
    auto tail = drn::frame_bits(uint16_t(rng() & 0xfff), codewords[0].symbols);
    for (int n = 0; n < drn::CODEWORD_OFFSET + 12; n++) stream.prompts.push_back(clean(tail[n]));
    if (inverted)
      for (auto &prompt : stream.prompts) prompt = -prompt;
    return stream;
  }

  // one symbol per channel every SYMBOL_CYCLES, channels spread over the period
  void schedule(const std::vector<Stream> &streams, uint64_t start) {
    for (size_t s = 0; s < streams.size(); s++) {
      const auto &stream = streams[s];
      uint64_t cycle = start + s * (SYMBOL_CYCLES / streams.size());
      events.insert({cycle, {true, stream.channel, stream.gen, stream.prn, 0, 0}});
      cycle += 8;
      uint64_t epoch = stream.epoch;
      for (int32_t prompt : stream.prompts) {
        events.insert({cycle, {false, stream.channel, stream.gen, stream.prn, prompt, epoch}});
        epoch += SAMPLES_PER_SYMBOL;
        cycle += SYMBOL_CYCLES;
      }
    }
  }

  void run_out(uint64_t limit_cycles) {
    uint64_t end = bench.cycle + limit_cycles;
    while ((!events.empty() || !results_due.empty() || !entries_due.empty()) && bench.cycle < end) bench.step(256);
    bench.step(200);
    check.expect(events.empty() && results_due.empty() && entries_due.empty() && jobs_due.empty(),
                 format("%zu results, %zu entries and %zu jobs never came", results_due.size(), entries_due.size(),
                        jobs_due.size()));
  }

  void compare_counters() {
    struct Row {
      const char *name;
      Region region;
      uint16_t offset;
      uint32_t expect;
    };
    for (const Row &row : {Row{"SYNC_COUNT", FSYNC, DRN_FSYNC_SYNC_COUNT, fsync.counters.sync},
                           Row{"SLIP_COUNT", FSYNC, DRN_FSYNC_SLIP_COUNT, fsync.counters.slip},
                           Row{"MISS_LOSS_COUNT", FSYNC, DRN_FSYNC_MISS_LOSS_COUNT, fsync.counters.miss_loss},
                           Row{"FAIL_LOSS_COUNT", FSYNC, DRN_FSYNC_FAIL_LOSS_COUNT, fsync.counters.fail_loss},
                           Row{"INVALID_COUNT", FSYNC, DRN_FSYNC_INVALID_COUNT, 0},
                           Row{"JOB_DROP_COUNT", FSYNC, DRN_FSYNC_JOB_DROP_COUNT, 0},
                           Row{"STALE_COUNT", FSYNC, DRN_FSYNC_STALE_COUNT, fsync.counters.stale},
                           Row{"JOBS", LDPC, DRN_LDPC_JOBS, uint32_t(jobs_model)},
                           Row{"DECODED", LDPC, DRN_LDPC_DECODED, uint32_t(jobs_model)},
                           Row{"CONVERGED", LDPC, DRN_LDPC_CONVERGED, uint32_t(converged_model)},
                           Row{"DROP_FULL", LDPC, DRN_LDPC_DROP_FULL, 0},
                           Row{"DROP_STALE", LDPC, DRN_LDPC_DROP_STALE, 0},
                           Row{"DROP_INVALID", LDPC, DRN_LDPC_DROP_INVALID, 0},
                           Row{"DROP_FLUSH", LDPC, DRN_LDPC_DROP_FLUSH, 0},
                           Row{"RELEASE_COUNT", MSG, DRN_MSG_RELEASE_COUNT, msg.counters.release},
                           Row{"DROP_STALE_COUNT", MSG, DRN_MSG_DROP_STALE_COUNT, msg.counters.stale},
                           Row{"DROP_NOCONV_COUNT", MSG, DRN_MSG_DROP_NOCONV_COUNT, msg.counters.noconv},
                           Row{"DROP_CRC_COUNT", MSG, DRN_MSG_DROP_CRC_COUNT, msg.counters.crc},
                           Row{"DROP_SOW_COUNT", MSG, DRN_MSG_DROP_SOW_COUNT, msg.counters.sow},
                           Row{"DROP_MASKED_COUNT", MSG, DRN_MSG_DROP_MASKED_COUNT, msg.counters.masked},
                           Row{"SOW_JUMP_COUNT", MSG, DRN_MSG_SOW_JUMP_COUNT, msg.counters.sow_jump}}) {
      uint32_t seen = reg(row.region, row.offset);
      check.expect(seen == row.expect, format("%s %u, model %u", row.name, seen, row.expect));
    }
  }

  void finish(drn::Results &results, const std::string &name) {
    check.expect(bench.new_errors() == 0, "assertion failed in the design");
    results.check(name, check.ok(), check.why());
  }

  drn::Bench<Top> bench;
  drn::RegBus<Top> regs;
  drn::LdpcCode code;
  drn::EmsDecoder decoder;
  drn::FsyncModel fsync;
  drn::MsgModel msg;
  drn::Checker check;
  std::vector<drn::CaseCodeword> codewords;
  std::array<int, CHANNELS> gens;
  std::multimap<uint64_t, Event> events;
  std::deque<drn::FsyncJob> jobs_due;
  std::deque<Result> results_due;
  std::deque<drn::MsgEntry> entries_due;
  std::mt19937 rng{61};
  int entry_ready_percent = 100;
  int jobs_model = 0;
  int converged_model = 0;
  int results_seen = 0;
  int entries_seen = 0;

 private:
  std::vector<Event> current_;
};

// codeword indices of the table by kind, and the message type of each frame
std::vector<int> kind_indices(const Backend &b, bool crc_ok) {
  std::vector<int> indices;
  for (size_t k = 0; k < b.codewords.size(); k++)
    if (b.codewords[k].crc_ok == crc_ok) indices.push_back(int(k));
  return indices;
}

int codeword_type(const Backend &b, int index) {
  const auto &symbols = b.codewords[index].symbols;
  return drn::message_type(drn::symbols_to_bits(drn::Symbols(symbols.begin(), symbols.begin() + drn::LDPC_K)));
}

// two channels, one inverted, noisy codewords through all three units to ring entries
void frames_to_entries(Backend &b, drn::Results &results) {
  auto frames = kind_indices(b, true);
  auto randoms = kind_indices(b, false);
  int masked_type = codeword_type(b, frames[2]);
  b.begin(3, 3, ~(1ull << masked_type));
  b.entry_ready_percent = 100;
  std::vector<int> first{frames[0], frames[1], randoms[0], frames[2], frames[3]};
  std::vector<int> second{frames[4], frames[5], frames[6], randoms[1], frames[7]};
  std::vector<Stream> streams{b.make_stream(3, 1, 211, first, false), b.make_stream(17, 4, 713, second, true)};
  b.schedule(streams, b.bench.cycle + 20);
  b.run_out(20'000'000);
  b.compare_counters();
  int entries = 0;
  for (int index : first) entries += b.codewords[index].crc_ok && codeword_type(b, index) != masked_type;
  for (int index : second) entries += b.codewords[index].crc_ok && codeword_type(b, index) != masked_type;
  b.check.expect(b.jobs_model == 10 && b.converged_model == 10,
                 format("model: %d jobs, %d converged, expected 10 of each", b.jobs_model, b.converged_model));
  b.check.expect(b.entries_seen == entries && b.msg.counters.crc == 2 && b.msg.counters.masked >= 1,
                 format("%d entries (expected %d), %u CRC drops, %u masked", b.entries_seen, entries, b.msg.counters.crc,
                        b.msg.counters.masked));
  b.finish(results, "frames_to_entries");
}

// the same traffic with drn_host holding entry_ready low most of the time
void entry_backpressure(Backend &b, drn::Results &results) {
  auto frames = kind_indices(b, true);
  b.begin(3, 3, ~0ull);
  b.entry_ready_percent = 10;
  std::vector<int> first{frames[8], frames[9], frames[10]};
  std::vector<int> second{frames[11], frames[12], frames[13]};
  std::vector<Stream> streams{b.make_stream(0, 2, 57, first, true), b.make_stream(19, 9, 590, second, false)};
  b.schedule(streams, b.bench.cycle + 20);
  b.run_out(20'000'000);
  b.compare_counters();
  b.check.expect(b.entries_seen == 6, format("%d entries, expected 6", b.entries_seen));
  b.finish(results, "entry_backpressure");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Backend backend;
  backend.bench.arm_watchdog(60'000'000);
  try {
    frames_to_entries(backend, results);
    entry_backpressure(backend, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  backend.bench.top.final();
  return 0;
}
