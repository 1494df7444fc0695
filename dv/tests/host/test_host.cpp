#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vdrn_host.h"
#include "drn_apb.h"
#include "drn_axi.h"
#include "drn_bench.h"
#include "drn_pack.h"
#include "drn_ring_model.h"
#include "verilated.h"

namespace {

using Top = Vdrn_host;
using drn::Bits;
using drn::format;

constexpr int REGIONS = 12;
constexpr int REQ_W = 46;
constexpr int RSP_W = 34;
constexpr uint32_t ID_BASE = 0xD7A00000;
constexpr uint32_t VERSION = 0x00010000;
constexpr uint16_t RING_BLOCK[2] = {0x100, 0x200};
constexpr int ENTRY_BEATS[2] = {16, 8};

enum RingReg : uint16_t {
  CTRL = 0x00,
  STATUS = 0x04,
  BASE_LO = 0x08,
  BASE_HI = 0x0C,
  SIZE = 0x10,
  WMARK = 0x14,
  ISSUE = 0x18,
  WRITE = 0x1C,
  READ = 0x20,
  OFFERED = 0x24,
  PUBLISHED = 0x28,
  DROPPED = 0x2C,
  DROP_FULL = 0x30,
  DROP_OFF = 0x34,
  DROP_FIFO = 0x38,
  DROP_BUS = 0x3C,
  DROP_OVERRUN = 0x40,
};

enum HostReg : uint16_t {
  ID = 0x000,
  VERSION_REG = 0x004,
  HW_CONFIG = 0x008,
  BUS_TIMEOUTS = 0x00C,
  IRQ_RAW = 0x010,
  IRQ_ENABLE = 0x014,
  IRQ_STATUS = 0x018,
  CMD = 0x020,
  CMD_STATUS = 0x024,
  STG_SELECT = 0x030,
  STG_TAPS = 0x034,
  STG_INIT = 0x038,
  STG_OUT = 0x03C,
  STG_LENGTH = 0x040,
  STG_CARRIER = 0x044,
  STG_CODE = 0x048,
  STG_FRACTION = 0x04C,
  STG_START_LO = 0x050,
  STG_START_HI = 0x054,
};

constexpr int STATUS_RUNNING = 1 << 0;
constexpr int STATUS_HALTED = 1 << 1;
constexpr int STATUS_IDLE = 1 << 2;
constexpr int STATUS_RESET_PENDING = 1 << 3;
constexpr int STATUS_DRAINING = 1 << 4;
constexpr int IRQ_CMD_DONE = 2;
constexpr int IRQ_START_FAIL = 3;
constexpr int IRQ_MSG_RING = 10;
constexpr int IRQ_MSG_HALT = 12;
constexpr int IRQ_MEAS_HALT = 13;

// the host register file sees an access in the cycle after its setup phase
constexpr uint64_t SEEN_AFTER_SETUP = 1;
// the ring writer acts on a ring register write one cycle after the register file sees it
constexpr uint64_t RING_ACTS_AFTER_SETUP = SEEN_AFTER_SETUP + 1;

unsigned long long ull(uint64_t value) { return (unsigned long long)value; }

// answers the register bus of regions 1 to 11
class UnitResponder : public drn::Agent {
 public:
  explicit UnitResponder(drn::Bench<Top> &bench) : bench_(bench) {
    for (int r = 0; r < REGIONS; r++) {
      delay[r] = 1 + r % 4;
      silent[r] = false;
      since_[r] = -1;
      answered_[r] = false;
    }
  }

  struct Access {
    int region;
    bool write;
    uint32_t addr;
    uint32_t data;
  };

  void drive() override {
    Bits request = drn::from_port(bench_.top.reg_req, REGIONS * REQ_W);
    Bits response(REGIONS * RSP_W);
    for (int r = 1; r < REGIONS; r++) {
      int base = r * REQ_W;
      bool valid = request.get(base + 45, 1);
      if (!valid) {
        since_[r] = -1;
        answered_[r] = false;
        continue;
      }
      if (since_[r] < 0) since_[r] = int64_t(bench_.cycle);
      if (silent[r] || answered_[r] || int64_t(bench_.cycle) - since_[r] != delay[r]) continue;
      bool write = request.get(base + 44, 1);
      uint32_t addr = uint32_t(request.get(base + 32, 12));
      uint32_t data = uint32_t(request.get(base, 32));
      uint32_t rdata = 0;
      bool error = false;
      if (addr == 0 || addr == 4) {
        rdata = addr == 0 ? (ID_BASE | r) : VERSION;
        error = write;
      } else if (write) {
        scratch[r][addr] = data;
      } else {
        rdata = scratch[r][addr];
      }
      if (addr == 0xFF0) error = true;
      int out = r * RSP_W;
      response.put(out + 33, 1, 1);
      response.put(out + 32, 1, error);
      response.put(out, 32, write ? 0 : rdata);
      log.push_back({r, write, addr, data});
      answered_[r] = true;
    }
    drn::to_port(bench_.top.reg_rsp, response);
  }
  void sample() override {}
  void reset() override {
    for (int r = 0; r < REGIONS; r++) {
      since_[r] = -1;
      answered_[r] = false;
    }
  }

  int delay[REGIONS];
  bool silent[REGIONS];
  std::map<uint32_t, uint32_t> scratch[REGIONS];
  std::vector<Access> log;

 private:
  drn::Bench<Top> &bench_;
  int64_t since_[REGIONS];
  bool answered_[REGIONS];
};

// drn_trk side of the command interface
class CommandResponder : public drn::Agent {
 public:
  explicit CommandResponder(drn::Bench<Top> &bench) : bench_(bench) {}

  void drive() override {
    auto &top = bench_.top;
    top.cmd_ready = hold ? 0 : 1;
    top.cmd_done_valid = 0;
    top.cmd_done = 0;
    if (!pending_.empty() && pending_.front().first <= bench_.cycle) {
      top.cmd_done_valid = 1;
      top.cmd_done = pending_.front().second;
      pending_.pop_front();
    }
  }
  void sample() override {
    auto &top = bench_.top;
    if (top.rst_n && top.cmd_valid && top.cmd_ready) {
      accepted.push_back(drn::from_port(top.cmd, drn::chan_cmd_layout().width()));
      accepted_cycles.push_back(bench_.cycle);
      const auto &layout = drn::chan_cmd_layout();
      int channel = int(layout.get(accepted.back(), "channel"));
      if (auto_done) done(channel, status, true, done_delay);
    }
  }
  void reset() override { pending_.clear(); }

  // cmd_done record: channel, status, host
  void done(int channel, int code, bool host, uint64_t delay) {
    uint16_t word = uint16_t((channel & 0x7f) << 4 | (code & 7) << 1 | (host ? 1 : 0));
    pending_.push_back({bench_.cycle + delay, word});
  }

  bool hold = false;
  bool auto_done = true;
  int status = 0;
  uint64_t done_delay = 20;
  std::vector<Bits> accepted;
  std::vector<uint64_t> accepted_cycles;

 private:
  drn::Bench<Top> &bench_;
  std::deque<std::pair<uint64_t, uint16_t>> pending_;
};

// message and measurement entries offered to the host
class EntrySource : public drn::Agent {
 public:
  explicit EntrySource(drn::Bench<Top> &bench) : bench_(bench) {}

  struct Offer {
    uint64_t due;
    Bits record;
  };

  void drive() override {
    auto &top = bench_.top;
    msg_active_ = !msg.empty() && msg.front().due <= bench_.cycle && top.rst_n;
    meas_active_ = !meas.empty() && meas.front().due <= bench_.cycle && top.rst_n;
    top.msg_valid = msg_active_;
    top.meas_valid = meas_active_;
    if (msg_active_) drn::to_port(top.msg, msg.front().record);
    if (meas_active_) drn::to_port(top.meas, meas.front().record);
  }
  void sample() override {
    auto &top = bench_.top;
    if (msg_active_ && top.msg_ready) {
      if (on_msg) on_msg(msg.front().record);
      msg.pop_front();
    }
    if (meas_active_ && top.meas_ready) {
      meas_taken = bench_.cycle;
      if (on_meas) on_meas(meas.front().record);
      meas.pop_front();
    }
  }
  void reset() override {
    msg.clear();
    meas.clear();
  }

  std::deque<Offer> msg;
  std::deque<Offer> meas;
  std::function<void(const Bits &)> on_msg;
  std::function<void(const Bits &)> on_meas;
  uint64_t meas_taken = 0;

 private:
  drn::Bench<Top> &bench_;
  bool msg_active_ = false;
  bool meas_active_ = false;
};

std::vector<uint64_t> record_beats(const Bits &record, int beats) {
  std::vector<uint64_t> out;
  for (int k = 0; k < beats; k++) out.push_back(record.get(64 * k, 64));
  return out;
}

// measurement entry as the host must write it
std::vector<uint64_t> meas_entry(const Bits &record) {
  const auto &m = drn::meas_layout();
  std::vector<uint64_t> beats(8, 0);
  beats[0] = 0xB2B1 | m.get(record, "channel") << 16 | m.get(record, "gen") << 24 | m.get(record, "cn0") << 32 |
             m.get(record, "lock") << 40 | m.get(record, "chip") << 48;
  beats[1] = m.get(record, "count");
  beats[2] = m.get(record, "offset");
  beats[3] = m.get(record, "epoch") | m.get(record, "code_fraction") << 32;
  beats[4] = m.get(record, "carrier_fraction") | m.get(record, "carrier_cycles") << 32;
  beats[5] = m.get(record, "carrier_word");
  return beats;
}

struct Host {
  drn::Bench<Top> bench;
  drn::ApbDriver<Top> apb{bench, 24};
  drn::AxiSlave<Top> axi{bench, drn::AxiConfig{}};
  UnitResponder units{bench};
  CommandResponder commands{bench};
  EntrySource source{bench};
  drn::RingModel rings[2] = {drn::RingModel(drn::RING_MSG, 16), drn::RingModel(drn::RING_MEAS, 8)};
  size_t replayed = 0;
  std::vector<std::pair<uint64_t, uint16_t>> read_history[2];
  uint64_t next_tag = 1;
  uint64_t meas_epoch = 1000;
  std::mt19937 rng{11};

  Host() {
    bench.add(units);
    bench.add(commands);
    bench.add(source);
    bench.add(axi);
    auto &top = bench.top;
    top.irq_src = 0;
    source.on_msg = [this](const Bits &record) { rings[0].offered(record.get(0, 64), record_beats(record, 16)); };
    source.on_meas = [this](const Bits &record) {
      const auto &m = drn::meas_layout();
      if (m.get(record, "active")) rings[1].offered(m.get(record, "epoch"), meas_entry(record));
    };
  }

  void start(const drn::AxiConfig &config = drn::AxiConfig{}) {
    axi.configure(config);
    bench.reset(6);
    bench.step(3);
    for (auto &ring : rings) ring = drn::RingModel(&ring == &rings[0] ? drn::RING_MSG : drn::RING_MEAS,
                                                    &ring == &rings[0] ? 16 : 8);
    axi.log.clear();
    axi.memory.clear();
    axi.errors.clear();
    replayed = 0;
    read_history[0].clear();
    read_history[1].clear();
    bench.new_errors();
  }

  // steps so that a transfer set up next is seen by the register file in the given cycle
  bool reach(uint64_t seen, drn::Checker &check, const std::string &what, uint64_t after_setup = SEEN_AFTER_SETUP) {
    if (bench.cycle + after_setup > seen) {
      check.fail(format("%s: cycle %llu has already passed", what.c_str(), ull(seen)));
      return false;
    }
    bench.step(seen - after_setup - bench.cycle);
    return true;
  }

  // steps so that the ring writer acts on a ring register write set up next in the given cycle
  bool reach_ring(uint64_t acts, drn::Checker &check, const std::string &what) {
    return reach(acts, check, what, RING_ACTS_AFTER_SETUP);
  }

  uint32_t read(uint16_t addr, drn::Checker &check) {
    auto result = apb.read(addr);
    check.expect(result.done && !result.error, format("read %04x done %d err %d", addr, result.done, result.error));
    return result.data;
  }
  void write(uint16_t addr, uint32_t data, drn::Checker &check) {
    auto result = apb.write(addr, data);
    check.expect(result.done && !result.error, format("write %04x done %d err %d", addr, result.done, result.error));
  }
  uint32_t ring_read(int ring, uint16_t reg, drn::Checker &check) { return read(RING_BLOCK[ring] + reg, check); }
  void ring_write(int ring, uint16_t reg, uint32_t data, drn::Checker &check) {
    write(RING_BLOCK[ring] + reg, data, check);
  }

  void setup_ring(int ring, uint64_t base, int size_log2, drn::Checker &check) {
    ring_write(ring, BASE_LO, uint32_t(base), check);
    ring_write(ring, BASE_HI, uint32_t(base >> 32), check);
    ring_write(ring, SIZE, size_log2, check);
    rings[ring].configure(base, size_log2);
    ring_write(ring, CTRL, 1, check);
  }

  // message record with a unique tag in beat 0
  Bits message(uint64_t tag) {
    Bits record(1024);
    record.put(0, 64, tag);
    for (int k = 1; k < 16; k++) record.put(64 * k, 64, (tag * 0x9E3779B97F4A7C15ull) ^ (uint64_t(k) << 56) ^ rng());
    return record;
  }
  void offer_messages(int count, int spacing) {
    uint64_t due = bench.cycle;
    for (int n = 0; n < count; n++) {
      source.msg.push_back({due, message(next_tag++)});
      due += spacing;
    }
  }

  Bits measurement(uint64_t epoch, int channel, bool active) {
    const auto &m = drn::meas_layout();
    Bits record = m.make();
    uint64_t tag = next_tag++;
    m.put(record, "channel", channel);
    m.put(record, "gen", rng() & 0xff);
    m.put(record, "active", active);
    m.put(record, "count", epoch);
    m.put(record, "offset", (uint64_t(rng()) << 20) ^ tag);
    m.put(record, "epoch", tag);
    m.put(record, "chip", rng() % 10230);
    m.put(record, "code_fraction", rng());
    m.put(record, "carrier_cycles", rng());
    m.put(record, "carrier_fraction", rng());
    m.put(record, "carrier_word", rng());
    m.put(record, "cn0", rng() & 0xff);
    m.put(record, "lock", rng() & 3);
    return record;
  }
  void offer_epoch(int records, int spacing) {
    uint64_t due = bench.cycle;
    meas_epoch += 61380;
    for (int n = 0; n < records; n++) {
      source.meas.push_back({due, measurement(meas_epoch, n, n % 5 != 4)});
      due += spacing;
    }
  }

  // software read index, taken in the model at the cycle it was written
  void set_read(int ring, uint16_t value, drn::Checker &check) {
    ring_write(ring, READ, value, check);
    read_history[ring].push_back({bench.cycle, value});
  }
  void ring_reset_done(int ring) {
    replay();
    rings[ring].reset_ring();
    read_history[ring].push_back({bench.cycle, 0});
  }

  // bursts seen so far go through the ring models in issue order
  void replay() {
    for (; replayed < axi.log.size(); replayed++) {
      const auto &burst = axi.log[replayed];
      if (burst.b_cycle == 0) break;
      int ring = burst.beats == 16 ? 0 : 1;
      for (const auto &entry : read_history[ring])
        if (entry.first <= burst.aw_cycle) rings[ring].write_read_index(entry.second);
      rings[ring].burst(burst.addr, burst.data, burst.resp == drn::AXI_OKAY);
    }
  }

  bool wait_idle(uint64_t cycles) {
    for (uint64_t n = 0; n < cycles; n += 64) {
      bench.step(64);
      if (source.msg.empty() && source.meas.empty() && axi.idle()) {
        bench.step(32);
        if (axi.idle()) return true;
      }
    }
    return false;
  }

  // registers against the model once the ring is quiet
  void compare_ring(int ring, drn::Checker &check, bool fifo_empty = true) {
    replay();
    auto &model = rings[ring];
    for (const auto &text : model.errors) check.fail(text);
    model.errors.clear();
    uint32_t issue = ring_read(ring, ISSUE, check);
    uint32_t write = ring_read(ring, WRITE, check);
    uint32_t offered = ring_read(ring, OFFERED, check);
    uint32_t published = ring_read(ring, PUBLISHED, check);
    uint32_t dropped = ring_read(ring, DROPPED, check);
    uint32_t reasons = 0;
    for (uint16_t reg : {DROP_FULL, DROP_OFF, DROP_FIFO, DROP_BUS, DROP_OVERRUN}) reasons += ring_read(ring, reg, check);
    uint32_t bus = ring_read(ring, DROP_BUS, check);
    check.expect(issue == model.issue_index, format("ring %d ISSUE %u, model %u", ring, issue, model.issue_index));
    check.expect(write == model.write_index, format("ring %d WRITE %u, model %u", ring, write, model.write_index));
    check.expect(offered == model.offered_count,
                 format("ring %d OFFERED %u, model %llu", ring, offered, (unsigned long long)model.offered_count));
    check.expect(published == model.published,
                 format("ring %d PUBLISHED %u, model %llu", ring, published, (unsigned long long)model.published));
    check.expect(bus == model.bus_drops,
                 format("ring %d DROP_BUS %u, model %llu", ring, bus, (unsigned long long)model.bus_drops));
    check.expect(dropped == reasons, format("ring %d DROPPED %u, reasons sum to %u", ring, dropped, reasons));
    if (fifo_empty)
      check.expect(offered == published + dropped,
                   format("ring %d offered %u != published %u + dropped %u", ring, offered, published, dropped));
  }

  void finish(drn::Checker &check) {
    for (const auto &text : axi.errors) check.fail("axi: " + text);
    check.expect(bench.new_errors() == 0, "assertion failed in the design");
  }
};

void host_registers(Host &h, drn::Results &results) {
  drn::Checker check;
  h.start();
  auto id = h.apb.read(ID);
  auto version = h.apb.read(VERSION_REG);
  auto config = h.apb.read(HW_CONFIG);
  check.expect(id.done && id.data == ID_BASE && !id.error, format("ID %08x", id.data));
  check.expect(id.waits == 2, format("host register took %d wait states, expected 2", id.waits));
  check.expect(version.done && version.data == VERSION, format("VERSION %08x", version.data));
  check.expect(config.done && config.data == (80u | 3u << 8 | 8u << 16), format("HW_CONFIG %08x", config.data));
  auto unmapped = h.apb.read(0x0FC);
  check.expect(unmapped.done && unmapped.error, "unmapped host offset 0x0FC answered without pslverr");
  auto ro = h.apb.write(ID, 1);
  check.expect(ro.done && ro.error, "write to ID not refused");
  for (int region = 12; region < 16; region++) {
    auto refused = h.apb.read(uint16_t(region << 12));
    check.expect(refused.done && refused.error && refused.waits == 0 && refused.data == 0,
                 format("region %d: err %d waits %d data %08x", region, refused.error, refused.waits, refused.data));
  }
  auto strobe = h.apb.write(IRQ_ENABLE, 0x3ffff, 0x7);
  check.expect(strobe.done && strobe.error && strobe.waits == 0, "pstrb 7 write not refused at once");
  check.expect(h.read(IRQ_ENABLE, check) == 0, "refused write changed IRQ_ENABLE");
  h.write(IRQ_ENABLE, 0xfffffff, check);
  check.expect(h.read(IRQ_ENABLE, check) == 0x3ffff, "IRQ_ENABLE keeps bits above 17");
  for (uint16_t reg : {STG_CARRIER, STG_CODE, STG_FRACTION, STG_START_LO, STG_START_HI}) {
    uint32_t value = h.rng();
    h.write(reg, value, check);
    check.expect(h.read(reg, check) == value, format("staging register %03x does not hold its value", reg));
  }
  h.finish(check);
  results.check("host_registers", check.ok(), check.why());
}

void register_forwarding(Host &h, drn::Results &results) {
  drn::Checker check;
  h.start();
  for (int region = 1; region < REGIONS; region++) {
    for (int delay : {1, 4, 8}) {
      h.units.delay[region] = delay;
      h.units.log.clear();
      uint16_t offset = uint16_t(0x10 + 4 * delay);
      uint32_t value = h.rng();
      auto write = h.apb.write(uint16_t(region << 12 | offset | 2), value);
      auto read = h.apb.read(uint16_t(region << 12 | offset));
      check.expect(write.done && !write.error && write.waits == delay + 1,
                   format("region %d delay %d: write waits %d err %d", region, delay, write.waits, write.error));
      check.expect(read.done && !read.error && read.data == value && read.waits == delay + 1,
                   format("region %d delay %d: read %08x waits %d", region, delay, read.data, read.waits));
      check.expect(h.units.log.size() == 2 && h.units.log[0].addr == offset && h.units.log[0].write &&
                       h.units.log[0].data == value && h.units.log[1].region == region,
                   format("region %d: forwarded request differs", region));
    }
    auto error = h.apb.read(uint16_t(region << 12 | 0xFF0));
    check.expect(error.done && error.error, format("region %d: unit error not passed on", region));
    h.units.delay[region] = 1;
  }

  // a unit that never answers
  h.units.silent[7] = true;
  uint32_t before = h.read(BUS_TIMEOUTS, check);
  auto lost = h.apb.read(0x7010);
  uint32_t after = h.read(BUS_TIMEOUTS, check);
  check.expect(lost.done && lost.error, "silent unit did not end in pslverr");
  check.expect(lost.waits >= 16 && lost.waits <= 18, format("silent unit ended after %d wait states", lost.waits));
  check.expect(after == before + 1, format("BUS_TIMEOUTS %u -> %u", before, after));
  h.units.silent[7] = false;
  auto next = h.apb.read(0x7000);
  check.expect(next.done && !next.error && next.data == (ID_BASE | 7), "region 7 unusable after a time-out");
  h.finish(check);
  results.check("register_forwarding", check.ok(), check.why());
}

void interrupts(Host &h, drn::Results &results) {
  drn::Checker check;
  h.start();
  auto &top = h.bench.top;
  for (int bit : {0, 7, 9, 14, 17}) {
    top.irq_src = 1u << bit;
    h.bench.step();
    top.irq_src = 0;
  }
  h.bench.step(3);
  uint32_t raw = h.read(IRQ_RAW, check);
  uint32_t expect = 1u << 0 | 1u << 7 | 1u << 9 | 1u << 14 | 1u << 17;
  check.expect(raw == expect, format("IRQ_RAW %05x, expected %05x", raw, expect));
  check.expect(!top.irq, "irq high with nothing enabled");
  h.write(IRQ_ENABLE, 1u << 9, check);
  h.bench.step(2);
  check.expect(top.irq, "irq low with an enabled raw bit");
  check.expect(h.read(IRQ_STATUS, check) == (1u << 9), "IRQ_STATUS is not raw AND enable");
  h.write(IRQ_RAW, 1u << 9, check);
  h.bench.step(2);
  check.expect(!top.irq, "irq high after its bit was cleared");
  check.expect(h.read(IRQ_RAW, check) == (expect & ~(1u << 9)), "write-one-to-clear cleared other bits");

  // a set held across the clearing write keeps the bit
  top.irq_src = 1u << 9;
  h.write(IRQ_RAW, 1u << 9, check);
  top.irq_src = 0;
  h.bench.step(2);
  check.expect(h.read(IRQ_RAW, check) & (1u << 9), "a set in the clearing cycle was lost");
  h.write(IRQ_RAW, 0x3ffff, check);
  h.bench.step(2);
  check.expect(h.read(IRQ_RAW, check) == 0, "IRQ_RAW not cleared");
  h.finish(check);
  results.check("interrupts", check.ok(), check.why());
}

void channel_commands(Host &h, drn::Results &results) {
  drn::Checker check;
  h.start();
  const auto &layout = drn::chan_cmd_layout();
  h.commands.done_delay = 40;
  h.commands.status = 0;
  h.write(STG_SELECT, 2 | 17 << 8 | 1 << 16, check);
  h.write(STG_TAPS, 0x1007 | 0x1015 << 16, check);
  h.write(STG_INIT, 0x1fff | 0x1b20 << 16, check);
  h.write(STG_OUT, 1 | 1 << 16, check);
  h.write(STG_LENGTH, 8190 | 10230 << 16, check);
  h.write(STG_CARRIER, 0x11223344, check);
  h.write(STG_CODE, 0x55667788, check);
  h.write(STG_FRACTION, 0x99aabbcc, check);
  h.write(STG_START_LO, 0xddeeff00, check);
  h.write(STG_START_HI, 0x00000012, check);
  h.write(CMD, 1 | 45 << 8, check);
  h.write(STG_CARRIER, 0, check);
  auto busy = h.read(CMD_STATUS, check);
  check.expect(busy & 1, "CMD_STATUS.BUSY not set after CMD");
  auto refused = h.apb.write(CMD, 2 | 3 << 8);
  check.expect(refused.error, "CMD while busy not refused");
  h.bench.step(60);
  check.expect(h.commands.accepted.size() == 1, format("%zu commands reached drn_trk", h.commands.accepted.size()));
  if (h.commands.accepted.size() == 1) {
    const Bits &cmd = h.commands.accepted[0];
    check.expect(layout.get(cmd, "op") == 1 && layout.get(cmd, "channel") == 45 && layout.get(cmd, "input_sel") == 2 &&
                     layout.get(cmd, "prn") == 17 && layout.get(cmd, "spacing") == 1,
                 "command word or selection differs");
    check.expect(layout.get(cmd, "carrier_word") == 0x11223344 && layout.get(cmd, "code_word") == 0x55667788 &&
                     layout.get(cmd, "code_fraction") == 0x99aabbcc &&
                     layout.get(cmd, "start_count") == 0x12ddeeff00ull,
                 "command words differ from the staging registers");
    uint64_t low = cmd.get(layout.lsb("code"), 56);
    uint64_t high = cmd.get(layout.lsb("code") + 56, 56);
    uint64_t expect_high = uint64_t(0x1007) << 42 | uint64_t(0x1015) << 28 | uint64_t(0x1fff) << 14 | 0x1b20;
    uint64_t expect_low = uint64_t(1) << 42 | uint64_t(1) << 28 | uint64_t(8190) << 14 | 10230;
    check.expect(low == expect_low && high == expect_high, "code parameters differ from the staging registers");
  }
  uint32_t status = h.read(CMD_STATUS, check);
  check.expect((status & 3) == 2 && ((status >> 8) & 0x7f) == 45 && ((status >> 4) & 7) == 0,
               format("CMD_STATUS %08x after completion", status));
  check.expect(h.read(IRQ_RAW, check) & (1u << IRQ_CMD_DONE), "IRQ_CMD_DONE not raised");
  auto none = h.apb.write(CMD, 0 | 3 << 8);
  check.expect(none.error, "CMD_NONE not refused");

  // a handover completion leaves the host command state alone
  h.commands.done(12, 2, false, 1);
  h.bench.step(4);
  status = h.read(CMD_STATUS, check);
  check.expect((status & 3) == 2 && ((status >> 8) & 0x7f) == 45, "handover completion changed CMD_STATUS");
  check.expect(h.read(IRQ_RAW, check) & (1u << IRQ_START_FAIL), "late handover start did not raise IRQ_START_FAIL");
  h.finish(check);
  results.check("channel_commands", check.ok(), check.why());
}

void ring_basic(Host &h, drn::Results &results) {
  drn::Checker check;
  h.start();
  h.setup_ring(0, 0x12'3456'0000ull, 4, check);
  h.offer_messages(40, 60);
  for (int round = 0; round < 40; round++) {
    h.bench.step(60);
    h.set_read(0, uint16_t(h.ring_read(0, WRITE, check)), check);
  }
  check.expect(h.wait_idle(20000), "ring did not go idle");
  h.compare_ring(0, check);
  check.expect(h.rings[0].published == 40, format("%llu of 40 published", (unsigned long long)h.rings[0].published));
  h.finish(check);
  results.check("ring_basic", check.ok(), check.why());
}

void ring_full_under_traffic(Host &h, drn::Results &results) {
  drn::Checker check;
  h.start();
  h.setup_ring(0, 0x8000, 2, check);
  h.offer_messages(12, 100);
  check.expect(h.wait_idle(20000), "ring did not go idle");
  h.compare_ring(0, check);
  check.expect(h.rings[0].published == 4, format("%llu published on a full ring of 4", (unsigned long long)h.rings[0].published));
  uint32_t full = h.ring_read(0, DROP_FULL, check);
  check.expect(full == 8, format("DROP_FULL %u, expected 8", full));
  check.expect(h.ring_read(0, STATUS, check) & (1 << 5), "STATUS.FULL not set");

  // software catches up and the ring fills again
  h.set_read(0, 4, check);
  h.offer_messages(6, 100);
  check.expect(h.wait_idle(20000), "ring did not go idle");
  h.compare_ring(0, check);
  check.expect(h.rings[0].published == 8, format("%llu published after R moved", (unsigned long long)h.rings[0].published));
  h.finish(check);
  results.check("ring_full_under_traffic", check.ok(), check.why());
}

void ring_random_backpressure(Host &h, drn::Results &results, uint32_t seed) {
  drn::Checker check;
  drn::AxiConfig config;
  config.aw_ready_percent = 30;
  config.w_ready_percent = 40;
  config.b_valid_percent = 30;
  config.b_delay_max = 40;
  config.seed = seed;
  h.start(config);
  h.setup_ring(0, 0x4000'0000ull, 3, check);
  h.setup_ring(1, 0x4010'0000ull, 4, check);
  std::mt19937 rng(seed);
  for (int round = 0; round < 30; round++) {
    h.offer_messages(1 + rng() % 6, 1 + rng() % 80);
    if (round % 3 == 0) h.offer_epoch(4 + rng() % 6, 1 + rng() % 30);
    h.bench.step(200 + rng() % 400);
    for (int ring = 0; ring < 2; ring++) {
      if (rng() % 3 == 0) continue;
      h.set_read(ring, uint16_t(h.ring_read(ring, WRITE, check)), check);
    }
  }
  check.expect(h.wait_idle(100000), "rings did not go idle");
  h.compare_ring(0, check);
  h.compare_ring(1, check);
  check.expect(h.axi.max_outstanding_seen >= 2, format("at most %d bursts outstanding", h.axi.max_outstanding_seen));
  check.expect(h.rings[0].published > 20 && h.rings[1].published > 10, "too few entries published to mean anything");
  h.finish(check);
  results.check(format("ring_random_backpressure_%u", seed), check.ok(), check.why());
}

// four bursts outstanding, the k-th of them answered with SLVERR
void ring_slverr(Host &h, drn::Results &results, int failing, const char *name) {
  drn::Checker check;
  drn::AxiConfig config;
  config.b_delay_min = 300;
  config.b_delay_max = 300;
  h.start(config);
  h.setup_ring(0, 0x2000, 4, check);
  h.ring_write(0, WMARK, 0, check);
  h.offer_messages(2, 30);
  check.expect(h.wait_idle(5000), "first entries not written");
  uint64_t first = h.axi.aw_count;
  h.axi.response_for = [first, failing](const drn::AxiBurst &burst) {
    return burst.ordinal == first + uint64_t(failing) ? drn::AXI_SLVERR : drn::AXI_OKAY;
  };
  h.offer_messages(4, 1);
  h.bench.step(200);
  uint32_t status = h.ring_read(0, STATUS, check);
  check.expect(((status >> 8) & 7) == 4, format("%u bursts outstanding, expected 4", (status >> 8) & 7));
  check.expect(h.wait_idle(5000), "ring did not drain");
  h.axi.response_for = nullptr;
  status = h.ring_read(0, STATUS, check);
  check.expect((status & STATUS_HALTED) && (status & STATUS_IDLE) && !(status & STATUS_DRAINING),
               format("STATUS %03x after the error", status));
  check.expect(h.read(IRQ_RAW, check) & (1u << IRQ_MSG_HALT), "IRQ_MSG_HALT not raised");
  h.compare_ring(0, check);
  check.expect(h.rings[0].published == uint64_t(2 + failing), format("%llu published", (unsigned long long)h.rings[0].published));
  check.expect(h.rings[0].bus_drops == uint64_t(4 - failing), format("%llu bus drops", (unsigned long long)h.rings[0].bus_drops));

  // entries while halted are dropped, then the ring resumes at W
  h.offer_messages(2, 20);
  check.expect(h.wait_idle(5000), "halted ring did not drop");
  check.expect(h.ring_read(0, DROP_OFF, check) == 2, "entries offered while halted not counted as DROP_OFF");
  h.ring_write(0, CTRL, 1 | 4, check);
  h.rings[0].resume_after_error();
  h.bench.step(4);
  h.offer_messages(3, 20);
  check.expect(h.wait_idle(5000), "resumed ring did not go idle");
  h.compare_ring(0, check);
  check.expect(h.rings[0].published == uint64_t(5 + failing), "resumed ring did not publish");
  h.finish(check);
  results.check(name, check.ok(), check.why());
}

void ring_reset_outstanding(Host &h, drn::Results &results) {
  drn::Checker check;
  drn::AxiConfig config;
  config.b_delay_min = 400;
  config.b_delay_max = 400;
  h.start(config);
  h.setup_ring(0, 0x6000, 3, check);
  h.offer_messages(3, 1);
  h.bench.step(150);
  h.set_read(0, 2, check);
  h.ring_write(0, CTRL, 1 | 2, check);
  uint32_t status = h.ring_read(0, STATUS, check);
  check.expect(status & STATUS_RESET_PENDING, format("STATUS %03x: reset not pending with bursts outstanding", status));
  check.expect(h.ring_read(0, CTRL, check) & 2, "CTRL.RESET does not read 1 while pending");
  h.offer_messages(2, 5);
  check.expect(h.wait_idle(5000), "ring did not go idle");
  h.ring_reset_done(0);
  h.bench.step(4);
  status = h.ring_read(0, STATUS, check);
  check.expect(!(status & STATUS_RESET_PENDING) && (status & STATUS_IDLE), format("STATUS %03x after the reset", status));
  check.expect(h.ring_read(0, ISSUE, check) == 0 && h.ring_read(0, WRITE, check) == 0 && h.ring_read(0, READ, check) == 0,
               "indices not zero after the ring reset");
  check.expect(h.ring_read(0, DROP_OFF, check) == 2, "entries during the pending reset not counted as DROP_OFF");
  check.expect(h.ring_read(0, PUBLISHED, check) == 3, "late OKAYs of the reset ring not published");

  // the ring starts again at slot 0
  h.offer_messages(2, 20);
  check.expect(h.wait_idle(5000), "ring did not go idle after the reset");
  h.replay();
  for (const auto &text : h.rings[0].errors) check.fail(text);
  check.expect(h.ring_read(0, WRITE, check) == 2, "entries after the reset not published from slot 0");
  h.finish(check);
  results.check("ring_reset_outstanding", check.ok(), check.why());
}

void ring_disable_outstanding(Host &h, drn::Results &results) {
  drn::Checker check;
  drn::AxiConfig config;
  config.b_delay_min = 400;
  config.b_delay_max = 400;
  h.start(config);
  h.setup_ring(0, 0x9000, 3, check);
  h.offer_messages(3, 1);
  h.bench.step(150);
  h.ring_write(0, CTRL, 0, check);
  auto base = h.apb.write(RING_BLOCK[0] + BASE_LO, 0x7000);
  check.expect(!base.error, "BASE_LO write refused while disabled");
  h.ring_write(0, BASE_LO, 0x9000, check);
  h.offer_messages(2, 5);
  h.ring_write(0, CTRL, 1, check);
  uint32_t status = h.ring_read(0, STATUS, check);
  check.expect(!(status & STATUS_RUNNING), format("STATUS %03x: running with bursts outstanding", status));
  auto refused = h.apb.write(RING_BLOCK[0] + SIZE, 5);
  check.expect(refused.error, "SIZE write accepted while enabled");
  check.expect(h.wait_idle(5000), "ring did not go idle");
  h.compare_ring(0, check);
  check.expect(h.rings[0].published == 3, "OKAYs after the disable did not advance W");
  check.expect(h.ring_read(0, DROP_OFF, check) == 2, "entries while disabled not counted as DROP_OFF");
  h.offer_messages(2, 20);
  check.expect(h.wait_idle(5000), "re-enabled ring did not go idle");
  h.compare_ring(0, check);
  check.expect(h.rings[0].published == 5, "re-enabled ring did not publish");
  h.finish(check);
  results.check("ring_disable_outstanding", check.ok(), check.why());
}

void fifo_full_drops(Host &h, drn::Results &results) {
  drn::Checker check;
  drn::AxiConfig config;
  config.aw_ready_percent = 0;
  h.start(config);
  h.setup_ring(0, 0x10000, 6, check);
  h.offer_messages(20, 1);
  h.bench.step(200);
  h.axi.configure(drn::AxiConfig{});
  check.expect(h.wait_idle(20000), "ring did not go idle");
  h.compare_ring(0, check);
  uint32_t fifo = h.ring_read(0, DROP_FIFO, check);
  check.expect(fifo > 0 && fifo + h.rings[0].published == 20,
               format("DROP_FIFO %u with %llu published", fifo, (unsigned long long)h.rings[0].published));
  h.finish(check);
  results.check("fifo_full_drops", check.ok(), check.why());
}

void meas_overrun(Host &h, drn::Results &results) {
  drn::Checker check;
  drn::AxiConfig config;
  config.aw_ready_percent = 0;
  h.start(config);
  h.setup_ring(1, 0x20000, 5, check);
  h.offer_epoch(10, 2);
  h.bench.step(100);
  h.offer_epoch(3, 2);
  h.bench.step(20);
  h.axi.configure(drn::AxiConfig{});
  check.expect(h.wait_idle(20000), "ring did not go idle");
  h.compare_ring(1, check);
  uint32_t overrun = h.ring_read(1, DROP_OVERRUN, check);
  check.expect(overrun > 0, "no overrun counted for an old epoch");
  check.expect(h.ring_read(1, DROP_FIFO, check) == 0, "DROP_FIFO of the measurement ring is not zero");
  for (const auto &burst : h.axi.log) {
    if (burst.beats == 8 && burst.data[6] != 0) check.fail("measurement beat 6 not zero");
  }
  h.finish(check);
  results.check("meas_overrun", check.ok(), check.why());
}

void watermark_interrupt(Host &h, drn::Results &results) {
  drn::Checker check;
  h.start();
  h.setup_ring(0, 0x50000, 4, check);
  h.ring_write(0, WMARK, 3, check);
  for (int entry = 1; entry <= 4; entry++) {
    h.offer_messages(1, 1);
    check.expect(h.wait_idle(3000), "entry not written");
    bool raised = h.read(IRQ_RAW, check) & (1u << 10);
    check.expect(raised == (entry >= 3), format("IRQ_MSG_RING %d after entry %d with WMARK 3", raised, entry));
    h.write(IRQ_RAW, 1u << 10, check);
  }
  h.set_read(0, 4, check);
  h.ring_write(0, WMARK, 0, check);
  h.offer_messages(1, 1);
  check.expect(h.wait_idle(3000), "entry not written");
  check.expect(h.read(IRQ_RAW, check) & (1u << 10), "WMARK 0 did not raise IRQ_MSG_RING on an advance");
  h.compare_ring(0, check);
  h.finish(check);
  results.check("watermark_interrupt", check.ok(), check.why());
}

// both rings waiting: bursts alternate, message ring first
void round_robin(Host &h, drn::Results &results) {
  drn::Checker check;
  drn::AxiConfig config;
  config.aw_ready_percent = 0;
  h.start(config);
  h.setup_ring(0, 0x60000, 4, check);
  h.setup_ring(1, 0x61000, 4, check);
  h.offer_messages(3, 1);
  h.offer_epoch(3, 1);
  h.bench.step(60);
  h.axi.configure(drn::AxiConfig{});
  check.expect(h.wait_idle(5000), "rings did not go idle");
  h.compare_ring(0, check);
  h.compare_ring(1, check);
  std::string order;
  for (const auto &burst : h.axi.log) order += burst.beats == 16 ? 'M' : 'E';
  check.expect(order == "MEMEME", "burst order " + order + ", expected MEMEME");
  h.finish(check);
  results.check("round_robin", check.ok(), check.why());
}

void reset_mid_traffic(Host &h, drn::Results &results) {
  drn::Checker check;
  drn::AxiConfig config;
  config.w_ready_percent = 50;
  config.b_delay_max = 30;
  h.start(config);
  h.setup_ring(0, 0x30000, 3, check);
  h.setup_ring(1, 0x31000, 3, check);
  h.offer_messages(10, 3);
  h.offer_epoch(6, 3);
  h.bench.step(70);
  auto &top = h.bench.top;
  h.bench.assert_reset();
  h.apb.idle();
  for (int cycle = 0; cycle < 5; cycle++) {
    top.eval();
    check.expect(!top.pready && !top.awvalid && !top.wvalid && !top.bready && !top.msg_ready && !top.meas_ready &&
                     !top.cmd_valid && !top.irq,
                 "outputs active during reset");
    h.bench.step();
  }
  top.rst_n = 1;
  top.eval();
  check.expect(!top.msg_ready && !top.meas_ready && !top.bready, "ready high in the first cycle after reset");
  auto id = h.apb.read(ID);
  check.expect(id.done && !id.error && id.data == ID_BASE, "first-cycle access after reset failed");
  check.expect(top.msg_ready && top.bready, "msg_ready or bready still low after the first cycle");
  drn::Checker regs;
  for (int ring = 0; ring < 2; ring++) {
    check.expect(h.ring_read(ring, CTRL, regs) == 0, "CTRL not cleared by reset");
    check.expect(h.ring_read(ring, STATUS, regs) == STATUS_IDLE, "STATUS not at its reset value");
    for (uint16_t reg : {ISSUE, WRITE, READ, OFFERED, PUBLISHED, DROPPED, DROP_BUS})
      check.expect(h.ring_read(ring, reg, regs) == 0, format("ring %d register %02x not cleared by reset", ring, reg));
  }
  for (const auto &text : regs.reasons) check.fail(text);
  for (auto &ring : h.rings) ring = drn::RingModel(&ring == &h.rings[0] ? drn::RING_MSG : drn::RING_MEAS,
                                                   &ring == &h.rings[0] ? 16 : 8);
  h.axi.log.clear();
  h.replayed = 0;
  h.setup_ring(0, 0x30000, 3, check);
  h.offer_messages(4, 40);
  check.expect(h.wait_idle(5000), "ring unusable after reset");
  h.compare_ring(0, check);
  check.expect(h.rings[0].published == 4, "ring did not publish after reset");
  h.finish(check);
  results.check("reset_mid_traffic", check.ok(), check.why());
}

// meeting requests are placed by cycle. A register write is placed in the cycle the register file
// sees it, ring registers like CMD because the chapter gives them no other cycle, a grant in the
// cycle before its awvalid rises and a response at its B handshake.

void cmd_at_completion(Host &h, drn::Results &results) {
  drn::Checker check;
  const auto &layout = drn::chan_cmd_layout();
  for (int shift = -3; shift <= 3; shift++) {
    std::string at = format("shift %+d: ", shift);
    h.start();
    h.commands.auto_done = false;
    h.commands.accepted.clear();
    h.commands.accepted_cycles.clear();
    uint64_t first_setup = h.bench.cycle;
    h.write(CMD, 1 | 5 << 8, check);
    bool sent = h.commands.accepted_cycles.size() == 1 && h.commands.accepted_cycles[0] == first_setup + 2;
    if (!check.expect(sent, at + "first command not accepted two cycles after its setup phase")) continue;

    // completion in cycle `completion`, second CMD write seen in completion + shift
    uint64_t completion = h.bench.cycle + 12;
    h.commands.done(5, 0, true, 12);
    if (!h.reach(completion + shift, check, at + "CMD")) continue;
    uint64_t setup = h.bench.cycle;
    auto second = h.apb.write(CMD, 2 | 9 << 8);
    h.bench.step(4);
    uint32_t status = h.read(CMD_STATUS, check);
    uint32_t last = h.read(CMD, check);

    bool refused = shift <= 0;
    check.expect(second.done && second.error == refused,
                 at + format("CMD write %s", second.error ? "refused" : "accepted"));
    if (refused) {
      check.expect((status & 3) == 2 && ((status >> 8) & 0x7f) == 5,
                   at + format("CMD_STATUS %08x after the refused write", status));
      check.expect(h.commands.accepted.size() == 1, at + "refused command reached drn_trk");
      check.expect(last == (1u | 5u << 8), at + format("CMD reads %08x", last));
    } else {
      check.expect((status & 3) == 1, at + format("CMD_STATUS %08x after the accepted write", status));
      bool second_sent = h.commands.accepted.size() == 2 && h.commands.accepted_cycles[1] == setup + 2 &&
                         layout.get(h.commands.accepted[1], "op") == 2 &&
                         layout.get(h.commands.accepted[1], "channel") == 9;
      check.expect(second_sent, at + "second command not sent two cycles after its setup phase");
      check.expect(last == (2u | 9u << 8), at + format("CMD reads %08x", last));
    }
    check.expect(h.read(IRQ_RAW, check) & (1u << IRQ_CMD_DONE), at + "IRQ_CMD_DONE not raised");
  }
  h.commands.auto_done = true;
  h.finish(check);
  results.check("cmd_at_completion", check.ok(), check.why());
}

// the head entry meets a full ring, and the READ write that makes room is seen around its check
void read_at_full_check(Host &h, drn::Results &results) {
  drn::Checker check;
  constexpr uint64_t BASE = 0x7000;
  constexpr uint64_t OFFER = 40;
  auto prepare = [&]() {
    h.start();
    h.setup_ring(0, BASE, 1, check);
    h.offer_messages(2, 1);
    check.expect(h.wait_idle(3000), "first two entries not written");
    return h.bench.cycle;
  };

  // first cycle of the third entry at the head, granted at once when there is room
  uint64_t origin = prepare();
  h.set_read(0, 1, check);
  h.source.msg.push_back({origin + OFFER, h.message(h.next_tag++)});
  check.expect(h.wait_idle(3000), "third entry not written with room made early");
  if (!check.expect(h.axi.log.size() == 3, format("%zu bursts with room made early", h.axi.log.size()))) {
    results.check("read_at_full_check", false, check.why());
    return;
  }
  uint64_t head = h.axi.log[2].aw_cycle - 1 - origin;

  for (int shift = -3; shift <= 3; shift++) {
    std::string at = format("shift %+d: ", shift);
    origin = prepare();
    h.source.msg.push_back({origin + OFFER, h.message(h.next_tag++)});
    uint64_t seen = origin + head + shift;
    if (!h.reach_ring(seen, check, at + "READ")) continue;
    h.ring_write(0, READ, 1, check);
    h.read_history[0].push_back({seen + 1, 1});
    check.expect(h.wait_idle(3000), at + "ring did not go idle");

    bool issued = shift < 0;
    check.expect(h.axi.log.size() == (issued ? 3u : 2u), at + format("%zu bursts", h.axi.log.size()));
    if (issued && h.axi.log.size() == 3)
      check.expect(h.axi.log[2].aw_cycle == origin + head + 1, at + "third entry granted in another cycle");
    uint32_t full = h.ring_read(0, DROP_FULL, check);
    check.expect(full == (issued ? 0u : 1u), at + format("DROP_FULL %u", full));
    h.compare_ring(0, check);
  }
  h.finish(check);
  results.check("read_at_full_check", check.ok(), check.why());
}

// READ write seen around the B handshake of an OKAY that advances W past the watermark
void read_at_okay(Host &h, drn::Results &results) {
  drn::Checker check;
  drn::AxiConfig config;
  config.b_delay_min = 30;
  config.b_delay_max = 30;
  constexpr uint16_t WATERMARK = 2;
  auto &top = h.bench.top;
  auto prepare = [&]() {
    h.start(config);
    h.setup_ring(0, 0x8000, 4, check);
    h.ring_write(0, WMARK, WATERMARK, check);
    h.write(IRQ_ENABLE, 1u << IRQ_MSG_RING, check);
    h.offer_messages(1, 1);
    check.expect(h.wait_idle(3000), "first entry not written");
    check.expect(!(h.read(IRQ_RAW, check) & (1u << IRQ_MSG_RING)), "advance interrupt below the watermark");
    uint64_t origin = h.bench.cycle;
    h.source.msg.push_back({origin + 10, h.message(h.next_tag++)});
    return origin;
  };

  uint64_t origin = prepare();
  check.expect(h.wait_idle(3000), "second entry not written");
  if (!check.expect(h.axi.log.size() == 2, format("%zu bursts in the timing run", h.axi.log.size()))) {
    results.check("read_at_okay", false, check.why());
    return;
  }
  uint64_t okay = h.axi.log[1].b_cycle - origin;

  for (int shift = -3; shift <= 3; shift++) {
    std::string at = format("shift %+d: ", shift);
    origin = prepare();
    uint64_t rise = 0;
    h.bench.at_edge = [&] {
      if (top.irq && !rise) rise = h.bench.cycle;
    };
    uint64_t seen = origin + okay + shift;
    if (!h.reach_ring(seen, check, at + "READ")) continue;
    h.ring_write(0, READ, 1, check);
    check.expect(h.wait_idle(3000), at + "ring did not go idle");
    h.bench.step(8);
    h.bench.at_edge = nullptr;
    if (!check.expect(h.axi.log.size() == 2 && h.axi.log[1].b_cycle == origin + okay, at + "OKAY moved")) continue;

    // the compare takes R as it was before the OKAY cycle
    h.replay();
    auto &model = h.rings[0];
    model.write_read_index(seen < origin + okay ? 1 : 0);
    bool raised = model.passes_watermark(WATERMARK);
    bool raw = h.read(IRQ_RAW, check) & (1u << IRQ_MSG_RING);
    check.expect(raw == raised, at + format("IRQ_MSG_RING %d, model %d", raw, raised));
    if (raised)
      check.expect(rise == origin + okay + 3, at + format("irq rose %lld cycles after the B handshake",
                                                          (long long)(rise - origin - okay)));
    else
      check.expect(rise == 0, at + "irq rose without an advance interrupt");
    check.expect(h.ring_read(0, READ, check) == 1, at + "READ lost");
  }
  h.finish(check);
  results.check("read_at_okay", check.ok(), check.why());
}

// READ write seen around the completion of a ring reset that waited for its last response
void read_at_ring_reset(Host &h, drn::Results &results) {
  drn::Checker check;
  drn::AxiConfig config;
  config.b_delay_min = 200;
  config.b_delay_max = 200;
  constexpr uint64_t BASE = 0x6000;
  constexpr uint16_t SOFTWARE_READ = 5;
  auto prepare = [&]() {
    h.start(config);
    h.setup_ring(0, BASE, 3, check);
    h.offer_messages(2, 1);
    h.bench.step(60);
    h.ring_write(0, CTRL, 1 | 2, check);
    return h.bench.cycle;
  };

  uint64_t origin = prepare();
  check.expect(h.wait_idle(3000), "ring did not go idle");
  if (!check.expect(h.axi.log.size() == 2, format("%zu bursts in the timing run", h.axi.log.size()))) {
    results.check("read_at_ring_reset", false, check.why());
    return;
  }
  // the first cycle with nothing outstanding follows the last B handshake
  uint64_t completion = h.axi.log[1].b_cycle + 1 - origin;

  for (int shift = -3; shift <= 3; shift++) {
    std::string at = format("shift %+d: ", shift);
    origin = prepare();
    uint64_t seen = origin + completion + shift;
    if (!h.reach_ring(seen, check, at + "READ")) continue;
    h.ring_write(0, READ, SOFTWARE_READ, check);
    check.expect(h.wait_idle(3000), at + "ring did not go idle");
    h.bench.step(4);
    if (!check.expect(h.axi.log.size() == 2 && h.axi.log[1].b_cycle + 1 == origin + completion,
                      at + "last response moved"))
      continue;

    uint16_t expect = shift <= 0 ? 0 : SOFTWARE_READ;
    uint32_t read = h.ring_read(0, READ, check);
    check.expect(read == expect, at + format("READ %u, expected %u", read, expect));
    check.expect(!(h.ring_read(0, STATUS, check) & STATUS_RESET_PENDING), at + "reset still pending");
    check.expect(h.ring_read(0, PUBLISHED, check) == 2, at + "responses during the reset not published");

    // an R ahead of I after the reset makes the ring full
    h.replay();
    h.rings[0].reset_ring();
    h.read_history[0].clear();
    h.read_history[0].push_back({h.bench.cycle, expect});
    h.offer_messages(1, 1);
    check.expect(h.wait_idle(3000), at + "entry after the reset not handled");
    h.compare_ring(0, check);
    uint32_t full = h.ring_read(0, DROP_FULL, check);
    check.expect(full == (expect ? 1u : 0u), at + format("DROP_FULL %u", full));
    if (!expect)
      check.expect(h.axi.log.size() == 3 && h.axi.log.back().addr == BASE, at + "entry after the reset not in slot 0");
  }
  h.finish(check);
  results.check("read_at_ring_reset", check.ok(), check.why());
}

// second entry granted around the cycle the first one's SLVERR arrives
void grant_at_error(Host &h, drn::Results &results) {
  drn::Checker check;
  drn::AxiConfig config;
  config.b_delay_min = 40;
  config.b_delay_max = 40;
  constexpr uint64_t BASE = 0xA000;
  constexpr uint64_t OFFER = 5;
  auto prepare = [&]() {
    h.start(config);
    uint64_t failing = h.axi.aw_count;
    h.axi.response_for = [failing](const drn::AxiBurst &burst) {
      return burst.ordinal == failing ? drn::AXI_SLVERR : drn::AXI_OKAY;
    };
    h.setup_ring(0, BASE, 4, check);
    uint64_t origin = h.bench.cycle;
    h.source.msg.push_back({origin + OFFER, h.message(h.next_tag++)});
    return origin;
  };

  uint64_t origin = prepare();
  check.expect(h.wait_idle(3000), "ring did not go idle");
  if (!check.expect(h.axi.log.size() == 1, format("%zu bursts in the timing run", h.axi.log.size()))) {
    h.axi.response_for = nullptr;
    results.check("grant_at_error", false, check.why());
    return;
  }
  uint64_t lag = h.axi.log[0].aw_cycle - 1 - (origin + OFFER);
  uint64_t error = h.axi.log[0].b_cycle - origin;

  for (int shift = -3; shift <= 3; shift++) {
    std::string at = format("shift %+d: ", shift);
    origin = prepare();
    h.source.msg.push_back({origin + error + shift - lag, h.message(h.next_tag++)});
    check.expect(h.wait_idle(3000), at + "ring did not drain");
    bool granted = shift <= 0;
    if (!check.expect(h.axi.log.size() >= 1 && h.axi.log[0].b_cycle == origin + error, at + "error moved")) continue;
    check.expect(h.axi.log.size() == (granted ? 2u : 1u), at + format("%zu bursts", h.axi.log.size()));
    if (granted && h.axi.log.size() == 2)
      check.expect(h.axi.log[1].aw_cycle == origin + error + shift + 1,
                   at + format("second entry granted %lld cycles from the error",
                               (long long)(h.axi.log[1].aw_cycle - 1 - origin - error)));

    uint32_t status = h.ring_read(0, STATUS, check);
    check.expect((status & STATUS_HALTED) && (status & STATUS_IDLE) && !(status & STATUS_DRAINING),
                 at + format("STATUS %03x", status));
    uint32_t bus = h.ring_read(0, DROP_BUS, check);
    uint32_t off = h.ring_read(0, DROP_OFF, check);
    check.expect(bus == (granted ? 2u : 1u) && off == (granted ? 0u : 1u),
                 at + format("DROP_BUS %u DROP_OFF %u", bus, off));
    h.compare_ring(0, check);

    // the ring goes on from W
    h.ring_write(0, CTRL, 1 | 4, check);
    h.rings[0].resume_after_error();
    h.offer_messages(1, 1);
    check.expect(h.wait_idle(3000), at + "resumed ring did not go idle");
    h.compare_ring(0, check);
    check.expect(h.axi.log.back().addr == BASE && h.axi.log.back().resp == drn::AXI_OKAY,
                 at + "entry after the resume not written to slot 0");
  }
  h.axi.response_for = nullptr;
  h.finish(check);
  results.check("grant_at_error", check.ok(), check.why());
}

// RESUME seen around the cycle of an error response with nothing else outstanding
void resume_at_error(Host &h, drn::Results &results) {
  drn::Checker check;
  drn::AxiConfig config;
  config.b_delay_min = 40;
  config.b_delay_max = 40;
  constexpr uint64_t BASE = 0xC000;
  auto prepare = [&]() {
    h.start(config);
    uint64_t failing = h.axi.aw_count;
    h.axi.response_for = [failing](const drn::AxiBurst &burst) {
      return burst.ordinal == failing ? drn::AXI_SLVERR : drn::AXI_OKAY;
    };
    h.setup_ring(0, BASE, 4, check);
    uint64_t origin = h.bench.cycle;
    h.source.msg.push_back({origin + 5, h.message(h.next_tag++)});
    return origin;
  };

  uint64_t origin = prepare();
  check.expect(h.wait_idle(3000), "ring did not go idle");
  if (!check.expect(h.axi.log.size() == 1, format("%zu bursts in the timing run", h.axi.log.size()))) {
    h.axi.response_for = nullptr;
    results.check("resume_at_error", false, check.why());
    return;
  }
  uint64_t error = h.axi.log[0].b_cycle - origin;

  for (int shift = -3; shift <= 3; shift++) {
    std::string at = format("shift %+d: ", shift);
    origin = prepare();
    uint64_t seen = origin + error + shift;
    if (!h.reach_ring(seen, check, at + "RESUME")) continue;
    h.ring_write(0, CTRL, 1 | 4, check);
    check.expect(h.wait_idle(3000), at + "ring did not go idle");
    h.bench.step(4);
    if (!check.expect(h.axi.log.size() == 1 && h.axi.log[0].b_cycle == origin + error, at + "error moved")) continue;

    bool halted = shift <= 0;
    uint32_t status = h.ring_read(0, STATUS, check);
    check.expect(bool(status & STATUS_HALTED) == halted, at + format("STATUS %03x", status));
    check.expect(h.read(IRQ_RAW, check) & (1u << IRQ_MSG_HALT), at + "IRQ_MSG_HALT not raised");

    h.replay();
    if (!halted) h.rings[0].resume_after_error();
    h.offer_messages(1, 1);
    check.expect(h.wait_idle(3000), at + "entry after the error not handled");
    h.compare_ring(0, check);
    uint32_t off = h.ring_read(0, DROP_OFF, check);
    check.expect(off == (halted ? 1u : 0u), at + format("DROP_OFF %u", off));
    if (!halted)
      check.expect(h.axi.log.size() == 2 && h.axi.log[1].addr == BASE, at + "entry after the resume not in slot 0");
  }
  h.axi.response_for = nullptr;
  h.finish(check);
  results.check("resume_at_error", check.ok(), check.why());
}

// second of four outstanding bursts fails, RESUME is written while the other two drain
void resume_while_draining(Host &h, drn::Results &results) {
  drn::Checker check;
  drn::AxiConfig config;
  config.b_delay_min = 150;
  config.b_delay_max = 150;
  constexpr uint64_t BASE = 0xD000;
  auto prepare = [&]() {
    h.start(config);
    uint64_t failing = h.axi.aw_count + 1;
    h.axi.response_for = [failing](const drn::AxiBurst &burst) {
      return burst.ordinal == failing ? drn::AXI_SLVERR : drn::AXI_OKAY;
    };
    h.setup_ring(0, BASE, 4, check);
    uint64_t origin = h.bench.cycle;
    for (int n = 0; n < 4; n++) h.source.msg.push_back({origin + 5 + n, h.message(h.next_tag++)});
    return origin;
  };

  uint64_t origin = prepare();
  check.expect(h.wait_idle(5000), "ring did not go idle");
  if (!check.expect(h.axi.log.size() == 4, format("%zu bursts in the timing run", h.axi.log.size()))) {
    h.axi.response_for = nullptr;
    results.check("resume_while_draining", false, check.why());
    return;
  }
  uint64_t error = h.axi.log[1].b_cycle - origin;
  uint64_t last = h.axi.log[3].b_cycle - origin;

  std::vector<int64_t> points = {int64_t(error) + 1};
  for (int shift = -3; shift <= 3; shift++) points.push_back(int64_t(last) + shift);
  for (int64_t point : points) {
    std::string at = format("RESUME %lld cycles after the error: ", (long long)(point - int64_t(error)));
    origin = prepare();
    uint64_t seen = origin + uint64_t(point);
    if (!h.reach_ring(seen, check, at + "RESUME")) continue;
    h.ring_write(0, CTRL, 1 | 4, check);

    // early in the drain HALTED is already clear and entries still go to DROP_OFF
    bool early = seen + 12 < origin + last;
    if (early) {
      uint32_t status = h.ring_read(0, STATUS, check);
      check.expect(!(status & STATUS_HALTED) && (status & STATUS_DRAINING) && !(status & STATUS_RUNNING),
                   at + format("STATUS %03x while draining", status));
      h.offer_messages(1, 1);
    }
    check.expect(h.wait_idle(5000), at + "ring did not drain");
    h.bench.step(4);
    if (!check.expect(h.axi.log.size() == 4 && h.axi.log[3].b_cycle == origin + last, at + "responses moved")) continue;
    uint32_t status = h.ring_read(0, STATUS, check);
    check.expect(!(status & (STATUS_HALTED | STATUS_DRAINING)) && (status & STATUS_IDLE),
                 at + format("STATUS %03x after the drain", status));
    check.expect(h.read(IRQ_RAW, check) & (1u << IRQ_MSG_HALT), at + "IRQ_MSG_HALT not raised");
    uint32_t off = h.ring_read(0, DROP_OFF, check);
    check.expect(off == (early ? 1u : 0u), at + format("DROP_OFF %u", off));

    h.replay();
    h.rings[0].resume_after_error();
    h.offer_messages(1, 1);
    check.expect(h.wait_idle(3000), at + "resumed ring did not go idle");
    h.compare_ring(0, check);
    check.expect(h.ring_read(0, DROP_BUS, check) == 3, at + "DROP_BUS is not 3");
    check.expect(h.axi.log.size() == 5 && h.axi.log[4].addr == BASE + 128, at + "entry after the drain not in slot 1");
  }
  h.axi.response_for = nullptr;
  h.finish(check);
  results.check("resume_while_draining", check.ok(), check.why());
}

// record of a new epoch taken around the grant of the second of three old-epoch entries
void epoch_at_grant(Host &h, drn::Results &results) {
  drn::Checker check;
  constexpr int OLD = 3;
  uint64_t old_count = 0;
  auto prepare = [&]() {
    h.start();
    h.setup_ring(1, 0xE000, 4, check);
    uint64_t origin = h.bench.cycle;
    old_count = h.meas_epoch += 61380;
    for (int n = 0; n < OLD; n++) h.source.meas.push_back({origin + 5 + n, h.measurement(old_count, n, true)});
    return origin;
  };

  uint64_t origin = prepare();
  check.expect(h.wait_idle(3000), "ring did not go idle");
  if (!check.expect(h.axi.log.size() == OLD, format("%zu bursts in the timing run", h.axi.log.size()))) {
    results.check("epoch_at_grant", false, check.why());
    return;
  }
  std::vector<uint64_t> grant;
  for (const auto &burst : h.axi.log) grant.push_back(burst.aw_cycle - 1 - origin);

  for (int shift = -3; shift <= 3; shift++) {
    std::string at = format("shift %+d: ", shift);
    origin = prepare();
    uint64_t arrival = grant[1] + shift;
    Bits record = h.measurement(old_count + 61380, 7, true);
    h.source.meas.push_back({origin + arrival, record});
    check.expect(h.wait_idle(3000), at + "ring did not go idle");
    check.expect(h.source.meas_taken == origin + arrival, at + "new epoch not taken in its cycle");

    // old entries granted up to the arrival cycle are written, the new one follows them
    size_t written = 0;
    for (uint64_t cycle : grant) written += cycle <= arrival;
    check.expect(h.axi.log.size() == written + 1, at + format("%zu bursts, expected %zu", h.axi.log.size(), written + 1));
    for (size_t n = 0; n < written && n < h.axi.log.size(); n++)
      check.expect(h.axi.log[n].aw_cycle == origin + grant[n] + 1, at + format("old entry %zu granted elsewhere", n));
    if (!h.axi.log.empty())
      check.expect(h.axi.log.back().data == meas_entry(record), at + "last burst is not the new epoch");
    uint32_t overrun = h.ring_read(1, DROP_OVERRUN, check);
    check.expect(overrun == OLD - written, at + format("DROP_OVERRUN %u, expected %zu", overrun, OLD - written));
    h.compare_ring(1, check);
  }
  h.finish(check);
  results.check("epoch_at_grant", check.ok(), check.why());
}

// one-cycle bvalid while no burst is outstanding, after a response or ahead of a grant
void stray_bvalid(Host &h, drn::Results &results) {
  drn::Checker check;
  constexpr uint64_t BASE = 0xF000;
  auto &top = h.bench.top;
  auto prepare = [&]() {
    h.start();
    h.setup_ring(0, BASE, 4, check);
    uint64_t origin = h.bench.cycle;
    h.source.msg.push_back({origin + 5, h.message(h.next_tag++)});
    return origin;
  };

  uint64_t origin = prepare();
  check.expect(h.wait_idle(3000), "ring did not go idle");
  if (!check.expect(h.axi.log.size() == 1, format("%zu bursts in the timing run", h.axi.log.size()))) {
    results.check("stray_bvalid", false, check.why());
    return;
  }
  uint64_t lag = h.axi.log[0].aw_cycle - 1 - (origin + 5);
  uint64_t response = h.axi.log[0].b_cycle - origin;

  struct Case {
    int64_t stray;
    uint64_t second_grant;
    uint8_t resp;
  };
  std::vector<Case> cases;
  for (int after = 1; after <= 3; after++)
    for (uint8_t resp : {drn::AXI_OKAY, drn::AXI_SLVERR})
      cases.push_back({int64_t(response) + after, response + 30, resp});
  for (int ahead = 0; ahead <= 3; ahead++)
    cases.push_back({int64_t(response) + 12 - ahead, response + 12, drn::AXI_SLVERR});

  for (const auto &item : cases) {
    std::string at = format("bvalid %s at %+lld from the response, second grant at %+lld: ",
                            item.resp == drn::AXI_OKAY ? "OKAY" : "SLVERR", (long long)(item.stray - int64_t(response)),
                            (long long)(item.second_grant - response));
    origin = prepare();
    h.source.msg.push_back({origin + item.second_grant - lag, h.message(h.next_tag++)});
    uint64_t stray = origin + uint64_t(item.stray);
    bool taken = false;
    h.bench.before_edge = [&] {
      if (h.bench.cycle != stray) return;
      top.bvalid = 1;
      top.bresp = item.resp;
      top.bid = 0;
    };
    h.bench.at_edge = [&] {
      if (h.bench.cycle == stray) taken = top.bready;
    };
    h.bench.step(uint64_t(item.stray) - 4);
    h.bench.new_errors();
    h.bench.step(8);
    int flagged = h.bench.new_errors();
    h.bench.before_edge = nullptr;
    h.bench.at_edge = nullptr;
    check.expect(h.wait_idle(3000), at + "ring did not go idle");

    check.expect(taken, at + "bready low for the stray response");
    check.expect(flagged > 0, at + "no assertion flagged the stray response");
    check.expect(h.axi.log.size() == 2 && h.axi.log[1].aw_cycle == origin + item.second_grant + 1,
                 at + "second entry not granted in its cycle");
    uint32_t status = h.ring_read(0, STATUS, check);
    check.expect(!(status & STATUS_HALTED), at + format("STATUS %03x", status));
    check.expect(h.ring_read(0, WRITE, check) == 2 && h.ring_read(0, PUBLISHED, check) == 2 &&
                     h.ring_read(0, DROP_BUS, check) == 0,
                 at + "stray response changed W or the counters");
    check.expect(!(h.read(IRQ_RAW, check) & (1u << IRQ_MSG_HALT)), at + "stray SLVERR raised IRQ_MSG_HALT");
    h.compare_ring(0, check);
  }
  h.finish(check);
  results.check("stray_bvalid", check.ok(), check.why());
}

// region 7 answers once, 13 to 19 cycles after its request appeared, then other regions are read at once
void late_unit_answer(Host &h, drn::Results &results) {
  drn::Checker check;
  constexpr int LATE_REGION = 7;
  constexpr int OTHER_REGION = 5;
  constexpr uint32_t LATE_DATA = 0xBAD00007;
  auto &top = h.bench.top;
  h.start();
  h.units.delay[OTHER_REGION] = 2;
  h.units.scratch[OTHER_REGION][0x010] = 0x13572468;
  for (int late = 13; late <= 19; late++) {
    std::string at = format("answer %d cycles after the request: ", late);
    uint32_t before = h.read(BUS_TIMEOUTS, check);
    h.units.silent[LATE_REGION] = true;
    uint64_t answer = h.bench.cycle + SEEN_AFTER_SETUP + uint64_t(late);
    h.bench.before_edge = [&] {
      if (h.bench.cycle != answer) return;
      Bits response = drn::from_port(top.reg_rsp, REGIONS * RSP_W);
      int base = LATE_REGION * RSP_W;
      response.put(base + 33, 1, 1);
      response.put(base + 32, 1, 0);
      response.put(base, 32, LATE_DATA);
      drn::to_port(top.reg_rsp, response);
    };
    auto lost = h.apb.read(uint16_t(LATE_REGION << 12 | 0x010));
    auto other = h.apb.read(uint16_t(OTHER_REGION << 12 | 0x010));
    auto own = h.apb.read(ID);
    h.bench.step(4);
    h.bench.before_edge = nullptr;
    h.units.silent[LATE_REGION] = false;
    uint32_t after = h.read(BUS_TIMEOUTS, check);

    if (late <= 15) {
      check.expect(lost.done && !lost.error && lost.data == LATE_DATA && lost.waits == late + 1,
                   at + format("err %d data %08x waits %d", lost.error, lost.data, lost.waits));
      check.expect(after == before, at + format("BUS_TIMEOUTS %u -> %u", before, after));
    } else {
      check.expect(lost.done && lost.error && lost.waits == 16,
                   at + format("err %d waits %d after the time-out", lost.error, lost.waits));
      check.expect(after == before + 1, at + format("BUS_TIMEOUTS %u -> %u", before, after));
    }
    check.expect(other.done && !other.error && other.data == 0x13572468 && other.waits == 3,
                 at + format("region 5 read err %d data %08x waits %d", other.error, other.data, other.waits));
    check.expect(own.done && !own.error && own.data == ID_BASE && own.waits == 2,
                 at + format("ID read err %d data %08x waits %d", own.error, own.data, own.waits));
    auto next = h.apb.read(uint16_t(LATE_REGION << 12));
    check.expect(next.done && !next.error && next.data == (ID_BASE | LATE_REGION), at + "region 7 unusable afterwards");
  }
  h.units.delay[OTHER_REGION] = 1;
  h.finish(check);
  results.check("late_unit_answer", check.ok(), check.why());
}

// RESUME or RESET written without ENABLE leaves the ring disabled
void ctrl_loads_enable(Host &h, drn::Results &results) {
  drn::Checker check;
  constexpr uint64_t BASE = 0xB000;
  h.start();
  h.setup_ring(0, BASE, 3, check);
  h.offer_messages(1, 1);
  check.expect(h.wait_idle(3000), "first entry not written");

  // RESUME alone
  h.ring_write(0, CTRL, 4, check);
  h.bench.step(2);
  check.expect(h.ring_read(0, CTRL, check) == 0, "CTRL not 0 after a write of RESUME alone");
  check.expect(!(h.ring_read(0, STATUS, check) & STATUS_RUNNING), "ring running after a write of RESUME alone");
  check.expect(!h.apb.write(RING_BLOCK[0] + BASE_LO, uint32_t(BASE)).error, "BASE_LO refused after RESUME alone");
  h.offer_messages(2, 20);
  check.expect(h.wait_idle(3000), "entries not dropped");
  check.expect(h.ring_read(0, DROP_OFF, check) == 2, "entries after RESUME alone not counted as DROP_OFF");
  h.compare_ring(0, check);

  // ENABLE with RESUME keeps the ring running
  h.ring_write(0, CTRL, 1, check);
  h.ring_write(0, CTRL, 1 | 4, check);
  h.bench.step(2);
  check.expect(h.ring_read(0, CTRL, check) == 1, "CTRL not 1 after ENABLE with RESUME");
  check.expect(h.ring_read(0, STATUS, check) & STATUS_RUNNING, "ring stopped by ENABLE with RESUME");
  h.offer_messages(1, 1);
  check.expect(h.wait_idle(3000), "entry not written");
  h.compare_ring(0, check);
  check.expect(h.rings[0].published == 2, format("%llu published", ull(h.rings[0].published)));

  // RESET alone clears the indices and disables as well
  h.ring_write(0, CTRL, 2, check);
  h.bench.step(4);
  h.ring_reset_done(0);
  check.expect(h.ring_read(0, CTRL, check) == 0, "CTRL not 0 after a write of RESET alone");
  check.expect(h.ring_read(0, WRITE, check) == 0 && h.ring_read(0, ISSUE, check) == 0, "ring reset did not complete");
  h.offer_messages(1, 1);
  check.expect(h.wait_idle(3000), "entry not dropped");
  check.expect(h.ring_read(0, DROP_OFF, check) == 3, "entry after RESET alone not counted as DROP_OFF");
  h.compare_ring(0, check);
  h.finish(check);
  results.check("ctrl_loads_enable", check.ok(), check.why());
}

// each region answered at the bound of the interface chapter, then every answer delay up to the time-out
void region_wait_states(Host &h, drn::Results &results) {
  drn::Checker check;
  h.start();
  struct Bound {
    int region;
    uint16_t offset;
    int delay;
    bool error;
    const char *what;
  };
  const Bound bounds[] = {
      {1, 0x010, 1, false, "drn_time"},        {2, 0x010, 1, false, "drn_fe 0"},
      {3, 0x010, 1, false, "drn_fe 1"},        {4, 0x010, 1, false, "drn_fe 2"},
      {3, 0xFF0, 0, true, "absent drn_fe 1"},  {4, 0xFF0, 0, true, "absent drn_fe 2"},
      {5, 0x010, 1, false, "drn_snap"},        {6, 0x010, 1, false, "drn_acq"},
      {7, 0x010, 3, false, "drn_corr"},        {8, 0x010, 1, false, "drn_trk"},
      {9, 0x010, 1, false, "drn_fsync"},       {9, 0x100, 7, false, "drn_fsync CHAN_STATE"},
      {10, 0x010, 1, false, "drn_ldpc"},       {10, 0x400, 2, false, "drn_ldpc TABLE"},
      {11, 0x010, 1, false, "drn_msg"}};
  auto own = h.apb.read(ID);
  auto own_write = h.apb.write(IRQ_ENABLE, 0);
  check.expect(own.done && !own.error && own.waits == 2 && own_write.done && !own_write.error && own_write.waits == 2,
               format("host region: read waits %d, write waits %d, 2 expected", own.waits, own_write.waits));
  for (const Bound &bound : bounds) {
    h.units.delay[bound.region] = bound.delay;
    uint16_t addr = uint16_t(bound.region << 12 | bound.offset);
    for (int write = 0; write < 2; write++) {
      uint32_t value = h.rng();
      auto result = write ? h.apb.write(addr, value) : h.apb.read(addr);
      int expect = bound.delay + 1;
      check.expect(result.done && result.error == bound.error && result.waits == expect,
                   format("%s %s: waits %d err %d, %d waits and err %d expected", bound.what, write ? "write" : "read",
                          result.waits, result.error, expect, bound.error));
    }
    h.units.delay[bound.region] = 1;
  }

  // answers 0 to 15 cycles after the request complete the transfer, 16 or never end it in the time-out
  for (int region = 1; region < REGIONS; region++) {
    uint16_t addr = uint16_t(region << 12 | 0x020);
    for (int delay = 0; delay <= 17; delay++) {
      bool silent = delay == 17;
      bool timed_out = delay >= 16;
      h.units.delay[region] = silent ? 1 : delay;
      h.units.silent[region] = silent;
      h.units.scratch[region][0x020] = 0x5A000000u | uint32_t(region << 8 | delay);
      uint32_t before = h.read(BUS_TIMEOUTS, check);
      auto read = h.apb.read(addr);
      auto write = h.apb.write(addr, 0xA5000000u | uint32_t(region << 8 | delay));
      h.bench.step(4);
      h.units.silent[region] = false;
      h.units.delay[region] = 1;
      uint32_t after = h.read(BUS_TIMEOUTS, check);
      std::string at = format("region %d answer %s: ", region, silent ? "never" : format("at %d", delay).c_str());
      if (timed_out) {
        check.expect(read.done && read.error && read.waits == 16 && read.data == 0,
                     at + format("read waits %d err %d data %08x, 16 waits with pslverr and data 0 expected",
                                 read.waits, read.error, read.data));
        check.expect(write.done && write.error && write.waits == 16,
                     at + format("write waits %d err %d, 16 waits with pslverr expected", write.waits, write.error));
        check.expect(after == before + 2, at + format("BUS_TIMEOUTS %u -> %u, 2 more expected", before, after));
      } else {
        check.expect(read.done && !read.error && read.waits == delay + 1 &&
                         read.data == (0x5A000000u | uint32_t(region << 8 | delay)),
                     at + format("read waits %d err %d data %08x", read.waits, read.error, read.data));
        check.expect(write.done && !write.error && write.waits == delay + 1,
                     at + format("write waits %d err %d", write.waits, write.error));
        check.expect(after == before, at + format("BUS_TIMEOUTS %u -> %u", before, after));
      }
    }
  }
  h.finish(check);
  results.check("region_wait_states", check.ok(), check.why());
}

// a late answer of region 7 that meets the next request to region 7 is taken as that request's answer
void late_answer_same_region(Host &h, drn::Results &results) {
  drn::Checker check;
  constexpr uint32_t LATE_DATA = 0xBAD10007;
  constexpr int LATE_AFTER_NEW = 2;
  auto &top = h.bench.top;
  h.start();
  h.units.delay[7] = 1;
  uint32_t before = h.read(BUS_TIMEOUTS, check);
  h.units.silent[7] = true;
  uint64_t answer = 0;
  h.bench.before_edge = [&] {
    if (answer == 0 || h.bench.cycle != answer) return;
    Bits response = drn::from_port(top.reg_rsp, REGIONS * RSP_W);
    int base = 7 * RSP_W;
    response.put(base + 33, 1, 1);
    response.put(base + 32, 1, 0);
    response.put(base, 32, LATE_DATA);
    drn::to_port(top.reg_rsp, response);
  };
  auto lost = h.apb.read(0x7010);
  answer = h.bench.cycle + SEEN_AFTER_SETUP + LATE_AFTER_NEW;
  auto taken = h.apb.read(0x7020);
  h.bench.before_edge = nullptr;
  h.units.silent[7] = false;
  uint32_t after = h.read(BUS_TIMEOUTS, check);
  check.expect(lost.done && lost.error && lost.waits == 16, format("first read err %d waits %d", lost.error, lost.waits));
  check.expect(taken.done && !taken.error && taken.data == LATE_DATA && taken.waits == LATE_AFTER_NEW + 1,
               format("second read err %d data %08x waits %d, the late answer with %d waits expected", taken.error,
                      taken.data, taken.waits, LATE_AFTER_NEW + 1));
  check.expect(after == before + 1, format("BUS_TIMEOUTS %u -> %u", before, after));
  auto next = h.apb.read(0x7000);
  check.expect(next.done && !next.error && next.data == (ID_BASE | 7) && next.waits == 2,
               format("region 7 read after the late answer: err %d data %08x waits %d", next.error, next.data,
                      next.waits));
  h.finish(check);
  results.check("late_answer_same_region", check.ok(), check.why());
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  drn::Results results;
  Host host;
  host.bench.arm_watchdog(20'000'000);
  try {
    host_registers(host, results);
    register_forwarding(host, results);
    interrupts(host, results);
    channel_commands(host, results);
    ring_basic(host, results);
    ring_full_under_traffic(host, results);
    ring_random_backpressure(host, results, 1);
    ring_random_backpressure(host, results, 2);
    ring_slverr(host, results, 0, "ring_slverr_first");
    ring_slverr(host, results, 1, "ring_slverr_middle");
    ring_slverr(host, results, 3, "ring_slverr_last");
    ring_reset_outstanding(host, results);
    ring_disable_outstanding(host, results);
    fifo_full_drops(host, results);
    meas_overrun(host, results);
    watermark_interrupt(host, results);
    round_robin(host, results);
    reset_mid_traffic(host, results);
    cmd_at_completion(host, results);
    read_at_full_check(host, results);
    read_at_okay(host, results);
    read_at_ring_reset(host, results);
    grant_at_error(host, results);
    resume_at_error(host, results);
    resume_while_draining(host, results);
    epoch_at_grant(host, results);
    stray_bvalid(host, results);
    late_unit_answer(host, results);
    ctrl_loads_enable(host, results);
    region_wait_states(host, results);
    late_answer_same_region(host, results);
  } catch (const drn::Watchdog &stop) {
    results.check("watchdog", false, stop.what());
  } catch (const std::exception &error) {
    results.check("harness", false, error.what());
  }
  host.bench.top.final();
  return 0;
}
