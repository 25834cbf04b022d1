// Reference model self-test

#include <algorithm>
#include <array>
#include <climits>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "al_model.h"

namespace {

int g_passed = 0;
int g_failed = 0;

void check(bool ok, const std::string& what) {
  if (ok) {
    g_passed++;
  } else {
    g_failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

// GF(64) product by shift and reduce, kept apart from the model's log tables
uint8_t gf_mul(uint8_t a, uint8_t b) {
  unsigned product = 0;
  for (int i = 0; i < 6; i++) {
    if ((b >> i) & 1) product ^= static_cast<unsigned>(a) << i;
  }
  for (int bit = 10; bit >= 6; bit--) {
    if ((product >> bit) & 1) product ^= 0x43u << (bit - 6);
  }
  return static_cast<uint8_t>(product);
}

uint8_t gf_pow_alpha(int n) {
  uint8_t x = 1;
  for (int i = 0; i < n; i++) x = gf_mul(x, 2);
  return x;
}

// Codeword c_0 .. c_{n-1}, c_0 the highest power, evaluated at alpha^1..alpha^8
bool zero_syndromes(const std::vector<uint8_t>& word) {
  for (int root = 1; root <= 8; root++) {
    uint8_t a = gf_pow_alpha(root);
    uint8_t acc = 0;
    for (uint8_t c : word) acc = static_cast<uint8_t>(gf_mul(acc, a) ^ c);
    if (acc != 0) return false;
  }
  return true;
}

int chips_per_symbol(int sym_len) { return sym_len == 0 ? 512 : (sym_len == 1 ? 128 : 32); }

void test_crc() {
  std::printf("crc16\n");
  const char* text = "123456789";
  check(al::crc16(reinterpret_cast<const uint8_t*>(text), std::strlen(text)) == 0x2189, "CRC-16/KERMIT check value");
  check(al::crc16(nullptr, 0) == 0, "CRC of no bytes");

  // Appending the FCS low byte first leaves a zero residue
  std::mt19937 rng(7);
  bool residue_ok = true;
  for (int trial = 0; trial < 200; trial++) {
    std::vector<uint8_t> bytes(rng() % 64 + 1);
    for (auto& b : bytes) b = static_cast<uint8_t>(rng());
    uint16_t fcs = al::crc16(bytes.data(), bytes.size());
    bytes.push_back(static_cast<uint8_t>(fcs));
    bytes.push_back(static_cast<uint8_t>(fcs >> 8));
    residue_ok = residue_ok && al::crc16(bytes.data(), bytes.size()) == 0;
  }
  check(residue_ok, "CRC residue over message and FCS");
}

void test_preamble() {
  std::printf("preamble m-sequences\n");
  std::set<std::vector<int8_t>> seen;
  for (int code = 0; code < 18; code++) {
    std::vector<int8_t> chips = al::preamble_symbol(code);
    std::string name = "code " + std::to_string(code);
    check(chips.size() == 508, name + " symbol length 508");
    if (chips.size() != 508) continue;

    // Spreading and ones count
    std::vector<int> a(127);
    bool spread_ok = true;
    int ones = 0;
    for (int n = 0; n < 127; n++) {
      int c = chips[4 * static_cast<size_t>(n)];
      spread_ok = spread_ok && (c == 1 || c == -1) && chips[4 * n + 1] == 0 && chips[4 * n + 2] == 0 &&
                  chips[4 * n + 3] == 0;
      a[n] = c == 1;
      ones += a[n];
    }
    check(spread_ok, name + " one chip and three zeros per element");
    check(ones == 64, name + " has 64 ones");
    check(a[0] && a[1] && a[2] && a[3] && a[4] && a[5] && a[6], name + " starts with seven ones");

    // Two-valued autocorrelation proves period 127 with no shorter period
    bool corr_ok = true;
    for (int shift = 1; shift < 127; shift++) {
      int sum = 0;
      for (int n = 0; n < 127; n++) sum += (a[n] ? 1 : -1) * (a[(n + shift) % 127] ? 1 : -1);
      corr_ok = corr_ok && sum == -1;
    }
    check(corr_ok, name + " cyclic autocorrelation -1 at every shift");
    seen.insert(chips);
  }
  check(seen.size() == 18, "18 distinct preamble symbols");
  check(al::preamble_symbol(18).empty(), "code 18 has no symbol");
}

void test_rs() {
  std::printf("Reed-Solomon syndromes\n");
  std::mt19937 rng(11);
  bool all_zero = true;
  bool one_symbol_ok = true;
  for (int trial = 0; trial < 2000; trial++) {
    size_t k = trial < 55 ? static_cast<size_t>(trial + 1) : rng() % 55 + 1;
    std::vector<uint8_t> word(k);
    for (auto& m : word) m = static_cast<uint8_t>(rng() & 63);
    std::vector<uint8_t> parity = al::rs_parity(word);
    if (parity.size() != 8) {
      all_zero = false;
      continue;
    }
    word.insert(word.end(), parity.begin(), parity.end());
    all_zero = all_zero && zero_syndromes(word);
  }
  check(all_zero, "2000 random codewords of 1 to 55 symbols");

  // A one-symbol block is that symbol times g(x)
  for (uint8_t m = 0; m < 64; m++) {
    std::vector<uint8_t> word = {m};
    auto parity = al::rs_parity(word);
    word.insert(word.end(), parity.begin(), parity.end());
    one_symbol_ok = one_symbol_ok && zero_syndromes(word);
  }
  check(one_symbol_ok, "every one-symbol block");

  // A corrupted codeword must show a syndrome
  std::vector<uint8_t> word = {1, 2, 3, 4, 5};
  auto parity = al::rs_parity(word);
  word.insert(word.end(), parity.begin(), parity.end());
  word[2] ^= 1;
  check(!zero_syndromes(word), "corrupted codeword has a syndrome");

  // PHR codeword
  bool phr_ok = true;
  for (int len : {0, 2, 5, 42, 127, 1023}) {
    for (int sym = 0; sym < 3; sym++) {
      al::Desc d;
      d.psdu_len = len;
      d.sym_len = sym;
      d.burst_mode = len & 1;
      std::vector<uint8_t> symbols = al::phr_symbols(d);
      uint32_t bits = al::phr_bits(d);
      phr_ok = phr_ok && symbols.size() == 12 && zero_syndromes(symbols);
      phr_ok = phr_ok && (bits & 0x3FF) == static_cast<uint32_t>(len) && ((bits >> 10) & 3) == static_cast<uint32_t>(sym);
      for (int i = 0; i < 4 && symbols.size() == 12; i++) phr_ok = phr_ok && symbols[i] == ((bits >> (6 * i)) & 63);
    }
  }
  check(phr_ok, "PHR fields and codeword");
}

void test_payload_symbols() {
  std::printf("payload symbols\n");
  std::mt19937 rng(13);
  bool ok = true;
  for (int p : {2, 3, 5, 41, 42, 43, 84, 1023}) {
    std::vector<uint8_t> psdu(static_cast<size_t>(p));
    for (auto& b : psdu) b = static_cast<uint8_t>(rng());
    std::vector<uint8_t> coded = al::payload_symbols(psdu);
    size_t data = (8 * static_cast<size_t>(p) + 5) / 6;
    size_t blocks = (data + 54) / 55;
    ok = ok && coded.size() == data + 8 * blocks;

    // Unpack the data symbols and check each block
    std::vector<uint8_t> bits;
    size_t pos = 0;
    for (size_t b = 0; b < blocks && ok; b++) {
      size_t k = std::min<size_t>(55, data - 55 * b);
      std::vector<uint8_t> word(coded.begin() + static_cast<long>(pos), coded.begin() + static_cast<long>(pos + k + 8));
      ok = ok && zero_syndromes(word);
      for (size_t i = 0; i < k; i++) {
        for (int bit = 0; bit < 6; bit++) bits.push_back((word[i] >> bit) & 1);
      }
      pos += k + 8;
    }
    for (size_t i = 0; i < bits.size() && ok; i++) {
      int expected = i < 8 * psdu.size() ? (psdu[i / 8] >> (i % 8)) & 1 : 0;
      ok = ok && bits[i] == expected;
    }
  }
  check(ok, "bit packing, block split and syndromes");
  // 42 bytes are 56 data symbols, so the second block holds one
  std::vector<uint8_t> psdu(42, 0xC3);
  std::vector<uint8_t> coded = al::payload_symbols(psdu);
  std::vector<uint8_t> last(coded.begin() + 63, coded.end());
  check(coded.size() == 72 && zero_syndromes(last), "42-byte PSDU ends in a one-symbol block");
}

void test_conv() {
  std::printf("convolutional code\n");
  std::mt19937 rng(17);
  bool ok = true;
  for (int trial = 0; trial < 200; trial++) {
    std::vector<uint8_t> symbols(rng() % 80 + 1);
    for (auto& s : symbols) s = static_cast<uint8_t>(rng() & 63);
    auto coded = al::conv_encode(symbols);
    ok = ok && coded.size() == 6 * symbols.size() + 6;

    // Independent shift register, newest bit in bit 0
    unsigned state = 0;
    size_t n = 0;
    auto step = [&](int u) {
      unsigned reg = (state << 1) | static_cast<unsigned>(u);
      int g0 = ((reg >> 0) ^ (reg >> 2) ^ (reg >> 3) ^ (reg >> 5) ^ (reg >> 6)) & 1;
      int g1 = ((reg >> 0) ^ (reg >> 1) ^ (reg >> 2) ^ (reg >> 3) ^ (reg >> 6)) & 1;
      ok = ok && n < coded.size() && coded[n][0] == g0 && coded[n][1] == g1;
      n++;
      state = reg & 0x3F;
    };
    for (uint8_t s : symbols) {
      for (int b = 0; b < 6; b++) step((s >> b) & 1);
    }
    for (int t = 0; t < 6; t++) step(0);
    ok = ok && state == 0;
  }
  check(ok, "200 random sections match and end in state zero");

  // Impulse response gives the generators
  auto impulse = al::conv_encode({1});
  unsigned g0 = 0, g1 = 0;
  for (int i = 0; i < 7; i++) {
    g0 |= static_cast<unsigned>(impulse[static_cast<size_t>(i)][0]) << (6 - i);
    g1 |= static_cast<unsigned>(impulse[static_cast<size_t>(i)][1]) << (6 - i);
  }
  check(g0 == 0133 && g1 == 0171, "impulse response is 133 and 171 octal");
}

// Descriptor for the frame tests
al::Desc frame_desc(int p, int sym_len, int burst, int preamble, bool hdr) {
  al::Desc d;
  d.psdu_len = p;
  d.sym_len = sym_len;
  d.burst_mode = burst;
  d.preamble_len = preamble;
  d.auto_hdr = hdr;
  d.code_index = (p + sym_len) % 18;
  d.sfd = 0xA5;
  d.scr_seed = 0x1234;
  d.tag_id = 0xBEEF;
  return d;
}

void test_frame() {
  std::printf("frame chips\n");
  std::vector<uint8_t> txbuf(1024);
  for (size_t i = 0; i < txbuf.size(); i++) txbuf[i] = static_cast<uint8_t>(i * 7 + 3);

  bool count_ok = true, sfd_ok = true, burst_ok = true, rmarker_ok = true, table_ok = true;
  for (int p : {0, 2, 7, 42, 100, 1023}) {
    for (int sym = 0; sym < 3; sym++) {
      for (int burst = 0; burst < 2; burst++) {
        int preamble = (p == 1023) ? 16 : 16 + 8 * sym + burst;
        al::Desc d = frame_desc(p, sym, burst, preamble, p >= 5);
        std::vector<int8_t> chips = al::frame_chips(d, txbuf.data(), 9);

        // Section table of the frame format
        int l = chips_per_symbol(sym);
        int l_phr = std::min(4 * l, 512);
        size_t data = (8 * static_cast<size_t>(p) + 5) / 6;
        size_t s = data + 8 * ((data + 54) / 55);
        size_t expected = 508 * static_cast<size_t>(preamble) + 4064 + 78 * static_cast<size_t>(l_phr) +
                          (p ? (6 * s + 6) * static_cast<size_t>(l) : 0);
        count_ok = count_ok && chips.size() == expected;
        auto sections = al::section_chips(d);
        table_ok = table_ok && sections[0] + sections[1] + sections[2] + sections[3] == expected &&
                   sections[0] == 508 * static_cast<size_t>(preamble);
        rmarker_ok = rmarker_ok && al::rmarker_chip_index(d) == 508 * static_cast<size_t>(preamble + 8);
        if (chips.size() != expected) continue;

        // SFD polarity
        std::vector<int8_t> symbol = al::preamble_symbol(d.code_index);
        for (int i = 0; i < 8; i++) {
          int sign = ((d.sfd >> i) & 1) ? -1 : 1;
          for (size_t c = 0; c < 508; c++) {
            sfd_ok = sfd_ok && chips[508 * static_cast<size_t>(preamble + i) + c] == sign * symbol[c];
          }
        }

        // One burst per data symbol, in a legal slot of one half
        size_t pos = al::rmarker_chip_index(d);
        size_t symbols_total = 78 + (p ? 6 * s + 6 : 0);
        for (size_t n = 0; n < symbols_total; n++) {
          int ls = n < 78 ? l_phr : l;
          int width = burst ? ls / 4 : ls / 8;
          std::vector<size_t> nonzero;
          for (int c = 0; c < ls; c++) {
            if (chips[pos + static_cast<size_t>(c)] != 0) nonzero.push_back(static_cast<size_t>(c));
          }
          bool legal = nonzero.size() == static_cast<size_t>(width);
          if (legal) {
            size_t first = nonzero.front();
            size_t offset = first % static_cast<size_t>(ls / 2);
            legal = nonzero.back() == first + static_cast<size_t>(width) - 1 &&
                    (offset == 0 || (!burst && offset == static_cast<size_t>(width))) && first % 4 == 0;
          }
          burst_ok = burst_ok && legal;
          pos += static_cast<size_t>(ls);
        }
      }
    }
  }
  check(count_ok, "chip count equals the section table");
  check(table_ok, "section_chips agrees with the table");
  check(rmarker_ok, "RMARKER is the first chip after the SFD");
  check(sfd_ok, "SFD symbols follow the polarity register");
  check(burst_ok, "one burst per data symbol in a legal slot");

  // PSDU assembly with the automatic header
  al::Desc d = frame_desc(10, 1, 0, 16, true);
  std::vector<uint8_t> psdu = al::psdu_bytes(d, txbuf.data(), 0x5A);
  bool psdu_ok = psdu.size() == 10 && psdu[0] == 0xEF && psdu[1] == 0xBE && psdu[2] == 0x5A;
  for (int i = 0; i < 5 && psdu_ok; i++) psdu_ok = psdu[3 + static_cast<size_t>(i)] == txbuf[static_cast<size_t>(i)];
  psdu_ok = psdu_ok && al::crc16(psdu.data(), psdu.size()) == 0;
  check(psdu_ok, "PSDU header, buffer bytes and FCS");
  check(al::psdu_bytes(frame_desc(0, 1, 0, 16, false), txbuf.data(), 0).empty(), "PHR-only blink has no PSDU");
  check(al::psdu_bytes(frame_desc(2, 1, 0, 16, false), txbuf.data(), 0).size() == 2, "two-byte PSDU is the FCS");
}

void test_scrambler_period() {
  std::printf("scrambler\n");
  // The PHR of the 124.8 MHz mode at L_PHR 128 draws 32 outputs per symbol, read back from polarity
  al::Desc d = frame_desc(0, 2, 1, 16, false);
  d.scr_seed = 1;
  std::vector<int8_t> chips = al::frame_chips(d, nullptr, 0);
  auto coded = al::conv_encode(al::phr_symbols(d));
  std::vector<int> s;
  size_t pos = al::rmarker_chip_index(d);
  for (const auto& pair : coded) {
    size_t start = pos + (pair[0] ? 64 : 0);
    for (size_t c = 0; c < 32; c++) s.push_back((chips[start + c] < 0) ^ pair[1]);
    pos += 128;
  }

  // The outputs must obey s[n] = s[n-14] XOR s[n-15], seeded by state 1
  bool ok = s.size() == 78 * 32;
  for (size_t n = 15; n < s.size() && ok; n++) ok = s[n] == (s[n - 14] ^ s[n - 15]);
  int first_ok = s.size() > 14 && s[0] == 0 && s[13] == 1;
  check(ok, "scrambler outputs follow 1+x^14+x^15");
  check(first_ok, "scrambler outputs start from the seed");
}

void test_validity() {
  std::printf("descriptor push check\n");
  al::Desc good = frame_desc(20, 1, 0, 64, true);
  check(al::desc_valid(good), "typical descriptor accepted");

  struct Case {
    const char* name;
    void (*edit)(al::Desc&);
    bool valid;
  };
  const Case cases[] = {
      {"immediate", [](al::Desc& d) { d.timing = 0; }, true},
      {"slot mode", [](al::Desc& d) { d.timing = 2; }, false},
      {"response mode", [](al::Desc& d) { d.timing = 3; }, true},
      {"response block at time", [](al::Desc& d) { d.resp_enable = true; d.resp_offset = 3; }, false},
      {"PSDU 0", [](al::Desc& d) { d.psdu_len = 0; }, true},
      {"PSDU 1", [](al::Desc& d) { d.psdu_len = 1; d.auto_hdr = false; }, false},
      {"PSDU 2", [](al::Desc& d) { d.psdu_len = 2; d.auto_hdr = false; }, true},
      {"PSDU 4 with header", [](al::Desc& d) { d.psdu_len = 4; }, false},
      {"PSDU 5 with header", [](al::Desc& d) { d.psdu_len = 5; }, true},
      {"PSDU 0 with header", [](al::Desc& d) { d.psdu_len = 0; }, true},
      {"PSDU 1023", [](al::Desc& d) { d.psdu_len = 1023; }, true},
      {"SYMLEN 3", [](al::Desc& d) { d.sym_len = 3; }, false},
      {"CODE 17", [](al::Desc& d) { d.code_index = 17; }, true},
      {"CODE 18", [](al::Desc& d) { d.code_index = 18; }, false},
      {"SFD 0", [](al::Desc& d) { d.sfd = 0; }, false},
      {"R 15", [](al::Desc& d) { d.preamble_len = 15; }, false},
      {"R 16", [](al::Desc& d) { d.preamble_len = 16; }, true},
      {"R 1024", [](al::Desc& d) { d.preamble_len = 1024; }, true},
      {"R 1025", [](al::Desc& d) { d.preamble_len = 1025; }, false},
      {"STS before PHR", [](al::Desc& d) { d.sts_mode = 1; }, true},
      {"STS after payload", [](al::Desc& d) { d.sts_mode = 2; d.sts_segments = 2; }, true},
      {"STS mode 3", [](al::Desc& d) { d.sts_mode = 3; }, false},
      {"STS segments 3", [](al::Desc& d) { d.sts_mode = 1; d.sts_segments = 3; }, false},
      {"STS segments 3 with the STS off", [](al::Desc& d) { d.sts_segments = 3; }, false},
      {"STS segments only", [](al::Desc& d) { d.sts_segments = 2; }, true},
      {"scrambler 0", [](al::Desc& d) { d.scr_seed = 0; }, false},
      {"scrambler 0x7FFF", [](al::Desc& d) { d.scr_seed = 0x7FFF; }, true},
  };
  for (const Case& c : cases) {
    al::Desc d = good;
    c.edit(d);
    check(al::desc_valid(d) == c.valid, std::string("push check: ") + c.name);
  }
  check(al::frame_chips(frame_desc(1, 1, 0, 16, false), nullptr, 0).empty(), "refused descriptor has no chips");

  // Slot mode depends on the timer, response mode on the test mode
  al::Desc slot = good;
  slot.timing = al::kAtSlot;
  check(!al::desc_valid(slot, false), "push check: slot mode with the timer off");
  check(al::desc_valid(slot, true), "push check: slot mode with the timer on");
  slot.timing = 3;
  check(al::desc_valid(slot, true), "push check: response mode with the timer on");
  check(!al::desc_valid(slot, false, true), "push check: response mode in repeated-frame mode");
  check(al::desc_valid(good, false, true), "push check: at-time frame in repeated-frame mode");
  slot = good;
  slot.sts_mode = 3;
  check(!al::desc_valid(slot, true), "push check: STS mode 3 with the timer on");
}

void test_timing() {
  std::printf("timing and late rule\n");
  const uint64_t half = uint64_t{1} << 39;
  std::mt19937_64 rng(23);
  bool boundary_ok = true, past_ok = true, need_ok = true;
  for (int trial = 0; trial < 500; trial++) {
    al::Desc d = frame_desc(0, 1, 0, 16 + static_cast<int>(rng() % 1009), false);
    for (int e = 0; e < 3; e++) {
      d.lead[e] = static_cast<uint16_t>(rng() % 4096);
      d.lag[e] = static_cast<uint16_t>(rng() % 4096);
    }
    d.antd = static_cast<uint16_t>(rng());
    al::AfeState s;
    int expected_need = 0;
    for (int e = 0; e < 3; e++) {
      s.high[e] = rng() & 1;
      s.high_cycles[e] = s.high[e] ? static_cast<int>(rng() % 4096) : 0;
      int own = s.high[e] ? std::max(0, d.lead[e] - s.high_cycles[e]) : d.lead[e];
      expected_need = std::max(expected_need, own);
    }
    need_ok = need_ok && al::lead_need(d, s) == expected_need;

    // Place T_first exactly dist after T_dec, wrapping anywhere
    uint64_t t_dec = (rng() & al::kTimeMask) & ~uint64_t{15};
    auto late_at = [&](uint64_t dist) {
      uint64_t t_first = (t_dec + dist) & al::kTimeMask;
      d.sched_time = (t_first + al::frame_span_units(d) - d.antd) & al::kTimeMask;
      return al::is_late(d, t_dec, s);
    };
    uint64_t edge = static_cast<uint64_t>(al::kLeadFixed + expected_need) * 80;
    boundary_ok = boundary_ok && !late_at(edge) && late_at(edge - 1) && late_at(0);
    past_ok = past_ok && !late_at(half - 1) && late_at(half) && late_at(al::kTimeMask);
  }
  check(need_ok, "lead need per enable state");
  check(boundary_ok, "late exactly below (LEAD_FIXED + N) * 80");
  check(past_ok, "late from 2^39 on");

  // Timestamps
  al::Desc d = frame_desc(0, 1, 0, 16, false);
  d.sched_time = 100;
  d.antd = 0xFFFF;
  check(al::frame_span_units(d) == 24 * 32512, "frame span of R = 16");
  check(al::t_r_at_time(d) == 100 + 0xFFFF, "T_r adds the antenna delay");
  check(al::t_first_from_t_r(d, al::t_r_at_time(d)) == ((100 + 0xFFFF - 24 * 32512) & al::kTimeMask),
        "T_first wraps below zero");
  d.sched_time = al::kTimeMask;
  d.antd = 2;
  check(al::t_r_at_time(d) == 1, "T_r wraps at 2^40");

  // Immediate frames
  d.timing = al::kImmediate;
  d.lead = {10, 300, 20};
  al::AfeState s;
  s.high[1] = true;
  s.high_cycles[1] = 250;
  check(al::lead_need(d, s) == 50, "high enable waives its covered lead");
  check(!al::is_late(d, 0, s), "immediate frame never late");
  check(al::t_first_immediate(d, al::kTimeMask - 79, s) == ((al::kTimeMask - 79 + 178 * 80) & al::kTimeMask),
        "immediate T_first");
  check(al::t_r_immediate(d, 160, s) == 160 + 178 * 80 + 24 * 32512, "immediate T_r has no antenna delay");
}

// Write a table of known coefficients in the loader's format
bool write_small_table(const std::string& path) {
  std::ofstream out(path);
  if (!out) return false;
  out << "# test table\n";
  for (int shape = 0; shape < 2; shape++) {
    for (int phase = 0; phase < 16; phase++) {
      for (int tap = 0; tap < 32; tap++) {
        int value = ((shape * 16 + phase) * 32 + tap) % 1024 - 512;
        out << shape << ' ' << phase << ' ' << tap << ' ' << value << '\n';
      }
    }
  }
  return static_cast<bool>(out);
}

void test_shaper(const std::string& build_dir, const std::string& rom_path) {
  std::printf("coefficient table and shaper\n");
  std::string small = build_dir + "/coef_small.txt";
  check(write_small_table(small), "write small table");
  check(al::load_coef_table(small.c_str()), "load small table");
  bool values_ok = true;
  for (int shape = 0; shape < 2; shape++) {
    for (int phase = 0; phase < 16; phase++) {
      for (int tap = 0; tap < 32; tap++) {
        values_ok = values_ok && al::coef(shape, phase, tap) == ((shape * 16 + phase) * 32 + tap) % 1024 - 512;
      }
    }
  }
  check(values_ok, "small table values");

  // Direct sum against the shaper, with gains that round and saturate
  std::mt19937 rng(29);
  bool shape_ok = true;
  int saturated = 0;
  for (int trial = 0; trial < 40; trial++) {
    std::vector<int8_t> chips(rng() % 60 + 1);
    for (auto& c : chips) c = static_cast<int8_t>(static_cast<int>(rng() % 3) - 1);
    int phase = static_cast<int>(rng() % 16), shape = static_cast<int>(rng() % 2), gain = static_cast<int>(rng() % 64);
    std::vector<int8_t> samples = al::shape_frame(chips, phase, shape, gain);
    shape_ok = shape_ok && samples.size() == 4 * (chips.size() - 1) + 32;
    for (size_t x = 0; x < samples.size() && shape_ok; x++) {
      long acc = 0;
      for (int j = 0; j < 32; j++) {
        long at = static_cast<long>(x) - j;
        if (at >= 0 && at % 4 == 0 && static_cast<size_t>(at / 4) < chips.size()) {
          acc += chips[static_cast<size_t>(at / 4)] * al::coef(shape, phase, j);
        }
      }
      double y = std::floor((static_cast<double>(acc) * gain + 128.0) / 256.0);
      y = std::min(127.0, std::max(-128.0, y));
      if (y == 127.0 || y == -128.0) saturated++;
      shape_ok = shape_ok && samples[x] == static_cast<int8_t>(y);
    }
  }
  check(shape_ok, "shaped samples equal the direct sum");
  check(saturated > 0, "saturation exercised");

  // Rounding half up on negative sums
  check(!al::load_coef_table((build_dir + "/no_such_table.txt").c_str()), "missing table refused");
  std::string rounding = build_dir + "/coef_round.txt";
  {
    std::ofstream out(rounding);
    for (int shape = 0; shape < 2; shape++)
      for (int phase = 0; phase < 16; phase++)
        for (int tap = 0; tap < 32; tap++) out << shape << ' ' << phase << ' ' << tap << ' ' << (tap == 0 ? -129 : tap == 1 ? -128 : tap == 2 ? 127 : 0) << '\n';
  }
  check(al::load_coef_table(rounding.c_str()), "load rounding table");
  std::vector<int8_t> y = al::shape_frame({1}, 0, 0, 1);
  check(y.size() == 32 && y[0] == -1 && y[1] == 0 && y[2] == 0, "(A*g + 128) >>> 8 rounds half up");
  y = al::shape_frame({-1}, 0, 0, 1);
  check(y.size() == 32 && y[0] == 1 && y[1] == 1 && y[2] == 0, "negated chip rounds half up");

  // Generated ROM table
  check(al::load_coef_table(rom_path.c_str()), "load " + rom_path);
}


// Hex string to bytes
std::vector<uint8_t> from_hex(const char* text) {
  std::vector<uint8_t> bytes;
  for (size_t i = 0; text[i] && text[i + 1]; i += 2) {
    bytes.push_back(static_cast<uint8_t>(std::stoi(std::string(text + i, 2), nullptr, 16)));
  }
  return bytes;
}

std::array<uint8_t, 16> block_of(const char* text) {
  std::vector<uint8_t> bytes = from_hex(text);
  std::array<uint8_t, 16> block{};
  std::copy(bytes.begin(), bytes.end(), block.begin());
  return block;
}

void test_aes() {
  std::printf("AES-128 and STS keystream\n");
  check(al::aes128_encrypt(block_of("000102030405060708090a0b0c0d0e0f"), block_of("00112233445566778899aabbccddeeff")) ==
            block_of("69c4e0d86a7b0430d8cdb78070b4c55a"),
        "FIPS-197 C.1 vector");
  check(al::aes128_encrypt(block_of("2b7e151628aed2a6abf7158809cf4f3c"), block_of("3243f6a8885a308d313198a2e0370734")) ==
            block_of("3925841d02dc09fbdc118597196a0b32"),
        "FIPS-197 appendix B vector");

  // Register words to AES byte order
  al::Desc d;
  d.sts_mode = al::kStsBeforePhr;
  d.sts_key = {0x0c0d0e0f, 0x08090a0b, 0x04050607, 0x00010203};
  d.sts_iv = {0x8899aabb, 0x44556677, 0x00112233};
  std::array<uint8_t, 16> key = al::sts_key_bytes(d);
  std::array<uint8_t, 12> iv = al::sts_iv_bytes(d);
  bool key_ok = true, iv_ok = true;
  for (int i = 0; i < 16; i++) key_ok = key_ok && key[i] == i;
  for (int i = 0; i < 12; i++) iv_ok = iv_ok && iv[i] == 0x11 * i;
  check(key_ok, "key byte 0 is KEY3 bits 31:24, byte 15 is KEY0 bits 7:0");
  check(iv_ok, "IV byte 0 is IV2 bits 31:24, byte 11 is IV0 bits 7:0");

  // Block j of the stream is AES of IV || j, j big-endian
  std::vector<uint8_t> stream = al::sts_keystream(d, 2048);
  bool blocks_ok = stream.size() == 2048;
  for (uint32_t j : {0u, 1u, 2u, 31u, 32u, 127u}) {
    std::array<uint8_t, 16> counter{};
    for (int i = 0; i < 12; i++) counter[i] = iv[i];
    counter[15] = static_cast<uint8_t>(j);
    std::array<uint8_t, 16> expected = al::aes128_encrypt(key, counter);
    for (int i = 0; i < 16 && blocks_ok; i++) blocks_ok = stream[16 * j + i] == expected[i];
  }
  check(blocks_ok, "keystream blocks are AES of IV || j");
  std::vector<uint8_t> partial = al::sts_keystream(d, 21);
  check(partial.size() == 21 && std::equal(partial.begin(), partial.end(), stream.begin()), "keystream cut mid-block");

  // The key changes the stream
  al::Desc other = d;
  other.sts_key[0] ^= 1;
  check(al::sts_keystream(other, 16) != al::sts_keystream(d, 16), "key bit 0 changes the stream");
}

// Frame with an STS, fields drawn from the seed
al::Desc sts_desc(int mode, int segments, int p, int sym_len, int burst, int preamble) {
  al::Desc d = frame_desc(p, sym_len, burst, preamble, p >= 5);
  d.sts_mode = mode;
  d.sts_segments = segments;
  d.sts_key = {0x01234567u + static_cast<uint32_t>(p), 0x89abcdefu, 0xfedcba98u ^ static_cast<uint32_t>(segments),
               0x76543210u};
  d.sts_iv = {0x00000001u + static_cast<uint32_t>(mode), 0xdeadbeefu, 0x0badf00du};
  return d;
}

void test_sts_frames() {
  std::printf("STS sections\n");
  std::vector<uint8_t> txbuf(1024);
  for (size_t i = 0; i < txbuf.size(); i++) txbuf[i] = static_cast<uint8_t>(i * 13 + 1);

  bool count_ok = true, layout_ok = true, place_ok = true, pulses_ok = true, rmarker_ok = true, payload_ok = true;
  bool phr_ok = true;
  for (int segments = 0; segments < 3; segments++) {
    int n = 1 << segments;
    size_t sts_expected = 32768 * static_cast<size_t>(n) + 512 * static_cast<size_t>(n + 1);
    for (int p : {0, 42}) {
      for (int sym = 0; sym < 3; sym++) {
        int burst = (p + sym) & 1;
        int preamble = 16 + sym;
        al::Desc off = sts_desc(0, segments, p, sym, burst, preamble);
        std::vector<int8_t> base = al::frame_chips(off, txbuf.data(), 3);
        for (int mode = 1; mode <= 2; mode++) {
          al::Desc d = sts_desc(mode, segments, p, sym, burst, preamble);
          d.sts_iv = off.sts_iv;
          std::vector<int8_t> chips = al::frame_chips(d, txbuf.data(), 3);
          std::vector<int8_t> sts = al::sts_chips(d);
          count_ok = count_ok && al::sts_segment_count(d) == n && al::sts_chip_count(d) == sts_expected &&
                     sts.size() == sts_expected && chips.size() == base.size() + sts_expected;
          if (chips.size() != base.size() + sts_expected || sts.size() != sts_expected) continue;

          // Layout order of the frame format
          auto sections = al::section_chips(d);
          size_t head = sections[0] + sections[1];
          size_t sts_first = mode == 1 ? head : base.size();
          std::vector<al::SectionSpan> layout = al::frame_layout(d);
          std::vector<int> order;
          size_t next = 0;
          for (const auto& span : layout) {
            order.push_back(span.section);
            layout_ok = layout_ok && span.first == next;
            if (span.section == al::kSts) layout_ok = layout_ok && span.first == sts_first && span.count == sts_expected;
            next += span.count;
          }
          std::vector<int> expected_order = {al::kPreamble, al::kSfd};
          if (mode == 1) expected_order.push_back(al::kSts);
          expected_order.push_back(al::kPhr);
          if (p) expected_order.push_back(al::kPayload);
          if (mode == 2) expected_order.push_back(al::kSts);
          layout_ok = layout_ok && order == expected_order && next == chips.size();

          // STS placed whole, preamble and SFD untouched
          place_ok = place_ok && std::equal(sts.begin(), sts.end(), chips.begin() + static_cast<long>(sts_first));
          place_ok = place_ok && std::equal(base.begin(), base.begin() + static_cast<long>(head), chips.begin());

          // Payload chips do not depend on the STS
          if (p) {
            size_t pay_first = head + sections[2] + (mode == 1 ? sts_expected : 0);
            payload_ok = payload_ok && std::equal(base.begin() + static_cast<long>(head + sections[2]), base.end(),
                                                  chips.begin() + static_cast<long>(pay_first));
          }

          // PHR carries the STS mode and segment code
          uint32_t bits = al::phr_bits(d);
          phr_ok = phr_ok && ((bits >> 13) & 3) == static_cast<uint32_t>(mode) &&
                   ((bits >> 15) & 3) == static_cast<uint32_t>(segments) && (bits >> 17) == 0;

          // RMARKER on the first STS gap chip when the STS comes first
          size_t rm = al::rmarker_chip_index(d);
          rmarker_ok = rmarker_ok && rm == 508 * static_cast<size_t>(preamble + 8);
          if (mode == 1) {
            for (size_t c = 0; c < 512; c++) rmarker_ok = rmarker_ok && chips[rm + c] == 0;
            rmarker_ok = rmarker_ok && chips[rm + 512] != 0;
          }

          // Pulses on chip 0 of each position, polarity from the keystream MSB first
          std::vector<uint8_t> stream = al::sts_keystream(d, 512 * static_cast<size_t>(n));
          size_t pulses = 0;
          for (size_t c = 0; c < sts.size(); c++) {
            size_t seg = c / (32768 + 512);
            size_t within = c % (32768 + 512);
            bool gap = seg >= static_cast<size_t>(n) || within < 512;
            size_t pos = within - 512;
            if (gap || pos % 8 != 0) {
              pulses_ok = pulses_ok && sts[c] == 0;
              continue;
            }
            size_t m = seg * 4096 + pos / 8;
            int bit = (stream[m / 8] >> (7 - m % 8)) & 1;
            pulses_ok = pulses_ok && sts[c] == (bit ? 1 : -1);
            pulses++;
          }
          pulses_ok = pulses_ok && pulses == 4096 * static_cast<size_t>(n);
        }
      }
    }
  }
  check(count_ok, "STS chip count 32768 n + 512 (n + 1) for n = 1, 2, 4");
  check(layout_ok, "section order and spans follow D_STS.MODE");
  check(place_ok, "STS placed whole, preamble and SFD unchanged");
  check(payload_ok, "payload chips unchanged by the STS");
  check(phr_ok, "PHR bits 14:13 and 16:15 carry the STS fields");
  check(rmarker_ok, "RMARKER is the first chip after the SFD, the first gap chip of an STS before the PHR");
  check(pulses_ok, "one pulse per 8 chips after each 512-chip gap, polarity from the keystream");

  // Modes without an STS
  al::Desc d = sts_desc(0, 2, 0, 1, 0, 16);
  check(al::sts_chips(d).empty() && al::sts_chip_count(d) == 0 && al::sts_segment_count(d) == 0, "STS off has no chips");
  d.sts_mode = 3;
  check(al::sts_segment_count(d) == 0 && al::frame_chips(d, txbuf.data(), 0).empty(), "STS mode 3 gives no frame");
}

void test_airtime() {
  std::printf("airtime formula\n");
  std::mt19937 rng(31);
  std::vector<uint8_t> txbuf(1024);
  for (auto& b : txbuf) b = static_cast<uint8_t>(rng());

  // Every PSDU length, other fields drawn at random
  int compared = 0, mismatched = 0;
  for (int p = 0; p <= 1023; p++) {
    al::Desc d;
    d.psdu_len = p;
    d.auto_hdr = p >= 5 && (rng() & 1);
    d.sym_len = static_cast<int>(rng() % 3);
    d.burst_mode = static_cast<int>(rng() % 2);
    d.preamble_len = 16 + static_cast<int>(rng() % (p % 64 == 0 ? 1009 : 48));
    d.code_index = static_cast<int>(rng() % 18);
    d.sfd = static_cast<uint8_t>(rng() % 255 + 1);
    d.scr_seed = static_cast<uint16_t>(rng() % 0x7FFF + 1);
    d.sts_mode = static_cast<int>(rng() % 3);
    d.sts_segments = static_cast<int>(rng() % 3);
    d.sts_key = {static_cast<uint32_t>(rng()), static_cast<uint32_t>(rng()), static_cast<uint32_t>(rng()),
                 static_cast<uint32_t>(rng())};
    if (p == 1) {
      check(al::frame_chips(d, txbuf.data(), 0).empty(), "PSDU length 1 is refused and has no chips");
      continue;
    }
    std::vector<int8_t> chips = al::frame_chips(d, txbuf.data(), static_cast<uint8_t>(p));
    compared++;
    if (chips.empty() || al::airtime_units(d) != 64 * chips.size()) {
      if (mismatched < 4) std::printf("  PSDU %d: airtime %llu, 64 x %zu chips\n", p,
                                      static_cast<unsigned long long>(al::airtime_units(d)), chips.size());
      mismatched++;
    }
  }
  check(mismatched == 0, "airtime equals 64 x frame chips for " + std::to_string(compared) + " PSDU lengths");

  // Longest frame
  al::Desc d;
  d.psdu_len = 1023;
  d.sym_len = al::kSym512;
  d.preamble_len = 1024;
  d.sts_mode = al::kStsAfterPayload;
  d.sts_segments = 2;
  std::vector<int8_t> chips = al::frame_chips(d, txbuf.data(), 0);
  check(!chips.empty() && al::airtime_units(d) == 64 * chips.size(), "airtime of the longest frame");
}

// Next slot start by a 32-bit fraction accumulator, as a register-level sequence would step it
struct SlotStepper {
  uint64_t start;
  uint64_t frac = 0;
  int64_t whole;
  uint64_t frac_step;
  uint32_t period;

  explicit SlotStepper(const al::SlotConfig& c) : start(c.start), period(c.period) {
    const __int128 two32 = __int128{1} << 32;
    __int128 delta = static_cast<__int128>(c.period) * c.corr;
    __int128 floor = delta >= 0 ? delta / two32 : -((-delta + two32 - 1) / two32);
    whole = static_cast<int64_t>(floor);
    frac_step = static_cast<uint64_t>(delta - floor * two32);
  }

  void step() {
    frac += frac_step;
    uint64_t carry = frac >> 32;
    frac &= 0xFFFFFFFFu;
    start = (start + period + static_cast<uint64_t>(whole) + carry) & al::kTimeMask;
  }
};

uint16_t jitter_step_ref(uint16_t x) {
  int feedback = ((x >> 15) ^ (x >> 13) ^ (x >> 12) ^ (x >> 10)) & 1;
  return static_cast<uint16_t>((x << 1) | feedback);
}

void test_slot() {
  std::printf("slot timer\n");
  const uint32_t period_100us = 3194880;
  const int32_t ppm200 = 858993;

  // A million slots at +/-200 ppm, starting just before the time wraps
  for (int32_t corr : {ppm200, -ppm200}) {
    al::SlotConfig c;
    c.start = al::kTimeMask - 12345 * 16;
    c.period = period_100us;
    c.corr = corr;
    SlotStepper stepper(c);
    int bad = 0;
    for (uint64_t k = 0; k < 1000000; k++) {
      if (al::slot_start(c, k) != stepper.start && bad++ < 4)
        std::printf("  corr %d slot %llu: %llu, accumulator %llu\n", corr, static_cast<unsigned long long>(k),
                    static_cast<unsigned long long>(al::slot_start(c, k)),
                    static_cast<unsigned long long>(stepper.start));
      stepper.step();
    }
    check(bad == 0, "10^6 slots at corr " + std::to_string(corr) + " equal the fraction accumulator");
  }

  // Random and extreme settings over shorter runs
  std::mt19937_64 rng(37);
  bool random_ok = true;
  std::vector<int32_t> corrs = {0, 1, -1, INT32_MIN, 858993, -858993, INT32_MAX};
  for (int trial = 0; trial < 60; trial++) {
    al::SlotConfig c;
    c.start = rng() & al::kTimeMask;
    c.period = trial % 3 == 0 ? 0xFFFFFFFFu : static_cast<uint32_t>(65536 + rng() % 0xFFFF0000u);
    c.corr = trial < static_cast<int>(corrs.size()) ? corrs[static_cast<size_t>(trial)] : static_cast<int32_t>(rng());
    SlotStepper stepper(c);
    for (uint64_t k = 0; k < 20000 && random_ok; k++) {
      random_ok = al::slot_start(c, k) == stepper.start;
      stepper.step();
    }
  }
  check(random_ok, "60 random and extreme settings equal the accumulator over 20,000 slots");

  // Exact values by hand
  al::SlotConfig c;
  c.start = 1000;
  c.period = 65536;
  c.corr = -1;
  check(al::slot_start(c, 1) == 1000 + 65536 - 1, "floor of a small negative fraction");
  c.corr = 65536;
  check(al::slot_start(c, 1) == 1000 + 65536 + 1 && al::slot_start(c, 2) == 1000 + 2 * 65536 + 2,
        "correction of exactly one unit per slot");
  c.corr = INT32_MIN;
  check(al::slot_start(c, 3) == 1000 + 3 * 65536 - 3 * 32768, "correction of -1/2");

  // Jitter LFSR period
  uint16_t x = 1;
  std::vector<bool> seen(65536, false);
  size_t period = 0;
  do {
    seen[x] = true;
    x = jitter_step_ref(x);
    period++;
  } while (x != 1 && period < 70000);
  check(period == 65535 && !seen[0], "jitter LFSR period 65535 over every nonzero state");

  // J_k against own stepping, masked, and periodic
  bool jitter_ok = true;
  for (uint16_t seed : {uint16_t{1}, uint16_t{0xACE1}, uint16_t{0xFFFF}}) {
    for (int width : {0, 1, 5, 16}) {
      al::SlotConfig j;
      j.jitter = true;
      j.jitter_seed = seed;
      j.jitter_width = width;
      uint16_t state = seed;
      uint32_t mask = (uint32_t{1} << width) - 1;
      for (uint64_t k = 0; k < 70000 && jitter_ok; k++) {
        jitter_ok = al::slot_jitter(j, k) == (state & mask);
        state = jitter_step_ref(state);
      }
      uint64_t far = 1000000000000ull;
      uint16_t at_far = seed;
      for (uint64_t k = 0; k < far % 65535; k++) at_far = jitter_step_ref(at_far);
      jitter_ok = jitter_ok && al::slot_jitter(j, far) == (at_far & mask) &&
                  al::slot_jitter(j, far + 65535) == al::slot_jitter(j, far);
      j.jitter = false;
      jitter_ok = jitter_ok && al::slot_jitter(j, 5) == 0;
    }
  }
  check(jitter_ok, "J_k follows the LFSR, masked to JITTER_WIDTH, 0 without jitter");

  // Enable checks
  const uint64_t half = uint64_t{1} << 39;
  al::SlotConfig e;
  e.period = 65536;
  uint64_t t = al::kTimeMask - 1000 * 80 + 16;
  e.start = (t + 64 * 80) & al::kTimeMask;
  check(al::slot_enable_valid(e, t), "enable: start exactly 64 cycles ahead across the wrap");
  e.start = (t + 64 * 80 - 1) & al::kTimeMask;
  check(!al::slot_enable_valid(e, t), "enable: start one unit short of 64 cycles");
  e.start = (t + half - 1) & al::kTimeMask;
  check(al::slot_enable_valid(e, t), "enable: start 2^39 - 1 ahead");
  e.start = (t + half) & al::kTimeMask;
  check(!al::slot_enable_valid(e, t), "enable: start 2^39 ahead is in the past");
  e.start = (t + 10000) & al::kTimeMask;
  e.period = 65535;
  check(!al::slot_enable_valid(e, t), "enable: period 65535 refused");
  e.period = 65536;
  e.jitter = true;
  e.jitter_seed = 0;
  e.jitter_width = 4;
  check(!al::slot_enable_valid(e, t), "enable: jitter with seed 0 refused");
  e.jitter_seed = 7;
  e.jitter_width = 16;
  check(al::slot_enable_valid(e, t), "enable: jitter width 16 accepted");
  e.jitter_width = 17;
  check(!al::slot_enable_valid(e, t), "enable: jitter width 17 refused");
  e.jitter = false;
  e.jitter_seed = 0;
  check(al::slot_enable_valid(e, t), "enable: seed 0 and width 17 ignored without jitter");

  // Frame time from a slot start
  al::Desc d;
  d.slot_offset = 0xFFFFFFFFu;
  d.antd = 0xFFFF;
  check(al::t_r_slot(d, al::kTimeMask - 5, 0xFFFF) ==
            ((al::kTimeMask - 5 + 0xFFFFFFFFull + 0xFFFF + 0xFFFF) & al::kTimeMask),
        "slot T_r adds offset, jitter and antenna delay modulo 2^40");

  // First candidate that is not late, else LATE with the second T_r
  al::Desc slot_frame;
  slot_frame.timing = al::kAtSlot;
  slot_frame.preamble_len = 16;
  slot_frame.slot_offset = 1000;
  slot_frame.antd = 16;
  slot_frame.lead = {0, 0, 50};
  al::AfeState afe;
  uint64_t t_dec = al::kTimeMask - 40 * 80 + 16;
  uint64_t span = al::frame_span_units(slot_frame);
  uint64_t edge = (t_dec + (al::kLeadFixed + 50) * 80 + span - 1000 - 16) & al::kTimeMask;
  uint64_t t_r_edge = (edge + 1000 + 16) & al::kTimeMask;
  al::SlotChoice choice = al::choose_slot(slot_frame, edge, 0, edge + 500000, 3, t_dec, afe);
  check(!choice.late && choice.t_r == t_r_edge, "slot: first candidate exactly at the lead limit is taken");
  choice = al::choose_slot(slot_frame, edge - 1, 0, edge + 500000, 3, t_dec, afe);
  check(!choice.late && choice.t_r == ((edge + 500000 + 3 + 1016) & al::kTimeMask), "slot: second candidate taken");
  choice = al::choose_slot(slot_frame, edge - 1, 0, edge - 80, 0, t_dec, afe);
  check(choice.late && choice.t_r == ((edge - 80 + 1016) & al::kTimeMask), "slot: both late, second T_r reported");
  check(!al::choose_slot(slot_frame, edge - 1, 1, edge - 80, 0, t_dec, afe).late, "slot: jitter moves a candidate");
}

void test_test_modes() {
  std::printf("test modes\n");
  // Seed 1 by hand: 13 outputs 0, two 1s from bit 0 reaching bits 13 and 14, then the pair 11 reaching them
  std::vector<int8_t> chips = al::pn_chips(1, 30);
  std::string text;
  for (int8_t c : chips) text.push_back(c > 0 ? '+' : '-');
  check(text == "+++++++++++++--++++++++++++-+-", "PN chips of seed 1: " + text);

  // Outputs obey s[n] = s[n-14] XOR s[n-15]
  chips = al::pn_chips(0x5A5A, 100000);
  bool recurrence_ok = chips.size() == 100000;
  for (size_t n = 15; n < chips.size() && recurrence_ok; n++) {
    recurrence_ok = (chips[n] < 0) == ((chips[n - 14] < 0) != (chips[n - 15] < 0));
  }
  check(recurrence_ok, "PN chips follow 1+x^14+x^15");
  check(al::pn_chips(0x5A5A, 7) == std::vector<int8_t>(chips.begin(), chips.begin() + 7), "PN prefix is stable");

  // Repetition times
  check(al::t_r_repetition(al::kTimeMask - 10, 100, 1) == 89, "repetition time wraps");
  check(al::t_r_repetition(12345, 0xFFFFFFFFu, uint64_t{1} << 40) == 12345, "2^40 repetitions return to T_r(0)");
  check(al::t_r_repetition(7, 1000, 3) == 3007, "repetition 3");
}

}  // namespace

// Response block of the interface specification, built byte by byte
std::array<uint8_t, 12> spec_block(uint64_t t_p, uint64_t delay, int cfo12) {
  std::array<uint8_t, 12> block{};
  uint64_t t_r = (t_p + delay) % (uint64_t{1} << 40);
  int value = cfo12 >= 2048 ? cfo12 - 4096 : cfo12;
  unsigned wide = static_cast<unsigned>(value < 0 ? value + 65536 : value);
  for (int k = 0; k < 5; k++) {
    block[static_cast<size_t>(k)] = static_cast<uint8_t>((t_p / (uint64_t{1} << (8 * k))) % 256);
    block[static_cast<size_t>(5 + k)] = static_cast<uint8_t>((t_r / (uint64_t{1} << (8 * k))) % 256);
  }
  block[10] = static_cast<uint8_t>(wide % 256);
  block[11] = static_cast<uint8_t>(wide / 256);
  return block;
}

al::Desc response_desc(int p, bool hdr, int offset, uint64_t delay, uint16_t antd) {
  al::Desc d = frame_desc(p, 1, 0, 32, hdr);
  d.timing = al::kResponse;
  d.sched_time = delay;
  d.antd = antd;
  d.resp_enable = true;
  d.resp_offset = offset;
  return d;
}

void test_response() {
  std::printf("poll response\n");
  const uint64_t wrap = uint64_t{1} << 40;

  // Push checks of the block
  struct Case {
    const char* name;
    int p;
    bool hdr;
    int offset;
    bool enable;
    int timing;
    bool valid;
  };
  const Case cases[] = {
      {"block at offset 0 without header", 14, false, 0, true, 3, true},
      {"block ending at the FCS", 14, false, 0, true, 3, true},
      {"block one byte into the FCS", 14, false, 1, true, 3, false},
      {"PSDU 13 too short for the block", 13, false, 0, true, 3, false},
      {"last legal offset of a 1023-byte PSDU", 1023, false, 1009, true, 3, true},
      {"one past the last legal offset", 1023, false, 1010, true, 3, false},
      {"block over the header", 20, true, 2, true, 3, false},
      {"block right after the header", 20, true, 3, true, 3, true},
      {"header, last legal offset", 20, true, 6, true, 3, true},
      {"header, one past the last legal offset", 20, true, 7, true, 3, false},
      {"response without block in a blink", 0, false, 0, false, 3, true},
      {"block in a blink", 0, false, 0, true, 3, false},
      {"block in an immediate frame", 20, false, 0, true, 0, false},
      {"block in an at-time frame", 20, false, 0, true, 1, false},
      {"block in a slot frame", 20, false, 0, true, 2, false},
      {"offset without ENABLE in an at-time frame", 20, false, 700, false, 1, true},
  };
  for (const Case& c : cases) {
    al::Desc d = response_desc(c.p, c.hdr, c.offset, 1000000, 0);
    d.resp_enable = c.enable;
    d.timing = c.timing;
    check(al::desc_valid(d, true) == c.valid, std::string("response push check: ") + c.name);
  }

  // Block bytes against the byte layout, estimate sign-extended
  std::mt19937_64 rng(41);
  bool block_ok = true;
  for (int trial = 0; trial < 2000; trial++) {
    uint64_t t_p = rng() % wrap;
    uint64_t delay = trial < 1000 ? rng() % wrap : wrap - 1 - rng() % 100000;
    int cfo = static_cast<int>(rng() % 4096);
    if (trial % 7 == 0) cfo = trial % 2 ? 2048 : 2047;
    al::Desc d = response_desc(40, true, 5, delay, 0);
    al::Poll poll{t_p, cfo >= 2048 ? cfo - 4096 : cfo};
    block_ok = block_ok && al::response_block(d, poll) == spec_block(t_p, delay, cfo);
  }
  check(block_ok, "response block holds T_p, T_p + D and the estimate, LSB first");
  al::Desc known = response_desc(40, false, 0, 0x0000000100, 0);
  std::array<uint8_t, 12> fixed = {0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0x00, 0x00, 0x00, 0x00, 0x00, 0xF8};
  check(al::response_block(known, al::Poll{0xFFFFFFFFFF, -2048}) == fixed,
        "response block of T_p = 2^40 - 1, D = 256, estimate -2048");

  // PSDU: the block replaces the buffer's bytes at the offset, the FCS covers it, the buffer keeps its bytes
  std::vector<uint8_t> txbuf(1024);
  for (size_t i = 0; i < txbuf.size(); i++) txbuf[i] = static_cast<uint8_t>(i * 13 + 5);
  std::vector<uint8_t> kept = txbuf;
  bool psdu_ok = true, chips_ok = true, fcs_ok = true;
  for (int trial = 0; trial < 60; trial++) {
    bool hdr = trial % 2;
    int p = 14 + 3 * hdr + static_cast<int>(rng() % 200);
    int first = hdr ? 3 : 0;
    int offset = first + static_cast<int>(rng() % static_cast<uint64_t>(p - 2 - 12 - first + 1));
    if (trial == 2) offset = p - 14;
    al::Desc d = response_desc(p, hdr, offset, rng() % wrap, static_cast<uint16_t>(rng()));
    al::Poll poll{rng() % wrap, static_cast<int>(rng() % 4096) - 2048};
    uint8_t seq = static_cast<uint8_t>(rng());
    std::vector<uint8_t> got = al::psdu_bytes(d, txbuf.data(), seq, &poll);
    std::array<uint8_t, 12> block = spec_block(poll.time, d.sched_time, poll.cfo & 0xFFF);

    // Expected PSDU from the frame format, built here
    std::vector<uint8_t> want;
    if (hdr) want = {0xEF, 0xBE, seq};
    for (int k = 0; k < p - 2 - first; k++) want.push_back(txbuf[static_cast<size_t>(k)]);
    for (int k = 0; k < 12; k++) want[static_cast<size_t>(offset + k)] = block[static_cast<size_t>(k)];
    uint16_t crc = 0;
    for (uint8_t byte : want) {
      crc ^= byte;
      for (int b = 0; b < 8; b++) crc = (crc & 1) ? static_cast<uint16_t>((crc >> 1) ^ 0x8408) : static_cast<uint16_t>(crc >> 1);
    }
    want.push_back(static_cast<uint8_t>(crc));
    want.push_back(static_cast<uint8_t>(crc >> 8));
    psdu_ok = psdu_ok && got == want;
    fcs_ok = fcs_ok && al::crc16(got.data(), got.size()) == 0;

    // Chips equal those of an at-time frame whose buffer holds the block
    std::vector<uint8_t> patched = txbuf;
    for (int k = 0; k < 12; k++) patched[static_cast<size_t>(offset - first + k)] = block[static_cast<size_t>(k)];
    al::Desc plain = d;
    plain.timing = al::kAtTime;
    plain.resp_enable = false;
    chips_ok = chips_ok && al::frame_chips(d, txbuf.data(), seq, &poll) == al::frame_chips(plain, patched.data(), seq);
  }
  check(psdu_ok, "response PSDU carries the block at its offset");
  check(fcs_ok, "response FCS covers the block");
  check(chips_ok, "response chips equal an at-time frame's over the patched buffer");
  check(txbuf == kept, "response leaves the buffer unchanged");
  al::Desc bare = response_desc(20, false, 0, 100000, 0);
  check(al::frame_chips(bare, txbuf.data(), 0).empty(), "response with a block needs its trigger");
  bare.resp_enable = false;
  al::Desc bare_plain = bare;
  bare_plain.timing = al::kAtTime;
  check(!al::frame_chips(bare, txbuf.data(), 0).empty() &&
            al::frame_chips(bare, txbuf.data(), 0) == al::frame_chips(bare_plain, txbuf.data(), 0),
        "response without a block sends the buffer as it is");

  // Timing: RMARKER at T_p + D - T_antd, T_r = T_p + D, T_first (R + 8) * 32512 earlier, all mod 2^40
  bool time_ok = true;
  for (int trial = 0; trial < 2000; trial++) {
    uint64_t t_p = trial < 500 ? wrap - 1 - rng() % 5000000 : rng() % wrap;
    uint64_t delay = rng() % (uint64_t{1} << (trial % 40 + 1));
    uint16_t antd = static_cast<uint16_t>(rng());
    al::Desc d = response_desc(30, false, 0, delay, antd);
    d.preamble_len = 16 + static_cast<int>(rng() % 1009);
    int64_t marker = static_cast<int64_t>(t_p) + static_cast<int64_t>(delay) - antd;
    int64_t first = marker - static_cast<int64_t>(d.preamble_len + 8) * 32512;
    auto mod = [&](int64_t x) { return static_cast<uint64_t>(((x % static_cast<int64_t>(wrap)) + static_cast<int64_t>(wrap)) % static_cast<int64_t>(wrap)); };
    time_ok = time_ok && al::response_rmarker_time(d, t_p) == mod(marker) &&
              al::response_t_r(d, t_p) == mod(static_cast<int64_t>(t_p) + static_cast<int64_t>(delay)) &&
              al::response_t_first(d, t_p) == mod(first);
    al::Desc view = al::placement_view(d, t_p);
    time_ok = time_ok && al::t_first_from_t_r(view, al::t_r_at_time(view)) == mod(first);
  }
  check(time_ok, "response RMARKER, T_r and T_first across the wrap");

  // Late rule on T_first: on time with no unit to spare, LATE one unit below and in the past
  bool late_ok = true;
  for (int trial = 0; trial < 500; trial++) {
    al::Desc d = response_desc(30, false, 0, 0, static_cast<uint16_t>(rng()));
    d.preamble_len = 16 + static_cast<int>(rng() % 1009);
    for (int e = 0; e < 3; e++) d.lead[e] = static_cast<uint16_t>(rng() % 4096);
    al::AfeState s;
    int need = std::max({static_cast<int>(d.lead[0]), static_cast<int>(d.lead[1]), static_cast<int>(d.lead[2])});
    uint64_t t_dec = (rng() % wrap) & ~uint64_t{15};
    uint64_t t_p = rng() % wrap;
    uint64_t least = ((t_dec + static_cast<uint64_t>(128 + need) * 80 + static_cast<uint64_t>(d.preamble_len + 8) * 32512 +
                       d.antd - t_p) % wrap);
    d.sched_time = least;
    late_ok = late_ok && !al::response_late(d, t_p, t_dec, s);
    d.sched_time = (least + wrap - 1) % wrap;
    late_ok = late_ok && al::response_late(d, t_p, t_dec, s);
    d.sched_time = (least + (uint64_t{1} << 39) - 1 - static_cast<uint64_t>(128 + need) * 80) % wrap;
    late_ok = late_ok && !al::response_late(d, t_p, t_dec, s);
    d.sched_time = (least + (uint64_t{1} << 39) - static_cast<uint64_t>(128 + need) * 80) % wrap;
    late_ok = late_ok && al::response_late(d, t_p, t_dec, s);
  }
  check(late_ok, "response late rule at the least reply delay and at 2^39");
}

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: al_model_test BUILD_DIR COEF_TABLE\n");
    return 2;
  }
  test_crc();
  test_preamble();
  test_rs();
  test_payload_symbols();
  test_conv();
  test_frame();
  test_scrambler_period();
  test_validity();
  test_timing();
  test_aes();
  test_sts_frames();
  test_airtime();
  test_slot();
  test_test_modes();
  test_response();
  test_shaper(argv[1], argv[2]);
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed ? 1 : 0;
}
