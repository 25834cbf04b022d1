// Receiver host bench

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../ahb/ahb_bfm.h"
#include "../common/rx_names.h"
#include "al_uwb_rx_regs.h"

class VerilatedContext;
class Val_rx_host_tb;

namespace rx {

constexpr uint64_t kTimeMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kHalf = uint64_t{1} << 39;
constexpr uint64_t kCycleUnits = 80;
constexpr uint64_t kSampleUnits = 32;
constexpr int kLanes = 5;
constexpr int64_t kStartLatency = 5;
constexpr int64_t kEndLatency = 2;
constexpr int64_t kFrontLatency = 3;
constexpr int64_t kSymbolSamples = 1016;
constexpr int64_t kSfdLimit = 1040;
constexpr int kDepth = 4;

// Every bit of ERROR
constexpr uint32_t kErrAll = AL_RX_ERROR_START_BUSY | AL_RX_ERROR_NO_BUFFER | AL_RX_ERROR_CONFIG_INVALID |
                             AL_RX_ERROR_BUF_OWNED | AL_RX_ERROR_BAD_ACCESS | AL_RX_ERROR_RECORD_OVF;

enum Phase { kIdle = 0, kPending = 1, kLead = 2, kSearch = 3, kSfd = 4, kData = 5, kDecode = 6 };
enum Status { kOk = 0, kTimeout = 1, kSfdTimeout = 2, kPhrError = 3, kCrcError = 4, kBlocked = 5, kAborted = 6 };

using rxreg::phase_name;
using rxreg::status_name;

// At or past a reference time, within half the 40-bit range
inline bool reached(uint64_t now, uint64_t reference) { return ((now - reference) & kTimeMask) < kHalf; }

using ahb::Beat;

// Window configuration as written to the W_ registers
struct Config {
  uint64_t open = 0;
  uint32_t timeout = 0;
  uint32_t symlen = 0;
  bool burst = false;
  uint32_t code = 0;
  uint32_t sfd = 0x0F;
  uint32_t scrambler = 1;
  uint32_t antd = 0;
  uint32_t threshold = 0x18;
  uint32_t acq_symbols = 24;
  uint32_t verify_symbols = 8;
  uint32_t cir_symbols = 16;
  uint32_t fp = 0x80;
  uint32_t noise = 0x30;
  uint32_t lead = 0;
  bool poll_enable = false;
  uint32_t poll_offset = 0;
  uint32_t poll_value = 0;
  uint32_t poll_mask = 0;

  uint32_t poll() const { return (poll_enable ? AL_RX_W_POLL_ENABLE : 0) | (poll_offset << AL_RX_W_POLL_OFFSET_SHIFT); }
  uint32_t phy() const { return symlen | (burst ? 1u << 4 : 0) | (code << 8) | (sfd << 16); }
  uint32_t acq() const { return threshold | (acq_symbols << 8) | (verify_symbols << 16); }
  uint32_t cir() const { return cir_symbols | (fp << 8) | (noise << 16); }
};

// What the signal-processing units report, each at a bench cycle, -1 for never
struct Plan {
  int64_t lock = -1;
  uint32_t detect = 0;
  int64_t lost = -1;
  int64_t sfd = -1;
  uint64_t arrival = 0;
  uint32_t fp_index = 0;
  uint32_t peak = 0;
  int32_t cfo = 0;
  int64_t phr = -1;
  bool phr_ok = true;
  uint32_t psdu_len = 0;
  int64_t phr_end = -1;  // the PHR's last chip taken
  int64_t air_end = -1;
  int64_t done = -1;
  bool crc_ok = true;
  uint32_t corrections = 0;
  bool poll = false;  // the deframer's filter result with the decoders' end
  int64_t stop = -1;  // cycle in which the stop is applied, the data phase plus one
  std::vector<std::pair<int64_t, int64_t>> tx;  // i_tx_en high in [first, second)
  std::vector<std::pair<int64_t, std::pair<int, uint32_t>>> writes;  // deframer word writes
};

struct Record {
  bool valid = false;
  int status = 0;
  int buffer = 0;
  bool held = false;
  bool poll = false;
  uint32_t psdu_len = 0;
  uint64_t timestamp = 0;
  uint32_t fp_index = 0;
  uint32_t peak = 0;
  int32_t cfo = 0;
  uint32_t corrections = 0;
  bool operator==(const Record& o) const;
  std::string text() const;
};

struct Window {
  Config cfg;
  bool at = false;
  uint64_t c_d = 0;       // data phase of the start write
  uint64_t t_open = 0;
  int buffer = 0;
  int64_t c_rise = 0;     // first cycle o_rx_en would be high
  int64_t c_open = 0;     // first cycle from c_rise on whose time is at or after T_open
  int64_t c_timeout = 0;  // first cycle from c_rise + 1 on whose time is at or past T_open + timeout
  // Front grid, known once the window has its first word
  int64_t first_word = -1;  // cycle of the ADC word that holds window sample 0
  int start_lane = 0;
  uint64_t origin = 0;
};

struct Outcome {
  int64_t c_end = -1;   // ending cycle
  int status = 0;
  int64_t c_rise = -1;  // -1 when o_rx_en never rose
  int64_t c_fall = -1;  // first cycle o_rx_en is low again
  std::vector<std::pair<int64_t, int>> phases;  // phase from each cycle on
  Record record;
};

// One cycle of the event port with o_poll_valid high
struct PollEvent {
  uint64_t cycle = 0;
  bool match = false;
  uint64_t time = 0;
  int32_t cfo = 0;
};

struct OutWord {
  uint64_t cycle = 0;
  uint32_t index = 0;
  uint32_t lanes_i = 0;
  uint32_t lanes_q = 0;
  uint64_t origin = 0;
};

// Record FIFO and buffer states as the specification gives them
struct RecordModel {
  std::deque<Record> fifo;
  std::array<bool, 2> owned{};
  std::array<bool, 2> held{};
  bool overflow = false;

  int free_buffer() const;  // -1 when none is free
  void take(int buffer) { owned[static_cast<size_t>(buffer)] = true; }
  void write(const Record& r);
  void pop();
  void clear();
};

class Bench : public ahb::Master<Bench, Val_rx_host_tb> {
 public:
  Bench(VerilatedContext* context, uint64_t seed);
  ~Bench();

  // Clock, reset and time
  void tick();
  void run_until(uint64_t cycle);
  uint64_t cycle() const { return cycle_; }
  uint64_t sys_time(uint64_t cycle) const { return (time0_ + kCycleUnits * cycle) & kTimeMask; }
  void set_time_origin(uint64_t time_at_cycle_zero) { time0_ = time_at_cycle_zero & kTimeMask & ~uint64_t{15}; }
  void set_time_at(uint64_t cycle, uint64_t time);
  void reset(int cycles);
  void reset_with_transfers(int cycles, std::vector<Beat>& beats);
  void set_watchdog(uint64_t cycles) { watchdog_ = cycle_ + cycles; }
  void set_adc_parity(int parity) { adc_parity_ = parity & 1; }

  // Windows
  void configure(const Config& cfg);
  Window start(const Config& cfg, bool at);
  bool start_refused(uint32_t expect_error_bit, const char* what);
  void predict_start(Window& w) const;
  Outcome predict(Window& w, const Plan& p) const;
  void play(const Window& w, const Plan& p);
  Outcome finish(Window& w, const Plan& p, const char* what, bool check_front = true);
  void stop_at(int64_t applied_cycle);
  Record read_head();
  void check_head(const char* what);
  void pop(const char* what);
  void clear_errors();

  // Front grid
  bool find_first_word(Window& w, int64_t rise, int64_t fall) const;
  int64_t word_out_cycle(const Window& w, int64_t word) const;
  void check_front(Window& w, const Outcome& o, const char* what);
  void drop_outputs_before(uint64_t cycle);
  bool outputs_left(const char* what);
  void check_event(const Outcome& o, const char* what);
  size_t events_seen() const { return events_seen_; }

  // Checks over the history
  bool rx_en_at(int64_t cycle) const;
  int phase_at(int64_t cycle) const;
  bool irq_at(int64_t cycle) const;
  bool abort_at(int64_t cycle) const;
  bool tx_high(int64_t cycle) const;
  void expect_rx_en(int64_t from, int64_t to, bool level, const char* what);

  // Results
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  int failures() const { return failures_; }
  std::mt19937_64& rng() { return rng_; }
  uint32_t rand32() { return static_cast<uint32_t>(rng_()); }
  int rand_int(int n) { return static_cast<int>(rng_() % static_cast<uint64_t>(n)); }
  RecordModel& model() { return model_; }
  Val_rx_host_tb& top() { return *top_; }
  void at(uint64_t cycle, std::function<void(Val_rx_host_tb&)> action);
  void set_tx(const std::vector<std::pair<int64_t, int64_t>>& intervals) { tx_ = intervals; }
  std::array<std::array<uint32_t, 256>, 2>& mirror() { return mirror_; }
  std::array<int, kLanes>& start_lanes_seen() { return start_lanes_seen_; }
  std::array<int, 2>& parities_seen() { return parities_seen_; }

 private:
  friend class ahb::Master<Bench, Val_rx_host_tb>;

  struct AdcWord {
    uint64_t cycle;
    uint32_t lanes_i;
    uint32_t lanes_q;
  };

  void monitor();
  void present_inputs();
  const AdcWord* word_at(int64_t cycle) const;

  std::unique_ptr<Val_rx_host_tb> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t time0_ = 0;
  uint64_t watchdog_ = 0;
  int failures_ = 0;
  bool in_reset_ = false;

  // Stimulus
  std::multimap<uint64_t, std::function<void(Val_rx_host_tb&)>> actions_;
  std::vector<std::pair<int64_t, int64_t>> tx_;
  int adc_parity_ = 0;
  std::deque<AdcWord> words_;

  // Observations, one entry per cycle
  std::vector<uint8_t> rx_en_hist_;
  std::vector<uint8_t> phase_hist_;
  std::vector<uint8_t> irq_hist_;
  std::vector<uint8_t> abort_hist_;
  std::deque<OutWord> outputs_;
  std::deque<PollEvent> events_;
  size_t events_seen_ = 0;

  RecordModel model_;
  std::array<std::array<uint32_t, 256>, 2> mirror_{};
  std::array<int, kLanes> start_lanes_seen_{};
  std::array<int, 2> parities_seen_{};
};

}  // namespace rx

extern template class ahb::Master<rx::Bench, Val_rx_host_tb>;
