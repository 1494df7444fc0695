#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "drn_code.h"
#include "drn_corr_model.h"

namespace drn {

struct Gain {
  uint32_t mantissa = 0;
  int shift = 0;
};

// register values of region 8, reset values by default
struct TrkRegs {
  std::array<Gain, 2> pll_p{{{65535, 0}, {34251, 0}}};
  std::array<Gain, 2> pll_w{{{51227, 6}, {51227, 8}}};
  std::array<Gain, 2> pll_a{{{37992, 11}, {37992, 14}}};
  std::array<Gain, 2> fll_w{{{47791, 1}, {0, 0}}};
  std::array<Gain, 2> fll_a{{{0, 0}, {0, 0}}};
  std::array<Gain, 2> dll{{{35826, 22}, {35826, 24}}};
  int weak_cn0 = 140;
  int cn0_k = 5;
  int pl_k = 4;
  int fl_k = 6;
  uint32_t pl_thresh = 16384;
  uint32_t pl_hold = 8192;
  int pl_confirm = 180;
  int cl_thresh = 104;
  int cl_limit = 200;
  int32_t fl_thresh = 131072;
  int fl_confirm = 50;
  int max_attempts = 3;
  uint32_t ho_margin = 122760;
  int ho_spacing = 3;
  uint32_t code_nominal = 715827883;
  int pull_limit = 2000;
  std::array<uint32_t, 3> if_word{{0, 0, 0}};
};

enum CmdStatus { CMD_OK = 0, CMD_NOT_RUNNING = 1, CMD_START_LATE = 2, CMD_STALE = 3, CMD_BAD_CHANNEL = 4 };

struct ChanCommand {
  int op = 0;
  int channel = 0;
  int input = 0;
  int prn = 0;
  CodeParams code;
  uint32_t carrier_word = 0;
  uint32_t code_word = 0;
  uint64_t start_count = 0;
  uint32_t code_fraction = 0;
  int spacing = 0;
};

enum HandoverStatus { HO_FOUND = 0, HO_NOT_FOUND = 1, HO_REJECTED = 2, HO_ABORTED = 3 };

struct Handover {
  HandoverStatus status = HO_FOUND;
  int channel = 0;
  int gen = 0;
  int input = 0;
  int prn = 0;
  CodeParams code;
  int code_phase = 0;
  int code_fine = 0;
  int32_t doppler = 0;
  uint64_t capture_count = 0;
};

struct ResearchRequest {
  int channel = 0;
  int gen = 0;
  int input = 0;
  int prn = 0;
  CodeParams code;
  int centre_phase = 0;
  int32_t doppler = 0;
  uint64_t phase_count = 0;
};

struct SymbolOut {
  int channel = 0;
  int gen = 0;
  int32_t prompt = 0;
  int lock = 0;
  uint64_t epoch_count = 0;
};

enum HandoverResult { HO_STARTED, HO_STALE, HO_TOO_OLD, HO_FAILED };

// fixed-point arithmetic of the loop processor
namespace trk {
int64_t rnd(int64_t x, int shift);
int64_t sat(int64_t x, int bits);
int64_t wrap(int64_t x, int bits);
int64_t gain(const Gain &g, int64_t x);
int32_t angle(int64_t x, int64_t y, bool costas);
int64_t magnitude(int64_t x, int64_t y);
int32_t ratio(int64_t num, int64_t den);
uint64_t isqrt(uint64_t v);
int log2q(uint64_t v);
int cn0(uint64_t avg_p, uint64_t avg_n);
int32_t soft_prompt(int32_t ip, int64_t amplitude);
constexpr int SOFT_K = 8;
int64_t soft_amplitude(int64_t previous, int64_t root, int updates);
}  // namespace trk

class TrkModel {
 public:
  static constexpr int64_t FL_STEP = 586979423574LL;
  static constexpr uint64_t SNAP_GROUP_DELAY = 2;

  explicit TrkModel(int channels) : channels_(channels), chan_(channels) {}

  // a command or handover that starts the channel returns the MBOX_START word. A failed re-search record
  // returns HO_FAILED and writes no word.
  MboxWord start(const ChanCommand &cmd);
  HandoverResult handover(const Handover &ho, uint64_t now, MboxWord &word);
  MboxWord stop(int channel);
  // CMD_NOT_RUNNING when the channel is not active, otherwise held for the next update
  int host_update(int channel, uint32_t carrier_word);
  void start_late(int channel, bool host);

  // false for a stale dump; loss is set when the update ends in a loss of lock
  bool update(const CorrDump &dump, MboxWord &word, SymbolOut &symbol, bool &loss);
  // loss job: the stop word, and whether a re-search follows
  MboxWord lose(int channel, bool &research);
  ResearchRequest research(int channel);
  // drn_acq took a request: outstanding while its generation is still the channel's
  void research_accepted(int channel, int gen);
  void slip(int channel, int gen);

  struct Channel {
    // flops
    int gen = 0;
    bool active = false;
    bool code_lock = false;
    bool phase_lock = false;
    bool sense = false;
    int cn0 = 0;
    int attempts = 0;
    HandoverStatus outcome = HO_FOUND;
    bool released = false;
    bool research_pending = false;
    bool research_outstanding = false;
    bool loss_pending = false;
    bool update_pending = false;
    uint32_t update_word = 0;

    // loop-state word
    int input = 0;
    int prn = 0;
    CodeParams code;
    int spacing = 0;
    int64_t F = 0;
    int64_t A = 0;
    uint64_t avg_p = 0;
    uint64_t avg_n = 0;
    int64_t lp_d = 0;
    uint64_t lp_p = 0;
    bool primed = false;
    int32_t fl_avg = 0;
    int fl_count = 0;
    int pl_count = 0;
    int low_count = 0;
    int pull_count = 0;
    bool held = false;
    bool fll_gate = false;
    int updates = 0;
    uint32_t code_word = 0;
    uint64_t last_epoch = 0;

    // last discriminators, for the jitter statistics
    int32_t phi = 0;
    int32_t dt = 0;
    int32_t dll = 0;
    bool normalized = false;
    bool fll_engaged = false;
    bool pulling = false;
    int64_t amplitude = 0;
    uint32_t carrier_word = 0;

    // loop-state word, behind the soft prompt
    int64_t soft_amp = 0;
  };

  const Channel &channel(int c) const { return chan_[c]; }
  Channel &channel(int c) { return chan_[c]; }

  TrkRegs regs;
  uint32_t stale_dumps = 0;
  uint32_t ho_discarded = 0;
  uint32_t ho_too_old = 0;
  uint32_t losses = 0;
  uint32_t releases = 0;
  uint32_t slips = 0;

 private:
  int64_t fold(uint32_t carrier_word, int input) const;
  // a failed attempt: another re-search while attempts remain, otherwise a release
  bool retry_or_release(Channel &ch);
  void release(Channel &ch);
  MboxWord begin(int channel, int input, int prn, const CodeParams &code, uint32_t carrier_word,
                 uint32_t code_word, uint64_t start_count, uint32_t code_fraction, int spacing, int64_t F,
                 bool keep_attempts);

  int channels_;
  std::vector<Channel> chan_;
};

}  // namespace drn
