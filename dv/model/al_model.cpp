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

bool desc_valid(const Desc& d, bool slot_on, bool repeat_mode) {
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

  if (d.resp_offset < 0 || d.resp_offset > kPsduMax) return false;

  // Push checks
  if (d.timing == kAtSlot && !slot_on) return false;
  if (d.timing == kResponse && repeat_mode) return false;
  if (d.resp_enable) {
    if (d.timing != kResponse) return false;
    if (d.resp_offset + kResponseBlockBytes > d.psdu_len - 2) return false;
    if (d.auto_hdr && d.resp_offset < 3) return false;
  }
  if (d.psdu_len == 1) return false;
  if (d.auto_hdr && d.psdu_len >= 1 && d.psdu_len <= 4) return false;
  if (d.sym_len == 3 || d.code_index >= kCodeCount || d.sfd == 0) return false;
  if (d.preamble_len < 16 || d.preamble_len > 1024) return false;
  if (d.sts_mode == 3 || d.sts_segments == 3) return false;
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

std::vector<uint8_t> psdu_bytes(const Desc& d, const uint8_t* txbuf, uint8_t seq, const Poll* poll) {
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

  // Response block over the buffer's bytes, ahead of the FCS
  if (d.timing == kResponse && d.resp_enable && poll) {
    std::array<uint8_t, 12> block = response_block(d, *poll);
    for (int k = 0; k < kResponseBlockBytes; k++) {
      size_t at = static_cast<size_t>(d.resp_offset + k);
      if (at < psdu.size()) psdu[at] = block[static_cast<size_t>(k)];
    }
  }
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

std::vector<int8_t> frame_chips(const Desc& d, const uint8_t* txbuf, uint8_t seq, const Poll* poll) {
  std::vector<int8_t> chips;
  // Count slot mode as valid, because a slot frame can only have been pushed with the timer on
  if (!desc_valid(d, true)) return chips;
  if (d.timing == kResponse && d.resp_enable && !poll) return chips;

  // Preamble and SFD
  std::vector<int8_t> symbol = preamble_symbol(d.code_index);
  for (int r = 0; r < d.preamble_len; r++) chips.insert(chips.end(), symbol.begin(), symbol.end());
  for (int i = 0; i < 8; i++) {
    bool negate = (d.sfd >> i) & 1;
    for (int8_t c : symbol) chips.push_back(negate ? static_cast<int8_t>(-c) : c);
  }

  // STS before the PHR
  std::vector<int8_t> sts = sts_chips(d);
  if (d.sts_mode == kStsBeforePhr) chips.insert(chips.end(), sts.begin(), sts.end());

  // PHR, then the payload with the scrambler running on
  Scrambler scr{static_cast<uint32_t>(d.scr_seed) & 0x7FFF};
  append_data_symbols(chips, conv_encode(phr_symbols(d)), phr_sym_chips(d.sym_len), d.burst_mode, scr);
  if (d.psdu_len > 0) {
    std::vector<uint8_t> coded = payload_symbols(psdu_bytes(d, txbuf, seq, poll));
    append_data_symbols(chips, conv_encode(coded), sym_chips(d.sym_len), d.burst_mode, scr);
  }

  // STS last
  if (d.sts_mode == kStsAfterPayload) chips.insert(chips.end(), sts.begin(), sts.end());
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

std::vector<SectionSpan> frame_layout(const Desc& d) {
  std::array<size_t, 4> counts = section_chips(d);
  size_t sts = sts_chip_count(d);
  std::vector<SectionSpan> order = {{kPreamble, 0, counts[0]}, {kSfd, 0, counts[1]}};
  if (d.sts_mode == kStsBeforePhr) order.push_back({kSts, 0, sts});
  order.push_back({kPhr, 0, counts[2]});
  order.push_back({kPayload, 0, counts[3]});
  if (d.sts_mode == kStsAfterPayload) order.push_back({kSts, 0, sts});

  // Drop empty sections and number the rest
  std::vector<SectionSpan> layout;
  size_t first = 0;
  for (SectionSpan span : order) {
    if (span.count == 0) continue;
    span.first = first;
    first += span.count;
    layout.push_back(span);
  }
  return layout;
}

const char* section_name(int section) {
  static const char* const kNames[] = {"preamble", "SFD", "STS", "PHR", "payload"};
  return section >= kPreamble && section <= kPayload ? kNames[section] : "?";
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
  return is_late_for(d, t_r_at_time(d), t_dec, s);
}

bool is_late_for(const Desc& d, uint64_t t_r, uint64_t t_dec, const AfeState& s) {
  uint64_t t_first = t_first_from_t_r(d, t_r);
  uint64_t dist = (t_first - t_dec) & kTimeMask;
  uint64_t min_dist = static_cast<uint64_t>(kLeadFixed + lead_need(d, s)) * kUnitsPerCycle;
  return dist >= (uint64_t{1} << 39) || dist < min_dist;
}

uint64_t response_t_r(const Desc& d, uint64_t t_p) { return (t_p + d.sched_time) & kTimeMask; }

uint64_t response_rmarker_time(const Desc& d, uint64_t t_p) { return (t_p + d.sched_time - d.antd) & kTimeMask; }

uint64_t response_t_first(const Desc& d, uint64_t t_p) {
  return (response_rmarker_time(d, t_p) - frame_span_units(d)) & kTimeMask;
}

bool response_late(const Desc& d, uint64_t t_p, uint64_t t_dec, const AfeState& s) {
  uint64_t dist = (response_t_first(d, t_p) - t_dec) & kTimeMask;
  uint64_t min_dist = static_cast<uint64_t>(kLeadFixed + lead_need(d, s)) * kUnitsPerCycle;
  return dist >= (uint64_t{1} << 39) || dist < min_dist;
}

std::array<uint8_t, 12> response_block(const Desc& d, const Poll& poll) {
  std::array<uint8_t, 12> block{};
  uint64_t t_p = poll.time & kTimeMask;
  uint64_t t_r = response_t_r(d, t_p);

  // Sign-extend the 12-bit estimate to 16 bits
  int cfo = poll.cfo & 0xFFF;
  if (cfo & 0x800) cfo -= 0x1000;
  uint16_t wide = static_cast<uint16_t>(cfo);
  for (int k = 0; k < 5; k++) {
    block[static_cast<size_t>(k)] = static_cast<uint8_t>(t_p >> (8 * k));
    block[static_cast<size_t>(5 + k)] = static_cast<uint8_t>(t_r >> (8 * k));
  }
  block[10] = static_cast<uint8_t>(wide & 0xFF);
  block[11] = static_cast<uint8_t>(wide >> 8);
  return block;
}

Desc placement_view(const Desc& d, uint64_t t_p) {
  Desc view = d;
  view.timing = kAtTime;
  view.antd = 0;
  view.sched_time = response_rmarker_time(d, t_p);
  view.resp_enable = false;
  return view;
}

uint64_t t_first_immediate(const Desc& d, uint64_t t_dec, const AfeState& s) {
  return (t_dec + static_cast<uint64_t>(kLeadFixed + lead_need(d, s)) * kUnitsPerCycle) & kTimeMask;
}

uint64_t t_r_immediate(const Desc& d, uint64_t t_dec, const AfeState& s) {
  return (t_first_immediate(d, t_dec, s) + frame_span_units(d)) & kTimeMask;
}

namespace {

// AES-128 of FIPS-197, state byte r + 4c is row r of column c
constexpr int kAesRounds = 10;
using AesBlock = std::array<uint8_t, 16>;
using AesSchedule = std::array<AesBlock, kAesRounds + 1>;

uint8_t xtime(uint8_t a) { return static_cast<uint8_t>((a << 1) ^ ((a & 0x80) ? 0x1B : 0)); }

uint8_t gf256_mul(uint8_t a, uint8_t b) {
  uint8_t product = 0;
  while (b) {
    if (b & 1) product ^= a;
    a = xtime(a);
    b >>= 1;
  }
  return product;
}

uint8_t rotl8(uint8_t b, int n) { return static_cast<uint8_t>((b << n) | (b >> (8 - n))); }

// S-box from the inverse in GF(2^8) and the affine map
struct AesSbox {
  uint8_t table[256];

  AesSbox() {
    for (int x = 0; x < 256; x++) {
      uint8_t inverse = 0;
      for (int y = 1; y < 256 && x != 0; y++) {
        if (gf256_mul(static_cast<uint8_t>(x), static_cast<uint8_t>(y)) == 1) {
          inverse = static_cast<uint8_t>(y);
          break;
        }
      }
      table[x] = static_cast<uint8_t>(inverse ^ rotl8(inverse, 1) ^ rotl8(inverse, 2) ^ rotl8(inverse, 3) ^
                                      rotl8(inverse, 4) ^ 0x63);
    }
  }
};

uint8_t sbox(uint8_t x) {
  static const AesSbox box;
  return box.table[x];
}

AesSchedule aes_expand_key(const AesBlock& key) {
  AesSchedule rk{};
  rk[0] = key;
  uint8_t rcon = 1;
  for (int round = 1; round <= kAesRounds; round++) {
    const AesBlock& prev = rk[round - 1];
    AesBlock& next = rk[round];

    // RotWord, SubWord and Rcon on the last word of the previous key
    uint8_t temp[4] = {sbox(prev[13]), sbox(prev[14]), sbox(prev[15]), sbox(prev[12])};
    temp[0] ^= rcon;
    rcon = xtime(rcon);
    for (int i = 0; i < 4; i++) next[i] = static_cast<uint8_t>(prev[i] ^ temp[i]);
    for (int i = 4; i < 16; i++) next[i] = static_cast<uint8_t>(prev[i] ^ next[i - 4]);
  }
  return rk;
}

AesBlock aes_encrypt_block(const AesSchedule& rk, const AesBlock& in) {
  AesBlock state;
  for (int i = 0; i < 16; i++) state[i] = static_cast<uint8_t>(in[i] ^ rk[0][i]);
  for (int round = 1; round <= kAesRounds; round++) {
    // SubBytes and ShiftRows
    AesBlock shifted;
    for (int r = 0; r < 4; r++) {
      for (int c = 0; c < 4; c++) shifted[r + 4 * c] = sbox(state[r + 4 * ((c + r) % 4)]);
    }

    // MixColumns, skipped in the last round
    if (round < kAesRounds) {
      for (int c = 0; c < 4; c++) {
        uint8_t a0 = shifted[4 * c], a1 = shifted[4 * c + 1], a2 = shifted[4 * c + 2], a3 = shifted[4 * c + 3];
        shifted[4 * c] = static_cast<uint8_t>(xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3);
        shifted[4 * c + 1] = static_cast<uint8_t>(a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3);
        shifted[4 * c + 2] = static_cast<uint8_t>(a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3);
        shifted[4 * c + 3] = static_cast<uint8_t>(xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3));
      }
    }

    // AddRoundKey
    for (int i = 0; i < 16; i++) state[i] = static_cast<uint8_t>(shifted[i] ^ rk[round][i]);
  }
  return state;
}

// Jitter LFSR x^16+x^14+x^13+x^11+1, shifted towards bit 15
constexpr uint16_t kJitterTaps = 0xB400;
constexpr int kJitterWidthMax = 16;
constexpr uint32_t kSlotPeriodMin = 65536;
constexpr int kSlotEnableLead = 64;

uint16_t jitter_step(uint16_t x) {
  return static_cast<uint16_t>((x << 1) | static_cast<uint16_t>(__builtin_parity(x & kJitterTaps)));
}

// One cycle of states from the seed, kept for the last seed asked for
const std::vector<uint16_t>& jitter_cycle(uint16_t seed) {
  static uint16_t cached_seed = 0;
  static std::vector<uint16_t> states;
  if (states.empty() || cached_seed != seed) {
    states.clear();
    uint16_t x = seed;
    do {
      states.push_back(x);
      x = jitter_step(x);
    } while (x != seed && states.size() <= 65536);
    cached_seed = seed;
  }
  return states;
}

}  // namespace

// STS

int sts_segment_count(const Desc& d) {
  if (d.sts_mode != kStsBeforePhr && d.sts_mode != kStsAfterPayload) return 0;
  switch (d.sts_segments) {
    case 0:
      return 1;
    case 1:
      return 2;
    case 2:
      return 4;
    default:
      return 0;
  }
}

std::array<uint8_t, 16> sts_key_bytes(const Desc& d) {
  std::array<uint8_t, 16> key{};
  for (int i = 0; i < 16; i++) key[i] = static_cast<uint8_t>(d.sts_key[3 - i / 4] >> (24 - 8 * (i % 4)));
  return key;
}

std::array<uint8_t, 12> sts_iv_bytes(const Desc& d) {
  std::array<uint8_t, 12> iv{};
  for (int i = 0; i < 12; i++) iv[i] = static_cast<uint8_t>(d.sts_iv[2 - i / 4] >> (24 - 8 * (i % 4)));
  return iv;
}

std::array<uint8_t, 16> aes128_encrypt(const std::array<uint8_t, 16>& key, const std::array<uint8_t, 16>& block) {
  return aes_encrypt_block(aes_expand_key(key), block);
}

std::vector<uint8_t> sts_keystream(const Desc& d, size_t bytes) {
  AesSchedule rk = aes_expand_key(sts_key_bytes(d));
  std::array<uint8_t, 12> iv = sts_iv_bytes(d);
  std::vector<uint8_t> stream;
  stream.reserve(bytes + 16);

  // Counter block IV || j, j big-endian from 0
  for (uint32_t j = 0; stream.size() < bytes; j++) {
    AesBlock counter{};
    std::copy(iv.begin(), iv.end(), counter.begin());
    for (int i = 0; i < 4; i++) counter[12 + i] = static_cast<uint8_t>(j >> (24 - 8 * i));
    AesBlock out = aes_encrypt_block(rk, counter);
    stream.insert(stream.end(), out.begin(), out.end());
  }
  stream.resize(bytes);
  return stream;
}

std::vector<int8_t> sts_chips(const Desc& d) {
  std::vector<int8_t> chips;
  int segments = sts_segment_count(d);
  if (segments == 0) return chips;
  const size_t positions = 4096;
  std::vector<uint8_t> stream = sts_keystream(d, positions / 8 * static_cast<size_t>(segments));
  chips.assign(sts_chip_count(d), 0);

  // Gap, then one pulse per 8 chips, keystream bits MSB first
  size_t pos = 0;
  for (int seg = 0; seg < segments; seg++) {
    pos += 512;
    for (size_t p = 0; p < positions; p++) {
      size_t m = static_cast<size_t>(seg) * positions + p;
      int bit = (stream[m / 8] >> (7 - m % 8)) & 1;
      chips[pos] = bit ? 1 : -1;
      pos += 8;
    }
  }
  return chips;
}

size_t sts_chip_count(const Desc& d) {
  size_t n = static_cast<size_t>(sts_segment_count(d));
  return n ? 32768 * n + 512 * (n + 1) : 0;
}

// Slot timer

uint64_t slot_start(const SlotConfig& c, uint64_t k) {
  using U128 = unsigned __int128;
  using S128 = __int128;
  const S128 two32 = S128{1} << 32;

  // k P below 2^96, so k P c stays inside a signed 128-bit value
  U128 kp = static_cast<U128>(k) * c.period;
  S128 scaled = static_cast<S128>(kp) * c.corr;
  S128 whole = scaled / two32;
  if (scaled % two32 != 0 && scaled < 0) whole -= 1;
  U128 sum = static_cast<U128>(c.start) + kp + static_cast<U128>(whole);
  return static_cast<uint64_t>(sum) & kTimeMask;
}

uint32_t slot_jitter(const SlotConfig& c, uint64_t k) {
  if (!c.jitter) return 0;
  int width = std::clamp(c.jitter_width, 0, kJitterWidthMax);
  uint32_t mask = (uint32_t{1} << width) - 1;
  const std::vector<uint16_t>& states = jitter_cycle(c.jitter_seed);
  return states[static_cast<size_t>(k % states.size())] & mask;
}

bool slot_enable_valid(const SlotConfig& c, uint64_t t_write) {
  if (c.period < kSlotPeriodMin) return false;
  uint64_t ahead = (c.start - t_write) & kTimeMask;
  if (ahead < static_cast<uint64_t>(kSlotEnableLead) * kUnitsPerCycle || ahead >= (uint64_t{1} << 39)) return false;
  if (c.jitter && (c.jitter_seed == 0 || c.jitter_width < 0 || c.jitter_width > kJitterWidthMax)) return false;
  return true;
}

uint64_t t_r_slot(const Desc& d, uint64_t start, uint32_t jitter) {
  return (start + d.slot_offset + jitter + d.antd) & kTimeMask;
}

SlotChoice choose_slot(const Desc& d, uint64_t start_a, uint32_t jitter_a, uint64_t start_b, uint32_t jitter_b,
                       uint64_t t_dec, const AfeState& s) {
  SlotChoice choice;
  choice.t_r = t_r_slot(d, start_a, jitter_a);
  if (!is_late_for(d, choice.t_r, t_dec, s)) return choice;
  choice.t_r = t_r_slot(d, start_b, jitter_b);
  choice.late = is_late_for(d, choice.t_r, t_dec, s);
  return choice;
}

// Test modes

std::vector<int8_t> pn_chips(uint16_t seed, size_t count) {
  std::vector<int8_t> chips(count);
  Scrambler scr{static_cast<uint32_t>(seed) & 0x7FFF};
  for (auto& c : chips) c = scr.next() ? -1 : 1;
  return chips;
}

uint64_t airtime_units(const Desc& d) {
  uint64_t l = static_cast<uint64_t>(sym_chips(d.sym_len));
  uint64_t l_phr = std::min<uint64_t>(4 * l, 512);
  uint64_t c_pay = 0;
  if (d.psdu_len > 0) {
    uint64_t data = (8 * static_cast<uint64_t>(d.psdu_len) + 5) / 6;
    uint64_t s = data + 8 * ((data + 54) / 55);
    c_pay = (6 * s + 6) * l;
  }
  uint64_t chips = 508 * static_cast<uint64_t>(d.preamble_len + 8) + sts_chip_count(d) + 78 * l_phr + c_pay;
  return 64 * chips;
}

uint64_t t_r_repetition(uint64_t t_r0, uint32_t interval, uint64_t k) { return (t_r0 + k * interval) & kTimeMask; }

}  // namespace al
