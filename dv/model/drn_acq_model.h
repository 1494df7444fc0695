#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <vector>

#include "drn_code.h"
#include "drn_signal.h"

namespace drn {

constexpr int ACQ_PHASES = 20460;
constexpr int ACQ_PARTIAL_SAMPLES = 1023;
constexpr int ACQ_PARTIALS_PER_MS = 20;
constexpr int ACQ_BINS = 32;
constexpr int ACQ_OVERLAP = 8;
constexpr int ACQ_INPUT_PER_MS = 61380;
constexpr uint32_t ACQ_BIN_WORD = 43733;
constexpr uint32_t ACQ_HALF_BIN_WORD = 21866;
constexpr uint32_t ACQ_QUARTER_BIN_WORD = 10933;
constexpr uint64_t ACQ_SNAP_GROUP_DELAY = 2;
constexpr int ACQ_CODE_LENGTH = 10230;
// a record's chip 0 starts on input sample capture_count + 3 code_phase + code_fine + ACQ_EPOCH_OFFSET, where
// capture_count is the reference count, one less than the capture's start count
constexpr int64_t ACQ_EPOCH_OFFSET = int64_t(ACQ_SNAP_GROUP_DELAY);

enum AcqOutcome { ACQ_NONE = 0, ACQ_NOT_FOUND, ACQ_FOUND, ACQ_VERIFIED, ACQ_REJECTED, ACQ_STALE, ACQ_ABORTED };

// status of a handover record
enum AcqRecordStatus { ACQ_HO_FOUND = 0, ACQ_HO_NOT_FOUND = 1, ACQ_HO_REJECTED = 2, ACQ_HO_ABORTED = 3 };

constexpr uint32_t ACQ_CELL_MAX = 16777215;

// stored value of a write to RESEARCH.NONCOH or EDGE.NONCOH
inline int acq_window_count(uint32_t written) { return int(std::clamp<uint32_t>(written & 15, 1, 10)); }

// configuration registers of the region, reset values
struct AcqSettings {
  int lanes = 256;
  int partial_shift = 2;
  int power_shift = 5;
  uint32_t drift = 20460;
  uint16_t verify_alpha = 0x0280;
  uint16_t edge_alpha = 0x0366;
  int edge_noncoh = 5;
  uint32_t max_age = 3069000;
};

// snapshot sample codes, I in bits 3:2 and Q in bits 1:0
using AcqSnapshot = std::vector<uint8_t>;

inline int snap_level(int code) { return 2 * ((code & 2) ? (code | ~3) : code) + 1; }

// raw 13-bit lane sums indexed by snapshot offset (tau0 + lane) and partial number
class AcqRaw {
 public:
  void build_direct(const AcqSnapshot &samples, const std::vector<uint8_t> &chips, int first_offset, int count,
                    int partials);
  void build_fft(const AcqSnapshot &samples, const std::vector<uint8_t> &chips, int partials);
  int16_t i(int offset, int partial) const { return re_[index(offset, partial)]; }
  int16_t q(int offset, int partial) const { return im_[index(offset, partial)]; }
  bool covers(int offset, int partial) const {
    return offset >= first_ && offset < first_ + count_ && partial < partials_;
  }

 private:
  size_t index(int offset, int partial) const { return size_t(offset - first_) * partials_ + partial; }
  int first_ = 0;
  int count_ = 0;
  int partials_ = 0;
  std::vector<int16_t> re_;
  std::vector<int16_t> im_;
};

struct AcqCell {
  bool valid = false;
  int address = 0;
  int bin = 0;
  uint32_t value = 0;
};

struct AcqPass {
  int tau0 = 0;
  int noncoh = 0;
  bool dwell = false;
  // nco_offset of the capture and DRIFT, which give the drift shift of every bin
  uint32_t offset = 0;
  uint32_t drift = 0;
  // scaled partials [lane][partial], I in the low byte
  std::vector<std::vector<uint16_t>> partials;
  // noncoherent RAM after the pass [address * 32 + bin]
  std::vector<uint32_t> cells;
  uint64_t floor_sum = 0;
  uint32_t floor = 0;
  std::array<AcqCell, 4> list{};
  AcqCell peak;
  uint32_t second = 0;
  AcqCell box;
  bool passed = false;
  // a cell that the pass test or the refinement reads is at its limit
  bool saturated = false;
};

int acq_bin_index(int bin);
int acq_bitrev5(int value);
// code rate R of a frequency word, in 2^-36 input samples per input sample
int64_t acq_rate(uint32_t frequency);
int acq_shift(int64_t rate, int window, uint32_t drift);
// Q, 2^37 times the drift in half-chips that the shifts of a bin leave over the windows of a pass; a wrapped cell
// (tau0 + a >= 20,460) names a start one window before its first window
int64_t acq_drift_remainder(int64_t rate, int noncoh, uint32_t drift, bool wrapped = false);
// h / 2 + 3 Q / (N x 2^37) rounded half up and limited to -2 to +2, in input samples
int acq_fine_round(int half_step, int64_t remainder, int noncoh);
// the rounded drift alone (h = 0)
int acq_drift_correction(int64_t rate, int noncoh, uint32_t drift, bool wrapped = false);
void acq_fft32(std::array<int64_t, 32> &re, std::array<int64_t, 32> &im);
bool acq_near(const AcqCell &a, const AcqCell &b);

AcqPass acq_pass(const AcqRaw &raw, int tau0, int noncoh, uint32_t offset, const AcqSettings &settings, bool dwell,
                 bool keep_partials = false);

struct AcqCapture {
  const AcqSnapshot *samples = nullptr;
  uint64_t start_count = 0;
  bool reused = false;
};

struct AcqRequest {
  int input = 0;
  int prn = 1;
  std::vector<uint8_t> chips;
  int code_length = ACQ_CODE_LENGTH;
  bool full = false;
  int start_phase = 0;
  int num_passes = 1;
  int noncoh = 1;
  uint32_t nco_offset = 0;
  uint16_t alpha = 0;
  uint16_t beta = 0;
  bool verify = false;
  bool fresh = false;
  bool handover = false;
  int channel = 0;
  int gen = 0;
  // re-search: nco_offset holds research.doppler, noncoh and the thresholds come from RESEARCH
  bool research = false;
  int centre_phase = 0;
  uint64_t phase_count = 0;
};

struct AcqDwell {
  uint32_t frequency = 0;
  bool propagated = false;
  int centre = 0;
  uint64_t capture_count = 0;
  AcqPass pass;
  bool passed = false;
  int step = 0;
  int fine = 0;
  uint32_t refined = 0;
};

struct AcqResult {
  int outcome = ACQ_NONE;
  bool edge_alias = false;
  bool reused = false;
  bool handover = false;
  int status = ACQ_HO_FOUND;
  int code_phase = 0;
  int code_fine = 0;
  uint32_t doppler = 0;
  uint64_t capture_count = 0;
  uint32_t peak = 0;
  uint32_t second = 0;
  uint32_t floor = 0;
  bool candidate = false;
  int candidate_pass = -1;
  int candidate_phase = 0;
  int candidate_bin = 0;
  uint32_t candidate_frequency = 0;
  uint64_t search_count = 0;
  std::vector<AcqPass> passes;
  std::vector<AcqDwell> dwells;
  // passes and dwells whose decision read a saturated cell
  int saturated = 0;
};

// capture(nco_offset, noncoh, fresh) returns the snapshot drn_snap serves, raw(capture, first, count, partials)
// builds the lane sums of a pass range from it
using AcqCaptureFn = std::function<AcqCapture(uint32_t, int, bool)>;
using AcqRawFn = std::function<void(const AcqCapture &, AcqRaw &, int, int, int)>;

struct AcqSearchOptions {
  bool keep_passes = false;
  bool keep_partials = false;
  // capture age when the record is formed, for the STALE rule
  std::function<uint64_t(uint64_t)> age;
};

int acq_pass_count(const AcqRequest &request, const AcqSettings &settings);
int acq_pass_start(const AcqRequest &request, const AcqSettings &settings, int pass);
int acq_propagate(int tau_c, uint64_t s0, uint64_t s1, uint32_t frequency, bool *ok);
// code-phase step h in half input samples towards the stronger neighbour address of a winning cell of the pass, and
// code_fine, the step with the drift correction of its bin
int acq_code_half_step(const AcqPass &pass, const AcqCell &cell);
int acq_code_fine(const AcqPass &pass, const AcqCell &cell);
AcqResult acq_search(const AcqRequest &request, const AcqSettings &settings, const AcqCaptureFn &capture,
                     const AcqRawFn &raw, const AcqSearchOptions &options);

// lane sums for every phase of a pass range straight from the definition
void acq_raw_direct(const AcqCapture &capture, const std::vector<uint8_t> &chips, AcqRaw &raw, int first, int count,
                    int partials);

// outcome of a search ended by CMD.ABORT: a re-search offers an HO_ABORTED record, a host search none
AcqResult acq_aborted(const AcqRequest &request);

struct AcqQueueEntry {
  bool research = false;
  int channel = 0;
  int gen = 0;
  int tag = 0;
};

// request queue with the pending generation of every channel and the two-entry re-search input register in front
// of it, stepped once per cycle
class AcqQueue {
 public:
  static constexpr int DEPTH = 8;
  static constexpr size_t INPUT_DEPTH = 2;
  explicit AcqQueue(int channels) : pending_(size_t(channels), -1) {}

  struct Cycle {
    // inputs of the cycle, with the re-search as offered on the port
    bool submit = false;
    AcqQueueEntry host;
    bool research_valid = false;
    AcqQueueEntry research;
    // the unit takes the head to run it
    bool leave = false;
    bool flush = false;
    // outcomes of the cycle, research_ready for the port and the others for the request at the input register
    bool submitted = false;
    bool research_ready = false;
    bool arrived = false;
    AcqQueueEntry arrival;
    bool duplicate = false;
    bool queued = false;
    bool left = false;
    bool stale = false;
    AcqQueueEntry head;
  };

  // chan_gen is the generation of every channel in this cycle
  void step(Cycle &cycle, const std::vector<int> &chan_gen);

  int pending(int channel) const { return pending_[size_t(channel)]; }
  size_t size() const { return entries_.size(); }
  size_t waiting() const { return input_.size(); }
  const std::deque<AcqQueueEntry> &entries() const { return entries_; }
  uint32_t duplicates = 0;
  uint32_t stales = 0;

 private:
  std::deque<AcqQueueEntry> entries_;
  std::deque<AcqQueueEntry> input_;
  std::vector<int> pending_;
};

// one satellite through drn_signal and the snapshot path of drn_fe_model
struct AcqSignal {
  bool present = true;
  double cn0_dbhz = 40.0;
  double doppler_hz = 0.0;
  double chip_at_zero = 0.0;
  double carrier_phase = 0.0;
  double gain = 2.0;
  bool data = true;
  uint32_t data_seed = 1;
  uint32_t noise_seed = 1;
  CodeParams code;
  // further satellites in the same snapshot
  std::vector<Satellite> others;
  // IF_WORD of the front end at the capture, the satellite's Doppler is taken at the input
  uint32_t if_word = 0;
};

AcqSnapshot acq_synthesize(const AcqSignal &signal, uint64_t start_count, uint32_t nco_offset, int count);

// one search of the detection measurement, drawn from its seed and index
struct AcqTrialOptions {
  double cn0 = 40.0;
  uint32_t seed = 1;
  int lanes = 1024;
  int noncoh = 10;
  uint16_t alpha = 0x0300;
  uint16_t beta = 0x0100;
  uint16_t verify_alpha = 0x0280;
  uint16_t edge_alpha = 0x0366;
  int edge_noncoh = 5;
};

class AcqTrial {
 public:
  AcqTrial(const AcqTrialOptions &options, const std::vector<CodeParams> &codes, int index, bool signal);

  // start count of the next capture, which lasts 3 x length samples and is followed by the search time
  uint64_t next_capture(int noncoh);

  int index = 0;
  bool signal = false;
  AcqSignal source;
  AcqSettings settings;
  AcqRequest request;

 private:
  std::mt19937_64 rng_;
  uint64_t next_start_ = 0;
};

// true phase in half-chips, 0 to 20,459.99, that a record with this reference count would give the code epoch
double acq_true_phase(const AcqSignal &signal, uint64_t reference_count);

// input sample at which a record's code epoch falls
inline int64_t acq_epoch_sample(uint64_t capture_count, int code_phase, int code_fine = 0) {
  return int64_t(capture_count) + 3 * int64_t(code_phase) + code_fine + ACQ_EPOCH_OFFSET;
}

}  // namespace drn
