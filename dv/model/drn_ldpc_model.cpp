#include "drn_ldpc_model.h"

#include <algorithm>
#include <cmath>

#include "drn_gf64.h"

namespace drn {

namespace {

uint8_t sat(int value) { return uint8_t(value > 127 ? 127 : value); }

}  // namespace

EmsDecoder::EmsDecoder(const LdpcCode &code) : code_(code) {
  partner_.fill(-1);
  second_.fill(false);
  for (int column = 0; column < LDPC_N; column++) {
    std::vector<int> edges;
    for (const auto &edge : code.columns[column]) edges.push_back(4 * edge.first + edge.second);
    std::sort(edges.begin(), edges.end());
    if (edges.size() == 2) {
      partner_[edges[0]] = edges[1];
      partner_[edges[1]] = edges[0];
      second_[edges[1]] = true;
    }
  }
}

// the 16 smallest keys (metric, symbol), stored relative to the smallest
EmsDecoder::List EmsDecoder::select(const Dense &metrics) {
  std::array<int, 256> histogram{};
  for (uint8_t m : metrics) histogram[m]++;
  int threshold = 0;
  int below = 0;
  while (below + histogram[threshold] < 16) below += histogram[threshold++];

  // every symbol under the threshold, then the smallest symbols at it
  List list;
  int n = 0;
  int at_threshold = 16 - below;
  uint8_t smallest = 255;
  uint8_t largest = 0;
  for (int x = 0; x < 64; x++) {
    uint8_t m = metrics[x];
    if (m > threshold || (m == threshold && at_threshold-- <= 0)) continue;
    list.entries[n].symbol = uint8_t(x);
    list.entries[n].metric = m;
    smallest = std::min(smallest, m);
    largest = std::max(largest, m);
    n++;
  }
  for (auto &entry : list.entries) entry.metric = uint8_t(entry.metric - smallest);
  list.max = uint8_t(largest - smallest);
  return list;
}

EmsDecoder::Dense EmsDecoder::expand(const List &list) const {
  Dense dense;
  dense.fill(sat(list.max + offset));
  for (const auto &entry : list.entries) dense[entry.symbol] = entry.metric;
  return dense;
}

EmsDecoder::Result EmsDecoder::decode(const std::vector<std::array<int, 6>> &soft, bool polarity) const {
  // intrinsic vectors, used whole
  std::vector<Dense> intrinsic(LDPC_N);
  for (int v = 0; v < LDPC_N; v++) {
    int hard = 0;
    std::array<int, 6> magnitude{};
    for (int b = 0; b < 6; b++) {
      int value = soft[v][b];
      if (value == -32) value = -31;
      if (polarity) value = -value;
      if (value < 0) hard |= 1 << b;
      magnitude[b] = std::abs(value);
    }
    Dense metrics;
    for (int x = 0; x < 64; x++) {
      int sum = 0;
      for (int b = 0; b < 6; b++)
        if (((x ^ hard) >> b) & 1) sum += magnitude[b];
      metrics[x] = sat(sum);
    }
    intrinsic[v] = metrics;
  }

  std::vector<Dense> check_previous(324);
  for (auto &dense : check_previous) dense.fill(0);
  std::vector<Dense> check_now(324);
  Result result;
  result.decisions.assign(LDPC_N, 0);

  for (int t = 1; t <= limit; t++) {
    // variable to check, then multiplication by h
    std::vector<List> to_check(324);
    for (int e = 0; e < 324; e++) {
      const CheckEntry &entry = code_.rows[e / 4][e % 4];
      Dense v;
      for (int x = 0; x < 64; x++) v[x] = sat(intrinsic[entry.column][x] + check_previous[partner_[e]][x]);
      List list = select(v);
      for (auto &item : list.entries) item.symbol = Gf64::mul(entry.coeff, item.symbol);
      to_check[e] = list;
    }

    // check nodes
    for (int r = 0; r < LDPC_ROWS; r++) {
      const List *u = &to_check[4 * r];
      auto combine = [](const List &list, const Dense &dense) {
        Dense out;
        out.fill(255);
        for (const auto &item : list.entries)
          for (int s = 0; s < 64; s++) out[s] = std::min<uint8_t>(out[s], uint8_t(item.metric + dense[s ^ item.symbol]));
        for (auto &value : out) value = std::min<uint8_t>(value, 127);
        return out;
      };
      Dense a = combine(u[0], expand(u[1]));
      Dense b = combine(u[2], expand(u[3]));
      Dense outputs[4] = {combine(u[1], b), combine(u[0], b), combine(u[3], a), combine(u[2], a)};
      for (int k = 0; k < 4; k++) {
        List list = select(outputs[k]);
        uint8_t inverse = Gf64::inv(code_.rows[r][k].coeff);
        for (auto &item : list.entries) item.symbol = Gf64::mul(inverse, item.symbol);
        check_now[4 * r + k] = expand(list);
      }
    }

    // decisions at each column's second edge
    for (int e = 0; e < 324; e++) {
      if (!second_[e]) continue;
      int column = code_.rows[e / 4][e % 4].column;
      int first = partner_[e];
      int best = 0;
      int best_metric = 1 << 20;
      for (int x = 0; x < 64; x++) {
        int p = std::min(intrinsic[column][x] + check_now[first][x] + check_now[e][x], 127);
        if (p < best_metric) {
          best_metric = p;
          best = x;
        }
      }
      result.decisions[column] = uint8_t(best);
    }
    result.iterations = t;
    check_previous = check_now;
    if (code_.syndrome_zero(result.decisions)) {
      result.converged = true;
      break;
    }
  }

  Symbols message(result.decisions.begin(), result.decisions.begin() + LDPC_K);
  result.bits = symbols_to_bits(message);
  return result;
}

std::vector<std::array<int, 6>> soft_from_received(const std::vector<double> &received, double scale) {
  std::vector<std::array<int, 6>> soft(received.size() / 6);
  for (size_t v = 0; v < soft.size(); v++)
    for (int b = 0; b < 6; b++) {
      double value = std::round(received[6 * v + (5 - b)] * scale);
      soft[v][b] = int(std::max(-31.0, std::min(31.0, value)));
    }
  return soft;
}

bool LdpcQueueModel::step(bool arrive, int id, bool take) {
  bool full = int(jobs.size()) >= depth_;
  if (take && !jobs.empty()) {
    taken.push_back(jobs.front());
    jobs.pop_front();
  }
  if (!arrive) return false;
  arrivals++;
  if (full) {
    drop_full++;
    return false;
  }
  jobs.push_back(id);
  return true;
}

}  // namespace drn
