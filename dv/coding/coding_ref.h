// Bit-level coding chain written from the interface specification

#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <vector>

namespace coding_ref {

constexpr int kRsK = 55;
constexpr int kRsParity = 8;
constexpr int kGfSize = 64;

// GF(64) with x^6+x+1, by log and antilog tables
struct Gf64 {
  std::array<uint8_t, 2 * kGfSize> exp{};
  std::array<int, kGfSize> log{};

  Gf64() {
    unsigned x = 1;
    for (int i = 0; i < kGfSize - 1; i++) {
      exp[i] = static_cast<uint8_t>(x);
      log[x] = i;
      x <<= 1;
      if (x & 0x40) x ^= 0x43;
    }
    for (int i = kGfSize - 1; i < 2 * kGfSize; i++) exp[i] = exp[i - (kGfSize - 1)];
    log[0] = -1;
  }

  uint8_t mul(uint8_t a, uint8_t b) const {
    if (a == 0 || b == 0) return 0;
    return exp[log[a] + log[b]];
  }

  uint8_t alpha_pow(int n) const { return exp[n % (kGfSize - 1)]; }
};

inline const Gf64& gf() {
  static const Gf64 field;
  return field;
}

// g(x) = prod (x - alpha^i), i = 1..8; coefficient of x^i in g[i]
inline std::array<uint8_t, kRsParity + 1> generator() {
  std::array<uint8_t, kRsParity + 1> g{};
  g[0] = 1;
  int degree = 0;
  for (int root = 1; root <= kRsParity; root++) {
    std::array<uint8_t, kRsParity + 1> next{};
    uint8_t a = gf().alpha_pow(root);
    for (int i = 0; i <= degree; i++) {
      next[i + 1] ^= g[i];
      next[i] ^= gf().mul(g[i], a);
    }
    g = next;
    degree++;
  }
  return g;
}

// Parity r7..r0 of x^8 m(x) mod g(x), by long division
inline std::vector<uint8_t> rs_parity(const std::vector<uint8_t>& data) {
  static const auto g = generator();
  size_t k = data.size();

  // Dividend high coefficient first: m_0 .. m_{k-1}, then eight zeros
  std::vector<uint8_t> rem(data);
  rem.resize(k + kRsParity, 0);
  for (size_t i = 0; i < k; i++) {
    uint8_t lead = rem[i];
    if (lead == 0) continue;
    for (int j = 0; j <= kRsParity; j++) rem[i + j] ^= gf().mul(lead, g[kRsParity - j]);
  }
  return std::vector<uint8_t>(rem.begin() + static_cast<long>(k), rem.end());
}

// Syndromes c(alpha^j), j = 1..8, of a codeword sent high coefficient first
inline bool syndromes_zero(const std::vector<uint8_t>& word) {
  size_t n = word.size();
  for (int j = 1; j <= kRsParity; j++) {
    uint8_t sum = 0;
    for (size_t i = 0; i < n; i++) {
      int power = static_cast<int>((n - 1 - i) * static_cast<size_t>(j));
      sum ^= gf().mul(word[i], gf().alpha_pow(power));
    }
    if (sum != 0) return false;
  }
  return true;
}

// One symbol of a stream with its flags
struct Sym {
  uint8_t data;
  bool phr;
  bool block_last;
  bool section_last;
  bool operator==(const Sym& o) const {
    return data == o.data && phr == o.phr && block_last == o.block_last && section_last == o.section_last;
  }
};

struct Pair {
  uint8_t g0;
  uint8_t g1;
  bool phr;
  bool section_last;
  bool operator==(const Pair& o) const {
    return g0 == o.g0 && g1 == o.g1 && phr == o.phr && section_last == o.section_last;
  }
};

struct Frame {
  int psdu_len = 0;
  bool auto_hdr = false;
  uint16_t tag_id = 0;
  int buffer = 0;
  int sym_len = 0;  // 0: 512, 1: 128, 2: 32
  int burst = 0;    // 0: 62.4 MHz, 1: 124.8 MHz
  int sts_mode = 0;
  int sts_segments = 0;
  uint16_t scr_seed = 1;
  uint8_t seq = 0;
  // Response block: T_p, T_r and the carrier estimate replace 12 PSDU bytes from resp_offset
  bool resp_enable = false;
  int resp_offset = 0;
  uint64_t poll_time = 0;
  uint64_t t_r = 0;
  int16_t cfo = 0;
};

// Put the response block into a copy of the TX buffer, at PSDU byte resp_offset less the header
inline void insert_response_block(const Frame& f, std::vector<uint8_t>& bytes) {
  if (!f.resp_enable) return;
  uint8_t block[12];
  for (int i = 0; i < 5; i++) {
    block[i] = static_cast<uint8_t>(f.poll_time >> (8 * i));
    block[5 + i] = static_cast<uint8_t>(f.t_r >> (8 * i));
  }
  block[10] = static_cast<uint8_t>(static_cast<uint16_t>(f.cfo));
  block[11] = static_cast<uint8_t>(static_cast<uint16_t>(f.cfo) >> 8);
  const int first = f.resp_offset - (f.auto_hdr ? 3 : 0);
  for (int i = 0; i < 12; i++) bytes[static_cast<size_t>(first + i)] = block[i];
}

inline int payload_len_chips(int sym_len) { return sym_len == 0 ? 512 : sym_len == 1 ? 128 : 32; }
inline int phr_len_chips(int sym_len) {
  int four_l = 4 * payload_len_chips(sym_len);
  return four_l < 512 ? four_l : 512;
}

inline uint16_t crc_kermit(const std::vector<uint8_t>& bytes) {
  uint16_t crc = 0;
  for (uint8_t b : bytes) {
    for (int i = 0; i < 8; i++) {
      bool bit = ((crc ^ (b >> i)) & 1) != 0;
      crc = static_cast<uint16_t>(crc >> 1);
      if (bit) crc ^= 0x8408;
    }
  }
  return crc;
}

inline std::vector<uint8_t> psdu(const Frame& f, const uint8_t* txbuf) {
  std::vector<uint8_t> bytes;
  if (f.psdu_len == 0) return bytes;
  int hdr = f.auto_hdr ? 3 : 0;
  if (f.auto_hdr) {
    bytes.push_back(static_cast<uint8_t>(f.tag_id));
    bytes.push_back(static_cast<uint8_t>(f.tag_id >> 8));
    bytes.push_back(f.seq);
  }
  for (int k = 0; k < f.psdu_len - 2 - hdr; k++) bytes.push_back(txbuf[k]);
  uint16_t fcs = crc_kermit(bytes);
  bytes.push_back(static_cast<uint8_t>(fcs));
  bytes.push_back(static_cast<uint8_t>(fcs >> 8));
  return bytes;
}

// Frame builder output: PHR block, then payload data symbols
inline std::vector<Sym> builder_symbols(const Frame& f, const uint8_t* txbuf) {
  std::vector<Sym> out;
  uint32_t phr = static_cast<uint32_t>(f.psdu_len & 0x3FF) | static_cast<uint32_t>(f.sym_len & 3) << 10 |
                 static_cast<uint32_t>(f.burst & 1) << 12 | static_cast<uint32_t>(f.sts_mode & 3) << 13 |
                 static_cast<uint32_t>(f.sts_segments & 3) << 15;
  for (int i = 0; i < 4; i++) out.push_back({static_cast<uint8_t>((phr >> (6 * i)) & 0x3F), true, i == 3, i == 3});
  if (f.psdu_len == 0) return out;

  std::vector<uint8_t> bytes = psdu(f, txbuf);
  std::vector<int> bits;
  for (uint8_t b : bytes) {
    for (int i = 0; i < 8; i++) bits.push_back((b >> i) & 1);
  }
  while (bits.size() % 6) bits.push_back(0);
  size_t count = bits.size() / 6;
  for (size_t s = 0; s < count; s++) {
    uint8_t v = 0;
    for (int i = 0; i < 6; i++) v |= static_cast<uint8_t>(bits[6 * s + i] << i);
    bool last = (s + 1 == count);
    out.push_back({v, false, last || (s % kRsK) == kRsK - 1, last});
  }
  return out;
}

// RS encoder output: each block followed by r7..r0, flags on the last parity symbol
inline std::vector<Sym> rs_stream(const std::vector<Sym>& in) {
  std::vector<Sym> out;
  std::vector<uint8_t> block;
  for (const Sym& s : in) {
    out.push_back({s.data, s.phr, false, false});
    block.push_back(s.data);
    if (s.block_last) {
      std::vector<uint8_t> parity = rs_parity(block);
      for (int i = 0; i < kRsParity; i++) {
        bool end = (i == kRsParity - 1);
        out.push_back({parity[i], s.phr, end, end && s.section_last});
      }
      block.clear();
    }
  }
  return out;
}

// Convolutional encoder, K=7, with six tail bits per section
inline std::vector<Pair> conv_stream(const std::vector<Sym>& in) {
  std::vector<Pair> out;
  std::array<int, 7> hist{};  // hist[0] = u_n, hist[6] = u_{n-6}
  auto push_bit = [&](int u, bool phr, bool last) {
    for (int i = 6; i > 0; i--) hist[i] = hist[i - 1];
    hist[0] = u;
    // v bit 6 - i holds u_{n-i}; 133 octal taps v bits 6,4,3,1,0 and 171 octal bits 6,5,4,3,0
    int g0 = hist[0] ^ hist[2] ^ hist[3] ^ hist[5] ^ hist[6];
    int g1 = hist[0] ^ hist[1] ^ hist[2] ^ hist[3] ^ hist[6];
    out.push_back({static_cast<uint8_t>(g0), static_cast<uint8_t>(g1), phr, last});
  };
  for (const Sym& s : in) {
    for (int b = 0; b < 6; b++) push_bit((s.data >> b) & 1, s.phr, false);
    if (s.section_last) {
      for (int t = 0; t < 6; t++) push_bit(0, s.phr, t == 5);
      hist = {};
    }
  }
  return out;
}

// Chip word: four chips, +1, 0 or -1, with the frame's last flag
struct Word {
  std::array<int, 4> chips;
  bool last;
  bool operator==(const Word& o) const { return chips == o.chips && last == o.last; }
};

inline std::vector<Word> mapper_words(const std::vector<Pair>& in, const Frame& f) {
  std::vector<Word> out;
  uint32_t x = f.scr_seed & 0x7FFF;
  auto draw = [&]() {
    int s = ((x >> 13) ^ (x >> 14)) & 1;
    x = ((x << 1) | static_cast<uint32_t>(s)) & 0x7FFF;
    return s;
  };
  bool blink = (f.psdu_len == 0);
  for (size_t p = 0; p < in.size(); p++) {
    const Pair& c = in[p];
    int ls = c.phr ? phr_len_chips(f.sym_len) : payload_len_chips(f.sym_len);
    std::vector<int> chips(static_cast<size_t>(ls), 0);
    int half = c.g0 ? ls / 2 : 0;
    int start;
    int len;
    if (f.burst == 0) {
      int hop = draw();
      start = half + hop * (ls / 8);
      len = ls / 8;
    } else {
      start = half;
      len = ls / 4;
    }
    for (int i = 0; i < len; i++) chips[static_cast<size_t>(start + i)] = (c.g1 ^ draw()) ? -1 : 1;
    bool sym_last = c.section_last && (!c.phr || blink);
    for (int w = 0; w < ls / 4; w++) {
      Word word{};
      for (int j = 0; j < 4; j++) word.chips[j] = chips[static_cast<size_t>(4 * w + j)];
      word.last = sym_last && (w == ls / 4 - 1);
      out.push_back(word);
    }
  }
  return out;
}

}  // namespace coding_ref
