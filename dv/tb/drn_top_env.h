#pragma once

#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "drn_apb.h"
#include "drn_axi.h"
#include "drn_bench.h"
#include "drn_code.h"
#include "drn_regs.h"
#include "drn_samples.h"
#include "drn_signal.h"

namespace drn {

constexpr uint64_t SAMPLES_PER_MS = 61380;
constexpr uint64_t CYCLES_PER_MS = 10 * SAMPLES_PER_MS;

inline uint32_t carrier_word(double hz) {
  return uint32_t(int64_t(std::llround(hz / SignalSynth::SAMPLE_RATE * 4294967296.0)));
}

inline uint32_t code_word(double doppler_hz) {
  return uint32_t(std::llround(4294967296.0 / 6.0 * (1.0 + doppler_hz / SignalSynth::CARRIER_HZ)));
}

inline double wrap(double value, double period) {
  value = std::fmod(value, period);
  if (value >= period / 2) value -= period;
  if (value < -period / 2) value += period;
  return value;
}

// the code epoch of a satellite nearest to an input sample, and the first sample at or after it, which is the first
// sample of chip 0 that a handover record names
struct EpochSample {
  double epoch = 0.0;
  int64_t first = 0;
};

inline EpochSample epoch_near(const Satellite &sat, int64_t sample) {
  double chips = SignalSynth::code_phase(sat, double(sample) / SignalSynth::SAMPLE_RATE);
  double rate = SignalSynth::CHIP_RATE * (sat.code_doppler ? 1.0 + sat.doppler_hz / SignalSynth::CARRIER_HZ : 1.0);
  EpochSample result;
  result.epoch = double(sample) - std::remainder(chips, double(sat.code.length)) * SignalSynth::SAMPLE_RATE / rate;
  result.first = int64_t(std::ceil(result.epoch - 1e-6));
  return result;
}

// start error of a channel in the tracking chapter's definition: code phase of the prompt minus that of the signal
// at an entry's sample count, in chips, positive when the replica leads. The entry's chip index and fraction lead
// the prompt by the spacing in samples.
inline double replica_error(const Satellite &sat, int chip, uint32_t fraction, uint64_t count, int spacing) {
  const double length = double(sat.code.length);
  double prompt = chip + fraction / 4294967296.0 - spacing / 6.0;
  double truth = std::fmod(SignalSynth::code_phase(sat, double(count) / SignalSynth::SAMPLE_RATE), length);
  return wrap(prompt - truth, length);
}

// start error that a record naming sample e0 gives, because the conversion places the code epoch at e0 - 1/2
inline double record_start_error(const Satellite &sat, int64_t e0) {
  double rate = SignalSynth::CHIP_RATE * (sat.code_doppler ? 1.0 + sat.doppler_hz / SignalSynth::CARRIER_HZ : 1.0);
  return (epoch_near(sat, e0).epoch - (double(e0) - 0.5)) * rate / SignalSynth::SAMPLE_RATE;
}

// a host start placed on a satellite's code phase
struct HostStart {
  uint64_t start = 0;
  // synthesizer symbol of the first dump after the start
  long first_symbol = 0;
  uint32_t status = 0;
};

// drn_top_small or drn_top_large driven through its own ports, one synthesizer per input
template <class Top, int Ports>
class TopEnv {
 public:
  TopEnv() {
    bench.add(samples);
    bench.add(axi);
    bench.top.event_in = 0;
    for (int port = 0; port < Ports; port++) synths.emplace_back(uint32_t(11 + 7 * port));
    samples.source = [this](int port, uint64_t index) {
      IqCode code = synths[size_t(port)].next();
      if (override_sample) override_sample(port, index, code);
      return IqSample{code.i, code.q};
    };
  }

  uint32_t read(uint16_t addr) {
    auto result = apb.read(addr);
    if (!result.done || result.error)
      setup.fail(format("read %04x: done %d error %d", addr, result.done, result.error));
    return result.data;
  }

  void write(uint16_t addr, uint32_t data) {
    auto result = apb.write(addr, data);
    if (!result.done || result.error)
      setup.fail(format("write %04x = %08x: done %d error %d", addr, data, result.done, result.error));
  }

  uint64_t count() {
    uint32_t low = read(DRN_TIME_BASE + DRN_TIME_COUNT_LO);
    uint32_t high = read(DRN_TIME_BASE + DRN_TIME_COUNT_HI);
    return (uint64_t(high) << 32) | low;
  }

  // reset, then samples from the first strobe after it, so sample count n is synthesizer sample n
  void start(int reset_cycles = 8) {
    bench.reset(uint64_t(reset_cycles));
    bench.step(20);
    for (auto &synth : synths) synth.index = 0;
    for (int port = 0; port < Ports; port++) samples.index[size_t(port)] = 0;
    samples.running = true;
  }

  bool run_until(const std::function<bool()> &done, uint64_t max_cycles, uint64_t poll = 2000) {
    uint64_t end = bench.cycle + max_cycles;
    while (bench.cycle < end) {
      if (done()) return true;
      bench.step(poll);
    }
    return done();
  }

  void run_ms(double ms) { bench.step(uint64_t(ms * CYCLES_PER_MS)); }

  void progress(const char *what) {
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
    std::printf("  %s at %.2f ms of samples, cycle %llu, %.0f s\n", what, double(samples.index[0]) / SAMPLES_PER_MS,
                (unsigned long long)bench.cycle, seconds);
    std::fflush(stdout);
  }

  void stage_code(uint16_t addr, const CodeParams &code) {
    write(addr + 0x0, uint32_t(code.taps1) | uint32_t(code.taps2) << 16);
    write(addr + 0x4, uint32_t(code.init1) | uint32_t(code.init2) << 16);
    write(addr + 0x8, uint32_t(code.out1) | uint32_t(code.out2) << 16);
    write(addr + 0xC, uint32_t(code.trunc1) | uint32_t(code.length) << 16);
  }

  void configure_ring(uint16_t block, uint64_t base, int size_log2) {
    write(block + DRN_RING_CTRL, 0);
    write(block + DRN_RING_BASE_LO, uint32_t(base));
    write(block + DRN_RING_BASE_HI, uint32_t(base >> 32));
    write(block + DRN_RING_SIZE, uint32_t(size_log2));
    write(block + DRN_RING_WMARK, 0);
    write(block + DRN_RING_READ, 0);
    write(block + DRN_RING_CTRL, DRN_RING_CTRL_ENABLE);
  }

  // parity-check table over APB while the decoder is disabled, then enable and wait for the check
  bool load_ldpc_table(const char *path, Checker &check) {
    FILE *file = std::fopen(path, "r");
    if (!file) {
      check.fail(format("%s not found", path));
      return false;
    }
    int entries = 0;
    char line[256];
    while (std::fgets(line, sizeof line, file)) {
      if (line[0] == '#' || line[0] == '\n') continue;
      int v[8];
      if (std::sscanf(line, "%d %d %d %d %d %d %d %d", &v[0], &v[1], &v[2], &v[3], &v[4], &v[5], &v[6], &v[7]) != 8) {
        check.fail(format("unparsed table line: %s", line));
        continue;
      }
      for (int k = 0; k < 4; k++) {
        write(uint16_t(DRN_LDPC_BASE + DRN_LDPC_TABLE(entries)),
              DRN_LDPC_TABLE_WORD(uint32_t(v[2 * k]), uint32_t(v[2 * k + 1])));
        entries++;
      }
    }
    std::fclose(file);
    check.expect(entries == 324, format("%d table entries", entries));
    return enable_decoder(check);
  }

  bool enable_decoder(Checker &check) {
    write(DRN_LDPC_BASE + DRN_LDPC_CTRL, DRN_LDPC_CTRL_ENABLE);
    uint32_t mask = DRN_LDPC_STATUS_TABLE_READY | DRN_LDPC_STATUS_TABLE_ERROR;
    bool done = run_until([&] { return (read(DRN_LDPC_BASE + DRN_LDPC_STATUS) & mask) != 0; }, 200000, 200);
    uint32_t status = read(DRN_LDPC_BASE + DRN_LDPC_STATUS);
    return check.expect(done && (status & mask) == DRN_LDPC_STATUS_TABLE_READY,
                        format("decoder table status %08x", status));
  }

  void wait_command() {
    run_until([&] { return !(read(DRN_HOST_CMD_STATUS) & DRN_HOST_CMD_STATUS_BUSY); }, CYCLES_PER_MS, 50);
  }

  uint32_t chan_status(int channel) { return read(uint16_t(DRN_TRK_BASE + DRN_TRK_CHAN_STATUS(channel))); }

  // host start of a channel with its prompt tap on the satellite's code phase at the first code epoch after
  // `after`, carrier and code rate from the satellite's Doppler
  HostStart host_start(int channel, int input, const Satellite &sat, int spacing, uint64_t after) {
    HostStart result;
    const int length = sat.code.length;
    const double d = spacing / 6.0;
    double early = 0.0;
    result.start = after;
    for (uint64_t n = after; n < after + 6 * uint64_t(length) + 12; n++) {
      early = std::fmod(SignalSynth::code_phase(sat, double(n) / SignalSynth::SAMPLE_RATE) + d, double(length));
      if (early < 1.0) {
        result.start = n;
        break;
      }
    }
    double prompt = SignalSynth::code_phase(sat, double(result.start + uint64_t(spacing)) / SignalSynth::SAMPLE_RATE);
    result.first_symbol = long(std::llround(prompt / length));

    write(DRN_HOST_STG_SELECT,
          DRN_HOST_STG_SELECT_WORD(uint32_t(input), uint32_t(sat.code.prn), uint32_t(spacing)));
    stage_code(DRN_HOST_STG_TAPS, sat.code);
    write(DRN_HOST_STG_CARRIER, carrier_word(sat.doppler_hz));
    write(DRN_HOST_STG_CODE, code_word(sat.doppler_hz));
    write(DRN_HOST_STG_FRACTION, uint32_t(early * 4294967296.0));
    write(DRN_HOST_STG_START_LO, uint32_t(result.start));
    write(DRN_HOST_STG_START_HI, uint32_t(result.start >> 32));
    write(DRN_HOST_CMD, DRN_HOST_CMD_WORD(DRN_CMD_START, uint32_t(channel)));
    wait_command();
    result.status = read(DRN_HOST_CMD_STATUS);
    return result;
  }

  // one raised source through enable and write-one-to-clear to the irq pin, irq registered one cycle later
  void irq_path(Checker &check, uint32_t bit) {
    auto &pin = bench.top.irq;
    const uint32_t mask = 1u << bit;
    uint32_t raw = read(DRN_HOST_IRQ_RAW);
    if (!check.expect(raw & mask, format("source %u not raised, IRQ_RAW %05x", bit, raw))) return;
    write(DRN_HOST_IRQ_ENABLE, 0);
    bench.step(2);
    check.expect(!pin, format("source %u: irq high with nothing enabled", bit));
    write(DRN_HOST_IRQ_ENABLE, mask);
    bench.step(2);
    uint32_t status = read(DRN_HOST_IRQ_STATUS);
    check.expect(pin && status == mask, format("source %u enabled: irq %d, IRQ_STATUS %05x", bit, pin, status));
    write(DRN_HOST_IRQ_RAW, mask);
    bench.step(2);
    raw = read(DRN_HOST_IRQ_RAW);
    check.expect(!pin && !(raw & mask), format("source %u cleared: irq %d, IRQ_RAW %05x", bit, pin, raw));
    write(DRN_HOST_IRQ_ENABLE, 0);
  }

  // closes one test: harness failures and design assertions count against it
  void finish(Checker &check, Results &results, const char *name) {
    for (const auto &why : setup.reasons) check.fail(why);
    setup = Checker();
    check.expect(bench.new_errors() == 0, "assertion failed in the design");
    if (axi.errors.size() > axi_errors_seen) {
      check.fail(axi.errors[axi_errors_seen]);
      axi_errors_seen = axi.errors.size();
    }
    results.check(name, check.ok(), check.why());
  }

  Bench<Top> bench;
  ApbDriver<Top> apb{bench};
  SampleDriver<Top, Ports> samples{bench};
  AxiSlave<Top> axi{bench, AxiConfig{}};
  std::vector<SignalSynth> synths;
  std::function<void(int, uint64_t, IqCode &)> override_sample;
  Checker setup;
  size_t axi_errors_seen = 0;
  std::chrono::steady_clock::time_point wall_start = std::chrono::steady_clock::now();
};

// a PRN of the code table cut short, so that a top-level run covers many symbols
inline CodeParams short_code(CodeParams code, int length) {
  code.length = length;
  if (code.trunc1 > length) code.trunc1 = length;
  return code;
}

}  // namespace drn
