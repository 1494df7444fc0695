#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vdrn_fsync.h"
#include "drn_bench.h"
#include "drn_frame.h"
#include "drn_fsync_model.h"
#include "drn_pack.h"
#include "drn_regbus.h"
#include "drn_regs.h"
#include "verilated.h"

namespace {

using Top = Vdrn_fsync;
using drn::Bits;
using drn::format;

constexpr int CHANNELS = 80;
constexpr int SLOT = 8;
constexpr int SLOTS = 4;
constexpr uint64_t SAMPLES_PER_SYMBOL = 61380;
constexpr uint16_t UNMAPPED_OFFSET = 0x0FC;

// one channel's symbol stream: frames of hard bits with the sign, amplitude and corruption applied
struct Stream {
  int channel = 0;
  int gen = 1;
  std::vector<int32_t> prompts;
  size_t next = 0;
  uint64_t epoch = 0;
};

// small prompts that round to zero only on zero bits, so hard decisions stay right
int32_t prompt_for(int bit, std::mt19937 &rng, int shift) {
  int32_t magnitude = int32_t((1 << shift) + rng() % (40u << shift));
  if (!bit && rng() % 50 == 0) magnitude = int32_t(rng() % (1u << shift));
  if (rng() % 200 == 0) return bit ? -(1 << 23) : (1 << 23) - 1;
  return bit ? -magnitude : magnitude;
}

std::vector<uint8_t> random_frame(std::mt19937 &rng, const std::vector<drn::CaseCodeword> &codewords) {
  const auto &codeword = codewords[rng() % codewords.size()];
  return drn::frame_bits(uint16_t(rng() & 0xfff), codeword.symbols);
}

class Fsync : public drn::Agent {
 public:
  Fsync() : regs(bench), model(CHANNELS) {
    bench.add(*this);
    codewords = drn::load_codewords("dv/tests/cases/ldpc_codewords.txt");
    idle_inputs();
  }

  void idle_inputs() {
    auto &top = bench.top;
    top.sym_valid = 0;
    top.init_valid = 0;
    top.result_valid = 0;
    top.cw_rd_valid = 0;
    top.job_ready = 1;
  }

  // timed inputs: symbols in slots, starts and results between them
  struct Event {
    uint64_t cycle;
    int kind;
    int channel;
    int gen;
    int64_t value;
    uint64_t epoch;
  };
  enum { SYMBOL, START, RESULT };

  struct JobRead {
    drn::FsyncJob job;
    uint64_t due;
    int next_symbol = 0;
    int last_symbol = 161;
  };

  void drive() override {
    auto &top = bench.top;
    top.sym_valid = 0;
    top.init_valid = 0;
    top.result_valid = 0;
    top.cw_rd_valid = 0;
    top.job_ready = job_ready;
    current_.clear();
    while (!events.empty() && events.begin()->first <= bench.cycle) {
      const Event &event = events.begin()->second;
      if (event.kind == SYMBOL && !top.sym_valid) {
        Bits sym = drn::symbol_layout().make();
        drn::symbol_layout().put(sym, "channel", event.channel);
        drn::symbol_layout().put(sym, "gen", event.gen);
        drn::symbol_layout().put(sym, "prompt", uint64_t(event.value) & 0xffffff);
        drn::symbol_layout().put(sym, "lock", 3);
        drn::symbol_layout().put(sym, "epoch_count", event.epoch);
        drn::to_port(top.sym, sym);
        top.sym_valid = 1;
      } else if (event.kind == START && !top.init_valid) {
        Bits init = drn::chan_init_layout().make();
        drn::chan_init_layout().put(init, "channel", event.channel);
        drn::chan_init_layout().put(init, "gen", event.gen);
        drn::chan_init_layout().put(init, "prn", event.channel % 63 + 1);
        drn::to_port(top.init, init);
        top.init_valid = 1;
      } else if (event.kind == RESULT && !top.result_valid) {
        Bits result = drn::frame_result_layout().make();
        drn::frame_result_layout().put(result, "channel", event.channel);
        drn::frame_result_layout().put(result, "gen", event.gen);
        drn::frame_result_layout().put(result, "pass", event.value);
        drn::to_port(top.result, result);
        top.result_valid = 1;
      } else {
        break;
      }
      current_.push_back(event);
      events.erase(events.begin());
    }

    // codeword reads of the oldest job whose time has come
    if (!reads.empty() && reads.front().due <= bench.cycle && (read_every <= 1 || bench.cycle % read_every == 0)) {
      JobRead &read = reads.front();
      Bits request = drn::cw_rd_req_layout().make();
      const auto &layout = drn::cw_rd_req_layout();
      bool last = read.next_symbol == read.last_symbol;
      layout.put(request, "channel", read.job.channel);
      layout.put(request, "seq", read.job.seq);
      layout.put(request, "position", read.job.position);
      layout.put(request, "symbol", read.next_symbol);
      layout.put(request, "last", last);
      drn::to_port(top.cw_rd, request);
      top.cw_rd_valid = 1;
      read_issued_ = true;
    } else {
      read_issued_ = false;
    }
  }

  void sample() override {
    auto &top = bench.top;
    if (!top.rst_n) return;

    // inputs of this cycle reach the model in the unit's priority order
    for (int kind : {START, RESULT, SYMBOL})
      for (const auto &event : current_) {
        if (event.kind != kind) continue;
        if (kind == START) model.start(event.channel, event.gen);
        if (kind == RESULT) model.result(event.channel, event.gen, event.value != 0);
        if (kind == SYMBOL) model.symbol(event.channel, event.gen, int32_t(event.value), event.epoch);
      }

    // response of a read four cycles ago
    if (top.cw_rsp_valid) {
      Bits response = drn::from_port(top.cw_rsp, drn::cw_rd_rsp_layout().width());
      if (expected_.empty() || expected_.front().first != bench.cycle) {
        check.fail(format("unexpected codeword response at cycle %llu", (unsigned long long)bench.cycle));
      } else {
        const auto &expect = expected_.front().second;
        bool intact = response.get(0, 1);
        bool same = intact == expect.intact;
        for (int k = 0; k < 6 && expect.intact; k++)
          same = same && response.get_signed(1 + 6 * k, 6) == expect.llr[k];
        if (!same) check.fail(format("codeword response at cycle %llu differs (intact %d, model %d)",
                                     (unsigned long long)bench.cycle, intact, expect.intact));
        responses++;
        intact_responses += intact;
      }
      if (!expected_.empty()) expected_.pop_front();
    } else if (!expected_.empty() && expected_.front().first <= bench.cycle) {
      check.fail("codeword response missing");
      expected_.pop_front();
    }

    if (read_issued_) {
      JobRead &read = reads.front();
      bool last = read.next_symbol == read.last_symbol;
      expected_.push_back({bench.cycle + 4, model.read(read.job.channel, read.job.seq, read.job.position,
                                                       read.next_symbol, last)});
      if (last) {
        if (on_read_done) on_read_done(read.job);
        reads.pop_front();
      } else {
        read.next_symbol++;
      }
    }

    // jobs in model order
    if (top.job_valid && top.job_ready) {
      Bits job = drn::from_port(top.job, drn::job_layout().width());
      const auto &layout = drn::job_layout();
      drn::FsyncJob seen;
      seen.channel = int(layout.get(job, "channel"));
      seen.gen = int(layout.get(job, "gen"));
      seen.seq = uint16_t(layout.get(job, "seq"));
      seen.position = int(layout.get(job, "position"));
      seen.polarity = int(layout.get(job, "polarity"));
      seen.status = uint16_t(layout.get(job, "status"));
      seen.rx_count = layout.get(job, "rx_count");
      while (allow_job_drops && !model.jobs.empty() &&
             (model.jobs.front().channel != seen.channel || model.jobs.front().seq != seen.seq)) {
        model.jobs.pop_front();
        skipped_jobs++;
      }
      if (model.jobs.empty()) {
        check.fail(format("job for channel %d seq %u not in the model", seen.channel, seen.seq));
      } else {
        const auto &expect = model.jobs.front();
        if (seen.channel != expect.channel || seen.gen != expect.gen || seen.seq != expect.seq ||
            seen.position != expect.position || seen.polarity != expect.polarity || seen.status != expect.status ||
            seen.rx_count != expect.rx_count)
          check.fail(format("job ch %d gen %d seq %u pos %d pol %d status %03x rx %llx, model ch %d gen %d seq %u "
                            "pos %d pol %d status %03x rx %llx",
                            seen.channel, seen.gen, seen.seq, seen.position, seen.polarity, seen.status,
                            (unsigned long long)seen.rx_count, expect.channel, expect.gen, expect.seq,
                            expect.position, expect.polarity, expect.status, (unsigned long long)expect.rx_count));
        jobs_seen.push_back(expect);
        if (read_jobs) reads.push_back({expect, bench.cycle + read_delay, 0});
        model.jobs.pop_front();
      }
    }

    // slips and events
    if (top.slip_valid) {
      const auto &layout = drn::slip_layout();
      Bits slip = drn::from_port(top.slip, layout.width());
      if (model.slips.empty()) {
        check.fail("slip pulse the model does not expect");
      } else {
        if (int(layout.get(slip, "channel")) != model.slips.front().channel ||
            int(layout.get(slip, "gen")) != model.slips.front().gen)
          check.fail("slip carries the wrong channel or generation");
        model.slips.pop_front();
      }
    }
    sync_events += top.evt_sync;
    slip_events += top.evt_slip;
  }

  void reset() override {
    events.clear();
    reads.clear();
    expected_.clear();
    current_.clear();
  }

  // symbols of several streams interleaved, one slot per stream
  void schedule(std::vector<Stream> &streams, uint64_t start) {
    for (size_t s = 0; s < streams.size(); s++) {
      auto &stream = streams[s];
      uint64_t cycle = start + s * (SLOT * SLOTS / streams.size());
      for (; stream.next < stream.prompts.size(); stream.next++) {
        events.insert({cycle, {cycle, SYMBOL, stream.channel, stream.gen, stream.prompts[stream.next], stream.epoch}});
        stream.epoch += SAMPLES_PER_SYMBOL;
        cycle += SLOT * SLOTS;
      }
    }
  }
  void start_channel(int channel, int gen, uint64_t cycle) {
    used_channels.push_back(channel);
    events.insert({cycle, {cycle, START, channel, gen, 0, 0}});
  }
  void result_at(int channel, int gen, bool pass, uint64_t cycle) {
    events.insert({cycle, {cycle, RESULT, channel, gen, pass, 0}});
  }

  // run until every scheduled event and read is done
  void run_out(uint64_t margin = 400) {
    while (!events.empty() || !reads.empty()) bench.step(256);
    bench.step(margin);
  }

  void begin(int shift, int miss_limit, int fail_limit) {
    idle_inputs();
    bench.reset(6);
    bench.step(2);
    model = drn::FsyncModel(CHANNELS);
    model.soft_shift = shift;
    model.miss_limit = miss_limit;
    model.fail_limit = fail_limit;
    regs.write(DRN_FSYNC_SOFT_SHIFT, shift);
    regs.write(DRN_FSYNC_LIMITS, DRN_FSYNC_LIMITS_WORD(miss_limit, fail_limit));
    check = drn::Checker();
    jobs_seen.clear();
    responses = 0;
    intact_responses = 0;
    sync_events = 0;
    slip_events = 0;
    skipped_jobs = 0;
    used_channels.clear();
    job_ready = 1;
    read_jobs = true;
    allow_job_drops = false;
    read_delay = 20;
    read_every = 2;
    on_read_done = nullptr;
    bench.new_errors();
  }

  uint32_t reg(uint16_t offset) {
    auto result = regs.read(offset);
    if (!result.done || result.error) check.fail(format("register %03x not readable", offset));
    return result.data;
  }

  void compare_counters() {
    struct Row {
      const char *name;
      uint16_t offset;
      uint32_t expect;
    };
    for (const Row &row : {Row{"STALE_COUNT", DRN_FSYNC_STALE_COUNT, model.counters.stale},
                           Row{"SYNC_COUNT", DRN_FSYNC_SYNC_COUNT, model.counters.sync},
                           Row{"SLIP_COUNT", DRN_FSYNC_SLIP_COUNT, model.counters.slip},
                           Row{"MISS_LOSS_COUNT", DRN_FSYNC_MISS_LOSS_COUNT, model.counters.miss_loss},
                           Row{"FAIL_LOSS_COUNT", DRN_FSYNC_FAIL_LOSS_COUNT, model.counters.fail_loss},
                           Row{"INVALID_COUNT", DRN_FSYNC_INVALID_COUNT, model.counters.invalid}}) {
      uint32_t seen = reg(row.offset);
      check.expect(seen == row.expect, format("%s %u, model %u", row.name, seen, row.expect));
    }
    check.expect(int(sync_events) == model.syncs, format("%d evt_sync pulses, model %d", sync_events, model.syncs));
    check.expect(int(slip_events) == int(model.counters.slip),
                 format("%d evt_slip pulses, model %u", slip_events, model.counters.slip));
    check.expect(model.slips.empty(), "slip the design did not report");
    for (int channel : used_channels) compare_channel(channel);
  }

  uint32_t model_state(int channel) const {
    const auto &ch = model.channel(channel);
    if (!ch.started) return 0;
    int open = 0;
    for (const auto &candidate : ch.candidates) open += candidate.open;
    return 1u | uint32_t(ch.synced) << 1 | uint32_t(ch.polarity) << 2 | uint32_t(ch.excluded >= 0) << 3 |
           uint32_t(open) << 4 | uint32_t(ch.missed) << 8 | uint32_t(ch.failed) << 12 | uint32_t(ch.position) << 16;
  }

  void compare_channel(int channel) {
    uint32_t expect = model_state(channel);
    uint32_t seen = reg(DRN_FSYNC_CHAN_STATE(channel));
    check.expect(seen == expect, format("CHAN_STATE[%d] %08x, model %08x", channel, seen, expect));
  }

  void finish(drn::Results &results, const std::string &name) {
    if (!allow_job_drops)
      check.expect(model.jobs.empty(), format("%zu model jobs never appeared", model.jobs.size()));
    check.expect(bench.new_errors() == 0, "assertion failed in the design");
    results.check(name, check.ok(), check.why());
  }

  drn::Bench<Top> bench;
  drn::RegBus<Top> regs;
  drn::FsyncModel model;
  drn::Checker check;
  std::vector<drn::CaseCodeword> codewords;
  std::multimap<uint64_t, Event> events;
  std::deque<JobRead> reads;
  std::vector<drn::FsyncJob> jobs_seen;
  std::function<void(const drn::FsyncJob &)> on_read_done;
  bool job_ready = true;
  bool read_jobs = true;
  bool allow_job_drops = false;
  uint64_t read_delay = 20;
  uint64_t read_every = 2;
  uint64_t responses = 0;
  uint64_t intact_responses = 0;
  int sync_events = 0;
  int slip_events = 0;
  int skipped_jobs = 0;
  std::vector<int> used_channels;

 private:
  std::vector<Event> current_;
  std::deque<std::pair<uint64_t, drn::FsyncRead>> expected_;
  bool read_issued_ = false;
};

// frames with the sign of every symbol from a given count on inverted
Stream make_stream(Fsync &f, std::mt19937 &rng, int channel, int gen, int lead, int frames, int shift, int invert_from,
                   const std::function<void(std::vector<uint8_t> &, int)> &edit = nullptr) {
  Stream stream;
  stream.channel = channel;
  stream.gen = gen;
  stream.epoch = (uint64_t(rng()) << 8) + 12345;
  std::vector<uint8_t> bits;
  for (int n = 0; n < lead; n++) bits.push_back(rng() & 1);
  for (int frame = 0; frame < frames; frame++) {
    auto next = random_frame(rng, f.codewords);
    if (edit) edit(next, frame);
    bits.insert(bits.end(), next.begin(), next.end());
  }
  for (size_t n = 0; n < bits.size(); n++) {
    int bit = bits[n] ^ (invert_from >= 0 && int(n) >= invert_from ? 1 : 0);
    stream.prompts.push_back(prompt_for(bit, rng, shift));
  }
  return stream;
}

void pass_every_frame(Fsync &f) {
  f.on_read_done = [&f](const drn::FsyncJob &job) {
    f.result_at(job.channel, job.gen, true, f.bench.cycle + 3);
  };
}

void sync_basic(Fsync &f, drn::Results &results) {
  std::mt19937 rng(21);
  f.begin(4, 3, 3);
  pass_every_frame(f);
  std::vector<Stream> streams;
  for (int k = 0; k < 4; k++) {
    int channel = k * 21 + 3;
    f.start_channel(channel, 5 + k, f.bench.cycle + 2 + k);
    streams.push_back(make_stream(f, rng, channel, 5 + k, 137 + 211 * k, 4, 4, k == 2 ? 0 : -1));
  }
  f.schedule(streams, f.bench.cycle + 40);
  f.run_out();
  f.compare_counters();
  f.check.expect(f.jobs_seen.size() >= 12, format("%zu jobs, expected at least 12", f.jobs_seen.size()));
  f.check.expect(f.intact_responses == f.responses && f.responses > 0,
                 format("%llu of %llu reads intact", (unsigned long long)f.intact_responses,
                        (unsigned long long)f.responses));
  f.finish(results, "sync_basic");
}

// a sync pattern placed in the codeword of the first frame, once
void sync_in_data(Fsync &f, drn::Results &results) {
  std::mt19937 rng(22);
  f.begin(3, 3, 3);
  pass_every_frame(f);
  auto edit = [](std::vector<uint8_t> &bits, int frame) {
    if (frame != 0) return;
    for (int b = 0; b < 16; b++) bits[300 + b] = (drn::SYNC_PATTERN >> (15 - b)) & 1;
    for (int b = 0; b < 16; b++) bits[700 + b] = 1 ^ ((drn::SYNC_PATTERN >> (15 - b)) & 1);
  };
  std::vector<Stream> streams{make_stream(f, rng, 7, 1, 40, 4, 3, -1, edit)};
  f.start_channel(7, 1, f.bench.cycle + 2);
  f.schedule(streams, f.bench.cycle + 40);
  f.run_out();
  f.compare_counters();
  f.check.expect(f.model.channel(7).synced && f.model.channel(7).position == 40,
                 "model did not sync at the true position");
  f.check.expect(f.jobs_seen.size() >= 3 && f.jobs_seen.front().position == 40, "first job not at the true position");
  f.finish(results, "sync_in_data");
}

// sign inversion in mid-frame, so the next sync arrives inverted
void slip_inverted_sync(Fsync &f, drn::Results &results) {
  std::mt19937 rng(23);
  f.begin(4, 3, 3);
  pass_every_frame(f);
  std::vector<Stream> streams{make_stream(f, rng, 40, 9, 500, 5, 4, 500 + 2500)};
  f.start_channel(40, 9, f.bench.cycle + 2);
  f.schedule(streams, f.bench.cycle + 40);
  f.run_out();
  f.compare_counters();
  f.check.expect(f.model.counters.slip == 1, format("model saw %u slips", f.model.counters.slip));
  bool inverted_job = false;
  for (const auto &job : f.jobs_seen) inverted_job |= job.polarity == 1;
  f.check.expect(inverted_job, "no job after the slip carries the inverted polarity");
  f.finish(results, "slip_inverted_sync");
}

// corrupted syncs: one miss recovers, miss_limit in a row returns to search
void missed_syncs(Fsync &f, drn::Results &results) {
  std::mt19937 rng(24);
  f.begin(4, 2, 3);
  pass_every_frame(f);
  auto edit = [](std::vector<uint8_t> &bits, int frame) {
    if (frame == 2 || frame == 4 || frame == 5) bits[3] ^= 1;
  };
  std::vector<Stream> streams{make_stream(f, rng, 11, 2, 10, 7, 4, -1, edit)};
  f.start_channel(11, 2, f.bench.cycle + 2);
  f.schedule(streams, f.bench.cycle + 40);
  f.run_out();
  f.compare_counters();
  f.check.expect(f.model.counters.miss_loss == 1, format("model lost sync %u times", f.model.counters.miss_loss));
  f.finish(results, "missed_syncs");
}

// retask while the channel's job waits in the decoder queue
void retask_with_queued_job(Fsync &f, drn::Results &results) {
  std::mt19937 rng(25);
  f.begin(4, 3, 3);
  f.read_delay = 3000;
  std::vector<Stream> first{make_stream(f, rng, 30, 4, 100, 2, 4, -1)};
  f.start_channel(30, 4, f.bench.cycle + 2);
  f.schedule(first, f.bench.cycle + 40);
  uint64_t deadline = f.bench.cycle + 200000;
  while (f.jobs_seen.empty() && f.bench.cycle < deadline) f.bench.step(64);
  f.check.expect(!f.jobs_seen.empty(), "no job before the retask");
  f.bench.step(12);
  uint64_t when = f.bench.cycle + 5;
  f.events.clear();
  f.start_channel(30, 5, when);
  f.bench.step(40);

  // the old generation's symbols are stale, the new one syncs again
  std::vector<Stream> late{make_stream(f, rng, 30, 4, 0, 0, 4, -1)};
  late[0].prompts.assign(5, 1000);
  std::vector<Stream> second{make_stream(f, rng, 30, 5, 333, 3, 4, -1)};
  f.schedule(late, f.bench.cycle + 20);
  f.schedule(second, f.bench.cycle + 400);
  f.run_out();
  f.compare_counters();
  f.check.expect(f.model.counters.stale == 5, format("model counted %u stale symbols", f.model.counters.stale));
  f.check.expect(f.model.counters.invalid >= 1, "read of the retasked job was not invalid in the model");
  f.finish(results, "retask_with_queued_job");
}

// the decoder takes no job and reads nothing for over a second
void decoder_stalled(Fsync &f, drn::Results &results) {
  std::mt19937 rng(26);
  f.begin(4, 3, 3);
  f.job_ready = 0;
  f.allow_job_drops = true;
  f.read_delay = 0;
  std::vector<Stream> streams{make_stream(f, rng, 60, 3, 250, 9, 4, -1)};
  f.start_channel(60, 3, f.bench.cycle + 2);
  f.schedule(streams, f.bench.cycle + 40);
  f.run_out(0);
  size_t queued = f.model.jobs.size();
  f.job_ready = 1;
  f.bench.step(2000);
  f.run_out();
  f.compare_counters();
  uint32_t dropped = f.reg(DRN_FSYNC_JOB_DROP_COUNT);
  f.check.expect(queued >= 6, format("only %zu jobs queued during the stall", queued));
  f.check.expect(f.jobs_seen.size() == 4 && dropped == queued - 4,
                 format("%zu jobs delivered and %u dropped of %zu", f.jobs_seen.size(), dropped, queued));
  f.check.expect(f.intact_responses < f.responses, "stale codewords read as intact");
  f.finish(results, "decoder_stalled");
}

// frames that keep failing the crc send the channel back to search
void decode_failures(Fsync &f, drn::Results &results) {
  std::mt19937 rng(27);
  f.begin(4, 3, 2);
  f.on_read_done = [&f](const drn::FsyncJob &job) { f.result_at(job.channel, job.gen, false, f.bench.cycle + 3); };

  // a repeated false sync in the data, one frame ahead of the true one
  auto edit = [](std::vector<uint8_t> &bits, int) {
    for (int b = 0; b < 16; b++) bits[500 + b] = (drn::SYNC_PATTERN >> (15 - b)) & 1;
  };
  std::vector<Stream> streams{make_stream(f, rng, 15, 6, 600, 7, 4, -1, edit)};
  f.start_channel(15, 6, f.bench.cycle + 2);
  f.schedule(streams, f.bench.cycle + 40);
  f.run_out();
  f.compare_counters();
  f.check.expect(f.model.counters.fail_loss >= 1, "model never left a failing sync");
  f.check.expect(f.model.channel(15).excluded >= 0, "model kept no excluded position");
  f.finish(results, "decode_failures");
}

// reads every cycle, then reads of a job that is not the channel's own
void read_edges(Fsync &f, drn::Results &results, bool out_of_range) {
  std::mt19937 rng(29);
  f.begin(4, 3, 3);
  f.read_every = 1;
  f.read_delay = 2;
  pass_every_frame(f);
  std::vector<Stream> streams{make_stream(f, rng, 79, 1, 64, 3, 4, -1)};
  f.start_channel(79, 1, f.bench.cycle + 2);
  f.schedule(streams, f.bench.cycle + 40);
  uint64_t deadline = f.bench.cycle + 200000;
  while (f.jobs_seen.empty() && f.bench.cycle < deadline) f.bench.step(32);
  f.check.expect(!f.jobs_seen.empty(), "no job");
  if (!f.jobs_seen.empty()) {
    drn::FsyncJob job = f.jobs_seen.front();
    for (int variant = 0; variant < 2; variant++) {
      drn::FsyncJob odd = job;
      if (!out_of_range && variant == 0) odd.seq = uint16_t(job.seq + 1);
      if (!out_of_range && variant == 1) odd.channel = 78;
      if (out_of_range && variant == 0) odd.channel = 85;
      if (out_of_range && variant == 1) odd.position = 1005;
      f.reads.push_back({odd, f.bench.cycle + 300, 0});
    }

    // symbol indices past the codeword, and a result for a channel the build does not have
    if (out_of_range) {
      f.reads.push_back({job, f.bench.cycle + 300, 250, 255});
      f.result_at(90, 1, false, f.bench.cycle + 310);
    }
  }
  f.run_out();
  f.compare_counters();
  f.check.expect(f.model.counters.invalid >= (out_of_range ? 3u : 2u), "model did not see the invalid reads");
  f.finish(results, out_of_range ? "read_out_of_range" : "read_full_rate");
}

void registers(Fsync &f, drn::Results &results) {
  f.begin(4, 3, 3);
  f.bench.reset(6);
  f.bench.step(2);
  f.check.expect(f.reg(DRN_FSYNC_SOFT_SHIFT) == 10 && f.reg(DRN_FSYNC_LIMITS) == DRN_FSYNC_LIMITS_WORD(3u, 3u), "reset values of SOFT_SHIFT or LIMITS");
  auto refused = f.regs.write(DRN_FSYNC_SOFT_SHIFT, 24);
  f.check.expect(refused.done && refused.error, "SOFT_SHIFT 24 not refused");
  f.check.expect(f.reg(DRN_FSYNC_SOFT_SHIFT) == 10, "refused SOFT_SHIFT write changed the shift");
  auto readonly = f.regs.write(DRN_FSYNC_CHAN_STATE(80), 1);
  f.check.expect(readonly.done && readonly.error, "CHAN_STATE[80] access not refused");
  auto id = f.regs.write(DRN_ID, 0);
  f.check.expect(id.done && id.error, "write to ID not refused");
  auto unmapped = f.regs.read(UNMAPPED_OFFSET);
  f.check.expect(unmapped.done && unmapped.error, "unmapped offset 0x0FC answered without error");
  f.check.expect(f.reg(DRN_VERSION) == DRN_VERSION_VALUE, "VERSION");
  f.finish(results, "registers");
}

void reset_mid_traffic(Fsync &f, drn::Results &results) {
  std::mt19937 rng(28);
  f.begin(4, 3, 3);
  pass_every_frame(f);
  std::vector<Stream> streams{make_stream(f, rng, 2, 1, 17, 3, 4, -1)};
  f.start_channel(2, 1, f.bench.cycle + 2);
  f.schedule(streams, f.bench.cycle + 40);
  uint64_t deadline = f.bench.cycle + 300000;
  while (f.jobs_seen.empty() && f.bench.cycle < deadline) f.bench.step(32);
  f.check.expect(!f.jobs_seen.empty(), "no job before the reset");
  f.bench.step(50);
  f.bench.assert_reset();
  f.bench.step(3);
  auto &top = f.bench.top;
  top.eval();
  f.check.expect(!top.job_valid && !top.cw_rsp_valid && !top.slip_valid, "outputs active in reset");
  top.rst_n = 1;

  // register access in the first cycle after reset
  auto first = f.regs.read(DRN_ID);
  f.check.expect(first.done && !first.error && first.data == DRN_ID_VALUE(DRN_REGION_FSYNC), format("first-cycle ID read %08x", first.data));
  f.check.expect(f.reg(DRN_FSYNC_SYNC_COUNT) == 0, "SYNC_COUNT survived reset");
  f.model = drn::FsyncModel(CHANNELS);
  f.model.soft_shift = 4;
  f.model.miss_limit = 3;
  f.model.fail_limit = 3;
  f.regs.write(DRN_FSYNC_SOFT_SHIFT, 4);
  f.jobs_seen.clear();
  f.sync_events = 0;
  f.slip_events = 0;

  // symbols of a channel not started since reset are stale
  std::vector<Stream> orphan{make_stream(f, rng, 2, 1, 0, 0, 4, -1)};
  orphan[0].prompts.assign(3, -500);
  f.schedule(orphan, f.bench.cycle + 10);
  std::vector<Stream> again{make_stream(f, rng, 2, 2, 99, 3, 4, -1)};
  f.start_channel(2, 2, f.bench.cycle + 200);
  f.schedule(again, f.bench.cycle + 300);
  f.run_out();
  f.compare_counters();
  f.check.expect(f.jobs_seen.size() >= 2, "no jobs after reset");
  f.finish(results, "reset_mid_traffic");
}

// one stale symbol, then a read or a clear of STALE_COUNT at each offset from its sym_valid cycle
void counter_clear_offsets(Fsync &f, drn::Results &results) {
  constexpr int OFFSETS = 20;
  f.begin(4, 3, 3);
  std::vector<uint32_t> seen(OFFSETS);
  std::vector<uint32_t> after_clear(OFFSETS);
  for (int clear = 0; clear < 2; clear++) {
    for (int offset = 0; offset < OFFSETS; offset++) {
      f.bench.reset(6);
      f.bench.step(2);
      uint64_t symbol_cycle = f.bench.cycle + 4;
      f.events.insert({symbol_cycle, {symbol_cycle, Fsync::SYMBOL, 33, 1, 2000, 5000}});
      f.bench.step(symbol_cycle + offset - f.bench.cycle);
      auto access = clear ? f.regs.write(DRN_FSYNC_STALE_COUNT, 0) : f.regs.read(DRN_FSYNC_STALE_COUNT);
      f.check.expect(access.done && !access.error, format("access at offset %d refused", offset));
      f.bench.step(40);
      if (clear) {
        after_clear[offset] = f.reg(DRN_FSYNC_STALE_COUNT);
      } else {
        seen[offset] = access.data;
        uint32_t settled = f.reg(DRN_FSYNC_STALE_COUNT);
        f.check.expect(settled == 1, format("STALE_COUNT %u after the read at offset %d", settled, offset));
      }
    }
  }

  // the increment lands in the last cycle whose read still shows 0, and only a clear in that cycle loses it
  int visible = 0;
  while (visible < OFFSETS && seen[visible] == 0) visible++;
  bool in_window = visible > 0 && visible < OFFSETS;
  f.check.expect(in_window, format("STALE_COUNT visible from offset %d, outside 1 to %d", visible, OFFSETS - 1));
  std::string lost;
  for (int offset = 0; offset < OFFSETS && in_window; offset++) {
    uint32_t expect_seen = offset < visible ? 0 : 1;
    uint32_t expect_after = offset < visible - 1 ? 1 : 0;
    f.check.expect(seen[offset] == expect_seen, format("read at offset %d gave %u, %u expected", offset,
                                                       seen[offset], expect_seen));
    f.check.expect(after_clear[offset] == expect_after, format("clear at offset %d left %u, %u expected", offset,
                                                               after_clear[offset], expect_after));
    if (seen[offset] == 0 && after_clear[offset] == 0) lost += format(" %d", offset);
  }
  std::printf("counter_clear_offsets: count visible from offset %d, increment lost at offsets%s\n", visible,
              lost.empty() ? " (none)" : lost.c_str());
  f.finish(results, "counter_clear_offsets");
}

// SOFT_SHIFT and LIMITS written between symbols while two channels run. Each limit is lowered to 1 while its
// channel's count already stands at 1, and the channel stays synced until its next miss or failure: channel 50
// passes its frames and misses the syncs of frames 2 and 3, channel 51 fails every frame
void settings_while_running(Fsync &f, drn::Results &results) {
  std::mt19937 rng(30);
  constexpr int PASSING = 50;
  constexpr int FAILING = 51;
  f.begin(4, 3, 3);
  f.on_read_done = [&f](const drn::FsyncJob &job) {
    f.result_at(job.channel, job.gen, job.channel == PASSING, f.bench.cycle + 3);
  };
  auto miss_two = [](std::vector<uint8_t> &bits, int frame) {
    if (frame == 2 || frame == 3) bits[3] ^= 1;
  };
  std::vector<Stream> streams{make_stream(f, rng, PASSING, 1, 100, 6, 4, -1, miss_two),
                              make_stream(f, rng, FAILING, 1, 300, 4, 4, -1)};
  f.start_channel(PASSING, 1, f.bench.cycle + 2);
  f.start_channel(FAILING, 1, f.bench.cycle + 3);
  uint64_t first = f.bench.cycle + 40;
  f.schedule(streams, first);

  // each write is requested 8 cycles after a symbol of channel 50 and answered 7 cycles before one of channel 51
  auto reach = [&f, first](int symbol) { f.bench.step(first + uint64_t(symbol) * SLOT * SLOTS + 8 - f.bench.cycle); };
  auto write_at = [&f, &reach](int symbol, uint16_t offset, uint32_t value) {
    reach(symbol);
    if (offset == DRN_FSYNC_SOFT_SHIFT) f.model.soft_shift = int(value);
    if (offset == DRN_FSYNC_LIMITS) {
      f.model.miss_limit = int(value & 15);
      f.model.fail_limit = int((value >> 8) & 15);
    }
    auto result = f.regs.write(offset, value);
    f.check.expect(result.done && !result.error, format("write of %03x at symbol %d refused", offset, symbol));
    f.compare_channel(PASSING);
    f.compare_channel(FAILING);
  };
  write_at(1600, DRN_FSYNC_SOFT_SHIFT, 3);
  reach(1800);
  f.check.expect(f.model.channel(FAILING).synced && f.model.channel(FAILING).failed == 1,
                 "model: channel 51 not synced with one failure before the FAIL_LIMIT write");
  write_at(1800, DRN_FSYNC_LIMITS, DRN_FSYNC_LIMITS_WORD(3u, 1u));
  reach(2600);
  f.check.expect(f.model.channel(PASSING).synced && f.model.channel(PASSING).missed == 1,
                 "model: channel 50 not synced with one miss before the MISS_LIMIT write");
  write_at(2600, DRN_FSYNC_LIMITS, DRN_FSYNC_LIMITS_WORD(1u, 1u));
  write_at(4600, DRN_FSYNC_SOFT_SHIFT, 5);
  f.run_out();
  f.compare_counters();
  f.check.expect(f.model.counters.miss_loss == 1 && f.model.counters.fail_loss == 1,
                 format("model: %u miss losses and %u fail losses, 1 and 1 expected", f.model.counters.miss_loss,
                        f.model.counters.fail_loss));
  f.check.expect(f.model.channel(PASSING).synced, "model: channel 50 did not sync again");
  f.finish(results, "settings_while_running");
}

// A CHAN_STATE read near the symbol that opens the channel's first candidate returns the state from before or after
// that symbol, never a mix. A read requested in or before the symbol's cycle goes ahead of it, and one requested 5
// cycles after it, when a pulse of the symbol would already be out, waits for it. With the symbol before it one cycle
// earlier the read also waits for that one, and the opening symbol is held back behind it.
void chan_state_read_wait(Fsync &f, drn::Results &results) {
  constexpr int CHANNEL = 23;
  constexpr int LEAD = 20;
  constexpr int OPENING = LEAD + 15;
  constexpr int SHIFT = 10;
  std::mt19937 rng(31);
  f.begin(SHIFT, 3, 3);
  Stream stream = make_stream(f, rng, CHANNEL, 1, LEAD, 1, SHIFT, -1);
  for (int close = 0; close < 2; close++) {
    std::string answers;
    int crossing = 99;
    bool included = false;
    for (int k = -2; k <= 10; k++) {
      f.bench.reset(6);
      f.bench.step(2);
      f.model = drn::FsyncModel(CHANNELS);
      f.model.soft_shift = SHIFT;
      f.model.miss_limit = 3;
      f.model.fail_limit = 3;
      f.start_channel(CHANNEL, 1, f.bench.cycle + 2);
      uint64_t cycle = f.bench.cycle + 10;
      uint64_t opening = 0;
      for (int n = 0; n <= OPENING; n++) {
        cycle += n == OPENING && close ? 1 : SLOT * SLOTS;
        if (n == OPENING) opening = cycle;
        f.events.insert({cycle, {cycle, Fsync::SYMBOL, CHANNEL, 1, stream.prompts[size_t(n)], 1000 + uint64_t(n)}});
      }
      uint64_t request = uint64_t(int64_t(opening) + k);
      f.bench.step(std::min(request, opening) - f.bench.cycle);
      uint32_t before = f.model_state(CHANNEL);
      f.bench.step(request - f.bench.cycle);
      auto read = f.regs.read(DRN_FSYNC_CHAN_STATE(CHANNEL));
      f.run_out(40);
      uint32_t after = f.model_state(CHANNEL);
      std::string at =
          format("%s, read %+d cycles from the opening symbol: ", close ? "close symbols" : "symbols apart", k);
      f.check.expect(DRN_FSYNC_CHAN_CANDIDATES(after) == DRN_FSYNC_CHAN_CANDIDATES(before) + 1,
                     at + "model opened no candidate");
      f.check.expect(read.done && !read.error && read.cycles <= 7,
                     at + format("answered after %d cycles, at most 7 expected", read.cycles));
      f.check.expect(read.data == before || read.data == after,
                     at + format("%08x, model %08x before and %08x after the symbol", read.data, before, after));
      bool now = read.data == after;
      f.check.expect(!included || now, at + "state from before the symbol after a read that included it");
      if (k <= 0) f.check.expect(!now, at + "includes a symbol that came no earlier than the read");
      if (k >= (close ? 10 : 5)) f.check.expect(now, at + "does not include the symbol");
      if (now && !included) crossing = k;
      included = now;
      answers += format(" %d", read.cycles);
    }
    std::printf("chan_state_read_wait: %s, symbol included from offset %d, answer cycles from offset -2:%s\n",
                close ? "close symbols" : "symbols apart", crossing, answers.c_str());
  }
  f.finish(results, "chan_state_read_wait");
}

// the unit answers one cycle after the request, and a CHAN_STATE read within 7 cycles
void answer_times(Fsync &f, drn::Results &results) {
  f.begin(4, 3, 3);
  struct Access {
    const char *what;
    bool write;
    uint16_t offset;
    uint32_t data;
    bool error;
  };
  const Access accesses[] = {{"ID read", false, DRN_ID, 0, false},
                             {"ID write", true, DRN_ID, 0, true},
                             {"SOFT_SHIFT write", true, DRN_FSYNC_SOFT_SHIFT, 4, false},
                             {"SOFT_SHIFT write of 24", true, DRN_FSYNC_SOFT_SHIFT, 24, true},
                             {"LIMITS read", false, DRN_FSYNC_LIMITS, 0, false},
                             {"SYNC_COUNT write", true, DRN_FSYNC_SYNC_COUNT, 0, false},
                             {"STALE_COUNT read", false, DRN_FSYNC_STALE_COUNT, 0, false},
                             {"CHAN_STATE[0] write", true, DRN_FSYNC_CHAN_STATE(0), 0, true},
                             {"unmapped read", false, UNMAPPED_OFFSET, 0, true}};
  for (const Access &access : accesses) {
    auto result = access.write ? f.regs.write(access.offset, access.data) : f.regs.read(access.offset);
    f.check.expect(result.done && result.error == access.error && result.cycles == 1,
                   format("%s answered after %d cycles with error %d, 1 cycle and error %d expected", access.what,
                          result.cycles, result.error, access.error));
  }
  for (int channel : {0, 79}) {
    auto result = f.regs.read(DRN_FSYNC_CHAN_STATE(channel));
    f.check.expect(result.done && !result.error && result.cycles <= 7,
                   format("CHAN_STATE[%d] read answered after %d cycles, at most 7 expected", channel, result.cycles));
  }
  f.finish(results, "answer_times");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Fsync fsync;
  fsync.bench.arm_watchdog(50'000'000);
  try {
    sync_basic(fsync, results);
    sync_in_data(fsync, results);
    slip_inverted_sync(fsync, results);
    missed_syncs(fsync, results);
    retask_with_queued_job(fsync, results);
    decoder_stalled(fsync, results);
    decode_failures(fsync, results);
    read_edges(fsync, results, false);
    read_edges(fsync, results, true);
    registers(fsync, results);
    reset_mid_traffic(fsync, results);
    counter_clear_offsets(fsync, results);
    settings_while_running(fsync, results);
    chan_state_read_wait(fsync, results);
    answer_times(fsync, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  fsync.bench.top.final();
  std::printf("%d passed, %d failed\n", results.passed, results.failed);
  return 0;
}
