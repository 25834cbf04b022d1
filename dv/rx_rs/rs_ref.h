// RS(63,55) reference encoder and bounded-distance decoder

#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace rs_ref {

constexpr int kParity = 8;
constexpr int kMaxData = 55;
constexpr int kCorrectable = 4;
constexpr int kFieldPoly = 0x43;  // x^6 + x + 1

// GF(64) by log and antilog tables, alpha = x
class Field {
 public:
  Field() {
    int value = 1;
    for (int power = 0; power < 63; power++) {
      exp_[power] = static_cast<uint8_t>(value);
      exp_[power + 63] = static_cast<uint8_t>(value);
      log_[value] = power;
      value <<= 1;
      if (value & 0x40) value ^= kFieldPoly;
    }
    log_[0] = -1;
  }
  uint8_t mul(uint8_t a, uint8_t b) const { return (a == 0 || b == 0) ? 0 : exp_[log_[a] + log_[b]]; }
  uint8_t inv(uint8_t a) const { return exp_[(63 - log_[a]) % 63]; }
  uint8_t pow_alpha(int power) const { return exp_[((power % 63) + 63) % 63]; }
  // a^power for a nonzero a
  uint8_t pow(uint8_t a, int power) const { return a == 0 ? 0 : pow_alpha(log_[a] * power); }

 private:
  std::array<uint8_t, 126> exp_{};
  std::array<int, 64> log_{};
};

inline const Field& field() {
  static const Field instance;
  return instance;
}

// Codeword in sending order: m_0 .. m_{k-1}, then r_7 .. r_0
inline std::vector<uint8_t> encode(const std::vector<uint8_t>& data) {
  const Field& gf = field();
  std::array<uint8_t, kParity + 1> gen{};
  gen[0] = 1;
  for (int root = 1; root <= kParity; root++) {
    uint8_t a = gf.pow_alpha(root);
    for (int i = root; i >= 1; i--) gen[i] = gen[i - 1] ^ gf.mul(gen[i], a);
    gen[0] = gf.mul(gen[0], a);
  }
  // Long division of x^8 m(x) by g(x), remainder held highest degree first
  std::array<uint8_t, kParity> rem{};
  for (uint8_t symbol : data) {
    uint8_t feedback = symbol ^ rem[0];
    for (int i = 0; i < kParity - 1; i++) rem[i] = rem[i + 1] ^ gf.mul(feedback, gen[kParity - 1 - i]);
    rem[kParity - 1] = gf.mul(feedback, gen[0]);
  }
  std::vector<uint8_t> word = data;
  word.insert(word.end(), rem.begin(), rem.end());
  return word;
}

// S_j = R(alpha^j), j = 1..8, the i-th symbol sent being the coefficient of x^(n-1-i)
inline std::array<uint8_t, kParity> syndromes(const std::vector<uint8_t>& word) {
  const Field& gf = field();
  const int n = static_cast<int>(word.size());
  std::array<uint8_t, kParity> s{};
  for (int j = 1; j <= kParity; j++) {
    uint8_t acc = 0;
    for (int i = 0; i < n; i++) acc ^= gf.mul(word[i], gf.pow_alpha(j * (n - 1 - i)));
    s[j - 1] = acc;
  }
  return s;
}

// Solve a x = b over GF(64) in place, false when a is singular
inline bool solve(std::vector<std::vector<uint8_t>> a, std::vector<uint8_t> b, std::vector<uint8_t>& x) {
  const Field& gf = field();
  const int size = static_cast<int>(b.size());
  for (int col = 0; col < size; col++) {
    int pivot = col;
    while (pivot < size && a[pivot][col] == 0) pivot++;
    if (pivot == size) return false;
    std::swap(a[pivot], a[col]);
    std::swap(b[pivot], b[col]);
    uint8_t scale = gf.inv(a[col][col]);
    for (int c = col; c < size; c++) a[col][c] = gf.mul(a[col][c], scale);
    b[col] = gf.mul(b[col], scale);
    for (int row = 0; row < size; row++) {
      if (row == col || a[row][col] == 0) continue;
      uint8_t factor = a[row][col];
      for (int c = col; c < size; c++) a[row][c] ^= gf.mul(factor, a[col][c]);
      b[row] ^= gf.mul(factor, b[col]);
    }
  }
  x = b;
  return true;
}

struct Result {
  bool fail = false;
  int corrections = 0;
  std::vector<uint8_t> data;  // the k data symbols delivered
  std::vector<int> positions;  // corrected positions p, coefficient of x^p
};

// Peterson-Gorenstein-Zierler decoding with the error values from the
// syndrome equations, then a full check of the corrected word. A result is
// accepted only when the corrected word is a codeword of the shortened code
// within distance 4, which makes the outcome the one the specification's
// table gives.
inline Result decode(const std::vector<uint8_t>& word, int k) {
  const Field& gf = field();
  const int n = k + kParity;
  Result result;
  result.data.assign(word.begin(), word.begin() + k);
  auto s = syndromes(word);
  bool clean = true;
  for (uint8_t v : s) clean = clean && v == 0;
  if (clean) return result;

  // Largest nonsingular syndrome matrix gives the number of errors
  std::vector<uint8_t> lambda;
  int nu = kCorrectable;
  for (; nu >= 1; nu--) {
    std::vector<std::vector<uint8_t>> a(nu, std::vector<uint8_t>(nu));
    std::vector<uint8_t> b(nu);
    for (int row = 0; row < nu; row++) {
      for (int col = 0; col < nu; col++) a[row][col] = s[row + col];
      b[row] = s[row + nu];
    }
    if (solve(a, b, lambda)) break;
  }
  result.fail = true;
  if (nu == 0) return result;

  // Roots of Lambda(x) = 1 + l_1 x + .. + l_nu x^nu, lambda[] holding l_nu .. l_1
  std::vector<int> positions;
  for (int p = 0; p < n; p++) {
    uint8_t x_inv = gf.pow_alpha(-p);
    uint8_t acc = 1;
    for (int degree = 1; degree <= nu; degree++) acc ^= gf.mul(lambda[nu - degree], gf.pow(x_inv, degree));
    if (acc == 0) positions.push_back(p);
  }
  if (static_cast<int>(positions.size()) != nu) return result;

  // Error values from S_j = sum Y_l X_l^j, j = 1..nu
  std::vector<std::vector<uint8_t>> a(nu, std::vector<uint8_t>(nu));
  std::vector<uint8_t> b(nu);
  for (int row = 0; row < nu; row++) {
    for (int col = 0; col < nu; col++) a[row][col] = gf.pow_alpha(positions[col] * (row + 1));
    b[row] = s[row];
  }
  std::vector<uint8_t> values;
  if (!solve(a, b, values)) return result;
  std::vector<uint8_t> corrected = word;
  for (int l = 0; l < nu; l++) {
    if (values[l] == 0) return result;
    corrected[n - 1 - positions[l]] ^= values[l];
  }
  for (uint8_t v : syndromes(corrected)) {
    if (v != 0) return result;
  }
  result.fail = false;
  result.corrections = nu;
  result.data.assign(corrected.begin(), corrected.begin() + k);
  result.positions = positions;
  return result;
}

}  // namespace rs_ref
