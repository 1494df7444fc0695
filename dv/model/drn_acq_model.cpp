#include "drn_acq_model.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <random>
#include <stdexcept>

#include "drn_fe_model.h"
#include "drn_signal.h"

namespace drn {

namespace {

constexpr double PI = 3.14159265358979323846;
constexpr double INPUT_RATE = SignalSynth::SAMPLE_RATE;
constexpr double CHIP_RATE = SignalSynth::CHIP_RATE;
constexpr double CARRIER_HZ = SignalSynth::CARRIER_HZ;
constexpr uint32_t CELL_MAX = ACQ_CELL_MAX;

int code_sign(const std::vector<uint8_t> &chips, int half_chip) { return chips[half_chip / 2] ? -1 : 1; }

int sat8(int64_t value) { return int(std::clamp<int64_t>(value, -128, 127)); }

int64_t scale_partial(int64_t x, int shift) {
  int64_t round = shift > 0 ? int64_t(1) << (shift - 1) : 0;
  return sat8((x + round) >> shift);
}

uint32_t power_cell(int64_t re, int64_t im, int shift) {
  int64_t round = shift > 0 ? int64_t(1) << (shift - 1) : 0;
  int64_t value = (re * re + im * im + round) >> shift;
  return uint32_t(std::min<int64_t>(value, CELL_MAX));
}

struct Twiddles {
  int64_t c[32];
  int64_t d[32];
  Twiddles() {
    for (int k = 0; k < 32; k++) {
      c[k] = std::lround(16384.0 * std::cos(2 * PI * k / 32));
      d[k] = std::lround(-16384.0 * std::sin(2 * PI * k / 32));
    }
  }
};

const Twiddles &twiddles() {
  static const Twiddles table;
  return table;
}

struct Roots {
  std::vector<std::complex<double>> table;
  explicit Roots(size_t n) : table(n / 2) {
    for (size_t k = 0; k < n / 2; k++) table[k] = std::polar(1.0, -2 * PI * double(k) / double(n));
  }
};

// in-place radix-2 complex transform of 32,768 points, sign -1 forward
void fft(std::vector<std::complex<double>> &data, int sign) {
  static const Roots roots(32768);
  size_t n = data.size();
  if (n != 32768) throw std::runtime_error("transform size");
  for (size_t i = 1, j = 0; i < n; i++) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    size_t stride = n / len;
    for (size_t start = 0; start < n; start += len) {
      for (size_t k = 0; k < len / 2; k++) {
        double w_re = roots.table[k * stride].real();
        double w_im = sign > 0 ? -roots.table[k * stride].imag() : roots.table[k * stride].imag();
        std::complex<double> &top = data[start + k];
        std::complex<double> &bottom = data[start + k + len / 2];
        double odd_re = bottom.real() * w_re - bottom.imag() * w_im;
        double odd_im = bottom.real() * w_im + bottom.imag() * w_re;
        double even_re = top.real();
        double even_im = top.imag();
        top = std::complex<double>(even_re + odd_re, even_im + odd_im);
        bottom = std::complex<double>(even_re - odd_re, even_im - odd_im);
      }
    }
  }
}

void insert_peak(std::array<AcqCell, 4> &list, AcqCell cell) {
  for (auto &entry : list) {
    if (!entry.valid) {
      entry = cell;
      return;
    }
    if (acq_near(entry, cell)) {
      if (cell.value > entry.value) entry = cell;
      return;
    }
    if (entry.value < cell.value) std::swap(entry, cell);
  }
}

uint64_t mix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

// quarter-bin step towards the stronger neighbour of the winning cell, with the floor taken off every cell
int refine_step(const AcqPass &pass, const AcqCell &peak) {
  auto above = [&](uint32_t cell) { return int64_t(cell > pass.floor ? cell - pass.floor : 0); };
  int64_t left = above(pass.cells[size_t(peak.address) * ACQ_BINS + ((peak.bin - 1) & 31)]);
  int64_t right = above(pass.cells[size_t(peak.address) * ACQ_BINS + ((peak.bin + 1) & 31)]);
  int64_t centre = above(peak.value);
  int64_t difference = std::abs(right - left);
  int sign = right > left ? 1 : -1;
  if (64 * difference > 44 * centre) return 2 * sign;
  if (64 * difference > 13 * centre) return sign;
  return 0;
}

}  // namespace

int acq_code_half_step(const AcqPass &pass, const AcqCell &cell) {
  const int lanes = int(pass.cells.size() / ACQ_BINS);
  auto above = [&](uint32_t value) { return int64_t(value > pass.floor ? value - pass.floor : 0); };
  auto neighbour = [&](int address) {
    if (address < 0 || address >= lanes) return pass.floor;
    return pass.cells[size_t(address) * ACQ_BINS + cell.bin];
  };
  int64_t early = above(neighbour(cell.address - 1));
  int64_t late = above(neighbour(cell.address + 1));
  int64_t centre = above(cell.value);
  int64_t difference = std::abs(late - early);
  int sign = late > early ? 1 : -1;
  int steps = 0;
  for (int64_t limit : {7, 22, 43, 74})
    if (64 * difference > limit * centre) steps++;
  return sign * steps;
}

int acq_bin_index(int bin) { return bin < 16 ? bin : bin - 32; }

int acq_bitrev5(int value) {
  int out = 0;
  for (int b = 0; b < 5; b++) out |= ((value >> b) & 1) << (4 - b);
  return out;
}

int64_t acq_rate(uint32_t frequency) {
  int64_t f = std::clamp<int64_t>(int32_t(frequency), -(int64_t(1) << 23), (int64_t(1) << 23) - 1);
  return (f * 853079) >> 20;
}

int acq_shift(int64_t rate, int window, uint32_t drift) {
  int64_t value = (rate * (int64_t(window) * drift) + (int64_t(1) << 35)) >> 36;
  return int(std::clamp<int64_t>(value, -2, 2));
}

int64_t acq_drift_remainder(int64_t rate, int noncoh, uint32_t drift, bool wrapped) {
  int64_t product = rate * int64_t(drift);
  int64_t shifts = 0;
  for (int w = 0; w < noncoh; w++) shifts += acq_shift(rate, w, drift);
  int64_t remainder = int64_t(noncoh) * noncoh * product - (shifts << 37);
  if (wrapped) remainder += 2 * int64_t(noncoh) * product;
  return remainder;
}

int acq_fine_round(int half_step, int64_t remainder, int noncoh) {
  int64_t unit = int64_t(noncoh) << 36;
  int64_t sum = half_step * unit + 3 * remainder;
  if (sum >= 3 * unit) return 2;
  if (sum >= unit) return 1;
  if (sum >= -unit) return 0;
  if (sum >= -3 * unit) return -1;
  return -2;
}

int acq_drift_correction(int64_t rate, int noncoh, uint32_t drift, bool wrapped) {
  return acq_fine_round(0, acq_drift_remainder(rate, noncoh, drift, wrapped), noncoh);
}

int acq_code_fine(const AcqPass &pass, const AcqCell &cell) {
  int64_t rate = acq_rate(pass.offset + uint32_t(acq_bin_index(cell.bin)) * ACQ_BIN_WORD);
  bool wrapped = pass.tau0 + cell.address >= ACQ_PHASES;
  return acq_fine_round(acq_code_half_step(pass, cell), acq_drift_remainder(rate, pass.noncoh, pass.drift, wrapped),
                        pass.noncoh);
}

bool acq_near(const AcqCell &a, const AcqCell &b) {
  int bins = (a.bin - b.bin) & 31;
  return std::abs(a.address - b.address) <= 2 && (bins <= 1 || bins == 31);
}

// decimation in frequency, output position n holds bin bitrev5(n)
void acq_fft32(std::array<int64_t, 32> &re, std::array<int64_t, 32> &im) {
  const Twiddles &tw = twiddles();
  for (int stage = 0; stage < 5; stage++) {
    int half = 16 >> stage;
    for (int block = 0; block < 32; block += 2 * half) {
      for (int n = 0; n < half; n++) {
        int top = block + n;
        int bottom = top + half;
        int64_t sum_re = re[top] + re[bottom];
        int64_t sum_im = im[top] + im[bottom];
        int64_t diff_re = re[top] - re[bottom];
        int64_t diff_im = im[top] - im[bottom];
        int k = n << stage;
        re[top] = sum_re;
        im[top] = sum_im;
        re[bottom] = (diff_re * tw.c[k] - diff_im * tw.d[k] + 8192) >> 14;
        im[bottom] = (diff_re * tw.d[k] + diff_im * tw.c[k] + 8192) >> 14;
      }
    }
  }
}

void AcqRaw::build_direct(const AcqSnapshot &samples, const std::vector<uint8_t> &chips, int first_offset, int count,
                          int partials) {
  first_ = first_offset;
  count_ = count;
  partials_ = partials;
  re_.assign(size_t(count) * partials, 0);
  im_.assign(size_t(count) * partials, 0);
  size_t need = size_t(first_offset + count - 1) + size_t(ACQ_PARTIAL_SAMPLES) * partials;
  if (need > samples.size()) throw std::runtime_error("snapshot shorter than the pass");

  // replica signs over two code periods and sample levels, so that the sums need no wrap or decode
  std::vector<int8_t> signs(2 * size_t(ACQ_PHASES));
  for (size_t h = 0; h < signs.size(); h++) signs[h] = int8_t(code_sign(chips, int(h % ACQ_PHASES)));
  std::vector<int8_t> level_i(need - size_t(first_offset));
  std::vector<int8_t> level_q(need - size_t(first_offset));
  for (size_t k = 0; k < level_i.size(); k++) {
    uint8_t code = samples[size_t(first_offset) + k];
    level_i[k] = int8_t(snap_level(code >> 2));
    level_q[k] = int8_t(snap_level(code & 3));
  }

  for (int o = 0; o < count; o++) {
    for (int m = 0; m < partials; m++) {
      int sum_i = 0;
      int sum_q = 0;
      size_t base = size_t(o) + size_t(ACQ_PARTIAL_SAMPLES) * m;
      const int8_t *sign = &signs[size_t((ACQ_PARTIAL_SAMPLES * m) % ACQ_PHASES)];
      for (int t = 0; t < ACQ_PARTIAL_SAMPLES; t++) {
        sum_i += sign[t] * level_i[base + t];
        sum_q += sign[t] * level_q[base + t];
      }
      re_[size_t(o) * partials + m] = int16_t(sum_i);
      im_[size_t(o) * partials + m] = int16_t(sum_q);
    }
  }
}

// every offset 0 to 21,482 at once, one circular correlation per partial
void AcqRaw::build_fft(const AcqSnapshot &samples, const std::vector<uint8_t> &chips, int partials) {
  constexpr int SIZE = 32768;
  constexpr int OFFSETS = ACQ_PHASES + ACQ_PARTIAL_SAMPLES;
  first_ = 0;
  count_ = OFFSETS;
  partials_ = partials;
  re_.assign(size_t(OFFSETS) * partials, 0);
  im_.assign(size_t(OFFSETS) * partials, 0);
  if (size_t(OFFSETS - 1) + size_t(ACQ_PARTIAL_SAMPLES) * partials > samples.size())
    throw std::runtime_error("snapshot shorter than the search");

  std::vector<std::vector<std::complex<double>>> segments(ACQ_PARTIALS_PER_MS);
  for (int s = 0; s < ACQ_PARTIALS_PER_MS && s < partials; s++) {
    auto &segment = segments[s];
    segment.assign(SIZE, 0.0);
    for (int t = 0; t < ACQ_PARTIAL_SAMPLES; t++)
      segment[t] = double(code_sign(chips, ACQ_PARTIAL_SAMPLES * s + t));
    fft(segment, -1);
  }

  std::vector<std::complex<double>> block(SIZE);
  for (int m = 0; m < partials; m++) {
    size_t base = size_t(ACQ_PARTIAL_SAMPLES) * m;
    size_t avail = std::min<size_t>(SIZE, samples.size() - base);
    for (size_t n = 0; n < SIZE; n++) {
      if (n < avail) {
        uint8_t code = samples[base + n];
        block[n] = std::complex<double>(snap_level(code >> 2), snap_level(code & 3));
      } else {
        block[n] = 0.0;
      }
    }
    fft(block, -1);
    const auto &segment = segments[m % ACQ_PARTIALS_PER_MS];
    for (int n = 0; n < SIZE; n++) {
      double re = block[n].real() * segment[n].real() + block[n].imag() * segment[n].imag();
      double im = block[n].imag() * segment[n].real() - block[n].real() * segment[n].imag();
      block[n] = std::complex<double>(re, im);
    }
    fft(block, 1);
    for (int o = 0; o < OFFSETS; o++) {
      re_[size_t(o) * partials + m] = int16_t(std::lround(block[o].real() / SIZE));
      im_[size_t(o) * partials + m] = int16_t(std::lround(block[o].imag() / SIZE));
    }
  }
}

AcqPass acq_pass(const AcqRaw &raw, int tau0, int noncoh, uint32_t offset, const AcqSettings &settings, bool dwell,
                 bool keep_partials) {
  const int lanes = settings.lanes;
  AcqPass pass;
  pass.tau0 = tau0;
  pass.noncoh = noncoh;
  pass.dwell = dwell;
  pass.offset = offset;
  pass.drift = settings.drift;
  std::array<int64_t, ACQ_BINS> rates;
  for (int bin = 0; bin < ACQ_BINS; bin++) rates[bin] = acq_rate(offset + uint32_t(acq_bin_index(bin)) * ACQ_BIN_WORD);
  pass.cells.assign(size_t(lanes) * ACQ_BINS, 0);
  if (keep_partials) pass.partials.assign(lanes, std::vector<uint16_t>(size_t(20) * noncoh, 0));
  if (!raw.covers(tau0, 20 * noncoh - 1) || !raw.covers(tau0 + lanes - 1, 20 * noncoh - 1))
    throw std::runtime_error("lane sums do not cover the pass");

  std::vector<std::array<uint32_t, 32>> outputs(lanes);
  for (int window = 0; window < noncoh; window++) {
    const bool last = window == noncoh - 1;

    // scaled partials and transforms of every lane
    for (int lane = 0; lane < lanes; lane++) {
      std::array<int64_t, 32> re{};
      std::array<int64_t, 32> im{};
      for (int n = 0; n < 20; n++) {
        int m = 20 * window + n;
        re[n] = scale_partial(raw.i(tau0 + lane, m), settings.partial_shift);
        im[n] = scale_partial(raw.q(tau0 + lane, m), settings.partial_shift);
        if (keep_partials) pass.partials[lane][m] = uint16_t((uint8_t(im[n]) << 8) | uint8_t(re[n]));
      }
      acq_fft32(re, im);
      for (int n = 0; n < 32; n++) outputs[lane][n] = power_cell(re[n], im[n], settings.power_shift);
    }

    // accumulation and detection in output order
    for (int pair = 0; pair < lanes / 2; pair++) {
      for (int n = 0; n < 32; n++) {
        int bin = acq_bitrev5(n);
        int shift = acq_shift(rates[bin], window, settings.drift);
        AcqCell written[2];
        for (int side = 0; side < 2; side++) {
          int lane = 2 * pair + side;
          int address = lane + shift;
          if (address < 0 || address >= lanes) continue;
          uint32_t &cell = pass.cells[size_t(address) * ACQ_BINS + bin];
          cell = window == 0 ? outputs[lane][n] : std::min<uint32_t>(cell + outputs[lane][n], CELL_MAX);
          written[side] = AcqCell{true, address, bin, cell};
        }
        if (!last) continue;

        AcqCell best;
        for (const auto &cell : written) {
          if (!cell.valid) continue;
          pass.floor_sum += cell.value;
          if (dwell && cell.address >= lanes / 2 - 2 && cell.address <= lanes / 2 + 2 &&
              (cell.bin == 31 || cell.bin <= 1) && (!pass.box.valid || cell.value > pass.box.value))
            pass.box = cell;
          if (cell.address < 4 || cell.address > lanes - 5) continue;
          if (!best.valid || cell.value > best.value) best = cell;
        }
        if (best.valid) insert_peak(pass.list, best);
      }
    }
  }

  int log2_cells = 0;
  while ((1 << log2_cells) < ACQ_BINS * lanes) log2_cells++;
  pass.floor = uint32_t(pass.floor_sum >> log2_cells);
  pass.peak = pass.list[0];
  const AcqCell &reference = dwell ? pass.box : pass.list[0];
  for (const auto &entry : pass.list) {
    if (!entry.valid || (reference.valid && acq_near(entry, reference))) continue;
    pass.second = std::max(pass.second, entry.value);
  }
  const AcqCell &decided = dwell ? pass.box : pass.peak;
  if (decided.valid) {
    uint32_t left = pass.cells[size_t(decided.address) * ACQ_BINS + ((decided.bin - 1) & 31)];
    uint32_t right = pass.cells[size_t(decided.address) * ACQ_BINS + ((decided.bin + 1) & 31)];
    pass.saturated = decided.value >= CELL_MAX || left >= CELL_MAX || right >= CELL_MAX;
  }
  pass.saturated = pass.saturated || pass.second >= CELL_MAX;
  return pass;
}

int acq_pass_count(const AcqRequest &request, const AcqSettings &settings) {
  int step = settings.lanes - ACQ_OVERLAP;
  return request.full ? (ACQ_PHASES + step - 1) / step : request.num_passes;
}

int acq_pass_start(const AcqRequest &request, const AcqSettings &settings, int pass) {
  int start = request.full ? 0 : request.start_phase;
  return int((int64_t(start) + int64_t(pass) * (settings.lanes - ACQ_OVERLAP)) % ACQ_PHASES);
}

int acq_propagate(int tau_c, uint64_t s0, uint64_t s1, uint32_t frequency, bool *ok) {
  uint64_t dt = s1 - s0;
  *ok = dt < (uint64_t(1) << 32);
  if (!*ok) return 0;
  int64_t rate = acq_rate(frequency);
  int64_t drift = (int64_t(dt) * rate + (int64_t(1) << 35)) >> 36;
  int64_t e = (3 * int64_t(tau_c) - int64_t(dt) - drift) % ACQ_INPUT_PER_MS;
  if (e < 0) e += ACQ_INPUT_PER_MS;
  int tau = int(((e + 1) * 43691) >> 17);
  return tau == ACQ_PHASES ? 0 : tau;
}

AcqResult acq_search(const AcqRequest &request, const AcqSettings &settings, const AcqCaptureFn &capture,
                     const AcqRawFn &raw_fn, const AcqSearchOptions &options) {
  const int lanes = settings.lanes;
  AcqResult result;

  // a re-search offers a record whatever its outcome, a failed one with every other field 0
  if (request.research && request.code_length != ACQ_CODE_LENGTH) {
    result.outcome = ACQ_REJECTED;
    result.handover = true;
    result.status = ACQ_HO_REJECTED;
    return result;
  }

  // a re-search centres bin 0 on the channel's frequency and counts from the reference count start - 1
  if (request.research) {
    AcqCapture fresh = capture(request.nco_offset, request.noncoh, true);
    result.reused = fresh.reused;
    result.search_count = fresh.start_count;
    bool ok = false;
    int centre =
        acq_propagate(request.centre_phase, request.phase_count, fresh.start_count - 1, request.nco_offset, &ok);
    if (!ok) {
      result.outcome = ACQ_REJECTED;
      result.handover = true;
      result.status = ACQ_HO_REJECTED;
      return result;
    }
    AcqRaw raw;
    int tau0 = (centre - lanes / 2 + ACQ_PHASES) % ACQ_PHASES;
    raw_fn(fresh, raw, tau0, lanes, 20 * request.noncoh);
    AcqPass pass = acq_pass(raw, tau0, request.noncoh, request.nco_offset, settings, false, options.keep_partials);
    pass.passed = pass.peak.valid && 256ull * pass.peak.value > uint64_t(request.alpha) * pass.floor &&
                  256ull * pass.peak.value > uint64_t(request.beta) * pass.second;
    if (pass.passed) {
      result.candidate = true;
      result.candidate_pass = 0;
      result.candidate_phase = (tau0 + pass.peak.address) % ACQ_PHASES;
      result.candidate_bin = pass.peak.bin;
      result.candidate_frequency = request.nco_offset + uint32_t(acq_bin_index(pass.peak.bin)) * ACQ_BIN_WORD;
      result.outcome = ACQ_FOUND;
      result.handover = true;
      result.code_phase = result.candidate_phase;
      result.code_fine = acq_code_fine(pass, pass.peak);
      result.doppler = result.candidate_frequency + uint32_t(refine_step(pass, pass.peak)) * ACQ_QUARTER_BIN_WORD;
      result.capture_count = fresh.start_count - 1;
      result.peak = pass.peak.value;
      result.second = pass.second;
      result.floor = pass.floor;
    } else {
      result.outcome = ACQ_NOT_FOUND;
      result.handover = true;
      result.status = ACQ_HO_NOT_FOUND;
    }
    result.saturated += pass.saturated;
    if (options.keep_passes) result.passes.push_back(std::move(pass));
    return result;
  }

  // search passes
  AcqCapture search = capture(request.nco_offset + ACQ_HALF_BIN_WORD, request.noncoh, request.fresh);
  result.reused = search.reused;
  result.search_count = search.start_count;
  AcqPass best;
  int passes = acq_pass_count(request, settings);
  AcqRaw raw;
  for (int p = 0; p < passes; p++) {
    int tau0 = acq_pass_start(request, settings, p);
    raw_fn(search, raw, tau0, lanes, 20 * request.noncoh);
    AcqPass pass = acq_pass(raw, tau0, request.noncoh, request.nco_offset + ACQ_HALF_BIN_WORD, settings, false,
                            options.keep_partials);
    pass.passed = pass.peak.valid && 256ull * pass.peak.value > uint64_t(request.alpha) * pass.floor &&
                  256ull * pass.peak.value > uint64_t(request.beta) * pass.second;
    if (pass.passed && (result.candidate_pass < 0 || pass.peak.value > best.peak.value)) {
      result.candidate_pass = p;
      best = pass;
    }
    result.saturated += pass.saturated;
    if (options.keep_passes) result.passes.push_back(std::move(pass));
  }

  if (result.candidate_pass < 0) {
    result.outcome = ACQ_NOT_FOUND;
    return result;
  }
  result.candidate = true;
  result.candidate_phase = (best.tau0 + best.peak.address) % ACQ_PHASES;
  result.candidate_bin = best.peak.bin;
  result.candidate_frequency =
      request.nco_offset + ACQ_HALF_BIN_WORD + uint32_t(acq_bin_index(best.peak.bin)) * ACQ_BIN_WORD;

  // the best pass is refined, and only a search without a dwell hands over the refined frequency
  if (!request.verify) {
    result.code_phase = result.candidate_phase;
    result.code_fine = acq_code_fine(best, best.peak);
    result.doppler = result.candidate_frequency + uint32_t(refine_step(best, best.peak)) * ACQ_QUARTER_BIN_WORD;
    result.capture_count = search.start_count - 1;
    result.peak = best.peak.value;
    result.second = best.second;
    result.floor = best.floor;
    uint64_t age = options.age ? options.age(result.capture_count) : 0;
    if (request.handover && age > settings.max_age) {
      result.outcome = ACQ_STALE;
    } else {
      result.outcome = ACQ_FOUND;
      result.handover = request.handover;
    }
    return result;
  }

  // verification dwells
  bool edge = best.peak.bin == 15 || best.peak.bin == 16;
  std::vector<uint32_t> frequencies{result.candidate_frequency};
  if (best.peak.bin == 16) frequencies.push_back(result.candidate_frequency + 32 * ACQ_BIN_WORD);
  if (best.peak.bin == 15) frequencies.push_back(result.candidate_frequency - 32 * ACQ_BIN_WORD);
  int noncoh = edge ? settings.edge_noncoh : request.noncoh;
  uint16_t alpha = edge ? settings.edge_alpha : settings.verify_alpha;
  int winner = -1;
  for (size_t index = 0; index < frequencies.size(); index++) {
    AcqDwell dwell;
    dwell.frequency = frequencies[index];
    AcqCapture fresh = capture(dwell.frequency, noncoh, true);
    dwell.capture_count = fresh.start_count - 1;
    dwell.centre = acq_propagate(result.candidate_phase, search.start_count - 1, dwell.capture_count, dwell.frequency,
                                 &dwell.propagated);
    if (dwell.propagated) {
      int tau0 = (dwell.centre - lanes / 2 + ACQ_PHASES) % ACQ_PHASES;
      raw_fn(fresh, raw, tau0, lanes, 20 * noncoh);
      dwell.pass = acq_pass(raw, tau0, noncoh, dwell.frequency, settings, true, options.keep_partials);
      const AcqCell &box = dwell.pass.box;
      dwell.passed = box.valid && 256ull * box.value > uint64_t(alpha) * dwell.pass.floor;
      result.saturated += dwell.pass.saturated;
      if (box.valid) {
        dwell.step = refine_step(dwell.pass, box);
        dwell.fine = acq_code_fine(dwell.pass, box);
        dwell.refined = dwell.frequency + uint32_t(acq_bin_index(box.bin)) * ACQ_BIN_WORD +
                        uint32_t(dwell.step) * ACQ_QUARTER_BIN_WORD;
      }
    }
    if (dwell.passed && (winner < 0 || dwell.pass.box.value > result.dwells[winner].pass.box.value))
      winner = int(index);
    result.dwells.push_back(std::move(dwell));
  }

  if (winner < 0) {
    result.outcome = ACQ_REJECTED;
    return result;
  }
  const AcqDwell &won = result.dwells[winner];
  result.outcome = ACQ_VERIFIED;
  result.edge_alias = winner == 1;
  result.handover = request.handover;
  result.code_phase = (won.pass.tau0 + won.pass.box.address) % ACQ_PHASES;
  result.code_fine = won.fine;
  result.doppler = won.refined;
  result.capture_count = won.capture_count;
  result.peak = won.pass.box.value;
  result.second = won.pass.second;
  result.floor = won.pass.floor;
  return result;
}

AcqResult acq_aborted(const AcqRequest &request) {
  AcqResult result;
  result.outcome = ACQ_ABORTED;
  if (request.research) {
    result.handover = true;
    result.status = ACQ_HO_ABORTED;
  }
  return result;
}

void AcqQueue::step(Cycle &cycle, const std::vector<int> &chan_gen) {
  // the port takes an offer while the input register has room, and the request at the register's output is judged
  // on the state at the start of the cycle
  size_t occupied = entries_.size();
  cycle.research_ready = cycle.research_valid && input_.size() < INPUT_DEPTH;
  cycle.arrived = !input_.empty();
  if (cycle.arrived) cycle.arrival = input_.front();
  int channel = cycle.arrival.channel;
  cycle.submitted = cycle.submit && occupied < DEPTH;
  cycle.duplicate = cycle.arrived && pending_[size_t(channel)] == cycle.arrival.gen;
  cycle.queued = cycle.arrived && !cycle.duplicate && !cycle.submit && occupied < DEPTH;

  // a live head leaves to run when the unit takes it, a stale one leaves at once
  if (!entries_.empty()) {
    const AcqQueueEntry &head = entries_.front();
    cycle.stale = head.research && head.gen != chan_gen[size_t(head.channel)];
    cycle.left = cycle.stale || cycle.leave;
  }
  if (cycle.left) {
    cycle.head = entries_.front();
    entries_.pop_front();
    if (cycle.stale && stales < 0xffff) stales++;
    if (cycle.head.research) {
      int &pending = pending_[size_t(cycle.head.channel)];
      if (pending == cycle.head.gen) pending = -1;
    }
  }

  if (cycle.duplicate && duplicates < 0xffff) duplicates++;
  if (cycle.submitted) {
    AcqQueueEntry entry = cycle.host;
    entry.research = false;
    entries_.push_back(entry);
  }
  if (cycle.queued) {
    AcqQueueEntry entry = cycle.arrival;
    entry.research = true;
    entries_.push_back(entry);
    pending_[size_t(channel)] = entry.gen;
  }
  if (cycle.duplicate || cycle.queued) input_.pop_front();
  if (cycle.research_ready) input_.push_back(cycle.research);

  // a flush keeps the re-searches in their order
  if (cycle.flush)
    entries_.erase(std::remove_if(entries_.begin(), entries_.end(), [](const AcqQueueEntry &e) { return !e.research; }),
                   entries_.end());
}

void acq_raw_direct(const AcqCapture &capture, const std::vector<uint8_t> &chips, AcqRaw &raw, int first, int count,
                    int partials) {
  raw.build_direct(*capture.samples, chips, first, count, partials);
}

AcqSnapshot acq_synthesize(const AcqSignal &signal, uint64_t start_count, uint32_t nco_offset, int count) {
  constexpr uint64_t WARMUP = 3 * 4096;
  AcqSnapshot out;
  out.reserve(count);

  SignalSynth synth(mix64(uint64_t(signal.noise_seed) * 0x100000001B3ull ^ start_count));
  synth.gain = signal.gain;
  if (signal.present) {
    Satellite satellite;
    satellite.code = signal.code;
    satellite.cn0_dbhz = signal.cn0_dbhz;
    satellite.doppler_hz = signal.doppler_hz;
    satellite.code_phase_chips = signal.chip_at_zero;
    satellite.carrier_phase_cycles = signal.carrier_phase / (2 * PI);
    if (signal.data) {
      satellite.symbols.resize(1000);
      for (size_t k = 0; k < satellite.symbols.size(); k++)
        satellite.symbols[k] = uint8_t(mix64(signal.data_seed ^ (k * 0x2545F4914F6CDD1Dull)) & 1);
    }
    synth.satellites.push_back(satellite);
  }
  for (const auto &other : signal.others) synth.satellites.push_back(other);

  // the warm-up settles the dc estimate and the quantizer threshold before the capture restart
  FeModel front_end;
  front_end.config.if_word = signal.if_word;
  uint64_t first = start_count > WARMUP ? start_count - WARMUP : 0;
  synth.index = first;
  for (uint64_t n = first; int(out.size()) < count; n++) {
    IqCode x = synth.next();
    bool restart = n == start_count;
    FeSampleOut y = front_end.process(x.i, x.q, restart, nco_offset);
    if (n >= start_count && y.snap) out.push_back(uint8_t(((y.snap_i & 3) << 2) | (y.snap_q & 3)));
  }
  return out;
}

AcqTrial::AcqTrial(const AcqTrialOptions &options, const std::vector<CodeParams> &codes, int trial_index,
                   bool with_signal)
    : index(trial_index), signal(with_signal), rng_(options.seed * 1000003ull + uint64_t(trial_index) * 2 +
                                                    (with_signal ? 1 : 0)) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  request.prn = 1 + int(rng_() % codes.size());
  double doppler = signal ? -10000.0 + 20000.0 * uniform(rng_) : 0.0;

  source.present = signal;
  source.cn0_dbhz = options.cn0;
  source.doppler_hz = doppler;
  source.chip_at_zero = 10230.0 * uniform(rng_);
  source.carrier_phase = 2 * 3.14159265358979 * uniform(rng_);
  source.code = codes[request.prn - 1];
  source.data_seed = uint32_t(rng_());
  source.noise_seed = uint32_t(rng_());

  settings.lanes = options.lanes;
  settings.verify_alpha = options.verify_alpha;
  settings.edge_alpha = options.edge_alpha;
  settings.edge_noncoh = options.edge_noncoh;

  request.chips = code_chips(source.code);
  request.full = true;
  request.noncoh = options.noncoh;
  request.alpha = options.alpha;
  request.beta = options.beta;
  request.verify = true;
  request.fresh = true;
  request.handover = true;

  next_start_ = 1'000'000 + (rng_() % 61380);
}

uint64_t AcqTrial::next_capture(int noncoh) {
  int length = (noncoh + 1) * ACQ_PHASES + ACQ_PARTIAL_SAMPLES;
  uint64_t start = next_start_;
  next_start_ += uint64_t(3) * length + 460'000 + (rng_() % 1000);
  return start;
}

double acq_true_phase(const AcqSignal &signal, uint64_t reference_count) {
  double chip_rate = CHIP_RATE * (1 + signal.doppler_hz / CARRIER_HZ);
  double length = double(signal.code.length);
  double first = double(int64_t(reference_count) + ACQ_EPOCH_OFFSET);
  double chip = signal.chip_at_zero + chip_rate * first / INPUT_RATE;
  double to_epoch = std::fmod(length - std::fmod(chip, length), length);
  double samples = to_epoch * INPUT_RATE / chip_rate;
  return std::fmod(samples / 3.0, double(ACQ_PHASES));
}

}  // namespace drn
