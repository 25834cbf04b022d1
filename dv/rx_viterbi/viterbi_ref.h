// Convolutional encoder and soft-decision Viterbi decoder of the bench

#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace viterbi_ref {

constexpr int kStates = 64;
constexpr int kTail = 6;
constexpr int kDepth = 47;
constexpr int kSymBits = 6;
constexpr unsigned kPoly0 = 0133;
constexpr unsigned kPoly1 = 0171;
constexpr int kSoftMax = 7;

// Soft values of one encoder input bit, positive for a coded 1
struct Pair {
  int g0;
  int g1;
};

inline int parity(unsigned v) {
  int p = 0;
  while (v) {
    p ^= static_cast<int>(v & 1u);
    v >>= 1;
  }
  return p;
}

// Coded bits of the 7-bit register v, input bit in bit 6
inline void coded_bits(unsigned v, int& c0, int& c1) {
  c0 = parity(v & kPoly0);
  c1 = parity(v & kPoly1);
}

// Input bits of a section: symbols LSB first, then the zero tail
inline std::vector<uint8_t> section_bits(const std::vector<uint8_t>& symbols) {
  std::vector<uint8_t> bits;
  for (uint8_t s : symbols) {
    for (int b = 0; b < kSymBits; b++) bits.push_back((s >> b) & 1u);
  }
  for (int i = 0; i < kTail; i++) bits.push_back(0);
  return bits;
}

// Encode from the zero state, one coded pair per input bit
inline std::vector<std::array<int, 2>> encode(const std::vector<uint8_t>& bits) {
  std::vector<std::array<int, 2>> coded;
  unsigned history = 0;
  for (uint8_t u : bits) {
    unsigned v = (static_cast<unsigned>(u) << 6) | (history & 0x3Fu);
    int c0 = 0;
    int c1 = 0;
    coded_bits(v, c0, c1);
    coded.push_back({c0, c1});
    history = v >> 1;
  }
  return coded;
}

// A value of -8 counts as -7
inline int soft_value(int raw) { return raw < -kSoftMax ? -kSoftMax : raw; }

inline int branch_metric(const Pair& p, int c0, int c1) {
  int g0 = soft_value(p.g0);
  int g1 = soft_value(p.g1);
  return (c0 ? g0 : -g0) + (c1 ? g1 : -g1);
}

// Decode a terminated section of N pairs into u_0 .. u_{N-7}
inline std::vector<uint8_t> decode(const std::vector<Pair>& pairs) {
  const int n_pairs = static_cast<int>(pairs.size());
  std::vector<uint64_t> from_odd(n_pairs, 0);
  std::array<int64_t, kStates> metric{};
  std::array<bool, kStates> reachable{};
  reachable[0] = true;
  std::vector<uint8_t> bits(n_pairs > kTail ? n_pairs - kTail : 0, 0);

  // Bit j of the survivor of state s after step t
  auto trace = [&](int t, int s, int j) {
    int state = s;
    for (int step = t; step > j; step--) {
      int odd = static_cast<int>((from_odd[step] >> state) & 1u);
      state = 2 * (state % 32) + odd;
    }
    return static_cast<uint8_t>(state >> 5);
  };

  for (int t = 0; t < n_pairs; t++) {
    std::array<int64_t, kStates> next{};
    std::array<bool, kStates> next_reach{};
    for (int s = 0; s < kStates; s++) {
      int p0 = 2 * (s % 32);
      bool have = false;
      int64_t best = 0;
      int odd = 0;
      for (int k = 0; k < 2; k++) {
        int p = p0 + k;
        if (!reachable[p]) continue;
        unsigned v = (static_cast<unsigned>(s) << 1) | static_cast<unsigned>(p & 1);
        int c0 = 0;
        int c1 = 0;
        coded_bits(v, c0, c1);
        int64_t cand = metric[p] + branch_metric(pairs[t], c0, c1);
        // The odd predecessor wins only with a strictly larger metric
        if (!have || cand > best) {
          have = true;
          best = cand;
          odd = k;
        }
      }
      next_reach[s] = have;
      next[s] = best;
      if (have && odd) from_odd[t] |= (uint64_t{1} << s);
    }
    metric = next;
    reachable = next_reach;

    // Sliding decision from the best state, lowest index on ties
    if (t >= kDepth && t <= n_pairs - 2) {
      int best_state = -1;
      for (int s = 0; s < kStates; s++) {
        if (reachable[s] && (best_state < 0 || metric[s] > metric[best_state])) best_state = s;
      }
      int j = t - kDepth;
      if (j < static_cast<int>(bits.size())) bits[j] = trace(t, best_state, j);
    }
  }

  // Final decisions from state 0
  int first = n_pairs - (kDepth + 1);
  if (first < 0) first = 0;
  for (int j = first; j < static_cast<int>(bits.size()); j++) bits[j] = trace(n_pairs - 1, 0, j);
  return bits;
}

// Pack decided bits six per symbol, the first in bit 0
inline std::vector<uint8_t> pack_symbols(const std::vector<uint8_t>& bits) {
  std::vector<uint8_t> symbols(bits.size() / kSymBits, 0);
  for (size_t i = 0; i < symbols.size() * kSymBits; i++) symbols[i / kSymBits] |= bits[i] << (i % kSymBits);
  return symbols;
}

}  // namespace viterbi_ref
