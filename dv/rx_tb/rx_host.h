// Host driver and window checks of the receiver bench

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <vector>

#include "../common/rx_names.h"
#include "rx_bench.h"
#include "rx_sources.h"

namespace rxtb {

constexpr int kPhaseIdle = AL_RX_PHASE_IDLE;
constexpr int kPhasePending = AL_RX_PHASE_PENDING;
constexpr int kPhaseLead = AL_RX_PHASE_LEAD;
constexpr int kPhaseSearch = AL_RX_PHASE_SEARCH;
constexpr int kPhaseSfd = AL_RX_PHASE_SFD;
constexpr int kPhaseData = AL_RX_PHASE_DATA;
constexpr int kPhaseDecode = AL_RX_PHASE_DECODE;
constexpr int kStartLatency = AL_RX_START_LATENCY;
constexpr int kEndLatency = AL_RX_END_LATENCY;
constexpr int kRecordLatencyMax = AL_RX_RECORD_LATENCY_MAX;
constexpr int kEnFallMax = 128;  // RX_EN_FALL_MAX
constexpr int kSfdLimitSymbols = 1040;
constexpr int kAcquireSymbolsMax = 64;

using rxreg::phase_name;
using rxreg::status_name;

// Configuration of one window, as the W_ registers and CTRL take it
struct WindowConfig {
  int code = 0;
  uint8_t sfd = 0x01;
  int symlen = AL_RX_SYMLEN_512;
  int burst = 0;
  uint16_t scrambler = 1;
  uint16_t antd = 0;
  uint32_t acq = AL_RX_W_ACQ_RESET;
  uint32_t cir = AL_RX_W_CIR_RESET;
  int lead = 0;
  uint32_t timeout = 0;
  bool at_time = false;
  int64_t t_open = 0;  // bench time, for an at-time window
  uint32_t extra_ctrl = 0;
  bool configure = true;  // false starts with the W_ registers as they are
};

// The configuration that matches an anchor's descriptor
WindowConfig config_for(const al::Desc& d);

struct Record {
  std::array<uint32_t, 5> words{};  // REC_STATUS to REC_CFO
  bool valid = false;
  int status = 0;
  int buffer = 0;
  bool held = false;
  int length = 0;
  uint64_t ts = 0;
  int fp_index = 0;
  int peak = 0;
  int cfo = 0;
  int corrections = 0;
};
Record decode_record(const std::array<uint32_t, 5>& words);

// One window from its start: the expected timing from the specification and what was seen
struct Window {
  WindowConfig cfg;
  bool taken = false;
  uint64_t c_d = 0;
  int64_t t_open = 0;  // bench time
  uint64_t c_r = 0;
  uint64_t c_search = 0;
  uint64_t c_t = 0;
  int buffer = -1;

  // STATUS samples by cycle and the first cycle of each phase
  std::vector<std::pair<uint64_t, uint32_t>> status;
  std::array<int64_t, 8> first_phase{};
  int phase_now = kPhaseIdle;
  uint64_t sample_cycle = 0;
  bool ended = false;
  uint64_t c_e = 0;
  bool c_e_exact = false;

  // Pins
  bool rose = false;
  uint64_t rise = 0;
  bool fell = false;
  uint64_t fall = 0;
  bool irq_rose = false;
  uint64_t irq_rise = 0;

  Window() { first_phase.fill(-1); }
  bool saw(int phase) const { return first_phase[static_cast<size_t>(phase)] >= 0; }
  uint64_t first(int phase) const { return static_cast<uint64_t>(first_phase[static_cast<size_t>(phase)]); }
};

// What a window must end with
struct Expect {
  int status = AL_RX_OK;                    // -1 takes any status, for the link figures
  bool rise = true;                         // o_rx_en rises
  std::shared_ptr<ChannelSource> beacon;    // frame for the timestamp and PSDU checks
  bool check_timestamp = true;              // with a beacon and the SFD found
  bool dropped = false;                     // the record finds the FIFO full
  double timestamp_tolerance = 32.0;
  bool pop = true;
  bool soft = false;                        // count PSDU and timestamp misses instead of failing
  int corrections = 0;                      // RS corrections of an OK record in a clean channel
};

// Figures gathered over the beacons of a run
struct Figures {
  int beacons = 0;
  int received = 0;
  double timestamp_max = 0.0;
  int timestamp_half = 0;     // within 16 units
  int timestamp_two = 0;      // within 64 units
  double acquire_max = 0.0;   // symbols from the first preamble symbol in the window to lock
  double acquire_sum = 0.0;
  int64_t record_gap_max = 0; // cycles from the last chip's ADC word to the window's end
  int64_t fall_gap_min = INT64_MAX;  // o_rx_en fall after that word, every frame the window took
  int64_t fall_gap_max = INT64_MIN;
  int64_t fall_gap_max_payload = INT64_MIN;
  int64_t fall_gap_max_bare = INT64_MIN;  // frames without payload
  int falls_checked = 0;
  double cfo_error_max = 0.0;
  int irq_latency_min = 99;
  int irq_latency_max = -1;
  int psdu_errors = 0;
  int timestamp_misses = 0;
  int acquire_late = 0;
  int early_falls = 0;
  void print(const char* title) const;
};

class Host {
 public:
  explicit Host(Bench& bench);
  Bench& bench() { return b_; }

  // Interrupt enable and a known pattern in both buffers
  void init();

  // Buffers: a known pattern in both, then the contents the bench expects
  void fill_buffers();
  void fill_buffer(int buffer);
  int check_buffer(int buffer, const char* what, bool soft = false);
  int expect_psdu(int buffer, const std::vector<uint8_t>& bytes, const char* what, bool soft = false);
  void forget(int buffer, size_t bytes);  // contents the bench cannot predict

  // Windows
  void configure(const WindowConfig& c);
  Window start(const WindowConfig& c, std::vector<Beat>* after = nullptr);
  Window adopt(const WindowConfig& c, uint64_t c_d, int buffer);  // a start issued by an injected beat
  void start_refused(const WindowConfig& c, uint32_t error_bit, const char* what);
  void watch(Window& w, uint64_t limit, const std::function<bool(const Window&)>& until = {});
  void finish(Window& w, const Expect& e, Record* out = nullptr);
  void check_window(Window& w, const Expect& e);

  // Records and interrupts
  Record read_record();
  void pop();
  void model_pop();
  int fifo_count() const { return static_cast<int>(fifo_.size()); }
  bool held(int buffer) const { return held_[static_cast<size_t>(buffer)]; }
  int expected_buffer() const;
  void reset_model();
  uint32_t read_error(bool clear);

  // Work in the middle of a window: a hook runs every cycle with the latest STATUS sample and
  // can inject bus beats, which are issued instead of the next STATUS read
  void set_hook(std::function<void(Window&)> hook) { hook_ = std::move(hook); }
  void inject(const Beat& beat, std::function<void(const Beat&)> done = {});

  // Expected timestamp and end figures of a beacon
  Figures& figures() { return figures_; }
  void check_beacon(Window& w, const Record& r, const Expect& e);
  double first_symbol_in_window(const Window& w, const ChannelSource& s) const;

 private:
  void sample(Window& w, const Beat& beat);
  void expect_timing(Window& w);
  void check_fall(const Window& w, const Expect& e, int status);
  bool rx_en_at(uint64_t cycle) const;

  Bench& b_;
  std::deque<std::pair<int, int>> fifo_;  // status and buffer of each stored record
  std::array<bool, 2> held_{};
  std::array<uint32_t, 512> mirror_{};
  std::array<bool, 512> known_{};
  std::function<void(Window&)> hook_;
  std::deque<std::pair<Beat, std::function<void(const Beat&)>>> inject_;
  Figures figures_;
  uint64_t pattern_ = 0x5A17;
};

}  // namespace rxtb
