// Alloa-UWB reference model

#include "al_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>
#include <string>

namespace al {

namespace {

// Primitive degree-7 polynomials by code index
constexpr uint8_t kCodePoly[18] = {0x83, 0x89, 0x8F, 0x91, 0x9D, 0xA7, 0xAB, 0xB9, 0xBF,
                                   0xC1, 0xCB, 0xD3, 0xD5, 0xE5, 0xEF, 0xF1, 0xF7, 0xFD};

constexpr int kCodeCount = 18;
constexpr int kPsduMax = 1023;
constexpr int kRsK = 55;
constexpr int kRsParity = 8;
constexpr int kConvTail = 6;
constexpr int kTaps = 32;
constexpr int kPhases = 16;
constexpr int kShapes = 2;
constexpr int kSamplesPerChip = 4;

// GF(64) with x^6+x+1
struct Gf64 {
  uint8_t exp[126];
  uint8_t log[64];

  Gf64() {
    int x = 1;
    for (int i = 0; i < 63; i++) {
      exp[i] = exp[i + 63] = static_cast<uint8_t>(x);
      log[x] = static_cast<uint8_t>(i);
      x <<= 1;
      if (x & 0x40) x ^= 0x43;
    }
    log[0] = 0;
  }

  uint8_t mul(uint8_t a, uint8_t b) const {
    if (a == 0 || b == 0) return 0;
    return exp[log[a] + log[b]];
  }
};

const Gf64& gf() {
  static const Gf64 field;
  return field;
}

// Generator (x - alpha^1) ... (x - alpha^8), g[i] the coefficient of x^i
std::array<uint8_t, kRsParity + 1> rs_generator() {
  std::array<uint8_t, kRsParity + 1> g{};
  g[0] = 1;
  for (int root = 1; root <= kRsParity; root++) {
    uint8_t a = gf().exp[root];
    std::array<uint8_t, kRsParity + 1> next{};
    for (int i = 0; i <= kRsParity; i++) {
      if (i > 0) next[i] ^= g[i - 1];
      next[i] ^= gf().mul(g[i], a);
    }
    g = next;
  }
  return g;
}

int sym_chips(int code) {
  if (code == kSym512) return 512;
  if (code == kSym128) return 128;
  return 32;
}

int phr_sym_chips(int code) { return std::min(4 * sym_chips(code), 512); }

// Scrambler 1+x^14+x^15
struct Scrambler {
  uint32_t state;

  int next() {
    int s = ((state >> 13) ^ (state >> 14)) & 1;
    state = ((state << 1) | static_cast<uint32_t>(s)) & 0x7FFF;
    return s;
  }
};

// Append the data symbols of one coded section
void append_data_symbols(std::vector<int8_t>& chips, const std::vector<std::array<uint8_t, 2>>& coded,
                         int ls, int burst_mode, Scrambler& scr) {
  int half = ls / 2;
  for (const auto& pair : coded) {
    size_t base = chips.size();
    chips.resize(base + static_cast<size_t>(ls), 0);
    size_t start = base + static_cast<size_t>(pair[0] ? half : 0);
    int burst;
    if (burst_mode == kPrf62) {
      burst = ls / 8;
      int hop = scr.next();
      start += static_cast<size_t>(hop * burst);
    } else {
      burst = ls / 4;
    }
    for (int i = 0; i < burst; i++) {
      int s = scr.next();
      chips[start + static_cast<size_t>(i)] = (pair[1] ^ s) ? -1 : 1;
    }
  }
}

// Coefficient ROM
int g_coef[kShapes][kPhases][kTaps];
bool g_coef_loaded = false;

}  // namespace

bool desc_valid(const Desc& d) {
  // Representable field values
  if (d.timing < 0 || d.timing > 3) return false;
  if (d.psdu_len < 0 || d.psdu_len > kPsduMax) return false;
  if (d.buffer < 0 || d.buffer > 1) return false;
  if (d.sym_len < 0 || d.sym_len > 3) return false;
  if (d.burst_mode < 0 || d.burst_mode > 1) return false;
  if (d.code_index < 0 || d.code_index > 31) return false;
  if (d.sts_mode < 0 || d.sts_mode > 3 || d.sts_segments < 0 || d.sts_segments > 3) return false;
  if (d.shape < 0 || d.shape > 1 || d.gain < 0 || d.gain > 63) return false;
  if (d.scr_seed > 0x7FFF) return false;
  for (int e = 0; e < 3; e++) {
    if (d.lead[e] > 4095 || d.lag[e] > 4095) return false;
  }

  // Push checks
  if (d.timing == kAtSlot || d.timing == 3) return false;
  if (d.psdu_len == 1) return false;
  if (d.auto_hdr && d.psdu_len >= 1 && d.psdu_len <= 4) return false;
  if (d.sym_len == 3 || d.code_index >= kCodeCount || d.sfd == 0) return false;
  if (d.preamble_len < 16 || d.preamble_len > 1024) return false;
  if (d.sts_mode != 0) return false;
  if (d.sts_segments == 3) return false;
  if (d.scr_seed == 0) return false;
  return true;
}

std::vector<int8_t> preamble_symbol(int code_index) {
  std::vector<int8_t> chips;
  if (code_index < 0 || code_index >= kCodeCount) return chips;
  uint8_t poly = kCodePoly[code_index];

  // Run the recurrence from seven ones
  std::vector<int> a(127 + 7, 0);
  for (int n = 0; n < 7; n++) a[n] = 1;
  for (int n = 0; n + 7 < static_cast<int>(a.size()); n++) {
    int bit = 0;
    for (int i = 0; i < 7; i++) bit ^= ((poly >> i) & 1) & a[n + i];
    a[n + 7] = bit;
  }

  // Spread each element by four
  chips.reserve(508);
  for (int n = 0; n < 127; n++) {
    chips.push_back(a[n] ? 1 : -1);
    chips.push_back(0);
    chips.push_back(0);
    chips.push_back(0);
  }
  return chips;
}

uint16_t crc16(const uint8_t* bytes, size_t n) {
  uint16_t crc = 0;
  for (size_t i = 0; i < n; i++) {
    crc ^= bytes[i];
    for (int b = 0; b < 8; b++) crc = (crc & 1) ? static_cast<uint16_t>((crc >> 1) ^ 0x8408) : static_cast<uint16_t>(crc >> 1);
  }
  return crc;
}

std::vector<uint8_t> psdu_bytes(const Desc& d, const uint8_t* txbuf, uint8_t seq) {
  std::vector<uint8_t> psdu;
  int p = d.psdu_len;
  int h = d.auto_hdr ? 3 : 0;
  if (p <= 0 || p < 2 + h) return psdu;

  // Header, buffer bytes, FCS
  if (d.auto_hdr) {
    psdu.push_back(static_cast<uint8_t>(d.tag_id & 0xFF));
    psdu.push_back(static_cast<uint8_t>(d.tag_id >> 8));
    psdu.push_back(seq);
  }
  for (int k = 0; k < p - 2 - h; k++) psdu.push_back(txbuf[k]);
  uint16_t fcs = crc16(psdu.data(), psdu.size());
  psdu.push_back(static_cast<uint8_t>(fcs & 0xFF));
  psdu.push_back(static_cast<uint8_t>(fcs >> 8));
  return psdu;
}

uint32_t phr_bits(const Desc& d) {
  uint32_t bits = static_cast<uint32_t>(d.psdu_len) & 0x3FF;
  bits |= (static_cast<uint32_t>(d.sym_len) & 3) << 10;
  bits |= (static_cast<uint32_t>(d.burst_mode) & 1) << 12;
  bits |= (static_cast<uint32_t>(d.sts_mode) & 3) << 13;
  bits |= (static_cast<uint32_t>(d.sts_segments) & 3) << 15;
  return bits;
}

std::vector<uint8_t> rs_parity(const std::vector<uint8_t>& data) {
  static const auto g = rs_generator();

  // Divide x^8 m(x) by g(x), remainder in reg[7..0]
  std::array<uint8_t, kRsParity> reg{};
  for (uint8_t m : data) {
    uint8_t feedback = static_cast<uint8_t>((m & 0x3F) ^ reg[kRsParity - 1]);
    for (int i = kRsParity - 1; i > 0; i--) reg[i] = static_cast<uint8_t>(reg[i - 1] ^ gf().mul(feedback, g[i]));
    reg[0] = gf().mul(feedback, g[0]);
  }

  std::vector<uint8_t> parity;
  for (int i = kRsParity - 1; i >= 0; i--) parity.push_back(reg[i]);
  return parity;
}

std::vector<uint8_t> payload_symbols(const std::vector<uint8_t>& psdu) {
  // Pack the bytes LSB first into 6-bit symbols
  std::vector<uint8_t> data;
  size_t nbits = psdu.size() * 8;
  for (size_t start = 0; start < nbits; start += 6) {
    uint8_t sym = 0;
    for (size_t b = 0; b < 6 && start + b < nbits; b++) {
      size_t bit = start + b;
      sym |= static_cast<uint8_t>(((psdu[bit / 8] >> (bit % 8)) & 1) << b);
    }
    data.push_back(sym);
  }

  // Blocks of 55 with their parity
  std::vector<uint8_t> coded;
  for (size_t first = 0; first < data.size(); first += kRsK) {
    size_t end = std::min(data.size(), first + kRsK);
    std::vector<uint8_t> block(data.begin() + static_cast<long>(first), data.begin() + static_cast<long>(end));
    std::vector<uint8_t> parity = rs_parity(block);
    coded.insert(coded.end(), block.begin(), block.end());
    coded.insert(coded.end(), parity.begin(), parity.end());
  }
  return coded;
}

std::vector<uint8_t> phr_symbols(const Desc& d) {
  uint32_t bits = phr_bits(d);
  std::vector<uint8_t> data;
  for (int i = 0; i < 4; i++) data.push_back(static_cast<uint8_t>((bits >> (6 * i)) & 0x3F));
  std::vector<uint8_t> parity = rs_parity(data);
  data.insert(data.end(), parity.begin(), parity.end());
  return data;
}

std::vector<std::array<uint8_t, 2>> conv_encode(const std::vector<uint8_t>& symbols) {
  // Serialise LSB first and append the tail
  std::vector<int> u;
  for (uint8_t sym : symbols) {
    for (int b = 0; b < 6; b++) u.push_back((sym >> b) & 1);
  }
  for (int i = 0; i < kConvTail; i++) u.push_back(0);

  // Shift each bit into bit 6 of v
  std::vector<std::array<uint8_t, 2>> coded;
  unsigned v = 0;
  for (int bit : u) {
    v = ((v >> 1) | (static_cast<unsigned>(bit) << 6)) & 0x7F;
    uint8_t g0 = static_cast<uint8_t>(__builtin_parity(v & 0133));
    uint8_t g1 = static_cast<uint8_t>(__builtin_parity(v & 0171));
    coded.push_back({g0, g1});
  }
  return coded;
}

std::vector<int8_t> frame_chips(const Desc& d, const uint8_t* txbuf, uint8_t seq) {
  std::vector<int8_t> chips;
  if (!desc_valid(d)) return chips;

  // Preamble and SFD
  std::vector<int8_t> symbol = preamble_symbol(d.code_index);
  for (int r = 0; r < d.preamble_len; r++) chips.insert(chips.end(), symbol.begin(), symbol.end());
  for (int i = 0; i < 8; i++) {
    bool negate = (d.sfd >> i) & 1;
    for (int8_t c : symbol) chips.push_back(negate ? static_cast<int8_t>(-c) : c);
  }

  // PHR, then the payload with the scrambler running on
  Scrambler scr{static_cast<uint32_t>(d.scr_seed) & 0x7FFF};
  append_data_symbols(chips, conv_encode(phr_symbols(d)), phr_sym_chips(d.sym_len), d.burst_mode, scr);
  if (d.psdu_len > 0) {
    std::vector<uint8_t> coded = payload_symbols(psdu_bytes(d, txbuf, seq));
    append_data_symbols(chips, conv_encode(coded), sym_chips(d.sym_len), d.burst_mode, scr);
  }
  return chips;
}

size_t rmarker_chip_index(const Desc& d) { return static_cast<size_t>(d.preamble_len + 8) * 508; }

std::array<size_t, 4> section_chips(const Desc& d) {
  size_t coded = 0;
  if (d.psdu_len > 0) {
    size_t data = (static_cast<size_t>(d.psdu_len) * 8 + 5) / 6;
    coded = data + kRsParity * ((data + kRsK - 1) / kRsK);
  }
  size_t payload = d.psdu_len > 0 ? (6 * coded + 6) * static_cast<size_t>(sym_chips(d.sym_len)) : 0;
  return {static_cast<size_t>(d.preamble_len) * 508, 8 * 508, 78 * static_cast<size_t>(phr_sym_chips(d.sym_len)),
          payload};
}

bool load_coef_table(const char* path) {
  g_coef_loaded = false;
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "coef table: cannot open %s\n", path);
    return false;
  }

  // Read "shape phase tap value" rows, skipping comments
  static bool seen[kShapes][kPhases][kTaps];
  std::memset(seen, 0, sizeof seen);
  int count = 0;
  std::string line;
  int line_no = 0;
  while (std::getline(in, line)) {
    line_no++;
    size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream fields(line);
    int shape, phase, tap, value;
    if (!(fields >> shape)) continue;
    std::string rest;
    if (!(fields >> phase >> tap >> value) || (fields >> rest) || shape < 0 || shape >= kShapes || phase < 0 ||
        phase >= kPhases || tap < 0 || tap >= kTaps || value < -512 || value > 511 || seen[shape][phase][tap]) {
      std::fprintf(stderr, "coef table: bad line %d in %s\n", line_no, path);
      return false;
    }
    seen[shape][phase][tap] = true;
    g_coef[shape][phase][tap] = value;
    count++;
  }
  if (count != kShapes * kPhases * kTaps) {
    std::fprintf(stderr, "coef table: %d of %d entries in %s\n", count, kShapes * kPhases * kTaps, path);
    return false;
  }
  g_coef_loaded = true;
  return true;
}

int coef(int shape, int phase, int tap) {
  if (!g_coef_loaded) {
    std::fprintf(stderr, "coef table: not loaded\n");
    std::abort();
  }
  return g_coef[shape & 1][phase & 15][tap & 31];
}

std::vector<int8_t> shape_frame(const std::vector<int8_t>& chips, int phase, int shape, int gain) {
  std::vector<int8_t> samples;
  if (chips.empty()) return samples;
  size_t length = (chips.size() - 1) * kSamplesPerChip + kTaps;

  // Accumulate every chip into its 32 samples
  std::vector<int32_t> acc(length, 0);
  for (size_t i = 0; i < chips.size(); i++) {
    if (chips[i] == 0) continue;
    size_t base = i * kSamplesPerChip;
    for (int j = 0; j < kTaps; j++) acc[base + static_cast<size_t>(j)] += chips[i] * coef(shape, phase, j);
  }

  // Gain, round half up, saturate
  samples.resize(length);
  for (size_t s = 0; s < length; s++) {
    int64_t product = static_cast<int64_t>(acc[s]) * gain + 128;
    int64_t y = product >= 0 ? product / 256 : -((-product + 255) / 256);
    samples[s] = static_cast<int8_t>(std::clamp<int64_t>(y, -128, 127));
  }
  return samples;
}

uint64_t frame_span_units(const Desc& d) { return static_cast<uint64_t>(d.preamble_len + 8) * kPreambleSymbolUnits; }

uint64_t t_r_at_time(const Desc& d) { return (d.sched_time + d.antd) & kTimeMask; }

uint64_t t_first_from_t_r(const Desc& d, uint64_t t_r) { return (t_r - frame_span_units(d)) & kTimeMask; }

int lead_need(const Desc& d, const AfeState& s) {
  int need = 0;
  for (int e = 0; e < 3; e++) {
    int lead = d.lead[e];
    int own = s.high[e] ? std::max(0, lead - s.high_cycles[e]) : lead;
    need = std::max(need, own);
  }
  return need;
}

bool is_late(const Desc& d, uint64_t t_dec, const AfeState& s) {
  if (d.timing == kImmediate) return false;
  uint64_t t_first = t_first_from_t_r(d, t_r_at_time(d));
  uint64_t dist = (t_first - t_dec) & kTimeMask;
  uint64_t min_dist = static_cast<uint64_t>(kLeadFixed + lead_need(d, s)) * kUnitsPerCycle;
  return dist >= (uint64_t{1} << 39) || dist < min_dist;
}

uint64_t t_first_immediate(const Desc& d, uint64_t t_dec, const AfeState& s) {
  return (t_dec + static_cast<uint64_t>(kLeadFixed + lead_need(d, s)) * kUnitsPerCycle) & kTimeMask;
}

uint64_t t_r_immediate(const Desc& d, uint64_t t_dec, const AfeState& s) {
  return (t_first_immediate(d, t_dec, s) + frame_span_units(d)) & kTimeMask;
}

}  // namespace al
