#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <mutex>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "drn_acq_model.h"
#include "drn_code.h"

namespace {

constexpr double HZ_PER_WORD = 61.38e6 / 4294967296.0;
constexpr double CARRIER_HZ = 1207.14e6;

struct Options {
  int searches = 500;
  double cn0 = 40.0;
  int threads = 8;
  uint32_t seed = 1;
  int lanes = 1024;
  int noncoh = 10;
  uint16_t alpha = 0x0300;
  uint16_t beta = 0x0100;
  uint16_t verify_alpha = 0x0280;
  uint16_t edge_alpha = 0x0366;
  int edge_noncoh = 5;
  int noise_searches = -1;
  int strong_searches = 250;
  double strong_cn0 = 55.0;
  std::string codes = "dv/tests/cases/codes.txt";
  std::string out = "acq_stats.csv";
};

struct Row {
  int index = 0;
  bool signal = false;
  int prn = 0;
  double doppler = 0;
  int outcome = 0;
  int bin = 0;
  int dwells = 0;
  double phase_error = 0;
  int code_fine = 0;
  double start_error = 0;
  double frequency_error = 0;
  bool correct = false;
  uint32_t peak = 0;
  uint32_t floor = 0;
  int saturated = 0;
};

// handed-over frequencies of the detected searches of one run against the truth
struct Refinement {
  int detected = 0;
  int within_250 = 0;
  int within_160 = 0;
  int saturated = 0;
  int searches = 0;
  double start_sum = 0;
  double start_worst = 0;
  int start_within = 0;

  void add(const Row &row) {
    searches++;
    saturated += row.saturated;
    if (!row.correct) return;
    detected++;
    within_250 += std::fabs(row.frequency_error) <= 250.0;
    within_160 += std::fabs(row.frequency_error) <= 160.0;
    start_sum += row.start_error;
    start_worst = std::max(start_worst, std::fabs(row.start_error));
    start_within += std::fabs(row.start_error) <= 0.1;
  }
  // at least 200 detected searches, 99 % of them within 250 Hz and 95 % within 160 Hz, no saturated decision
  bool report(const char *name, double cn0) const {
    double share_250 = detected ? 100.0 * within_250 / detected : 0.0;
    double share_160 = detected ? 100.0 * within_160 / detected : 0.0;
    std::printf("refinement at %.1f dB-Hz: %d detected of %d searches, %d within 250 Hz (%.1f %%, target 99 %%), "
                "%d within 160 Hz (%.1f %%, target 95 %%), %d saturated decisions (target 0)\n",
                cn0, detected, searches, within_250, share_250, within_160, share_160, saturated);
    std::printf("start error at %.1f dB-Hz over the %d detected searches, with code_fine: mean %+.4f chip, largest "
                "%.4f chip, %d within 0.1 chip (%.1f %%)\n",
                cn0, detected, detected ? start_sum / detected : 0.0, start_worst, start_within,
                detected ? 100.0 * start_within / detected : 0.0);
    bool enough = detected >= 200;
    bool met_250 = enough && within_250 * 100 >= detected * 99;
    bool met_160 = enough && within_160 * 100 >= detected * 95;
    std::printf("%s acq_stats/%s_detected%s\n", enough ? "PASS" : "FAIL", name, enough ? "" : ": fewer than 200");
    std::printf("%s acq_stats/%s_250hz%s\n", met_250 ? "PASS" : "FAIL", name, met_250 ? "" : ": below 99 %");
    std::printf("%s acq_stats/%s_160hz%s\n", met_160 ? "PASS" : "FAIL", name, met_160 ? "" : ": below 95 %");
    std::printf("%s acq_stats/%s_saturation%s\n", saturated == 0 ? "PASS" : "FAIL", name,
                saturated == 0 ? "" : ": saturated decisions");
    return enough && met_250 && met_160 && saturated == 0;
  }
};


drn::AcqTrialOptions trial_options(const Options &options, bool strong) {
  drn::AcqTrialOptions trial;
  trial.cn0 = strong ? options.strong_cn0 : options.cn0;
  // the strong run draws its own satellites
  trial.seed = strong ? options.seed + 1000 : options.seed;
  trial.lanes = options.lanes;
  trial.noncoh = options.noncoh;
  trial.alpha = options.alpha;
  trial.beta = options.beta;
  trial.verify_alpha = options.verify_alpha;
  trial.edge_alpha = options.edge_alpha;
  trial.edge_noncoh = options.edge_noncoh;
  return trial;
}

Row run_one(const Options &options, const std::vector<drn::CodeParams> &codes, int index, bool signal,
            bool strong = false) {
  drn::AcqTrial trial(trial_options(options, strong), codes, index, signal);
  const drn::AcqSignal &source = trial.source;
  const drn::AcqRequest &request = trial.request;
  Row row;
  row.index = index;
  row.signal = signal;
  row.prn = request.prn;
  row.doppler = source.doppler_hz;

  // each capture starts after the previous one and the search time, as on the large build
  std::vector<std::unique_ptr<drn::AcqSnapshot>> store;
  auto capture = [&](uint32_t nco, int noncoh, bool) {
    int length = (noncoh + 1) * drn::ACQ_PHASES + drn::ACQ_PARTIAL_SAMPLES;
    drn::AcqCapture served;
    served.start_count = trial.next_capture(noncoh);
    store.push_back(std::make_unique<drn::AcqSnapshot>(drn::acq_synthesize(source, served.start_count, nco, length)));
    served.samples = store.back().get();
    return served;
  };
  const drn::AcqSnapshot *built = nullptr;
  auto raw = [&](const drn::AcqCapture &served, drn::AcqRaw &table, int, int, int partials) {
    if (built == served.samples) return;
    table.build_fft(*served.samples, request.chips, partials);
    built = served.samples;
  };
  drn::AcqSearchOptions search_options;
  drn::AcqResult result = drn::acq_search(request, trial.settings, capture, raw, search_options);

  row.outcome = result.outcome;
  row.bin = drn::acq_bin_index(result.candidate_bin);
  row.dwells = int(result.dwells.size());
  row.saturated = result.saturated;
  if (result.outcome == drn::ACQ_VERIFIED) {
    row.peak = result.peak;
    row.floor = result.floor;
    if (signal) {
      double truth = drn::acq_true_phase(source, result.capture_count);
      row.phase_error = std::remainder(double(result.code_phase) - truth, double(drn::ACQ_PHASES));
      row.frequency_error = double(int32_t(result.doppler)) * HZ_PER_WORD - row.doppler;
      row.correct = std::fabs(row.phase_error) <= 2.0 && std::fabs(row.frequency_error) <= 625.0;
      // the conversion of drn_trk places the epoch half a sample before the named sample, and a positive error is a
      // replica that leads the signal
      row.code_fine = result.code_fine;
      row.start_error = (0.5 - (3.0 * row.phase_error + result.code_fine)) / 6.0;
    }
  }
  return row;
}

// the transform path of the model against the definition on one capture
bool check_fast_path(const std::vector<drn::CodeParams> &codes) {
  drn::AcqSignal source;
  source.cn0_dbhz = 45;
  source.doppler_hz = 1234;
  source.chip_at_zero = 4321.5;
  source.code = codes[4];
  std::vector<uint8_t> chips = drn::code_chips(source.code);
  drn::AcqSnapshot samples = drn::acq_synthesize(source, 77777, drn::ACQ_HALF_BIN_WORD, 3 * drn::ACQ_PHASES + 1023);
  drn::AcqRaw fast;
  fast.build_fft(samples, chips, 40);
  int mismatches = 0;
  for (int first : {0, 9000, 20460 - 64, 20460 + 1023 - 64}) {
    drn::AcqRaw direct;
    direct.build_direct(samples, chips, first, 64, 40);
    for (int o = first; o < first + 64; o++)
      for (int m = 0; m < 40; m++)
        if (direct.i(o, m) != fast.i(o, m) || direct.q(o, m) != fast.q(o, m)) mismatches++;
  }
  std::printf("transform path against the definition: %d mismatches in %d lane sums\n", mismatches, 4 * 64 * 40);
  return mismatches == 0;
}

uint16_t parse_q88(const char *text) { return uint16_t(std::strtoul(text, nullptr, 0)); }

}  // namespace

int main(int argc, char **argv) {
  Options options;
  for (int i = 1; i + 1 < argc; i += 2) {
    std::string key = argv[i];
    const char *value = argv[i + 1];
    if (key == "--searches") options.searches = std::atoi(value);
    else if (key == "--cn0") options.cn0 = std::atof(value);
    else if (key == "--threads") options.threads = std::atoi(value);
    else if (key == "--seed") options.seed = uint32_t(std::atoi(value));
    else if (key == "--alpha") options.alpha = parse_q88(value);
    else if (key == "--beta") options.beta = parse_q88(value);
    else if (key == "--verify-alpha") options.verify_alpha = parse_q88(value);
    else if (key == "--edge-alpha") options.edge_alpha = parse_q88(value);
    else if (key == "--edge-noncoh") options.edge_noncoh = std::atoi(value);
    else if (key == "--noise-searches") options.noise_searches = std::atoi(value);
    else if (key == "--strong-searches") options.strong_searches = std::atoi(value);
    else if (key == "--strong-cn0") options.strong_cn0 = std::atof(value);
    else if (key == "--codes") options.codes = value;
    else if (key == "--out") options.out = value;
    else {
      std::fprintf(stderr, "unknown option %s\n", key.c_str());
      return 2;
    }
  }
  auto codes = drn::load_codes(options.codes);
  if (!check_fast_path(codes)) return 1;

  // signal searches first, then the same number on noise only unless told otherwise, then the strong signals
  if (options.noise_searches < 0) options.noise_searches = options.searches;
  const int weak_total = options.searches + options.noise_searches;
  int total = weak_total + options.strong_searches;
  std::vector<Row> rows(total);
  std::atomic<int> next{0};
  std::mutex progress;
  int finished = 0;
  std::vector<std::thread> workers;
  for (int t = 0; t < options.threads; t++) {
    workers.emplace_back([&] {
      for (int job = next++; job < total; job = next++) {
        if (job >= weak_total) {
          rows[job] = run_one(options, codes, job - weak_total, true, true);
        } else {
          bool signal = job < options.searches;
          rows[job] = run_one(options, codes, signal ? job : job - options.searches, signal);
        }
        std::lock_guard<std::mutex> lock(progress);
        if (++finished % 100 == 0) std::fprintf(stderr, "%d of %d searches\n", finished, total);
      }
    });
  }
  for (auto &worker : workers) worker.join();

  FILE *csv = std::fopen(options.out.c_str(), "w");
  if (!csv) {
    std::fprintf(stderr, "cannot write %s\n", options.out.c_str());
    return 1;
  }
  std::fprintf(csv, "index,signal,prn,doppler_hz,outcome,bin,dwells,phase_error,code_fine,start_error,"
               "frequency_error_hz,correct,peak,floor\n");
  int detected = 0;
  int wrong = 0;
  int noise_alarms = 0;
  int noise_first_stage = 0;
  std::map<int, std::pair<int, int>> by_doppler;
  Refinement weak;
  Refinement strong;
  for (int job = weak_total; job < total; job++) strong.add(rows[job]);
  for (int job = 0; job < weak_total; job++) {
    const Row &row = rows[job];
    std::fprintf(csv, "%d,%d,%d,%.1f,%d,%d,%d,%.2f,%d,%.4f,%.1f,%d,%u,%u\n", row.index, row.signal, row.prn,
                 row.doppler, row.outcome, row.bin, row.dwells, row.phase_error, row.code_fine, row.start_error,
                 row.frequency_error, row.correct, row.peak, row.floor);
    if (row.signal) {
      weak.add(row);
      int band = int(std::floor((row.doppler + 10000.0) / 2000.0));
      by_doppler[band].second++;
      if (row.correct) {
        detected++;
        by_doppler[band].first++;
      } else if (row.outcome == drn::ACQ_VERIFIED) {
        wrong++;
      }
    } else {
      if (row.outcome == drn::ACQ_VERIFIED) noise_alarms++;
      if (row.outcome != drn::ACQ_NOT_FOUND) noise_first_stage++;
    }
  }
  std::fclose(csv);
  FILE *strong_csv = std::fopen((options.out + ".strong").c_str(), "w");
  if (strong_csv) {
    std::fprintf(strong_csv, "index,prn,doppler_hz,outcome,bin,phase_error,code_fine,start_error,frequency_error_hz,"
                 "correct,peak,floor,saturated\n");
    for (int job = weak_total; job < total; job++) {
      const Row &row = rows[job];
      std::fprintf(strong_csv, "%d,%d,%.1f,%d,%d,%.2f,%d,%.4f,%.1f,%d,%u,%u,%d\n", row.index, row.prn, row.doppler,
                   row.outcome, row.bin, row.phase_error, row.code_fine, row.start_error, row.frequency_error,
                   row.correct, row.peak, row.floor, row.saturated);
    }
    std::fclose(strong_csv);
  }

  std::printf("settings: L %d, N %d, alpha 0x%04x, beta 0x%04x, verify alpha 0x%04x, edge alpha 0x%04x, edge N %d, "
              "%.1f dB-Hz\n",
              options.lanes, options.noncoh, options.alpha, options.beta, options.verify_alpha, options.edge_alpha,
              options.edge_noncoh, options.cn0);
  std::printf("detection: %d of %d searches (%.1f %%, target 90 %%)\n", detected, options.searches,
              100.0 * detected / options.searches);
  std::printf("verified at a wrong cell with signal present: %d of %d\n", wrong, options.searches);
  std::printf("false alarm on noise: %d of %d searches (%.2f %%, target at most 1 %%), first stage passed %d\n",
              noise_alarms, options.noise_searches, 100.0 * noise_alarms / std::max(options.noise_searches, 1),
              noise_first_stage);
  std::printf("detection against Doppler:\n");
  for (const auto &band : by_doppler)
    std::printf("  %6d to %6d Hz: %3d of %3d\n", -10000 + 2000 * band.first, -8000 + 2000 * band.first,
                band.second.first, band.second.second);

  // targets of the requirement: 90 % detection, at most 1 % false alarm per search
  // both figures are stated over 500 searches, so a shorter run is no measurement of them
  bool detection_met = options.searches >= 500 && detected * 10 >= options.searches * 9;
  bool false_alarm_met = options.noise_searches >= 500 && noise_alarms * 100 <= options.noise_searches;
  std::printf("%s acq_stats/detection%s\n", detection_met ? "PASS" : "FAIL",
              detection_met ? "" : options.searches < 500 ? ": fewer than 500 searches" : ": below 90 %");
  std::printf("%s acq_stats/false_alarm%s\n", false_alarm_met ? "PASS" : "FAIL",
              false_alarm_met ? "" : options.noise_searches < 500 ? ": fewer than 500 searches" : ": above 1 %");
  bool weak_met = weak.report("refine_40", options.cn0);
  bool strong_met = options.strong_searches > 0 && strong.report("refine_55", options.strong_cn0);
  if (options.strong_searches <= 0) std::printf("FAIL acq_stats/refine_55: no strong searches run\n");
  return detection_met && false_alarm_met && weak_met && strong_met ? 0 : 1;
}
