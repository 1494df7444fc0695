#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vdrn_ldpc.h"
#include "drn_bench.h"
#include "drn_crc.h"
#include "drn_frame.h"
#include "drn_gf64.h"
#include "drn_ldpc_code.h"
#include "drn_ldpc_model.h"
#include "drn_pack.h"
#include "drn_regbus.h"
#include "drn_regs.h"
#include "verilated.h"

namespace {

using Top = Vdrn_ldpc;
using drn::Bits;
using drn::format;
using Soft = std::vector<std::array<int, 6>>;

constexpr int CHANNELS = 80;
constexpr int ITERATION_CYCLES = 1375;
constexpr int FIXED_LATENCY = 166;
constexpr int LATENCY_LIMIT = 60000;
constexpr double SOFT_SCALE = 10.0;
constexpr int FLOAT_FRAMES = 40;
constexpr double FLOAT_EBN0_DB = 2.5;

struct Job {
  int channel = 0;
  int gen = 0;
  uint16_t seq = 0;
  int position = 0;
  int polarity = 0;
  uint16_t status = 0;
  uint64_t rx_count = 0;
};

// what the decoder must output for one job
struct Expected {
  Job job;
  drn::EmsDecoder::Result result;
  uint64_t first_request = 0;
  bool requested = false;
};

class Ldpc : public drn::Agent {
 public:
  Ldpc() : regs(bench), code(drn::LdpcCode::load("dv/tests/cases/ldpc_h.txt")), model(code) {
    bench.add(*this);
    codewords = drn::load_codewords("dv/tests/cases/ldpc_codewords.txt");
    gens.fill(0);
    idle();
  }

  void idle() {
    auto &top = bench.top;
    top.job_valid = 0;
    top.cw_rsp_valid = 0;
    top.frame_ready = 1;
    put_gens();
  }

  void put_gens() {
    Bits value(CHANNELS * 8);
    for (int c = 0; c < CHANNELS; c++) value.put(8 * c, 8, uint64_t(gens[c]));
    drn::to_port(bench.top.chan_gen, value);
  }

  void drive() override {
    auto &top = bench.top;
    put_gens();
    top.frame_ready = frame_ready_percent >= 100 || int(rng() % 100) < frame_ready_percent;

    top.job_valid = 0;
    offering_ = !offers.empty() && offers.front().first <= bench.cycle;
    if (offering_) {
      const Job &job = offers.front().second;
      const auto &layout = drn::job_layout();
      Bits record = layout.make();
      layout.put(record, "channel", job.channel);
      layout.put(record, "gen", job.gen);
      layout.put(record, "seq", job.seq);
      layout.put(record, "position", job.position);
      layout.put(record, "polarity", job.polarity);
      layout.put(record, "status", job.status);
      layout.put(record, "rx_count", job.rx_count);
      drn::to_port(top.job, record);
      top.job_valid = 1;
    }

    // codeword responses in request order
    top.cw_rsp_valid = 0;
    if (!responses_.empty() && responses_.front().first <= bench.cycle) {
      drn::to_port(top.cw_rsp, responses_.front().second);
      top.cw_rsp_valid = 1;
      responses_.pop_front();
    }
  }

  void sample() override {
    auto &top = bench.top;
    if (!top.rst_n) {
      if (top.cw_rd_valid || top.frame_valid) check.fail("request or frame during reset");
      return;
    }
    if (offering_) {
      check.expect(top.job_ready, "job_ready low");
      offer_log.push_back({bench.cycle, offers.front().second});
      offers.pop_front();
      jobs_offered++;
    }
    drops += top.evt_drop;

    if (top.cw_rd_valid) {
      const auto &layout = drn::cw_rd_req_layout();
      Bits request = drn::from_port(top.cw_rd, layout.width());
      int channel = int(layout.get(request, "channel"));
      uint16_t seq = uint16_t(layout.get(request, "seq"));
      int position = int(layout.get(request, "position"));
      int symbol = int(layout.get(request, "symbol"));
      bool last = layout.get(request, "last");
      auto key = std::make_pair(channel, seq);
      auto found = stored.find(key);
      Bits response = drn::cw_rd_rsp_layout().make();
      bool intact = found != stored.end() && symbol < 162;
      if (found == stored.end()) check.fail(format("read of an unknown codeword ch %d seq %u", channel, seq));
      if (intact) {
        const auto &soft = found->second.soft;
        for (int b = 0; b < 6; b++) response.put(1 + 6 * b, 6, uint64_t(soft[symbol][b]) & 63);
        intact = !found->second.broken.count(symbol);
        check.expect(position == found->second.position, "request carries the wrong position");
      }
      response.put(0, 1, intact);

      // requests of one job come in 162 consecutive cycles
      if (symbol == 0) {
        read_starts.push_back(bench.cycle);
        read_symbol_ = 0;
        read_key_ = key;
        for (auto &expect : pending)
          if (!expect.requested && expect.job.channel == channel && expect.job.seq == seq) {
            expect.requested = true;
            expect.first_request = bench.cycle;
            break;
          }
      } else {
        check.expect(key == read_key_ && symbol == read_symbol_ + 1 && bench.cycle == last_request_ + 1,
                     format("request of symbol %d out of sequence", symbol));
        read_symbol_ = symbol;
      }
      check.expect(last == (symbol == 161), "last flag on the wrong symbol");
      last_request_ = bench.cycle;
      int latency = latency_min + (latency_max > latency_min ? int(rng() % (latency_max - latency_min + 1)) : 0);
      uint64_t due = std::max<uint64_t>(bench.cycle + latency, responses_.empty() ? 0 : responses_.back().first + 1);
      responses_.push_back({due, response});
    }

    // frames in model order
    if (top.frame_valid) {
      Bits frame = drn::from_port(top.frame, drn::frame_layout().width());
      if (!frame_waiting_) {
        frame_waiting_ = true;
        frame_first_cycle_ = bench.cycle;
        held_frame_ = frame;
      } else {
        bool same = true;
        for (int b = 0; b < drn::frame_layout().width(); b++) same = same && frame.bit(b) == held_frame_.bit(b);
        check.expect(same, "frame changed while frame_ready was low");
      }
      if (top.frame_ready) {
        frame_waiting_ = false;
        compare_frame(frame);
      }
    }
  }

  void compare_frame(const Bits &frame) {
    const auto &layout = drn::frame_layout();
    frames_seen++;
    if (pending.empty()) {
      check.fail("frame the model does not expect");
      return;
    }
    Expected expect = pending.front();
    pending.pop_front();
    const Job &job = expect.job;
    int channel = int(layout.get(frame, "channel"));
    int iterations = int(layout.get(frame, "iterations"));
    bool converged = layout.get(frame, "converged");
    check.expect(channel == job.channel && int(layout.get(frame, "gen")) == job.gen &&
                     layout.get(frame, "seq") == job.seq && int(layout.get(frame, "polarity")) == job.polarity &&
                     layout.get(frame, "status") == job.status && layout.get(frame, "rx_count") == job.rx_count,
                 format("frame header of ch %d seq %u differs from its job", job.channel, job.seq));
    check.expect(iterations == expect.result.iterations && converged == expect.result.converged,
                 format("ch %d seq %u: %d iterations converged %d, model %d converged %d", job.channel, job.seq,
                        iterations, converged, expect.result.iterations, expect.result.converged));
    int lsb = layout.lsb("bits");
    int wrong = 0;
    for (int i = 0; i < drn::MESSAGE_BITS; i++) wrong += frame.bit(lsb + 485 - i) != expect.result.bits[i];
    check.expect(wrong == 0, format("ch %d seq %u: %d decoded bits differ from the model", job.channel, job.seq, wrong));
    if (expect.requested) {
      uint64_t cycles = frame_first_cycle_ - expect.first_request;
      last_latency = cycles;
      if (check_latency) {
        uint64_t formula = FIXED_LATENCY + latency_min + uint64_t(ITERATION_CYCLES) * iterations;
        check.expect(cycles == formula, format("latency %llu cycles for %d iterations, the chapter gives %llu",
                                               (unsigned long long)cycles, iterations, (unsigned long long)formula));
      }
      max_latency = std::max(max_latency, cycles);
    }
    if (converged) converged_seen++;
  }

  void reset() override {
    offers.clear();
    responses_.clear();
    pending.clear();
    frame_waiting_ = false;
  }

  // a stored codeword and the job for it, and the model's expected frame
  void submit(const Job &job, const Soft &soft, uint64_t delay, bool expect_frame = true,
              std::set<int> broken = {}) {
    stored[{job.channel, job.seq}] = {soft, job.position, broken};
    offers.push_back({bench.cycle + delay, job});
    if (expect_frame) {
      Expected expect;
      expect.job = job;
      model.offset = offset;
      model.limit = limit;
      expect.result = model.decode(soft, job.polarity);
      pending.push_back(expect);
    }
  }

  Soft noisy(const drn::Symbols &codeword, double ebn0, double scale, int polarity) {
    std::vector<double> received;
    drn::awgn_llrs(drn::symbols_to_bits(codeword), ebn0, 0.5, noise_rng, &received);
    Soft soft = drn::soft_from_received(received, scale);
    if (polarity)
      for (auto &symbol : soft)
        for (auto &value : symbol) value = -value;
    return soft;
  }

  Soft random_soft() {
    Soft soft(162);
    for (auto &symbol : soft)
      for (auto &value : symbol) value = int(noise_rng() % 64) - 32;
    return soft;
  }

  Job make_job(int channel, uint16_t seq) {
    Job job;
    job.channel = channel;
    job.gen = gens[channel];
    job.seq = seq;
    job.position = int(rng() % 1000);
    job.polarity = 0;
    job.status = uint16_t(rng() & 0xfff);
    job.rx_count = (uint64_t(rng()) << 24) ^ rng();
    return job;
  }

  bool load_table() {
    bool ok = true;
    for (int e = 0; e < 324; e++) {
      const auto &entry = code.rows[e / 4][e % 4];
      auto result = regs.write(DRN_LDPC_TABLE(e), DRN_LDPC_TABLE_ENTRY(entry.column, entry.coeff));
      ok = ok && result.done && !result.error;
    }
    return ok;
  }

  // the check takes 327 cycles, its result counts once CHECKING has cleared
  bool enable() {
    regs.write(DRN_LDPC_CTRL, DRN_LDPC_CTRL_ENABLE);
    for (int n = 0; n < 100; n++) {
      bench.step(8);
      uint32_t status = reg(DRN_LDPC_STATUS);
      if (status & DRN_LDPC_STATUS_CHECKING) continue;
      if (status & DRN_LDPC_STATUS_TABLE_READY) return true;
      if (status & DRN_LDPC_STATUS_TABLE_ERROR) return false;
    }
    return false;
  }

  void begin(bool load = true) {
    idle();
    bench.reset(6);
    bench.step(2);
    check = drn::Checker();
    stored.clear();
    frames_seen = 0;
    converged_seen = 0;
    jobs_offered = 0;
    drops = 0;
    max_latency = 0;
    offer_log.clear();
    read_starts.clear();
    frame_ready_percent = 100;
    latency_min = 4;
    latency_max = 4;
    check_latency = true;
    offset = 3;
    limit = 32;
    bench.new_errors();
    if (load) {
      check.expect(load_table(), "table write refused");
      check.expect(enable(), "table check did not pass");
    }
  }

  void configure(int new_limit, int new_offset) {
    limit = new_limit;
    offset = new_offset;
    auto result = regs.write(DRN_LDPC_CONFIG, DRN_LDPC_CONFIG_WORD(uint32_t(new_limit), uint32_t(new_offset)));
    check.expect(result.done && !result.error, "CONFIG write refused");
  }

  void run_out(uint64_t limit_cycles = 3'000'000) {
    uint64_t end = bench.cycle + limit_cycles;
    while ((!offers.empty() || !pending.empty() || !responses_.empty()) && bench.cycle < end) bench.step(64);
    bench.step(64);
    check.expect(pending.empty(), format("%zu expected frames never came", pending.size()));
  }

  uint32_t reg(uint16_t offset_value) {
    auto result = regs.read(offset_value);
    if (!result.done || result.error) check.fail(format("register %03x not readable", offset_value));
    return result.data;
  }

  // every job ends in exactly one counter
  void compare_counters(uint32_t decoded, uint32_t full, uint32_t stale, uint32_t invalid, uint32_t flush) {
    uint32_t jobs = reg(DRN_LDPC_JOBS);
    uint32_t seen[5] = {reg(DRN_LDPC_DECODED), reg(DRN_LDPC_DROP_FULL), reg(DRN_LDPC_DROP_STALE), reg(DRN_LDPC_DROP_INVALID), reg(DRN_LDPC_DROP_FLUSH)};
    uint32_t expect[5] = {decoded, full, stale, invalid, flush};
    const char *names[5] = {"DECODED", "DROP_FULL", "DROP_STALE", "DROP_INVALID", "DROP_FLUSH"};
    uint32_t sum = 0;
    for (int k = 0; k < 5; k++) {
      sum += seen[k];
      check.expect(seen[k] == expect[k], format("%s %u, expected %u", names[k], seen[k], expect[k]));
    }
    check.expect(jobs == uint32_t(jobs_offered) && jobs == sum,
                 format("JOBS %u, offered %d, sum of outcomes %u", jobs, jobs_offered, sum));
    check.expect(reg(DRN_LDPC_CONVERGED) == uint32_t(converged_seen), "CONVERGED differs from the frames seen");
  }

  void finish(drn::Results &results, const std::string &name) {
    check.expect(bench.new_errors() == 0, "assertion failed in the design");
    results.check(name, check.ok(), check.why());
  }

  struct Stored {
    Soft soft;
    int position;
    std::set<int> broken;
  };

  drn::Bench<Top> bench;
  drn::RegBus<Top> regs;
  drn::LdpcCode code;
  drn::EmsDecoder model;
  drn::Checker check;
  std::vector<drn::CaseCodeword> codewords;
  std::array<int, CHANNELS> gens;
  std::deque<std::pair<uint64_t, Job>> offers;
  std::deque<Expected> pending;
  std::map<std::pair<int, uint16_t>, Stored> stored;
  std::mt19937 rng{41};
  std::mt19937 noise_rng{42};
  int frame_ready_percent = 100;
  int latency_min = 4;
  int latency_max = 4;
  bool check_latency = true;
  int offset = 3;
  int limit = 32;
  int frames_seen = 0;
  int converged_seen = 0;
  int jobs_offered = 0;
  int drops = 0;
  uint64_t max_latency = 0;
  uint64_t last_latency = 0;
  // cycles in which jobs were offered and in which codeword reads began
  std::vector<std::pair<uint64_t, Job>> offer_log;
  std::vector<uint64_t> read_starts;

 private:
  bool offering_ = false;
  std::deque<std::pair<uint64_t, Bits>> responses_;
  int read_symbol_ = 0;
  std::pair<int, uint16_t> read_key_;
  uint64_t last_request_ = 0;
  bool frame_waiting_ = false;
  uint64_t frame_first_cycle_ = 0;
  Bits held_frame_;
};

// independent checks of the model's inputs: galois codewords, CRC and the encoder
void model_tables(Ldpc &l, drn::Results &results) {
  drn::Checker check;
  std::vector<uint8_t> ascii;
  for (char c : std::string("123456789"))
    for (int b = 7; b >= 0; b--) ascii.push_back((c >> b) & 1);
  check.expect(drn::crc24q(ascii, ascii.size()) == 0xCDE703, "CRC-24Q of \"123456789\" is not 0xCDE703");
  for (int a = 1; a < 64; a++) check.expect(drn::Gf64::mul(uint8_t(a), drn::Gf64::inv(uint8_t(a))) == 1, "GF(64) inverse");
  check.expect(drn::Gf64::exp(63) == 1 && drn::Gf64::mul(32, 2) == 3, "GF(64) is not over x^6 + x + 1");
  int frames = 0;
  for (const auto &codeword : l.codewords) {
    drn::Symbols message(codeword.symbols.begin(), codeword.symbols.begin() + drn::LDPC_K);
    check.expect(l.code.syndrome_zero(codeword.symbols), "galois codeword fails the parity checks");
    check.expect(l.code.encode(message) == codeword.symbols, "model encoder differs from galois");
    check.expect(drn::crc_ok(drn::symbols_to_bits(message)) == codeword.crc_ok, "CRC flag of a codeword differs");
    frames += codeword.crc_ok;
  }
  check.expect(l.codewords.size() == 48 && frames == 24, "codeword table incomplete");
  results.check("model_tables", check.ok(), check.why());
}

void table_load(Ldpc &l, drn::Results &results) {
  l.begin(false);
  auto &check = l.check;
  check.expect(l.reg(DRN_ID) == DRN_ID_VALUE(DRN_REGION_LDPC) && l.reg(DRN_VERSION) == DRN_VERSION_VALUE, "ID or VERSION");
  check.expect(l.reg(DRN_LDPC_CONFIG) == DRN_LDPC_CONFIG_WORD(32u, 3u), format("CONFIG reset value %08x", l.reg(DRN_LDPC_CONFIG)));

  // a check after reset fails until every entry has been written
  for (int e = 0; e < 300; e++) {
    const auto &entry = l.code.rows[e / 4][e % 4];
    l.regs.write(DRN_LDPC_TABLE(e), DRN_LDPC_TABLE_ENTRY(entry.column, entry.coeff));
  }
  check.expect(!l.enable() && (l.reg(DRN_LDPC_STATUS) & DRN_LDPC_STATUS_TABLE_ERROR), "partly written table accepted");
  l.regs.write(DRN_LDPC_CTRL, 0);
  check.expect(l.load_table(), "table write refused while disabled");
  check.expect(l.enable(), "complete table rejected");

  // no table access while enabled
  auto write = l.regs.write(DRN_LDPC_TABLE(7), DRN_LDPC_TABLE_ENTRY(5, 9));
  auto read = l.regs.read(DRN_LDPC_TABLE(7));
  check.expect(write.done && write.error, "table write accepted while enabled");
  check.expect(read.done && read.error, "table read accepted while enabled");
  l.regs.write(DRN_LDPC_CTRL, 0);
  check.expect(!(l.reg(DRN_LDPC_STATUS) & DRN_LDPC_STATUS_TABLE_READY), "TABLE_READY still set after disable");
  const auto &entry = l.code.rows[1][3];
  check.expect(l.reg(DRN_LDPC_TABLE(7)) == DRN_LDPC_TABLE_ENTRY(entry.column, entry.coeff),
               "refused write changed the entry");
  auto column = l.regs.write(DRN_LDPC_TABLE(7), DRN_LDPC_TABLE_ENTRY(162, 9));
  auto coeff = l.regs.write(DRN_LDPC_TABLE(7), DRN_LDPC_TABLE_ENTRY(5, 0));
  check.expect(column.error && coeff.error, "column 162 or coefficient 0 accepted");

  // a column used three times is rejected
  const auto &other = l.code.rows[2][0];
  l.regs.write(DRN_LDPC_TABLE(7), DRN_LDPC_TABLE_ENTRY(other.column, entry.coeff));
  check.expect(!l.enable() && (l.reg(DRN_LDPC_STATUS) & DRN_LDPC_STATUS_TABLE_ERROR), "table with a column of weight 3 accepted");
  l.regs.write(DRN_LDPC_CTRL, 0);
  l.regs.write(DRN_LDPC_TABLE(7), DRN_LDPC_TABLE_ENTRY(entry.column, entry.coeff));
  check.expect(l.enable(), "repaired table rejected");
  auto limit = l.regs.write(DRN_LDPC_CONFIG, DRN_LDPC_CONFIG_WORD(33u, 0u));
  check.expect(limit.error && l.reg(DRN_LDPC_CONFIG) == DRN_LDPC_CONFIG_WORD(32u, 3u), "ITER_LIMIT 33 accepted");
  l.finish(results, "table_load");
}

// STATUS while a check runs: an unwritten entry sets TABLE_ERROR during CHECKING, a good check clears it at its
// start, and from the fall of CHECKING exactly one of TABLE_READY and TABLE_ERROR is set
void table_check_status(Ldpc &l, drn::Results &results) {
  l.begin(false);
  auto &check = l.check;
  const uint32_t checking = DRN_LDPC_STATUS_CHECKING;
  const uint32_t ready = DRN_LDPC_STATUS_TABLE_READY;
  const uint32_t error = DRN_LDPC_STATUS_TABLE_ERROR;

  // STATUS read back to back from the enable until CHECKING has been 0 for a while
  struct Sample {
    uint64_t cycle;
    uint32_t status;
  };
  auto watch = [&l] {
    std::vector<Sample> samples;
    l.regs.write(DRN_LDPC_CTRL, DRN_LDPC_CTRL_ENABLE);
    uint64_t low_since = 0;
    for (int n = 0; n < 2000; n++) {
      uint32_t status = l.reg(DRN_LDPC_STATUS);
      samples.push_back({l.bench.cycle, status});
      if (status & DRN_LDPC_STATUS_CHECKING) {
        low_since = 0;
      } else if (samples.size() > 4 && !low_since) {
        low_since = l.bench.cycle;
      }
      if (low_since && l.bench.cycle >= low_since + 10) break;
    }
    return samples;
  };
  // cycles from the first to the last sample with CHECKING, and the first sample without it after them
  auto summary = [&](const std::vector<Sample> &samples, uint64_t &span, uint32_t &after, bool &error_during) {
    uint64_t first = 0;
    uint64_t last = 0;
    error_during = false;
    for (const auto &sample : samples) {
      if (!(sample.status & checking)) continue;
      if (!first) first = sample.cycle;
      last = sample.cycle;
      error_during = error_during || (sample.status & error);
    }
    span = first ? last - first : 0;
    uint64_t fall = 0;
    for (const auto &sample : samples)
      if (sample.cycle > last && !(sample.status & checking)) {
        fall = sample.cycle;
        break;
      }
    after = 0;
    for (const auto &sample : samples)
      if (fall && sample.cycle == fall) {
        after = sample.status;
        break;
      }
  };

  // every entry but entry 5 written: the error shows while the check still runs
  for (int e = 0; e < 324; e++) {
    if (e == 5) continue;
    const auto &entry = l.code.rows[e / 4][e % 4];
    l.regs.write(DRN_LDPC_TABLE(e), DRN_LDPC_TABLE_ENTRY(entry.column, entry.coeff));
  }
  uint64_t span = 0;
  uint32_t after = 0;
  bool error_during = false;
  summary(watch(), span, after, error_during);
  std::printf("  failing check: CHECKING seen over %llu cycles, status %x when it fell\n",
              (unsigned long long)span, after);
  check.expect(error_during, "TABLE_ERROR never read 1 while CHECKING was 1");
  check.expect(span >= 300 && span < 327, format("CHECKING seen over %llu cycles, 327 expected",
                                                 (unsigned long long)span));
  check.expect((after & error) && !(after & ready) && !(after & checking),
               format("status %x after the failing check", after));

  // the repaired table: the start clears TABLE_ERROR, and the check ends ready
  l.regs.write(DRN_LDPC_CTRL, 0);
  const auto &entry = l.code.rows[1][1];
  l.regs.write(DRN_LDPC_TABLE(5), DRN_LDPC_TABLE_ENTRY(entry.column, entry.coeff));
  summary(watch(), span, after, error_during);
  std::printf("  passing check: CHECKING seen over %llu cycles, status %x when it fell\n",
              (unsigned long long)span, after);
  check.expect(!error_during, "TABLE_ERROR read 1 during the check of a complete table");
  check.expect(span >= 300 && span < 327, format("CHECKING seen over %llu cycles, 327 expected",
                                                 (unsigned long long)span));
  check.expect((after & ready) && !(after & error) && !(after & checking),
               format("status %x after the passing check", after));
  l.finish(results, "table_check_status");
}

// galois codewords through AWGN at several Eb/N0, bit-exact against the model
void decode_awgn(Ldpc &l, drn::Results &results) {
  l.begin();
  int frames = 0;
  for (double ebn0 : {1.0, 1.5, 2.0, 3.0}) {
    for (int n = 0; n < 6; n++) {
      const auto &codeword = l.codewords[(frames * 7) % l.codewords.size()];
      int channel = (frames * 13) % CHANNELS;
      Job job = l.make_job(channel, uint16_t(frames));
      job.polarity = n % 3 == 2;
      l.submit(job, l.noisy(codeword.symbols, ebn0, 8.0, job.polarity), 10);
      frames++;
    }
  }
  l.run_out();
  l.compare_counters(uint32_t(frames), 0, 0, 0, 0);
  l.check.expect(l.converged_seen >= 12 && l.converged_seen < frames, format("%d of %d converged", l.converged_seen, frames));
  l.finish(results, "decode_awgn");
}

// other limits and offsets, saturated soft values and a varying response latency
void decode_config(Ldpc &l, drn::Results &results) {
  l.begin();
  l.check_latency = false;
  l.latency_min = 2;
  l.latency_max = 9;
  l.frame_ready_percent = 30;
  int frames = 0;
  for (auto setting : {std::make_pair(5, 4), std::make_pair(32, 1), std::make_pair(12, 9), std::make_pair(1, 15)}) {
    l.run_out();
    l.configure(setting.first, setting.second);
    for (int n = 0; n < 4; n++) {
      const auto &codeword = l.codewords[(frames * 5 + 3) % l.codewords.size()];
      Job job = l.make_job((frames * 11) % CHANNELS, uint16_t(500 + frames));
      Soft soft = l.noisy(codeword.symbols, 1.2 + 0.3 * n, 14.0, 0);
      if (n == 1)
        for (auto &symbol : soft) symbol[l.rng() % 6] = -32;
      l.submit(job, soft, 5);
      frames++;
    }
  }
  l.run_out();
  l.compare_counters(uint32_t(frames), 0, 0, 0, 0);
  l.finish(results, "decode_config");
}

// table writes refused while a failed check still runs, a re-enable after it that checks the completed table, then
// a reset
void table_check_overlap(Ldpc &l, drn::Results &results) {
  l.begin(false);
  for (int e = 0; e < 300; e++) {
    const auto &entry = l.code.rows[e / 4][e % 4];
    l.regs.write(DRN_LDPC_TABLE(e), DRN_LDPC_TABLE_ENTRY(entry.column, entry.coeff));
  }
  l.regs.write(DRN_LDPC_CTRL, DRN_LDPC_CTRL_ENABLE);
  l.bench.step(20);
  l.regs.write(DRN_LDPC_CTRL, 0);
  int refused = 0;
  for (int e = 0; e < 324; e++) {
    const auto &entry = l.code.rows[e / 4][e % 4];
    refused += l.regs.write(DRN_LDPC_TABLE(e), DRN_LDPC_TABLE_ENTRY(entry.column, entry.coeff)).error;
  }
  l.regs.write(DRN_LDPC_CTRL, DRN_LDPC_CTRL_ENABLE);
  l.bench.step(1000);
  l.check.expect(refused > 0, "no table write was refused while the check ran");
  uint32_t status = l.reg(DRN_LDPC_STATUS);
  l.check.expect((status & DRN_LDPC_STATUS_TABLE_READY) &&
                     !(status & (DRN_LDPC_STATUS_TABLE_ERROR | DRN_LDPC_STATUS_CHECKING)),
                 format("status %x after the check of the completed table", status));
  l.bench.reset(6);
  l.bench.step(2);
  l.check.expect(l.load_table(), "table write refused after reset");
  l.check.expect(l.enable(), "table check failed after reset");
  for (int input = 0; input < 3; input++) l.submit(l.make_job(input, uint16_t(input)), l.random_soft(), 1);
  l.run_out();
  l.compare_counters(3, 0, 0, 0, 0);
  l.finish(results, "table_check_overlap");
}

// random input at the limit of 32, then a search for the first limit at which a mismatch shows
void decode_random(Ldpc &l, drn::Results &results) {
  l.begin();
  for (int input = 0; input < 4; input++) {
    Soft soft = l.random_soft();
    l.configure(32, 4);
    l.submit(l.make_job(input, uint16_t(100 * input)), soft, 1);
    l.run_out();
    if (l.check.ok()) continue;
    int good = 0;
    int bad = 32;
    while (bad - good > 1) {
      int limit = (good + bad) / 2;
      drn::Checker saved = l.check;
      l.check = drn::Checker();
      l.configure(limit, 4);
      l.submit(l.make_job(input, uint16_t(100 * input + limit)), soft, 1);
      l.run_out();
      (l.check.ok() ? good : bad) = limit;
      l.check = saved;
    }
    l.check.fail(format("random input %d first differs at a limit of %d iterations", input, bad));
  }
  l.finish(results, "decode_random");
}

// non-converging input at the iteration limit of 32
void latency_worst_case(Ldpc &l, drn::Results &results) {
  l.begin();
  for (int n = 0; n < 3; n++) l.submit(l.make_job(n * 30, uint16_t(n)), l.random_soft(), 5);
  l.run_out();
  l.compare_counters(3, 0, 0, 0, 0);
  uint32_t cycles = l.reg(DRN_LDPC_LAST_CYCLES);
  uint32_t last = l.reg(DRN_LDPC_LAST_RESULT);
  l.check.expect(l.converged_seen == 0, "random input converged");
  l.check.expect(l.max_latency <= LATENCY_LIMIT, format("worst latency %llu cycles", (unsigned long long)l.max_latency));
  l.check.expect(cycles == l.last_latency && DRN_LDPC_LAST_RESULT_ITERATIONS(last) == 32 && !(last & DRN_LDPC_LAST_RESULT_CONVERGED),
                 format("LAST_CYCLES %u LAST_RESULT %03x, seen %llu", cycles, last, (unsigned long long)l.last_latency));
  std::printf("latency at 32 iterations: %llu cycles (limit %d)\n", (unsigned long long)l.max_latency, LATENCY_LIMIT);
  l.finish(results, "latency_worst_case");
}

// decoder disabled: the queue fills and drops, then drains in order
void queue_full(Ldpc &l, drn::Results &results) {
  l.begin();
  l.configure(1, 4);
  l.regs.write(DRN_LDPC_CTRL, 0);
  for (int n = 0; n < CHANNELS + 6; n++) {
    Job job = l.make_job(n % CHANNELS, uint16_t(n));
    l.submit(job, l.random_soft(), 1, n < CHANNELS);
  }
  l.bench.step(CHANNELS + 40);
  uint32_t status = l.reg(DRN_LDPC_STATUS);
  l.check.expect(DRN_LDPC_STATUS_QUEUE_COUNT(status) == CHANNELS, format("QUEUE_COUNT %u", DRN_LDPC_STATUS_QUEUE_COUNT(status)));
  l.check.expect(l.reg(DRN_LDPC_DROP_FULL) == 6 && l.drops == 6, format("DROP_FULL %u, %d evt_drop pulses", l.reg(DRN_LDPC_DROP_FULL), l.drops));
  l.check.expect(l.frames_seen == 0, "a frame came out of a disabled decoder");
  l.check.expect(l.enable(), "table check failed on re-enable");
  l.run_out(CHANNELS * 3000);
  l.compare_counters(CHANNELS, 6, 0, 0, 0);
  l.finish(results, "queue_full");
}

// stale at start, stale at output, out-of-range channel, change while waiting at the output
void stale_jobs(Ldpc &l, drn::Results &results) {
  l.begin();
  l.configure(3, 4);
  l.gens[5] = 7;
  Job stale = l.make_job(5, 1);
  stale.gen = 6;
  l.submit(stale, l.random_soft(), 1, false);
  Job bad = l.make_job(0, 2);
  bad.channel = 90;
  l.stored[{90, 2}] = {l.random_soft(), bad.position, {}};
  l.offers.push_back({l.bench.cycle + 3, bad});
  l.run_out();
  l.compare_counters(0, 0, 2, 0, 0);

  // generation changes while the job decodes
  Job during = l.make_job(9, 3);
  l.submit(during, l.random_soft(), 1, false);
  l.bench.step(1000);
  l.gens[9]++;
  l.bench.step(4 * ITERATION_CYCLES);
  l.gens[9]++;
  l.run_out();
  l.check.expect(l.frames_seen == 0, "frame of a job that went stale during decoding");
  l.compare_counters(0, 0, 3, 0, 0);

  // a frame already in the output register is still delivered
  l.frame_ready_percent = 0;
  Job waiting = l.make_job(12, 4);
  l.submit(waiting, l.random_soft(), 1);
  l.bench.step(300 + 3 * ITERATION_CYCLES);
  l.gens[12]++;
  l.bench.step(50);
  l.frame_ready_percent = 100;
  l.run_out();
  l.compare_counters(1, 0, 3, 0, 0);
  l.finish(results, "stale_jobs");
}

void invalid_codeword(Ldpc &l, drn::Results &results) {
  l.begin();
  l.configure(2, 4);
  l.submit(l.make_job(3, 10), l.random_soft(), 1, false, {0});
  l.submit(l.make_job(4, 11), l.random_soft(), 1, false, {77});
  l.submit(l.make_job(5, 12), l.random_soft(), 1, false, {161});
  l.submit(l.make_job(6, 13), l.random_soft(), 1);
  l.run_out();
  l.compare_counters(1, 0, 0, 3, 0);
  l.check.expect(l.drops == 3, format("%d evt_drop pulses", l.drops));
  l.finish(results, "invalid_codeword");
}

void flush(Ldpc &l, drn::Results &results) {
  l.begin();
  for (int n = 0; n < 6; n++) l.submit(l.make_job(n, uint16_t(n)), l.random_soft(), 1, false);
  l.bench.step(400 + ITERATION_CYCLES);
  l.regs.write(DRN_LDPC_COMMAND, DRN_LDPC_COMMAND_FLUSH);
  l.bench.step(200);
  l.check.expect(!(l.reg(DRN_LDPC_STATUS) & DRN_LDPC_STATUS_BUSY) && DRN_LDPC_STATUS_QUEUE_COUNT(l.reg(DRN_LDPC_STATUS)) == 0, "decoder busy after flush");
  l.pending.clear();
  l.compare_counters(0, 0, 0, 0, 6);
  l.check.expect(l.frames_seen == 0, "frame of a flushed job");
  l.configure(4, 4);
  l.submit(l.make_job(40, 99), l.noisy(l.codewords[3].symbols, 3.0, 8.0, 0), 1);
  l.run_out();
  l.compare_counters(1, 0, 0, 0, 6);
  l.regs.write(DRN_LDPC_COMMAND, DRN_LDPC_COMMAND_CLEAR);
  l.check.expect(l.reg(DRN_LDPC_JOBS) == 0 && l.reg(DRN_LDPC_DECODED) == 0 && l.reg(DRN_LDPC_LAST_CYCLES) == 0, "COMMAND.CLEAR left counters");
  l.finish(results, "flush");
}

void reset_mid_traffic(Ldpc &l, drn::Results &results) {
  l.begin();
  for (int n = 0; n < 3; n++) l.submit(l.make_job(n, uint16_t(n)), l.random_soft(), 1);
  l.bench.step(300 + 2 * ITERATION_CYCLES);
  l.bench.assert_reset();
  l.bench.step(4);
  auto &top = l.bench.top;
  top.eval();
  l.check.expect(!top.cw_rd_valid && !top.frame_valid, "request or frame in reset");
  top.rst_n = 1;
  auto first = l.regs.read(DRN_ID);
  l.check.expect(first.done && !first.error && first.data == DRN_ID_VALUE(DRN_REGION_LDPC), "first-cycle register read failed");
  l.check.expect(l.reg(DRN_LDPC_JOBS) == 0 && l.reg(DRN_LDPC_CTRL) == 0 && l.reg(DRN_LDPC_CONFIG) == DRN_LDPC_CONFIG_WORD(32u, 3u), "state survived reset");
  l.check.expect(!l.enable(), "table check passed after reset without a reload");
  l.regs.write(DRN_LDPC_CTRL, 0);
  l.check.expect(l.load_table() && l.enable(), "reloaded table rejected");
  l.jobs_offered = 0;
  l.frames_seen = 0;
  l.converged_seen = 0;
  l.configure(3, 4);
  l.submit(l.make_job(7, 70), l.noisy(l.codewords[5].symbols, 3.0, 8.0, 0), 1);
  l.run_out();
  l.compare_counters(1, 0, 0, 0, 0);
  l.finish(results, "reset_mid_traffic");
}

// frames that the floating-point decoder decodes must also decode in the design, bit-exact with the model
void float_decodable(Ldpc &l, drn::Results &results) {
  l.begin();
  std::mt19937 rng(2500);
  int drawn = 0;
  int sent = 0;
  int model_wrong = 0;
  while (sent < FLOAT_FRAMES && drawn < 2 * FLOAT_FRAMES) {
    drawn++;
    drn::Symbols message(drn::LDPC_K);
    for (auto &symbol : message) symbol = rng() & 63;
    auto codeword = l.code.encode(message);
    std::vector<double> received;
    auto llrs = drn::awgn_llrs(drn::symbols_to_bits(codeword), FLOAT_EBN0_DB, 0.5, rng, &received);
    if (drn::decode_float(l.code, llrs, 32).symbols != codeword) continue;

    Job job = l.make_job((sent * 7) % CHANNELS, uint16_t(sent));
    job.polarity = sent % 2;
    Soft soft = drn::soft_from_received(received, SOFT_SCALE);
    if (job.polarity)
      for (auto &symbol : soft)
        for (auto &value : symbol) value = -value;
    l.submit(job, soft, 10);
    model_wrong += l.pending.back().result.decisions != codeword;
    sent++;
  }
  l.run_out();
  l.compare_counters(uint32_t(sent), 0, 0, 0, 0);
  l.check.expect(sent == FLOAT_FRAMES, format("only %d of %d frames decoded by the floating-point decoder", sent, drawn));
  l.check.expect(model_wrong == 0 && l.converged_seen == sent,
                 format("%d of %d frames not decoded to the codeword sent, %d converged", model_wrong, sent,
                        l.converged_seen));
  l.finish(results, "float_decodable");
}

// soft symbol of drn_fsync for a prompt p at shift s: rounded half away from zero and clipped to 31
int fsync_soft(int64_t p, int shift) {
  int64_t magnitude = p < 0 ? -p : p;
  int64_t rounded = shift == 0 ? magnitude : (magnitude + (int64_t(1) << (shift - 1))) >> shift;
  int value = int(std::min<int64_t>(rounded, 31));
  return p < 0 ? -value : value;
}

// SOFT_SHIFT and OFFSET pairs of the operating point chapter: a noise-free prompt of 10,240 scaled by 2^-s, and
// OFFSET 3 at an amplitude of 10 scaled in proportion. Shifts 7 and 11 have no such 4-bit value and run with the
// nearest listed one, 12 and 3. Noisy codewords decoded bit-exact against the model at every pair
void offset_scale_pairs(Ldpc &l, drn::Results &results) {
  l.begin();
  auto &check = l.check;
  constexpr double PROMPT = 10240.0;
  constexpr int64_t PROMPT_LIMIT = (int64_t(1) << 23) - 1;

  // the pairs follow from the proportion, and only shifts 8, 9 and 10 give a 4-bit integer
  std::map<int, int> exact;
  for (int shift = 0; shift <= 23; shift++) {
    double amplitude = PROMPT / double(int64_t(1) << shift);
    double ideal = 3.0 * amplitude / 10.0;
    if (ideal == std::floor(ideal) && ideal >= 1.0 && ideal <= 15.0) exact[shift] = int(ideal);
  }
  check.expect(exact == std::map<int, int>{{8, 12}, {9, 6}, {10, 3}},
               format("%zu shifts have a 4-bit OFFSET in proportion, the chapter lists 8/12, 9/6 and 10/3",
                      exact.size()));
  auto nearest_listed = [&exact](int shift) {
    double ideal = 3.0 * PROMPT / double(int64_t(1) << shift) / 10.0;
    int best = 0;
    for (const auto &[s, offset] : exact)
      if (!best || std::fabs(offset - ideal) < std::fabs(best - ideal)) best = offset;
    return best;
  };
  check.expect(nearest_listed(7) == 12 && nearest_listed(11) == 3, "nearest listed OFFSET of shifts 7 and 11");

  // OFFSET is four bits wide, so 24 cannot be written
  auto wide = l.regs.write(DRN_LDPC_CONFIG, DRN_LDPC_CONFIG_WORD(32u, 24u));
  check.expect(wide.done && !wide.error && l.reg(DRN_LDPC_CONFIG) == DRN_LDPC_CONFIG_WORD(32u, 8u),
               format("CONFIG reads %08x after writing OFFSET 24", l.reg(DRN_LDPC_CONFIG)));

  struct Pair {
    int shift;
    int offset;
  };
  const Pair pairs[] = {{8, 12}, {9, 6}, {10, 3}, {7, nearest_listed(7)}, {11, nearest_listed(11)}};
  std::mt19937 rng(4500);
  int frames = 0;
  for (const Pair &pair : pairs) {
    l.run_out();
    l.configure(32, pair.offset);
    check.expect(l.reg(DRN_LDPC_CONFIG) == DRN_LDPC_CONFIG_WORD(32u, uint32_t(pair.offset)),
                 format("CONFIG does not read OFFSET %d", pair.offset));
    int converged_before = l.converged_seen;
    for (double ebn0 : {1.5, 2.0, 2.5, 3.0}) {
      drn::Symbols message(drn::LDPC_K);
      for (auto &symbol : message) symbol = rng() & 63;
      auto codeword = l.code.encode(message);
      std::vector<double> received;
      drn::awgn_llrs(drn::symbols_to_bits(codeword), ebn0, 0.5, rng, &received);
      Soft soft(drn::LDPC_N);
      for (int v = 0; v < drn::LDPC_N; v++)
        for (int b = 0; b < 6; b++) {
          int64_t prompt = std::llround(received[6 * v + (5 - b)] * PROMPT);
          prompt = std::max(-PROMPT_LIMIT - 1, std::min(PROMPT_LIMIT, prompt));
          soft[v][b] = fsync_soft(prompt, pair.shift);
        }
      Job job = l.make_job((frames * 17) % CHANNELS, uint16_t(700 + frames));
      job.polarity = frames % 2;
      if (job.polarity)
        for (auto &symbol : soft)
          for (auto &value : symbol) value = -value;
      l.submit(job, soft, 5);
      frames++;
    }
    l.run_out();
    std::printf("  shift %d, offset %d: %d of 4 frames converged\n", pair.shift, pair.offset,
                l.converged_seen - converged_before);
  }
  l.compare_counters(uint32_t(frames), 0, 0, 0, 0);
  l.finish(results, "offset_scale_pairs");
}

// jobs offered in every cycle while the queue is full: the decoder takes the head once when it is enabled and once
// when its first job ends, and in each case the job of the take cycle is dropped and the one after it queued
void queue_full_head_take(Ldpc &l, drn::Results &results) {
  l.begin();
  auto &check = l.check;
  l.configure(1, 3);
  l.regs.write(DRN_LDPC_CTRL, 0);
  Soft soft = l.random_soft();
  for (int n = 0; n < CHANNELS; n++) l.submit(l.make_job(n, uint16_t(n)), soft, 1);
  l.bench.step(CHANNELS + 20);
  check.expect(DRN_LDPC_STATUS_QUEUE_COUNT(l.reg(DRN_LDPC_STATUS)) == CHANNELS, "queue not full before the stream");

  // one job per cycle from the enable until well past the end of the first job
  const int stream = 2300;
  uint64_t first = l.bench.cycle + 2;
  for (int n = 0; n < stream; n++) {
    Job job = l.make_job(n % CHANNELS, uint16_t(1000 + n));
    l.stored[{job.channel, job.seq}] = {soft, job.position, {}};
    l.offers.push_back({first + uint64_t(n), job});
  }
  l.regs.write(DRN_LDPC_CTRL, DRN_LDPC_CTRL_ENABLE);
  l.bench.step(first + stream + 10 - l.bench.cycle);
  check.expect(l.offers.empty(), "stream not offered in consecutive cycles");
  check.expect(l.read_starts.size() == 2, format("%zu codeword reads began during the stream, 2 expected",
                                                 l.read_starts.size()));

  // the queue model stepped over every cycle of the fill and the stream, taking the head two cycles before a read
  drn::LdpcQueueModel queue(CHANNELS);
  std::map<uint64_t, int> arriving;
  std::map<int, Job> by_seq;
  for (const auto &[cycle, job] : l.offer_log) {
    arriving[cycle] = job.seq;
    by_seq[job.seq] = job;
  }
  std::set<uint64_t> takes;
  for (uint64_t read : l.read_starts) takes.insert(read - 2);
  uint64_t last = std::max(arriving.rbegin()->first, takes.empty() ? 0 : *takes.rbegin());
  std::vector<int> queued_from_stream;
  for (uint64_t cycle = arriving.begin()->first; cycle <= last; cycle++) {
    auto arrival = arriving.find(cycle);
    bool arrive = arrival != arriving.end();
    if (queue.step(arrive, arrive ? arrival->second : -1, takes.count(cycle)) && arrival->second >= 1000)
      queued_from_stream.push_back(arrival->second);
  }
  check.expect(queued_from_stream.size() == takes.size(),
               format("%zu stream jobs queued by the model for %zu takes", queued_from_stream.size(), takes.size()));
  for (size_t k = 0; k < queued_from_stream.size() && k < l.read_starts.size(); k++) {
    uint64_t arrived = 0;
    for (const auto &[cycle, job] : l.offer_log)
      if (job.seq == queued_from_stream[k]) arrived = cycle;
    check.expect(arrived == l.read_starts[k] - 1, format("take %zu: queued job arrived %lld cycles after the take",
                                                         k, (long long)(arrived - (l.read_starts[k] - 2))));
  }

  // frames in the model's queue order: the filled jobs as submitted, then the stream jobs it queued
  std::vector<int> order = queue.taken;
  order.insert(order.end(), queue.jobs.begin(), queue.jobs.end());
  bool filled_first = order.size() >= size_t(CHANNELS);
  for (int n = 0; n < CHANNELS && filled_first; n++) filled_first = order[size_t(n)] == n;
  check.expect(filled_first, "the model's queue does not start with the filled jobs");
  l.model.offset = 3;
  l.model.limit = 1;
  for (size_t k = CHANNELS; k < order.size(); k++) {
    Expected expect;
    expect.job = by_seq[order[k]];
    expect.result = l.model.decode(soft, expect.job.polarity);
    l.pending.push_back(expect);
  }
  l.run_out(uint64_t(CHANNELS + 4) * 2000);
  l.check.expect(l.frames_seen == int(order.size()), format("%d frames, the model queued %zu jobs", l.frames_seen,
                                                            order.size()));
  l.compare_counters(uint32_t(order.size()), queue.drop_full, 0, 0, 0);
  check.expect(l.reg(DRN_LDPC_JOBS) == queue.arrivals, "JOBS differs from the model's arrivals");
  check.expect(uint32_t(l.drops) == queue.drop_full, format("%d evt_drop pulses for %u drops", l.drops,
                                                            queue.drop_full));
  l.finish(results, "queue_full_head_take");
}

// FLUSH and CLEAR in one write: the queued jobs and the job in progress go, and every counter reads 0 afterwards
void flush_clear_one_write(Ldpc &l, drn::Results &results) {
  l.begin();
  auto &check = l.check;
  l.configure(2, 3);
  l.submit(l.make_job(20, 1), l.noisy(l.codewords[2].symbols, 6.0, 8.0, 0), 1);
  l.run_out();
  check.expect(l.reg(DRN_LDPC_DECODED) == 1 && l.reg(DRN_LDPC_LAST_CYCLES) != 0 && l.reg(DRN_LDPC_LAST_RESULT) != 0,
               "first job left no counts to clear");

  l.configure(32, 3);
  for (int n = 0; n < 4; n++) l.submit(l.make_job(21 + n, uint16_t(2 + n)), l.random_soft(), 1, false);
  l.bench.step(400);
  uint32_t status = l.reg(DRN_LDPC_STATUS);
  check.expect((status & DRN_LDPC_STATUS_BUSY) && DRN_LDPC_STATUS_QUEUE_COUNT(status) == 3,
               format("STATUS %08x before the write, busy with 3 queued expected", status));
  int drops_before = l.drops;
  auto command = l.regs.write(DRN_LDPC_COMMAND, DRN_LDPC_COMMAND_FLUSH | DRN_LDPC_COMMAND_CLEAR);
  check.expect(command.done && !command.error, "COMMAND write refused");
  l.bench.step(300);
  status = l.reg(DRN_LDPC_STATUS);
  check.expect(!(status & DRN_LDPC_STATUS_BUSY) && DRN_LDPC_STATUS_QUEUE_COUNT(status) == 0,
               format("STATUS %08x after the write", status));
  check.expect(l.frames_seen == 1, format("%d frames, only the first job's expected", l.frames_seen));
  check.expect(l.drops > drops_before, "no evt_drop pulse for the flushed jobs");
  struct Row {
    const char *name;
    uint16_t offset;
  };
  for (const Row &row : {Row{"JOBS", DRN_LDPC_JOBS}, Row{"DECODED", DRN_LDPC_DECODED},
                         Row{"CONVERGED", DRN_LDPC_CONVERGED}, Row{"DROP_FULL", DRN_LDPC_DROP_FULL},
                         Row{"DROP_STALE", DRN_LDPC_DROP_STALE}, Row{"DROP_INVALID", DRN_LDPC_DROP_INVALID},
                         Row{"DROP_FLUSH", DRN_LDPC_DROP_FLUSH}, Row{"LAST_CYCLES", DRN_LDPC_LAST_CYCLES},
                         Row{"LAST_RESULT", DRN_LDPC_LAST_RESULT}}) {
    uint32_t seen = l.reg(row.offset);
    check.expect(seen == 0, format("%s reads %u after FLUSH and CLEAR", row.name, seen));
  }

  // the decoder runs on, counting from zero
  l.jobs_offered = 0;
  l.frames_seen = 0;
  l.converged_seen = 0;
  l.configure(2, 3);
  l.submit(l.make_job(30, 9), l.noisy(l.codewords[4].symbols, 6.0, 8.0, 0), 1);
  l.run_out();
  l.compare_counters(1, 0, 0, 0, 0);
  l.finish(results, "flush_clear_one_write");
}

constexpr uint64_t EVENT_DELAY = 4;

struct Watched {
  const char *name;
  uint16_t offset;
};

// A CLEAR that meets an increment loses it. For every request cycle of a window around one event, a read shows
// whether the update has landed, and a CLEAR one cycle earlier must then leave 0, while an earlier CLEAR leaves the
// update. This assumes that a read and a write are taken at the same point after their request, as the page gives
// one answer time for both.
void clear_window(Ldpc &l, const char *kind, const std::vector<Watched> &watched, int first, int last,
                  const std::function<void()> &event) {
  auto &check = l.check;
  auto trial = [&](int k, const std::function<void()> &access) {
    l.regs.write(DRN_LDPC_COMMAND, DRN_LDPC_COMMAND_CLEAR);
    l.bench.step(2);
    uint64_t offered = l.bench.cycle + EVENT_DELAY;
    event();
    l.bench.step(offered + uint64_t(k) - l.bench.cycle);
    access();
    l.run_out();
    check.expect(!l.offer_log.empty() && l.offer_log.back().first == offered,
                 format("%s: job not offered in the planned cycle", kind));
  };

  std::map<uint16_t, std::map<int, bool>> counted;
  std::map<uint16_t, uint32_t> settled;
  for (const Watched &w : watched) {
    for (int k = first; k <= last; k++) {
      uint32_t seen = 0;
      trial(k, [&] { seen = l.reg(w.offset); });
      uint32_t now = l.reg(w.offset);
      check.expect(now != 0 && (!settled.count(w.offset) || settled[w.offset] == now),
                   format("%s: %s reads %u after its event", kind, w.name, now));
      settled[w.offset] = now;
      counted[w.offset][k] = seen != 0;
    }
  }

  std::map<uint16_t, std::pair<bool, bool>> outcomes;
  for (int k = first; k < last; k++) {
    trial(k, [&] { l.regs.write(DRN_LDPC_COMMAND, DRN_LDPC_COMMAND_CLEAR); });
    for (const Watched &w : watched) {
      uint32_t after = l.reg(w.offset);
      uint32_t expect = counted[w.offset][k + 1] ? 0 : settled[w.offset];
      (expect ? outcomes[w.offset].second : outcomes[w.offset].first) = true;
      check.expect(after == expect, format("%s: CLEAR %d cycles after the offer leaves %s at %u, %u expected", kind,
                                           k, w.name, after, expect));
    }
  }
  for (const Watched &w : watched) {
    check.expect(outcomes[w.offset].first && outcomes[w.offset].second,
                 format("%s: the update of %s lies outside the window", kind, w.name));
    int visible = first;
    while (visible <= last && !counted[w.offset][visible]) visible++;
    std::printf("clear_meets_count: %s, %s read from %d cycles after the offer\n", kind, w.name, visible);
  }
}

// one job per kind of update: accepted and dropped as stale at its start, dropped on a full queue, dropped for an
// invalid codeword, and decoded with the last-job registers
void clear_meets_count(Ldpc &l, drn::Results &results) {
  l.begin();
  l.configure(1, 3);
  uint16_t seq = 0;
  Soft random = l.random_soft();
  clear_window(l, "stale job", {{"JOBS", DRN_LDPC_JOBS}, {"DROP_STALE", DRN_LDPC_DROP_STALE}}, -3, 8, [&] {
    Job job = l.make_job(3, ++seq);
    job.gen = (l.gens[3] + 1) & 0xff;
    l.submit(job, random, EVENT_DELAY, false);
  });
  clear_window(l, "invalid codeword", {{"DROP_INVALID", DRN_LDPC_DROP_INVALID}}, 164, 176,
               [&] { l.submit(l.make_job(4, ++seq), random, EVENT_DELAY, false, {161}); });

  Soft clean = l.noisy(l.codewords[1].symbols, 6.0, 8.0, 0);
  l.model.limit = 1;
  l.model.offset = 3;
  l.check.expect(l.model.decode(clean, 0).converged, "the model does not converge on the clean frame in one iteration");
  l.submit(l.make_job(5, ++seq), clean, 1);
  uint64_t offered = l.bench.cycle + 1;
  l.run_out();
  int output = int(l.reg(DRN_LDPC_LAST_CYCLES)) + int(l.read_starts.back() - offered);
  clear_window(l, "decoded frame",
               {{"DECODED", DRN_LDPC_DECODED}, {"CONVERGED", DRN_LDPC_CONVERGED},
                {"LAST_CYCLES", DRN_LDPC_LAST_CYCLES}, {"LAST_RESULT", DRN_LDPC_LAST_RESULT}},
               output - 3, output + 6, [&] { l.submit(l.make_job(5, ++seq), clean, EVENT_DELAY); });

  l.regs.write(DRN_LDPC_CTRL, 0);
  for (int n = 0; n < CHANNELS; n++) l.submit(l.make_job(n, ++seq), random, 1, false);
  l.bench.step(CHANNELS + 20);
  l.check.expect(DRN_LDPC_STATUS_QUEUE_COUNT(l.reg(DRN_LDPC_STATUS)) == CHANNELS, "queue not full");
  clear_window(l, "full queue", {{"DROP_FULL", DRN_LDPC_DROP_FULL}}, -3, 6,
               [&] { l.submit(l.make_job(6, ++seq), random, EVENT_DELAY, false); });
  l.regs.write(DRN_LDPC_COMMAND, DRN_LDPC_COMMAND_FLUSH);
  l.bench.step(20);
  l.finish(results, "clear_meets_count");
}

// an idle unit answers one cycle after the request, and two for a read of TABLE[e] that is not refused; the
// host presents no request in the cycle after an answer, so each access here starts from an idle unit
void answer_times(Ldpc &l, drn::Results &results) {
  l.begin(false);
  struct Access {
    const char *what;
    bool write;
    uint16_t offset;
    uint32_t data;
    bool error;
    int cycles;
  };
  const auto &entry = l.code.rows[0][0];
  const uint32_t table_word = DRN_LDPC_TABLE_ENTRY(entry.column, entry.coeff);
  const Access idle[] = {
      {"TABLE[0] write", true, DRN_LDPC_TABLE(0), table_word, false, 1},
      {"TABLE[0] read", false, DRN_LDPC_TABLE(0), 0, false, 2},
      {"TABLE[323] read", false, DRN_LDPC_TABLE(323), 0, false, 2},
      {"TABLE[0] write of column 162", true, DRN_LDPC_TABLE(0), DRN_LDPC_TABLE_ENTRY(162u, 1u), true, 1},
      {"ID read", false, DRN_ID, 0, false, 1},
      {"ID write", true, DRN_ID, 0, true, 1},
      {"CTRL read", false, DRN_LDPC_CTRL, 0, false, 1},
      {"CONFIG write", true, DRN_LDPC_CONFIG, DRN_LDPC_CONFIG_WORD(32u, 3u), false, 1},
      {"CONFIG write of 0", true, DRN_LDPC_CONFIG, 0, true, 1},
      {"STATUS read", false, DRN_LDPC_STATUS, 0, false, 1},
      {"COMMAND write", true, DRN_LDPC_COMMAND, DRN_LDPC_COMMAND_CLEAR, false, 1},
      {"JOBS read", false, DRN_LDPC_JOBS, 0, false, 1},
      {"LAST_RESULT read", false, DRN_LDPC_LAST_RESULT, 0, false, 1},
      {"unmapped read", false, 0x044, 0, true, 1}};
  auto run = [&l](const Access &access) {
    l.bench.step(2);
    auto result = access.write ? l.regs.write(access.offset, access.data) : l.regs.read(access.offset);
    l.check.expect(result.done && result.error == access.error && result.cycles == access.cycles,
                   format("%s answered after %d cycles with error %d, %d cycles and error %d expected", access.what,
                          result.cycles, result.error, access.cycles, access.error));
  };
  for (const Access &access : idle) run(access);
  l.check.expect(l.load_table() && l.enable(), "table check did not pass");
  run({"TABLE[0] read while enabled", false, DRN_LDPC_TABLE(0), 0, true, 1});
  run({"TABLE[0] write while enabled", true, DRN_LDPC_TABLE(0), table_word, true, 1});
  l.finish(results, "answer_times");
}

// ENABLE written 0 and then 1 at every cycle around the end of the check of a good table: the check that follows
// ends ready, TABLE_READY never reads 1 with CHECKING, and the job queued meanwhile decodes bit-exact
void table_recheck_after_reenable(Ldpc &l, drn::Results &results) {
  l.begin();
  auto &check = l.check;
  const uint32_t checking = DRN_LDPC_STATUS_CHECKING;
  const uint32_t ready = DRN_LDPC_STATUS_TABLE_READY;
  const uint32_t error = DRN_LDPC_STATUS_TABLE_ERROR;
  l.configure(4, 3);

  // cycles from the write of the first enable to that of the second, which follows the write of 0 by 3 cycles.
  // The first check ends 328 cycles after its write
  std::vector<int> gaps = {25};
  for (int gap = 316; gap <= 334; gap++) gaps.push_back(gap);
  int jobs = 0;
  for (int gap : gaps) {
    l.regs.write(DRN_LDPC_CTRL, 0);
    l.regs.write(DRN_LDPC_CTRL, DRN_LDPC_CTRL_ENABLE);
    l.bench.step(uint64_t(gap - 5));
    l.regs.write(DRN_LDPC_CTRL, 0);
    l.regs.write(DRN_LDPC_CTRL, DRN_LDPC_CTRL_ENABLE);
    const auto &codeword = l.codewords[size_t(jobs * 5) % l.codewords.size()];
    l.submit(l.make_job((jobs * 3) % CHANNELS, uint16_t(900 + jobs)), l.noisy(codeword.symbols, 3.0, 8.0, 0), 1);
    jobs++;

    uint32_t status = 0;
    bool overlap = false;
    for (int n = 0; n < 1000; n++) {
      status = l.reg(DRN_LDPC_STATUS);
      overlap = overlap || ((status & checking) && (status & ready));
      if (!(status & checking) && (status & (ready | error))) break;
    }
    check.expect(!overlap, format("gap %d: TABLE_READY read 1 while CHECKING was 1", gap));
    check.expect((status & ready) && !(status & error),
                 format("gap %d: status %x after the check of a good table", gap, status));

    // a clean check lets the queued job run, so that the remaining gaps still count
    if (!(status & ready)) {
      l.regs.write(DRN_LDPC_CTRL, 0);
      l.enable();
    }
    l.run_out(200'000);
    status = l.reg(DRN_LDPC_STATUS);
    check.expect((status & ready) && !(status & (error | checking)),
                 format("gap %d: status %x after the job", gap, status));
  }
  l.compare_counters(uint32_t(jobs), 0, 0, 0, 0);
  l.finish(results, "table_recheck_after_reenable");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Ldpc ldpc;
  ldpc.bench.arm_watchdog(100'000'000);
  try {
    model_tables(ldpc, results);
    table_load(ldpc, results);
    decode_awgn(ldpc, results);
    decode_config(ldpc, results);
    table_check_overlap(ldpc, results);
    table_check_status(ldpc, results);
    decode_random(ldpc, results);
    latency_worst_case(ldpc, results);
    queue_full(ldpc, results);
    stale_jobs(ldpc, results);
    invalid_codeword(ldpc, results);
    flush(ldpc, results);
    reset_mid_traffic(ldpc, results);
    float_decodable(ldpc, results);
    offset_scale_pairs(ldpc, results);
    queue_full_head_take(ldpc, results);
    flush_clear_one_write(ldpc, results);
    clear_meets_count(ldpc, results);
    answer_times(ldpc, results);
    table_recheck_after_reenable(ldpc, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  ldpc.bench.top.final();
  return 0;
}
