#include "drn_ldpc_code.h"

#include <algorithm>
#include <cmath>
#include <fstream>
#include <sstream>
#include <stdexcept>

#include "drn_gf64.h"

namespace drn {

LdpcCode LdpcCode::load(const std::string &path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  LdpcCode code;
  std::string line;
  int row = 0;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    if (row >= LDPC_ROWS) throw std::runtime_error("too many rows in " + path);
    std::istringstream fields(line);
    for (auto &entry : code.rows[row]) {
      int coeff = 0;
      fields >> entry.column >> coeff;
      entry.coeff = uint8_t(coeff);
      if (!fields || entry.column < 0 || entry.column >= LDPC_N || coeff < 1 || coeff > 63)
        throw std::runtime_error("bad row in " + path);
    }
    row++;
  }
  if (row != LDPC_ROWS) throw std::runtime_error("too few rows in " + path);
  code.index_columns();
  code.invert_parity();
  return code;
}

void LdpcCode::index_columns() {
  columns.assign(LDPC_N, {});
  for (int r = 0; r < LDPC_ROWS; r++)
    for (int slot = 0; slot < LDPC_ROW_WEIGHT; slot++) columns[rows[r][slot].column].push_back({r, slot});
}

bool LdpcCode::syndrome_zero(const Symbols &codeword) const {
  for (const auto &row : rows) {
    uint8_t sum = 0;
    for (const auto &entry : row) sum ^= Gf64::mul(entry.coeff, codeword[entry.column]);
    if (sum) return false;
  }
  return true;
}

// Gauss-Jordan on the parity columns
void LdpcCode::invert_parity() {
  const int n = LDPC_ROWS;
  std::vector<std::vector<uint8_t>> a(n, std::vector<uint8_t>(2 * n, 0));
  for (int r = 0; r < n; r++) {
    for (const auto &entry : rows[r])
      if (entry.column >= LDPC_K) a[r][entry.column - LDPC_K] = entry.coeff;
    a[r][n + r] = 1;
  }
  for (int c = 0; c < n; c++) {
    int pivot = c;
    while (pivot < n && !a[pivot][c]) pivot++;
    if (pivot == n) throw std::runtime_error("parity part of H is singular");
    std::swap(a[pivot], a[c]);
    uint8_t scale = Gf64::inv(a[c][c]);
    for (auto &value : a[c]) value = Gf64::mul(value, scale);
    for (int r = 0; r < n; r++) {
      if (r == c || !a[r][c]) continue;
      uint8_t factor = a[r][c];
      for (int k = 0; k < 2 * n; k++) a[r][k] ^= Gf64::mul(factor, a[c][k]);
    }
  }
  parity_inverse_.assign(n, std::vector<uint8_t>(n, 0));
  for (int r = 0; r < n; r++)
    for (int k = 0; k < n; k++) parity_inverse_[r][k] = a[r][n + k];
}

Symbols LdpcCode::encode(const Symbols &message) const {
  std::vector<uint8_t> partial(LDPC_ROWS, 0);
  for (int r = 0; r < LDPC_ROWS; r++)
    for (const auto &entry : rows[r])
      if (entry.column < LDPC_K) partial[r] ^= Gf64::mul(entry.coeff, message[entry.column]);
  Symbols codeword(message.begin(), message.end());
  for (int p = 0; p < LDPC_ROWS; p++) {
    uint8_t value = 0;
    for (int r = 0; r < LDPC_ROWS; r++) value ^= Gf64::mul(parity_inverse_[p][r], partial[r]);
    codeword.push_back(value);
  }
  return codeword;
}

std::vector<double> awgn_llrs(const std::vector<uint8_t> &bits, double ebn0_db, double rate, std::mt19937 &rng,
                              std::vector<double> *received) {
  double ebn0 = std::pow(10.0, ebn0_db / 10.0);
  double sigma = std::sqrt(1.0 / (2.0 * rate * ebn0));
  std::normal_distribution<double> noise(0.0, sigma);
  std::vector<double> llrs(bits.size());
  if (received) received->resize(bits.size());
  for (size_t n = 0; n < bits.size(); n++) {
    double y = (bits[n] ? -1.0 : 1.0) + noise(rng);
    if (received) (*received)[n] = y;
    llrs[n] = 2.0 * y / (sigma * sigma);
  }
  return llrs;
}

namespace {

using Pmf = std::array<double, 64>;

void walsh(Pmf &v) {
  for (int span = 1; span < 64; span <<= 1)
    for (int i = 0; i < 64; i += 2 * span)
      for (int j = i; j < i + span; j++) {
        double a = v[j];
        double b = v[j + span];
        v[j] = a + b;
        v[j + span] = a - b;
      }
}

void normalize(Pmf &v) {
  double sum = 0;
  for (double x : v) sum += x;
  if (!(sum > 0) || !std::isfinite(sum)) {
    v.fill(1.0 / 64);
    return;
  }
  for (double &x : v) x /= sum;
}

}  // namespace

DecodeResult decode_float(const LdpcCode &code, const std::vector<double> &bit_llrs, int max_iterations) {
  // symbol priors from the bit llrs, most significant bit first
  std::vector<Pmf> prior(LDPC_N);
  for (int v = 0; v < LDPC_N; v++) {
    double best = -1e300;
    std::array<double, 64> log_p{};
    for (int a = 0; a < 64; a++) {
      double value = 0;
      for (int b = 0; b < 6; b++)
        if ((a >> (5 - b)) & 1) value -= bit_llrs[6 * v + b];
      log_p[a] = value;
      best = std::max(best, value);
    }
    for (int a = 0; a < 64; a++) prior[v][a] = std::exp(log_p[a] - best);
    normalize(prior[v]);
  }

  // edge messages indexed [row][slot]
  std::vector<std::array<Pmf, LDPC_ROW_WEIGHT>> to_check(LDPC_ROWS), to_var(LDPC_ROWS);
  for (int r = 0; r < LDPC_ROWS; r++)
    for (int slot = 0; slot < LDPC_ROW_WEIGHT; slot++) to_check[r][slot] = prior[code.rows[r][slot].column];

  DecodeResult result;
  result.symbols.assign(LDPC_N, 0);
  for (int iteration = 1; iteration <= max_iterations; iteration++) {
    // check nodes
    for (int r = 0; r < LDPC_ROWS; r++) {
      std::array<Pmf, LDPC_ROW_WEIGHT> spectrum;
      for (int slot = 0; slot < LDPC_ROW_WEIGHT; slot++) {
        Pmf permuted{};
        uint8_t h = code.rows[r][slot].coeff;
        for (int a = 0; a < 64; a++) permuted[Gf64::mul(h, uint8_t(a))] = to_check[r][slot][a];
        walsh(permuted);
        spectrum[slot] = permuted;
      }
      for (int slot = 0; slot < LDPC_ROW_WEIGHT; slot++) {
        Pmf product;
        product.fill(1.0);
        for (int other = 0; other < LDPC_ROW_WEIGHT; other++)
          if (other != slot)
            for (int k = 0; k < 64; k++) product[k] *= spectrum[other][k];
        walsh(product);
        uint8_t h = code.rows[r][slot].coeff;
        Pmf message{};
        for (int a = 0; a < 64; a++) message[a] = std::max(product[Gf64::mul(h, uint8_t(a))], 0.0);
        normalize(message);
        to_var[r][slot] = message;
      }
    }

    // variable nodes and decisions
    for (int v = 0; v < LDPC_N; v++) {
      Pmf posterior = prior[v];
      for (const auto &edge : code.columns[v])
        for (int a = 0; a < 64; a++) posterior[a] *= to_var[edge.first][edge.second][a];
      normalize(posterior);
      result.symbols[v] = uint8_t(std::max_element(posterior.begin(), posterior.end()) - posterior.begin());
      for (const auto &edge : code.columns[v]) {
        Pmf extrinsic = prior[v];
        for (const auto &other : code.columns[v])
          if (other != edge)
            for (int a = 0; a < 64; a++) extrinsic[a] *= to_var[other.first][other.second][a];
        normalize(extrinsic);
        to_check[edge.first][edge.second] = extrinsic;
      }
    }
    result.iterations = iteration;
    if (code.syndrome_zero(result.symbols)) {
      result.converged = true;
      break;
    }
  }
  return result;
}

}  // namespace drn
