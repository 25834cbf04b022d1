// Frames, soft pairs and expected outcomes of the decode path bench

#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "al_model.h"
#include "rs_ref.h"
#include "viterbi_ref.h"

namespace decode_ref {

using viterbi_ref::Pair;

constexpr int kPhrPairs = 78;
constexpr int kPhrDataSymbols = 4;
constexpr int kBlockData = 55;
constexpr int kParity = 8;
constexpr int kSoftMax = 7;

// Data symbols, coded symbols and payload encoder bits of a PSDU length, from the frame format
inline int data_symbols(int psdu_len) { return (8 * psdu_len + 5) / 6; }
inline int coded_symbols(int psdu_len) {
  int data = data_symbols(psdu_len);
  int blocks = (data + kBlockData - 1) / kBlockData;
  return data + kParity * blocks;
}
inline int payload_bits(int psdu_len) { return psdu_len > 0 ? 6 * coded_symbols(psdu_len) + 6 : 0; }

// PHR word from its fields
inline uint32_t phr_word(int psdu_len, int rate, int burst, int sts, int segments, int zero_bits) {
  return (static_cast<uint32_t>(psdu_len) & 0x3FF) | (static_cast<uint32_t>(rate & 3) << 10) |
         (static_cast<uint32_t>(burst & 1) << 12) | (static_cast<uint32_t>(sts & 3) << 13) |
         (static_cast<uint32_t>(segments & 3) << 15) | (static_cast<uint32_t>(zero_bits & 0x7F) << 17);
}

// PHR codeword of any 24-bit word, parity from the model's encoder
inline std::vector<uint8_t> phr_codeword(uint32_t word) {
  std::vector<uint8_t> data;
  for (int i = 0; i < kPhrDataSymbols; i++) data.push_back(static_cast<uint8_t>((word >> (6 * i)) & 0x3F));
  std::vector<uint8_t> parity = al::rs_parity(data);
  data.insert(data.end(), parity.begin(), parity.end());
  return data;
}

// Soft values of the coded bits, positive for a 1
struct Noise {
  double amplitude = 7.0;
  double sigma = 0.0;
  double erase = 0.0;
  double flip = 0.0;
  bool minus8 = false;
  int flip_windows = 0;
  int window_len = 0;
};

inline std::vector<Pair> soften(const std::vector<std::array<uint8_t, 2>>& coded, const Noise& noise,
                                std::mt19937& rng) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::vector<Pair> pairs;
  for (const auto& c : coded) {
    int value[2];
    for (int k = 0; k < 2; k++) {
      double x = (c[k] ? noise.amplitude : -noise.amplitude) + noise.sigma * gauss(rng);
      int q = static_cast<int>(std::lround(x));
      q = std::clamp(q, noise.minus8 ? -8 : -kSoftMax, kSoftMax);
      if (noise.minus8 && !c[k] && uniform(rng) < 0.3) q = -8;
      if (uniform(rng) < noise.flip) q = (q == -8) ? 7 : -q;
      if (uniform(rng) < noise.erase) q = 0;
      value[k] = q;
    }
    pairs.push_back({value[0], value[1]});
  }

  // Windows of inverted pairs, far enough apart that each hits its own symbols
  if (noise.flip_windows > 0 && pairs.size() > static_cast<size_t>(noise.window_len) + 60) {
    size_t stride = pairs.size() / static_cast<size_t>(noise.flip_windows);
    for (int w = 0; w < noise.flip_windows; w++) {
      size_t span = stride > static_cast<size_t>(noise.window_len) + 10 ? stride - noise.window_len - 10 : 1;
      size_t first = stride * static_cast<size_t>(w) + rng() % span;
      for (int i = 0; i < noise.window_len && first + i + 6 < pairs.size(); i++) {
        pairs[first + i].g0 = -pairs[first + i].g0;
        pairs[first + i].g1 = -pairs[first + i].g1;
      }
    }
  }
  return pairs;
}

// Outcome a correct decode path gives for the pairs it is sent
struct Expect {
  uint32_t phr = 0;
  bool phr_fail = false;
  bool phr_ok = false;
  int psdu_len = 0;
  int payload_bits = 0;
  int phr_corrections = 0;
  bool done = false;
  bool crc_ok = false;
  bool block_fail = false;
  int corrections = 0;
  std::vector<uint8_t> bytes;
};

// PHR part: reference Viterbi decoder, reference RS decoder, then the field rules
inline Expect predict_phr(const std::vector<Pair>& pairs, int cfg_sym_len, int cfg_burst) {
  Expect e;
  std::vector<Pair> phr_pairs(pairs.begin(), pairs.begin() + kPhrPairs);
  std::vector<uint8_t> symbols = viterbi_ref::pack_symbols(viterbi_ref::decode(phr_pairs));
  rs_ref::Result r = rs_ref::decode(symbols, kPhrDataSymbols);
  for (int i = 0; i < kPhrDataSymbols; i++) e.phr |= static_cast<uint32_t>(r.data[i]) << (6 * i);
  e.phr_fail = r.fail;
  e.phr_corrections = r.corrections;
  e.psdu_len = static_cast<int>(e.phr & 0x3FF);
  int rate = static_cast<int>((e.phr >> 10) & 3);
  int burst = static_cast<int>((e.phr >> 12) & 1);
  int sts = static_cast<int>((e.phr >> 13) & 3);
  int zero = static_cast<int>(e.phr >> 17);
  bool cfg_ok = cfg_sym_len == al::kSym512 || cfg_sym_len == al::kSym128;
  e.phr_ok = !r.fail && cfg_ok && rate == cfg_sym_len && burst == cfg_burst && sts == 0 && zero == 0;
  if (e.phr_ok) e.payload_bits = payload_bits(e.psdu_len);
  e.done = e.phr_ok;
  return e;
}

// Payload part, for pairs 78 .. 78 + payload_bits - 1
inline void predict_payload(const std::vector<Pair>& pairs, Expect& e) {
  e.corrections = e.phr_corrections;
  if (!e.done) return;

  // A PHR-only frame ends with a clean outcome and no bytes
  if (e.psdu_len == 0) {
    e.crc_ok = true;
    return;
  }
  std::vector<Pair> section(pairs.begin() + kPhrPairs, pairs.begin() + kPhrPairs + e.payload_bits);
  std::vector<uint8_t> symbols = viterbi_ref::pack_symbols(viterbi_ref::decode(section));

  // RS blocks of 55 data symbols, the last holding the rest
  std::vector<uint8_t> data;
  int left = data_symbols(e.psdu_len);
  size_t at = 0;
  while (left > 0) {
    int k = std::min(left, kBlockData);
    std::vector<uint8_t> word(symbols.begin() + static_cast<long>(at),
                              symbols.begin() + static_cast<long>(at + k + kParity));
    rs_ref::Result r = rs_ref::decode(word, k);
    data.insert(data.end(), r.data.begin(), r.data.end());
    e.corrections += r.corrections;
    e.block_fail = e.block_fail || r.fail;
    at += static_cast<size_t>(k + kParity);
    left -= k;
  }

  // Bytes LSB first from the symbol bit stream
  e.bytes.assign(static_cast<size_t>(e.psdu_len), 0);
  for (int bit = 0; bit < 8 * e.psdu_len; bit++) {
    int value = (data[static_cast<size_t>(bit / 6)] >> (bit % 6)) & 1;
    e.bytes[static_cast<size_t>(bit / 8)] |= static_cast<uint8_t>(value << (bit % 8));
  }

  // FCS over the bytes before it, low byte first
  bool fcs_ok = false;
  if (e.psdu_len >= 2) {
    size_t body = static_cast<size_t>(e.psdu_len - 2);
    uint16_t fcs = static_cast<uint16_t>(e.bytes[body] | (e.bytes[body + 1] << 8));
    fcs_ok = al::crc16(e.bytes.data(), body) == fcs;
  }
  e.crc_ok = fcs_ok && !e.block_fail;
}

// Expected buffer words: byte k in lane k mod 4 of word k / 4, upper bytes of the last word zero
inline std::vector<uint32_t> buffer_words(const std::vector<uint8_t>& bytes) {
  std::vector<uint32_t> words((bytes.size() + 3) / 4, 0);
  for (size_t k = 0; k < bytes.size(); k++) words[k / 4] |= static_cast<uint32_t>(bytes[k]) << (8 * (k % 4));
  return words;
}

}  // namespace decode_ref
