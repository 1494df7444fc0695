#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <mutex>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "drn_frame.h"
#include "drn_fsync_model.h"
#include "drn_ldpc_code.h"
#include "drn_ldpc_model.h"
#include "drn_trk_model.h"

namespace {

constexpr double TARGET_FER = 1e-2;
constexpr double GAP_LIMIT_DB = 0.3;
constexpr int BLOCK_FRAMES = 250;
constexpr double SHIFT_LIMIT_DB = 0.1;
// reset values of CN0_K in drn_trk and SOFT_SHIFT in drn_fsync, and the symbols a channel tracks before a frame
constexpr int CN0_K = 5;
constexpr int SOFT_SHIFT = 10;
constexpr int WARM_SYMBOLS = 256;

struct Options {
  double from = 1.2;
  double to = 2.6;
  double step = 0.1;
  int errors = 100;
  long max_frames = 400000;
  int threads = 2;
  uint32_t seed = 7;
  int offset = 3;
  int limit = 32;
  double scale = 10.0;
  int resamples = 4000;
  std::string table = "dv/tests/cases/ldpc_h.txt";
  std::vector<double> amplitudes;
  double through = 0;
};

// frames of one point, split by which decoder failed
struct Point {
  double ebn0 = 0;
  long frames = 0;
  long fixed_only = 0;
  long float_only = 0;
  long both = 0;
  bool fixed_active = true;
  bool float_active = true;
  long fixed_errors() const { return fixed_only + both; }
  long float_errors() const { return float_only + both; }
};

struct Outcome {
  bool fixed_error = false;
  bool float_error = false;
};

// prompts of a channel tracking the frame at the given noise-free amplitude, scaled from the loop's own averaged
// amplitude as drn_trk does and shifted into soft symbols as drn_fsync does. `draws` holds four unit normals per
// symbol (prompt i and q, noise tap i and q), the warm-up symbols first, and `data` their signs.
std::vector<std::array<int, 6>> soft_from_prompts(const std::vector<double> &draws, const std::vector<int> &data,
                                                  double sigma, double amplitude) {
  size_t symbols = data.size();
  std::vector<int> soft(symbols);
  uint64_t avg_p = 0;
  uint64_t avg_n = 0;
  int64_t smoothed = 0;
  bool primed = false;
  for (size_t n = 0; n < symbols; n++) {
    int64_t ip = std::llround(amplitude * (data[n] + sigma * draws[4 * n]));
    int64_t qp = std::llround(amplitude * sigma * draws[4 * n + 1]);
    int64_t in = std::llround(amplitude * sigma * draws[4 * n + 2]);
    int64_t qn = std::llround(amplitude * sigma * draws[4 * n + 3]);
    int64_t signal = int64_t(avg_p) - int64_t(avg_n);
    int64_t root = signal > 0 ? int64_t(drn::trk::isqrt(uint64_t(signal))) : 0;
    smoothed = drn::trk::soft_amplitude(smoothed, root, int(std::min<size_t>(n, 255)));
    int32_t prompt = drn::trk::soft_prompt(int32_t(drn::trk::sat(ip, 24)), smoothed);
    soft[n] = drn::FsyncModel::soft_symbol(prompt, SOFT_SHIFT);
    int64_t P = ip * ip + qp * qp;
    int64_t N = in * in + qn * qn;
    if (!primed) {
      avg_p = uint64_t(P);
      avg_n = uint64_t(N);
      primed = true;
    } else {
      avg_p = uint64_t(int64_t(avg_p) + ((P - int64_t(avg_p)) >> CN0_K));
      avg_n = uint64_t(int64_t(avg_n) + ((N - int64_t(avg_n)) >> CN0_K));
    }
  }
  std::vector<std::array<int, 6>> values((symbols - WARM_SYMBOLS) / 6);
  for (size_t v = 0; v < values.size(); v++)
    for (int b = 0; b < 6; b++) values[v][size_t(b)] = soft[WARM_SYMBOLS + 6 * v + (5 - b)];
  return values;
}

Outcome run_frame(const drn::LdpcCode &code, const drn::EmsDecoder &fixed, const Options &options, double ebn0,
                  std::mt19937 &rng, bool want_fixed, bool want_float) {
  drn::Symbols message(drn::LDPC_K);
  for (auto &symbol : message) symbol = rng() & 63;
  auto codeword = code.encode(message);
  Outcome outcome;
  if (options.through <= 0) {
    std::vector<double> received;
    auto llrs = drn::awgn_llrs(drn::symbols_to_bits(codeword), ebn0, 0.5, rng, &received);
    if (want_fixed)
      outcome.fixed_error = fixed.decode(drn::soft_from_received(received, options.scale), false).decisions != codeword;
    if (want_float) outcome.float_error = drn::decode_float(code, llrs, options.limit).symbols != codeword;
    return outcome;
  }

  // through the tracking scale, with the floating-point decoder on the channel values of the same prompts
  double sigma = std::sqrt(1.0 / (2.0 * 0.5 * std::pow(10.0, ebn0 / 10.0)));
  auto bits = drn::symbols_to_bits(codeword);
  std::vector<int> data(WARM_SYMBOLS + bits.size());
  for (size_t n = 0; n < data.size(); n++)
    data[n] = n < WARM_SYMBOLS ? ((rng() & 1) ? -1 : 1) : (bits[n - WARM_SYMBOLS] ? -1 : 1);
  std::normal_distribution<double> normal(0.0, 1.0);
  std::vector<double> draws(4 * data.size());
  for (auto &d : draws) d = normal(rng);
  if (want_fixed) {
    auto soft = soft_from_prompts(draws, data, sigma, options.through);
    outcome.fixed_error = fixed.decode(soft, false).decisions != codeword;
  }
  if (want_float) {
    std::vector<double> llrs(bits.size());
    for (size_t n = 0; n < bits.size(); n++)
      llrs[n] = 2.0 * (data[WARM_SYMBOLS + n] + sigma * draws[4 * (WARM_SYMBOLS + n)]) / (sigma * sigma);
    outcome.float_error = drn::decode_float(code, llrs, options.limit).symbols != codeword;
  }
  return outcome;
}

// blocks of frames on every thread, ending at the first prefix of blocks with enough errors so that the result
// does not depend on the thread count or timing
void run_point(const drn::LdpcCode &code, const drn::EmsDecoder &fixed, const Options &options, int index,
               Point &point) {
  std::mutex lock;
  std::vector<Point> blocks;
  std::vector<bool> finished;
  long next_block = 0;
  long prefix = 0;
  Point total = point;
  auto enough = [&](const Point &p) {
    bool fixed_done = !p.fixed_active || p.fixed_errors() >= options.errors;
    bool float_done = !p.float_active || p.float_errors() >= options.errors;
    return (fixed_done && float_done) || p.frames >= options.max_frames;
  };
  bool done = false;
  auto worker = [&] {
    for (;;) {
      long block;
      {
        std::lock_guard<std::mutex> guard(lock);
        if (done) return;
        block = next_block++;
        blocks.resize(next_block);
        finished.resize(next_block, false);
      }
      std::mt19937 rng(options.seed * 7919u + uint32_t(index) * 1000003u + uint32_t(block) * 104729u);
      Point partial;
      for (int f = 0; f < BLOCK_FRAMES; f++) {
        Outcome outcome = run_frame(code, fixed, options, point.ebn0, rng, point.fixed_active, point.float_active);
        partial.frames++;
        partial.both += outcome.fixed_error && outcome.float_error;
        partial.fixed_only += outcome.fixed_error && !outcome.float_error;
        partial.float_only += outcome.float_error && !outcome.fixed_error;
      }
      std::lock_guard<std::mutex> guard(lock);
      blocks[block] = partial;
      finished[block] = true;
      while (!done && prefix < long(finished.size()) && finished[prefix]) {
        total.frames += blocks[prefix].frames;
        total.both += blocks[prefix].both;
        total.fixed_only += blocks[prefix].fixed_only;
        total.float_only += blocks[prefix].float_only;
        prefix++;
        done = enough(total);
      }
    }
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < options.threads; t++) pool.emplace_back(worker);
  for (auto &thread : pool) thread.join();
  point = total;
}

// Eb/N0 at the target by log-linear interpolation between the bracketing points, NAN if not bracketed
double crossing(const std::vector<double> &ebn0, const std::vector<double> &fer, int *bracket = nullptr) {
  for (size_t k = 1; k < fer.size(); k++) {
    if (fer[k - 1] >= TARGET_FER && fer[k] < TARGET_FER) {
      if (bracket) *bracket = int(k - 1);
      double high = std::log10(fer[k - 1]);
      double low = std::log10(std::max(fer[k], 1e-9));
      return ebn0[k - 1] + (ebn0[k] - ebn0[k - 1]) * (high - std::log10(TARGET_FER)) / (high - low);
    }
  }
  return NAN;
}

// a redrawn curve that no longer brackets the target is extended from its two nearest points
double crossing_or_extended(const std::vector<double> &ebn0, const std::vector<double> &fer) {
  double x = crossing(ebn0, fer);
  if (!std::isnan(x) || fer.size() < 2) return x;
  size_t k = fer.back() >= TARGET_FER ? fer.size() - 1 : 1;
  double high = std::log10(std::max(fer[k - 1], 1e-9));
  double low = std::log10(std::max(fer[k], 1e-9));
  if (high <= low) return NAN;
  return ebn0[k - 1] + (ebn0[k] - ebn0[k - 1]) * (high - std::log10(TARGET_FER)) / (high - low);
}

double percentile(std::vector<double> values, double q) {
  std::sort(values.begin(), values.end());
  size_t at = std::min(values.size() - 1, size_t(q * (values.size() - 1) + 0.5));
  return values[at];
}

// frame errors of the decoder model behind the per-channel scale, one count per amplitude, on shared noise
int run_scales(const drn::LdpcCode &code, const drn::EmsDecoder &fixed, const Options &options) {
  const size_t count = options.amplitudes.size();
  std::printf("decoder model behind the per-channel soft prompt scale (CN0_K %d, SOFT_K %d, SOFT_SHIFT %d, %d symbols "
              "tracked before each frame), the same noise at every amplitude\n",
              CN0_K, drn::trk::SOFT_K, SOFT_SHIFT, WARM_SYMBOLS);
  std::printf("%7s %9s %17s", "Eb/N0", "frames", "errors scaled x10");
  for (double a : options.amplitudes) std::printf(" %9s%-8.0f", "errors at ", a);
  std::printf(" %s\n", "frames decided differently from the first amplitude");
  std::vector<double> ebn0;
  std::vector<std::vector<double>> fer(count);
  std::vector<std::vector<long>> errors(count);
  std::vector<double> ideal_fer;
  std::vector<long> ideal_errors;
  long differing = 0;
  int steps = int(std::lround((options.to - options.from) / options.step)) + 1;
  for (int k = 0; k < steps; k++) {
    double point = options.from + k * options.step;
    double sigma = std::sqrt(1.0 / (2.0 * 0.5 * std::pow(10.0, point / 10.0)));
    std::mutex lock;
    long next = 0;
    long frames = 0;
    std::vector<long> found(count, 0);
    long ideal = 0;
    long differ = 0;
    bool done = false;
    auto worker = [&] {
      for (;;) {
        long block;
        {
          std::lock_guard<std::mutex> guard(lock);
          if (done) return;
          block = next++;
        }
        std::mt19937 rng(options.seed * 7919u + uint32_t(k) * 1000003u + uint32_t(block) * 104729u);
        std::normal_distribution<double> normal(0.0, 1.0);
        std::vector<long> partial(count, 0);
        long partial_ideal = 0;
        long partial_differ = 0;
        for (int f = 0; f < BLOCK_FRAMES / 5; f++) {
          drn::Symbols message(drn::LDPC_K);
          for (auto &symbol : message) symbol = rng() & 63;
          auto codeword = code.encode(message);
          auto bits = drn::symbols_to_bits(codeword);
          std::vector<int> data(WARM_SYMBOLS + bits.size());
          for (size_t n = 0; n < data.size(); n++)
            data[n] = n < WARM_SYMBOLS ? ((rng() & 1) ? -1 : 1) : (bits[n - WARM_SYMBOLS] ? -1 : 1);
          std::vector<double> draws(4 * data.size());
          for (auto &d : draws) d = normal(rng);

          // the same noise scaled straight to the operating point, as the other measurement does
          std::vector<double> received(bits.size());
          for (size_t n = 0; n < bits.size(); n++)
            received[n] = data[WARM_SYMBOLS + n] + sigma * draws[4 * (WARM_SYMBOLS + n)];
          partial_ideal += fixed.decode(drn::soft_from_received(received, options.scale), false).decisions != codeword;

          bool first_error = false;
          for (size_t a = 0; a < count; a++) {
            auto soft = soft_from_prompts(draws, data, sigma, options.amplitudes[a]);
            bool error = fixed.decode(soft, false).decisions != codeword;
            partial[a] += error;
            if (a == 0) first_error = error;
            else partial_differ += error != first_error;
          }
        }
        std::lock_guard<std::mutex> guard(lock);
        frames += BLOCK_FRAMES / 5;
        for (size_t a = 0; a < count; a++) found[a] += partial[a];
        ideal += partial_ideal;
        differ += partial_differ;
        done = frames >= options.max_frames || *std::min_element(found.begin(), found.end()) >= options.errors;
      }
    };
    std::vector<std::thread> pool;
    for (int t = 0; t < options.threads; t++) pool.emplace_back(worker);
    for (auto &thread : pool) thread.join();
    ebn0.push_back(point);
    std::printf("%7.2f %9ld %8ld %8.2e", point, frames, ideal, double(ideal) / frames);
    ideal_fer.push_back(double(ideal) / frames);
    ideal_errors.push_back(ideal);
    for (size_t a = 0; a < count; a++) {
      fer[a].push_back(double(found[a]) / frames);
      errors[a].push_back(found[a]);
      std::printf(" %8ld %8.2e", found[a], fer[a].back());
    }
    std::printf(" %ld\n", differ);
    std::fflush(stdout);
    differing += differ;
    bool below = true;
    for (size_t a = 0; a < count; a++) below = below && found[a] >= options.errors && fer[a].back() < TARGET_FER;
    if (below) break;
  }

  int failed = 0;
  int passed = 0;
  int bracket = -1;
  double nominal = crossing(ebn0, fer[0], &bracket);
  if (std::isnan(nominal)) {
    std::printf("FAIL: a frame error rate of 1e-2 is not bracketed at amplitude %.0f\n", options.amplitudes[0]);
    failed++;
  }
  for (size_t a = 1; a < count && !std::isnan(nominal); a++) {
    int at = -1;
    double x = crossing(ebn0, fer[a], &at);
    bool enough = at >= 0 && errors[a][size_t(at)] >= options.errors && errors[a][size_t(at) + 1] >= options.errors;
    bool met = !std::isnan(x) && enough && std::fabs(x - nominal) <= SHIFT_LIMIT_DB;
    std::printf("%s: amplitude %.0f crosses 1e-2 at %.3f dB, %+.3f dB from amplitude %.0f (%.3f dB), limit %.1f dB%s\n",
                met ? "met" : "missed", options.amplitudes[a], x, x - nominal, options.amplitudes[0], nominal,
                SHIFT_LIMIT_DB, enough ? "" : ", fewer errors than asked at a bracketing point");
    passed += met;
    failed += !met;
  }
  std::printf("%ld frames decided differently from amplitude %.0f over all points\n", differing,
              options.amplitudes[0]);
  double direct = crossing(ebn0, ideal_fer);
  if (std::isnan(direct) || std::isnan(nominal))
    std::printf("the same noise scaled by %.0f without the tracking scale is not bracketed at 1e-2 together with "
                "amplitude %.0f, see its column (not a target)\n",
                options.scale, options.amplitudes[0]);
  else
    std::printf("the same noise scaled by %.0f without the tracking scale crosses 1e-2 at %.3f dB, so the scale "
                "costs %.3f dB at amplitude %.0f (not a target)\n",
                options.scale, direct, nominal - direct, options.amplitudes[0]);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

bool parse(int argc, char **argv, Options &options) {
  for (int a = 1; a + 1 < argc; a += 2) {
    std::string key = argv[a];
    double value = std::atof(argv[a + 1]);
    if (key == "--from") options.from = value;
    else if (key == "--to") options.to = value;
    else if (key == "--step") options.step = value;
    else if (key == "--errors") options.errors = int(value);
    else if (key == "--max-frames") options.max_frames = long(value);
    else if (key == "--threads") options.threads = std::max(1, int(value));
    else if (key == "--seed") options.seed = uint32_t(value);
    else if (key == "--offset") options.offset = int(value);
    else if (key == "--limit") options.limit = int(value);
    else if (key == "--scale") options.scale = value;
    else if (key == "--resamples") options.resamples = std::max(1, int(value));
    else if (key == "--table") options.table = argv[a + 1];
    else if (key == "--through") options.through = value;
    else if (key == "--amplitudes") {
      options.amplitudes.clear();
      for (const char *p = argv[a + 1]; *p;) {
        char *end = nullptr;
        options.amplitudes.push_back(std::strtod(p, &end));
        if (end == p) return false;
        p = *end == ',' ? end + 1 : end;
      }
    }
    else return false;
  }
  return argc % 2 == 1;
}

}  // namespace

int main(int argc, char **argv) {
  Options options;
  if (!parse(argc, argv, options)) {
    std::fprintf(stderr, "usage: ldpc_fer [--from dB] [--to dB] [--step dB] [--errors N] [--max-frames N] "
                         "[--threads N] [--seed N] [--offset N] [--limit N] [--scale X] [--resamples N] [--table file] "
                         "[--amplitudes A,B,...] [--through A]\n");
    return 2;
  }
  auto code = drn::LdpcCode::load(options.table);
  drn::EmsDecoder fixed(code);
  fixed.offset = options.offset;
  fixed.limit = options.limit;
  if (!options.amplitudes.empty()) return run_scales(code, fixed, options);

  if (options.through > 0)
    std::printf("fixed-point model behind the per-channel soft prompt scale at amplitude %.0f (CN0_K %d, SOFT_K %d, "
                "SOFT_SHIFT %d, %d symbols tracked before each frame), offset %d, limit %d; floating-point reference "
                "on the same prompts: limit %d\n",
                options.through, CN0_K, drn::trk::SOFT_K, SOFT_SHIFT, WARM_SYMBOLS, options.offset, options.limit,
                options.limit);
  else
    std::printf("fixed-point model: offset %d, soft scale %.2f, limit %d; floating-point reference: limit %d\n",
                options.offset, options.scale, options.limit, options.limit);
  std::printf("%7s %9s %8s %10s %8s %10s\n", "Eb/N0", "frames", "fixed", "fixed FER", "float", "float FER");

  // a decoder drops out once a point with enough errors lies below the target
  std::vector<Point> points;
  bool fixed_active = true;
  bool float_active = true;
  int count = int(std::lround((options.to - options.from) / options.step)) + 1;
  for (int k = 0; k < count && (fixed_active || float_active); k++) {
    Point point;
    point.ebn0 = options.from + k * options.step;
    point.fixed_active = fixed_active;
    point.float_active = float_active;
    run_point(code, fixed, options, k, point);
    auto show = [](bool active, long errors, long frames, char *text, size_t size) {
      if (active) std::snprintf(text, size, "%8ld %10.2e", errors, double(errors) / frames);
      else std::snprintf(text, size, "%8s %10s", "-", "-");
    };
    char fixed_text[32];
    char float_text[32];
    show(point.fixed_active, point.fixed_errors(), point.frames, fixed_text, sizeof fixed_text);
    show(point.float_active, point.float_errors(), point.frames, float_text, sizeof float_text);
    std::printf("%7.2f %9ld %s %s\n", point.ebn0, point.frames, fixed_text, float_text);
    std::fflush(stdout);
    if (point.fixed_active && point.fixed_errors() >= options.errors &&
        double(point.fixed_errors()) / point.frames < TARGET_FER)
      fixed_active = false;
    if (point.float_active && point.float_errors() >= options.errors &&
        double(point.float_errors()) / point.frames < TARGET_FER)
      float_active = false;
    points.push_back(point);
  }

  // crossings of both decoders over the points each one ran
  std::vector<double> fixed_x, fixed_fer, float_x, float_fer;
  std::vector<int> fixed_at, float_at;
  for (size_t k = 0; k < points.size(); k++) {
    const Point &p = points[k];
    if (p.fixed_active) {
      fixed_x.push_back(p.ebn0);
      fixed_fer.push_back(double(p.fixed_errors()) / p.frames);
      fixed_at.push_back(int(k));
    }
    if (p.float_active) {
      float_x.push_back(p.ebn0);
      float_fer.push_back(double(p.float_errors()) / p.frames);
      float_at.push_back(int(k));
    }
  }
  int fixed_bracket = -1;
  int float_bracket = -1;
  double at_fixed = crossing(fixed_x, fixed_fer, &fixed_bracket);
  double at_float = crossing(float_x, float_fer, &float_bracket);
  if (std::isnan(at_fixed) || std::isnan(at_float)) {
    std::printf("FAIL: a frame error rate of 1e-2 is not bracketed by the points run\n0 passed, 1 failed\n");
    return 1;
  }
  bool enough = true;
  for (int j : {fixed_bracket, fixed_bracket + 1}) enough = enough && points[fixed_at[j]].fixed_errors() >= options.errors;
  for (int j : {float_bracket, float_bracket + 1}) enough = enough && points[float_at[j]].float_errors() >= options.errors;

  // paired bootstrap: each point redrawn as a multinomial over the four joint outcomes of its frames
  std::mt19937 rng(options.seed + 99);
  std::vector<double> gaps, fixed_draws, float_draws;
  for (int r = 0; r < options.resamples; r++) {
    std::vector<double> fixed_redrawn(fixed_fer.size()), float_redrawn(float_fer.size());
    std::vector<double> fixed_point(points.size()), float_point(points.size());
    for (size_t k = 0; k < points.size(); k++) {
      const Point &p = points[k];
      double n = double(p.frames);
      long remaining = p.frames;
      double left = 1.0;
      long drawn[3] = {0, 0, 0};
      double share[3] = {p.fixed_only / n, p.float_only / n, p.both / n};
      for (int c = 0; c < 3; c++) {
        double q = left > 0 ? std::min(1.0, share[c] / left) : 0.0;
        drawn[c] = remaining > 0 && q > 0 ? std::binomial_distribution<long>(remaining, q)(rng) : 0;
        remaining -= drawn[c];
        left -= share[c];
      }
      fixed_point[k] = double(drawn[0] + drawn[2]) / n;
      float_point[k] = double(drawn[1] + drawn[2]) / n;
    }
    for (size_t j = 0; j < fixed_at.size(); j++) fixed_redrawn[j] = fixed_point[fixed_at[j]];
    for (size_t j = 0; j < float_at.size(); j++) float_redrawn[j] = float_point[float_at[j]];
    double a = crossing_or_extended(fixed_x, fixed_redrawn);
    double b = crossing_or_extended(float_x, float_redrawn);
    if (std::isnan(a) || std::isnan(b)) continue;
    fixed_draws.push_back(a);
    float_draws.push_back(b);
    gaps.push_back(a - b);
  }
  double gap = at_fixed - at_float;
  std::printf("Eb/N0 at FER 1e-2: fixed %.3f dB (95%% %.3f to %.3f), float %.3f dB (95%% %.3f to %.3f)\n", at_fixed,
              percentile(fixed_draws, 0.025), percentile(fixed_draws, 0.975), at_float, percentile(float_draws, 0.025),
              percentile(float_draws, 0.975));
  std::printf("gap %.3f dB, 95%% interval %.3f to %.3f dB (%zu of %d resamples usable), limit %.1f dB\n", gap,
              percentile(gaps, 0.025), percentile(gaps, 0.975), gaps.size(), options.resamples, GAP_LIMIT_DB);
  if (!enough) {
    std::printf("FAIL: fewer than %d frame errors at a bracketing point\n0 passed, 1 failed\n", options.errors);
    return 1;
  }
  bool met = gap <= GAP_LIMIT_DB;
  std::printf("%s: fixed-point decoder%s %.3f dB behind the floating-point decoder\n", met ? "met" : "missed",
              options.through > 0 ? " behind the soft prompt scale" : "", gap);
  std::printf("%d passed, %d failed\n", met ? 1 : 0, met ? 0 : 1);
  return met ? 0 : 1;
}
