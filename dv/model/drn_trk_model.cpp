#include "drn_trk_model.h"

#include <algorithm>

namespace drn {

namespace trk {

namespace {

const int ATAN[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5};
const int LOG_CORR[16] = {3, 9, 14, 17, 20, 21, 22, 22, 21, 20, 18, 16, 13, 10, 6, 2};
const int64_t SOFT_NORM[32] = {645278, 626016, 607870, 590747, 574562, 559241, 544715, 530925,
                               517815, 505338, 493448, 482104, 471270, 460913, 451000, 441506,
                               432402, 423667, 415278, 407214, 399458, 391991, 384799, 377865,
                               371177, 364722, 358488, 352463, 346637, 341000, 335544, 330260};
constexpr int CORDIC_W = 30;
constexpr int ANGLE_W = 20;

int msb(uint64_t v) { return 63 - __builtin_clzll(v); }

}  // namespace

int64_t rnd(int64_t x, int shift) {
  if (shift <= 0) return x;
  return (x + (int64_t(1) << (shift - 1))) >> shift;
}

int64_t sat(int64_t x, int bits) {
  int64_t hi = (int64_t(1) << (bits - 1)) - 1;
  int64_t lo = -(int64_t(1) << (bits - 1));
  return std::min(hi, std::max(lo, x));
}

int64_t wrap(int64_t x, int bits) {
  uint64_t u = uint64_t(x) & ((uint64_t(1) << bits) - 1);
  if ((u >> (bits - 1)) & 1) u |= ~uint64_t(0) << bits;
  return int64_t(u);
}

int64_t gain(const Gain &g, int64_t x) { return rnd(x * int64_t(g.mantissa), g.shift); }

namespace {

void vector_circular(int64_t in_x, int64_t in_y, bool costas, int64_t &x, int64_t &y, int64_t &z) {
  x = wrap(in_x * 4, CORDIC_W);
  y = wrap(in_y * 4, CORDIC_W);
  z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = costas ? 0 : -(int64_t(1) << 19);
  }
  for (int i = 0; i < 16; i++) {
    int64_t xs = x >> i;
    int64_t ys = y >> i;
    if (y >= 0) {
      x = x + ys;
      y = y - xs;
      z = z + ATAN[i];
    } else {
      x = x - ys;
      y = y + xs;
      z = z - ATAN[i];
    }
    x = wrap(x, CORDIC_W);
    y = wrap(y, CORDIC_W);
    z = wrap(z, ANGLE_W);
  }
}

}  // namespace

int32_t angle(int64_t x_in, int64_t y_in, bool costas) {
  int64_t x, y, z;
  vector_circular(x_in, y_in, costas, x, y, z);
  return int32_t(z);
}

int64_t magnitude(int64_t x_in, int64_t y_in) {
  int64_t x, y, z;
  vector_circular(x_in, y_in, false, x, y, z);
  return x >> 2;
}

int32_t ratio(int64_t num, int64_t den) {
  int64_t x = wrap(den * 4, CORDIC_W);
  int64_t y = wrap(num * 4, CORDIC_W);
  int64_t z = 0;
  for (int i = 0; i < 16; i++) {
    if (y >= 0) {
      y = y - (x >> i);
      z = z + ((int64_t(1) << 16) >> i);
    } else {
      y = y + (x >> i);
      z = z - ((int64_t(1) << 16) >> i);
    }
    y = wrap(y, CORDIC_W);
    z = wrap(z, ANGLE_W);
  }
  return int32_t(z);
}

uint64_t isqrt(uint64_t v) {
  uint64_t root = 0;
  for (int bit = 31; bit >= 0; bit--) {
    uint64_t trial = root | (uint64_t(1) << bit);
    if (trial * trial <= v) root = trial;
  }
  return root;
}

int log2q(uint64_t v) {
  int e = msb(v);
  int m = e >= 8 ? int((v >> (e - 8)) & 0xff) : int((v << (8 - e)) & 0xff);
  return 256 * e + m + LOG_CORR[m >> 4];
}

int cn0(uint64_t avg_p, uint64_t avg_n) {
  if (avg_n == 0 || avg_p <= avg_n) return 0;
  int64_t x = log2q(avg_p - avg_n) - log2q(avg_n);
  int64_t value = rnd(x * 3083, 16) + 120;
  return int(std::min<int64_t>(255, std::max<int64_t>(0, value)));
}

int32_t soft_prompt(int32_t ip, int64_t amplitude) {
  if (amplitude <= 0) return 0;
  int e = msb(uint64_t(amplitude));
  int m = e >= 5 ? int((amplitude >> (e - 5)) & 31) : int((amplitude << (5 - e)) & 31);
  return int32_t(sat(rnd(int64_t(ip) * SOFT_NORM[m], e + 6), 24));
}

// running mean of the root that turns into an average of 2^SOFT_K updates once the update count reaches it
int64_t soft_amplitude(int64_t previous, int64_t root, int updates) {
  int shift = std::min(SOFT_K, msb(uint64_t(updates) + 1));
  return previous + ((root - previous) >> shift);
}

}  // namespace trk

using namespace trk;

int64_t TrkModel::fold(uint32_t carrier_word, int input) const {
  int32_t offset = int32_t(carrier_word - regs.if_word[input < 3 ? input : 0]);
  return sat(offset, 24) * (int64_t(1) << 24);
}

MboxWord TrkModel::begin(int channel, int input, int prn, const CodeParams &code, uint32_t carrier_word,
                         uint32_t code_word, uint64_t start_count, uint32_t code_fraction, int spacing, int64_t F,
                         bool keep_attempts) {
  Channel &ch = chan_[channel];
  Channel fresh;
  fresh.gen = (ch.gen + 1) & 0xff;
  fresh.active = true;
  fresh.attempts = keep_attempts ? ch.attempts : 0;
  fresh.input = input;
  fresh.prn = prn;
  fresh.code = code;
  fresh.spacing = spacing;
  fresh.F = F;
  fresh.code_word = code_word;
  fresh.last_epoch = start_count;
  ch = fresh;

  MboxWord word;
  word.op = MBOX_START;
  word.channel = channel;
  word.gen = ch.gen;
  word.input = input;
  word.code = code;
  word.carrier_word = carrier_word;
  word.code_word = code_word;
  word.start_count = start_count;
  word.code_fraction = code_fraction;
  word.spacing = spacing;
  return word;
}

MboxWord TrkModel::start(const ChanCommand &cmd) {
  return begin(cmd.channel, cmd.input, cmd.prn, cmd.code, cmd.carrier_word, cmd.code_word, cmd.start_count,
               cmd.code_fraction, cmd.spacing, fold(cmd.carrier_word, cmd.input), false);
}

bool TrkModel::retry_or_release(Channel &ch) {
  if (ch.attempts < regs.max_attempts) {
    ch.attempts++;
    ch.research_pending = true;
    return true;
  }
  release(ch);
  return false;
}

void TrkModel::release(Channel &ch) {
  ch.released = true;
  releases++;
}

HandoverResult TrkModel::handover(const Handover &ho, uint64_t now, MboxWord &word) {
  if (ho.channel >= channels_ || ho.gen != chan_[ho.channel].gen) {
    ho_discarded++;
    return HO_STALE;
  }

  // any record of the current generation answers the outstanding request, kept or not
  Channel &ch = chan_[ho.channel];
  ch.research_outstanding = false;

  // failed re-search: no age check, no generation change and no mailbox word
  if (ho.status != HO_FOUND) {
    if (ch.active) {
      ho_discarded++;
      return HO_STALE;
    }
    ch.outcome = ho.status;
    if (ho.status == HO_REJECTED)
      release(ch);
    else
      retry_or_release(ch);
    return HO_FAILED;
  }

  if (ho.capture_count > now || now - ho.capture_count >= (uint64_t(1) << 25)) {
    ho_too_old++;
    return HO_TOO_OLD;
  }

  // first code epoch of the capture and the rates
  uint64_t e0 = ho.capture_count + 3 * uint64_t(ho.code_phase) + uint64_t(int64_t(ho.code_fine)) + SNAP_GROUP_DELAY;
  int64_t d = sat(ho.doppler, 24);
  uint32_t carrier_word = regs.if_word[ho.input < 3 ? ho.input : 0] + uint32_t(ho.doppler);
  uint32_t code_word = regs.code_nominal + uint32_t(rnd(d * 35545, 22));
  uint64_t period = (uint64_t(61380) << 32) - uint64_t(rnd(d * 798980, 8));

  // smallest whole number of periods from the epoch, half a sample before e0, reaching the target
  uint64_t target = now + regs.ho_margin;
  int32_t r = int32_t(uint32_t(target - e0));
  __int128 goal = __int128(r) * (__int128(1) << 32);
  __int128 acc = -(__int128(1) << 31);
  while (acc < goal) acc += period;
  int64_t acc_int = int64_t(acc >> 32);
  uint32_t acc_frac = uint32_t(uint64_t(acc));
  uint64_t lead = regs.ho_spacing == 0 ? 1 : uint64_t(regs.ho_spacing);
  uint64_t start = e0 + uint64_t(acc_int) + (acc_frac != 0) - lead;
  uint32_t fraction = 0;
  if (acc_frac != 0)
    fraction = uint32_t(((uint64_t((uint64_t(1) << 32) - acc_frac) >> 9) * (code_word >> 9)) >> 14);

  word = begin(ho.channel, ho.input, ho.prn, ho.code, carrier_word, code_word, start, fraction, regs.ho_spacing,
               d * (int64_t(1) << 24), true);
  return HO_STARTED;
}

MboxWord TrkModel::stop(int channel) {
  Channel &ch = chan_[channel];
  ch.gen = (ch.gen + 1) & 0xff;
  ch.active = false;
  ch.code_lock = false;
  ch.phase_lock = false;
  ch.cn0 = 0;
  ch.research_pending = false;
  ch.research_outstanding = false;
  ch.loss_pending = false;
  ch.update_pending = false;
  MboxWord word;
  word.op = MBOX_STOP;
  word.channel = channel;
  word.gen = ch.gen;
  return word;
}

int TrkModel::host_update(int channel, uint32_t carrier_word) {
  Channel &ch = chan_[channel];
  if (!ch.active) return CMD_NOT_RUNNING;
  ch.update_pending = true;
  ch.update_word = carrier_word;
  return -1;
}

void TrkModel::start_late(int channel, bool host) {
  Channel &ch = chan_[channel];
  ch.active = false;
  if (!host) {
    ch.loss_pending = true;
  }
}

bool TrkModel::update(const CorrDump &dump, MboxWord &word, SymbolOut &symbol, bool &loss) {
  loss = false;
  if (dump.channel >= channels_) {
    stale_dumps++;
    return false;
  }
  Channel &ch = chan_[dump.channel];
  if (!ch.active || dump.gen != ch.gen) {
    stale_dumps++;
    return false;
  }

  // host update folding
  if (ch.update_pending) {
    ch.F = fold(ch.update_word, ch.input);
    ch.A = 0;
    ch.update_pending = false;
  }

  // discriminators
  int64_t i2 = int64_t(dump.ip) - dump.ip_half;
  int64_t q2 = int64_t(dump.qp) - dump.qp_half;
  int32_t phi = angle(dump.ip, dump.qp, true);
  int32_t t1 = angle(dump.ip_half, dump.qp_half, false);
  int32_t t2 = angle(i2, q2, false);
  int64_t me = magnitude(dump.ie, dump.qe);
  int64_t ml = magnitude(dump.il, dump.ql);
  int32_t dll = (me + ml) == 0 ? 0 : ratio((me - ml) >> 1, (me + ml) >> 1);
  int32_t dt = int32_t(wrap(int64_t(t2) - t1, 20));

  // a weak channel in phase lock normalizes the decision-directed error by the averaged signal amplitude
  bool was_locked = ch.phase_lock;
  int set = was_locked ? 1 : 0;
  bool weak = ch.cn0 < regs.weak_cn0;
  int64_t signal = int64_t(ch.avg_p) - int64_t(ch.avg_n);
  ch.amplitude = signal > 0 ? int64_t(isqrt(uint64_t(signal))) : 0;
  ch.normalized = was_locked && weak && signal > 0;
  if (ch.normalized) {
    int64_t y = dump.ip >= 0 ? int64_t(dump.qp) : -int64_t(dump.qp);
    int64_t r = ratio(y, ch.amplitude);
    phi = int32_t(sat(rnd(r * 41722, 14), 20));
  }

  // while pulling in, the set-0 fll acts once the c/n0 averages are trusted and its gate is on, and the pll runs
  // without its rate term. The gate turns on at 1 dB below WEAK_CN0 and off only beyond 3 dB below it.
  int u = ch.updates;
  ch.soft_amp = soft_amplitude(ch.soft_amp, ch.amplitude, u);
  int cl_bound = regs.cn0_k >= 7 ? 255 : (1 << (regs.cn0_k + 1));
  if (u < cl_bound)
    ch.fll_gate = false;
  else if (((ch.cn0 + 4) & 0x1ff) >= regs.weak_cn0)
    ch.fll_gate = true;
  else if (((ch.cn0 + 12) & 0x1ff) < regs.weak_cn0)
    ch.fll_gate = false;
  ch.pulling = !was_locked && ch.pl_count == 0;
  ch.fll_engaged = was_locked || (ch.pulling && ch.fll_gate);
  int64_t fll_a = ch.fll_engaged ? gain(regs.fll_a[set], dt) : 0;
  int64_t fll_w = ch.fll_engaged ? gain(regs.fll_w[set], dt) : 0;

  // false lock, on the phase lock bit from before this update
  ch.fl_avg = int32_t(wrap(ch.fl_avg + ((int64_t(dt) - ch.fl_avg) >> regs.fl_k), 24));
  int64_t bias = ch.fl_avg < 0 ? -int64_t(ch.fl_avg) : ch.fl_avg;
  if (was_locked && bias > regs.fl_thresh)
    ch.fl_count = std::min(ch.fl_count + 1, 255);
  else
    ch.fl_count = 0;
  int64_t step = 0;
  bool stepped = false;
  if (regs.fl_confirm != 0 && ch.fl_count == regs.fl_confirm) {
    step = ch.fl_avg > 0 ? FL_STEP : -FL_STEP;
    ch.fl_avg = 0;
    ch.fl_count = 0;
    stepped = true;
  }

  // loop filter
  int64_t pll_a = ch.pulling ? 0 : gain(regs.pll_a[set], phi);
  int64_t a_new = sat(ch.A + pll_a + fll_a, 40);
  int64_t f1 = sat(ch.F + a_new + gain(regs.pll_w[set], phi) + fll_w, 48);
  int64_t f_new = sat(f1 + step, 48);
  int64_t c = sat(f_new + gain(regs.pll_p[set], phi), 48);
  int64_t d = sat(rnd(c, 24), 24);
  ch.F = f_new;
  uint32_t carrier_word = regs.if_word[ch.input < 3 ? ch.input : 0] + uint32_t(int32_t(d));

  // carrier-aided code loop
  int64_t aid = rnd(d * 35545, 22);
  uint32_t code_word = regs.code_nominal + uint32_t(aid) + uint32_t(gain(regs.dll[set], dll));
  ch.code_word = code_word;

  // powers and filters
  int64_t P = int64_t(dump.ip) * dump.ip + int64_t(dump.qp) * dump.qp;
  int64_t D = int64_t(dump.ip) * dump.ip - int64_t(dump.qp) * dump.qp;
  int64_t N = int64_t(dump.inoise) * dump.inoise + int64_t(dump.qnoise) * dump.qnoise;
  if (!ch.primed) {
    ch.avg_p = uint64_t(P);
    ch.avg_n = uint64_t(N);
    ch.lp_d = D;
    ch.lp_p = uint64_t(P);
    ch.primed = true;
  } else {
    ch.avg_p = uint64_t(int64_t(ch.avg_p) + ((P - int64_t(ch.avg_p)) >> regs.cn0_k));
    ch.avg_n = uint64_t(int64_t(ch.avg_n) + ((N - int64_t(ch.avg_n)) >> regs.cn0_k));
    ch.lp_d = ch.lp_d + ((D - ch.lp_d) >> regs.pl_k);
    ch.lp_p = uint64_t(int64_t(ch.lp_p) + ((P - int64_t(ch.lp_p)) >> regs.pl_k));
  }
  int cn0 = trk::cn0(ch.avg_p, ch.avg_n);

  // phase lock: declared after a run above PL_THRESH, held while above PL_HOLD
  int pl_bound = regs.pl_k >= 7 ? 255 : (1 << (regs.pl_k + 1));
  bool pl_ok = false;
  bool pl_hold = false;
  if (ch.lp_p != 0 && u >= pl_bound) {
    int e = 63 - __builtin_clzll(ch.lp_p);
    int sh = std::max(e - 22, 0);
    __int128 left = (__int128)(ch.lp_d >> sh) << 16;
    __int128 base = (__int128)(ch.lp_p >> sh);
    pl_ok = left > base * regs.pl_thresh;
    pl_hold = left > base * regs.pl_hold;
  }
  int confirm = regs.pl_confirm;
  bool running = ch.pl_count != 0;
  ch.pl_count = std::min(ch.pl_count, confirm);
  if (!was_locked)
    ch.pl_count = pl_ok ? std::min(ch.pl_count + 1, confirm) : 0;
  else
    ch.pl_count = pl_hold ? std::min(ch.pl_count + 1, confirm) : std::max(ch.pl_count - 1, 0);
  if (ch.pl_count == confirm)
    ch.phase_lock = true;
  else if (ch.pl_count == 0)
    ch.phase_lock = false;
  if (stepped) {
    ch.pl_count = 0;
    ch.phase_lock = false;
  }

  // a rate wound up in a failed confirmation run is not the signal's, and pulling in would keep it
  bool run_failed = !was_locked && running && ch.pl_count == 0 && !ch.phase_lock;
  ch.A = stepped || run_failed ? 0 : a_new;
  if (ch.phase_lock) ch.attempts = 0;

  // pull-in bound until the first declared lock, never below the earliest declaration
  if (!ch.held) ch.pull_count = std::min(ch.pull_count + 1, 2047);
  if (ch.phase_lock) ch.held = true;
  int pull_bound = std::max(regs.pull_limit, pl_bound + regs.pl_confirm);
  if (!ch.held && regs.pull_limit != 0 && ch.pull_count >= pull_bound) loss = true;

  // code lock
  int limit = regs.cl_limit ? regs.cl_limit : 1;
  if (u < cl_bound) {
    ch.low_count = 0;
  } else if (cn0 >= regs.cl_thresh) {
    ch.code_lock = true;
    ch.low_count = 0;
  } else {
    ch.low_count = std::min(ch.low_count + 1, 1023);
    if (ch.low_count >= limit) loss = true;
  }
  ch.updates = std::min(u + 1, 255);
  ch.last_epoch = dump.epoch_count;
  ch.phi = phi;
  ch.dt = dt;
  ch.dll = dll;
  ch.carrier_word = carrier_word;

  if (loss) {
    ch.active = false;
    ch.loss_pending = true;
    return true;
  }

  ch.cn0 = cn0;
  int lock = (ch.code_lock ? 1 : 0) | (ch.phase_lock ? 2 : 0);
  word = MboxWord{};
  word.op = MBOX_UPDATE;
  word.channel = dump.channel;
  word.gen = ch.gen;
  word.input = ch.input;
  word.code = ch.code;
  word.carrier_word = carrier_word;
  word.code_word = code_word;
  word.spacing = ch.spacing;
  word.cn0 = cn0;
  word.lock = lock;
  symbol = SymbolOut{dump.channel, ch.gen, soft_prompt(dump.ip, ch.soft_amp), lock, dump.epoch_count};
  return true;
}

MboxWord TrkModel::lose(int channel, bool &research) {
  Channel &ch = chan_[channel];
  int attempts = ch.attempts;
  MboxWord word = stop(channel);
  losses++;
  ch.attempts = attempts;
  research = retry_or_release(ch);
  return word;
}

ResearchRequest TrkModel::research(int channel) {
  Channel &ch = chan_[channel];
  ch.research_pending = false;
  ResearchRequest req;
  req.channel = channel;
  req.gen = ch.gen;
  req.input = ch.input;
  req.prn = ch.prn;
  req.code = ch.code;
  req.centre_phase = 0;
  req.doppler = int32_t(rnd(ch.F, 24));
  req.phase_count = ch.last_epoch - SNAP_GROUP_DELAY;
  return req;
}

void TrkModel::research_accepted(int channel, int gen) {
  if (channel >= channels_) return;
  Channel &ch = chan_[channel];
  if (gen == ch.gen) ch.research_outstanding = true;
}

void TrkModel::slip(int channel, int gen) {
  if (channel >= channels_) return;
  Channel &ch = chan_[channel];
  if (!ch.active || gen != ch.gen) return;
  ch.sense = !ch.sense;
  slips++;
}

}  // namespace drn
