// Alloa-UWB transaction-level reference model

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace al {

// Timing modes, symbol-length codes and burst modes of the descriptor
enum Timing : int { kImmediate = 0, kAtTime = 1, kAtSlot = 2, kResponse = 3 };
enum SymLen : int { kSym512 = 0, kSym128 = 1, kSym32 = 2 };
enum Burst : int { kPrf62 = 0, kPrf124 = 1 };
enum RecStatus : int { kSent = 0, kLate = 1, kAborted = 2, kFlushed = 3, kUnderrun = 4, kNoPoll = 5 };
enum StsMode : int { kStsOff = 0, kStsBeforePhr = 1, kStsAfterPayload = 2 };
enum TestMode : int { kTestOff = 0, kTestCw = 1, kTestPn = 2, kTestRepeat = 3 };

constexpr uint64_t kTimeMask = (uint64_t{1} << 40) - 1;
constexpr int kLeadFixed = 128;
constexpr int kUnitsPerCycle = 80;
constexpr int kPreambleSymbolUnits = 32512;
constexpr int kPollArmLatency = 1;
constexpr int kResponseBlockBytes = 12;
constexpr int kPollCfoBits = 12;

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
  bool resp_enable = false;  // D_RESPONSE
  int resp_offset = 0;
};

// The latched window outcome that triggers a response; cfo is the signed 12-bit estimate
struct Poll {
  uint64_t time = 0;
  int cfo = 0;
};

// Push check: true when the specification accepts the staged fields; slot_on is the slot timer's state and
// repeat_mode is TEST_CTRL.MODE = 3
bool desc_valid(const Desc& d, bool slot_on = false, bool repeat_mode = false);

// Building blocks, each exactly as the interface specification defines it
std::vector<int8_t> preamble_symbol(int code_index);  // 508 chips
uint16_t crc16(const uint8_t* bytes, size_t n);
std::vector<uint8_t> psdu_bytes(const Desc& d, const uint8_t* txbuf, uint8_t seq, const Poll* poll = nullptr);
uint32_t phr_bits(const Desc& d);
std::vector<uint8_t> rs_parity(const std::vector<uint8_t>& data);  // 8 symbols, r7 first
std::vector<uint8_t> payload_symbols(const std::vector<uint8_t>& psdu);  // coded, data and parity
std::vector<uint8_t> phr_symbols(const Desc& d);  // 12 coded symbols
std::vector<std::array<uint8_t, 2>> conv_encode(const std::vector<uint8_t>& symbols);  // {g0, g1} per bit, tail included

// Chips of a whole frame (+1, 0 or -1), first chip first, or none when desc_valid(d, true) refuses d.
// Byte k of the frame's TX buffer is txbuf[k]. A response with D_RESPONSE.ENABLE needs its trigger.
std::vector<int8_t> frame_chips(const Desc& d, const uint8_t* txbuf, uint8_t seq, const Poll* poll = nullptr);
size_t rmarker_chip_index(const Desc& d);  // first chip after the SFD

// Chips of the preamble, SFD, PHR and payload, from the frame format table
std::array<size_t, 4> section_chips(const Desc& d);

// Sections in frame order with their first chip, the STS included where the frame has one
enum Section : int { kPreamble = 0, kSfd = 1, kSts = 2, kPhr = 3, kPayload = 4 };
struct SectionSpan {
  int section = kPreamble;
  size_t first = 0;
  size_t count = 0;
};
std::vector<SectionSpan> frame_layout(const Desc& d);
const char* section_name(int section);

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

// Response mode: D_TIME holds the reply delay D. The RMARKER is placed on the lane bus at T_p + D - T_antd,
// and T_r = T_p + D is both the record's timestamp and the inserted value.
uint64_t response_t_r(const Desc& d, uint64_t t_p);
uint64_t response_rmarker_time(const Desc& d, uint64_t t_p);
uint64_t response_t_first(const Desc& d, uint64_t t_p);
bool response_late(const Desc& d, uint64_t t_p, uint64_t t_dec, const AfeState& s);
std::array<uint8_t, 12> response_block(const Desc& d, const Poll& poll);  // T_p, T_r, estimate, LSB first
Desc placement_view(const Desc& d, uint64_t t_p);                         // at-time frame placed as the response

// Immediate frame, placed from the decision cycle
uint64_t t_first_immediate(const Desc& d, uint64_t t_dec, const AfeState& s);
uint64_t t_r_immediate(const Desc& d, uint64_t t_dec, const AfeState& s);

// STS: key and IV as AES byte strings, byte 0 first
int sts_segment_count(const Desc& d);  // 1, 2 or 4, or 0 with the STS off
std::array<uint8_t, 16> sts_key_bytes(const Desc& d);
std::array<uint8_t, 12> sts_iv_bytes(const Desc& d);
std::array<uint8_t, 16> aes128_encrypt(const std::array<uint8_t, 16>& key, const std::array<uint8_t, 16>& block);
std::vector<uint8_t> sts_keystream(const Desc& d, size_t bytes);  // counter blocks from 0
std::vector<int8_t> sts_chips(const Desc& d);                      // gaps and segments, empty with the STS off
size_t sts_chip_count(const Desc& d);

// Slot timer
struct SlotConfig {
  uint64_t start = 0;
  uint32_t period = 0;
  int32_t corr = 0;
  bool jitter = false;
  int jitter_width = 0;
  uint16_t jitter_seed = 0;
};
uint64_t slot_start(const SlotConfig& c, uint64_t k);  // S_k from the closed form, modulo 2^40
uint32_t slot_jitter(const SlotConfig& c, uint64_t k); // J_k
bool slot_enable_valid(const SlotConfig& c, uint64_t t_write);
uint64_t t_r_slot(const Desc& d, uint64_t start, uint32_t jitter);  // S + offset + J + T_antd

// Late rule for a given T_r (slot candidates, repetitions), and the choice between the two offered slots
bool is_late_for(const Desc& d, uint64_t t_r, uint64_t t_dec, const AfeState& s);
struct SlotChoice {
  bool late = false;
  uint64_t t_r = 0;  // the taken candidate, or the second one when both are late
};
SlotChoice choose_slot(const Desc& d, uint64_t start_a, uint32_t jitter_a, uint64_t start_b, uint32_t jitter_b,
                       uint64_t t_dec, const AfeState& s);

// Test modes
std::vector<int8_t> pn_chips(uint16_t seed, size_t count);
uint64_t airtime_units(const Desc& d);  // 64 x the frame's chip count
uint64_t t_r_repetition(uint64_t t_r0, uint32_t interval, uint64_t k);

}  // namespace al
