// Alloa-UWB transaction-level reference model

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace al {

// Timing modes, symbol-length codes and burst modes of the descriptor
enum Timing : int { kImmediate = 0, kAtTime = 1, kAtSlot = 2 };
enum SymLen : int { kSym512 = 0, kSym128 = 1, kSym32 = 2 };
enum Burst : int { kPrf62 = 0, kPrf124 = 1 };
enum RecStatus : int { kSent = 0, kLate = 1, kAborted = 2, kFlushed = 3, kUnderrun = 4 };

constexpr uint64_t kTimeMask = (uint64_t{1} << 40) - 1;
constexpr int kLeadFixed = 128;
constexpr int kUnitsPerCycle = 80;
constexpr int kPreambleSymbolUnits = 32512;

struct Desc {
  int timing = kAtTime;
  uint64_t sched_time = 0;
  uint32_t slot_offset = 0;
  int buffer = 0;
  int psdu_len = 0;
  bool auto_hdr = false;
  uint16_t tag_id = 0;
  int sym_len = kSym128;
  int burst_mode = kPrf62;
  int preamble_len = 64;
  int code_index = 0;
  uint8_t sfd = 0x01;
  int sts_mode = 0;
  int sts_segments = 0;
  std::array<uint32_t, 4> sts_key{};
  std::array<uint32_t, 3> sts_iv{};
  int shape = 0;
  int gain = 63;
  uint16_t antd = 0;
  uint16_t scr_seed = 1;
  std::array<uint16_t, 3> lead{};  // tx, pa, lo
  std::array<uint16_t, 3> lag{};
};

// Push check: true when the specification accepts the staged fields
bool desc_valid(const Desc& d);

// Building blocks, each exactly as the interface specification defines it
std::vector<int8_t> preamble_symbol(int code_index);  // 508 chips
uint16_t crc16(const uint8_t* bytes, size_t n);
std::vector<uint8_t> psdu_bytes(const Desc& d, const uint8_t* txbuf, uint8_t seq);
uint32_t phr_bits(const Desc& d);
std::vector<uint8_t> rs_parity(const std::vector<uint8_t>& data);  // 8 symbols, r7 first
std::vector<uint8_t> payload_symbols(const std::vector<uint8_t>& psdu);  // coded, data and parity
std::vector<uint8_t> phr_symbols(const Desc& d);  // 12 coded symbols
std::vector<std::array<uint8_t, 2>> conv_encode(const std::vector<uint8_t>& symbols);  // {g0, g1} per bit, tail included

// Chips of a whole frame (+1, 0 or -1), first chip first, or none when desc_valid refuses d.
// Byte k of the frame's TX buffer is txbuf[k].
std::vector<int8_t> frame_chips(const Desc& d, const uint8_t* txbuf, uint8_t seq);
size_t rmarker_chip_index(const Desc& d);  // first PHR chip

// Chips of the preamble, SFD, PHR and payload, from the frame format table
std::array<size_t, 4> section_chips(const Desc& d);

// Coefficient ROM, read from the generated table file
bool load_coef_table(const char* path);
int coef(int shape, int phase, int tap);

// Shaped samples of a frame, from sample index (t_first >> 4) on, tails included
std::vector<int8_t> shape_frame(const std::vector<int8_t>& chips, int phase, int shape, int gain);

// Frame timing
uint64_t frame_span_units(const Desc& d);  // (R + 8) * 32512
uint64_t t_r_at_time(const Desc& d);       // T_s + T_antd mod 2^40
uint64_t t_first_from_t_r(const Desc& d, uint64_t t_r);

// Late rule, with the enable states and h_e of the decision cycle
struct AfeState {
  std::array<bool, 3> high{};
  std::array<int, 3> high_cycles{};
};
int lead_need(const Desc& d, const AfeState& s);
bool is_late(const Desc& d, uint64_t t_dec, const AfeState& s);

// Immediate frame, placed from the decision cycle
uint64_t t_first_immediate(const Desc& d, uint64_t t_dec, const AfeState& s);
uint64_t t_r_immediate(const Desc& d, uint64_t t_dec, const AfeState& s);

}  // namespace al
