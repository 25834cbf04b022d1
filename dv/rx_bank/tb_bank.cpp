// Correlator bank testbench

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_rx_corr_bank_tb.h"
#include "al_model.h"
#include "verilated.h"
#include "../cov/coverage_dump.h"

namespace {

constexpr int kLanes = 5;
constexpr int kAdcW = 6;
constexpr int kSampleMin = -32;
constexpr int kSampleMax = 31;
constexpr int kSymbolSamples = 1016;
constexpr int kCodeLen = 127;
constexpr int kPulseSamples = 8;
constexpr int kCodes = 18;
constexpr int kWideTaps = 128;
constexpr int kRakeTaps = 32;
constexpr int kBeatChips = 8;
constexpr int kAccW = 14;
constexpr int kKinds = 3;
constexpr int kKindPreamble = 0;
constexpr int kKindHalf0 = 1;
constexpr int kKindHalf1 = 2;
constexpr int kLatencyMin = 5;
constexpr int kLatencyMax = 6;
constexpr int kDrainLimit = 30000;
constexpr int64_t kWatchdogCycles = 3000000;
constexpr int kAbortGraceCycles = 300;

const char* kKindNames[kKinds] = {"preamble", "half0", "half1"};

struct Cplx {
  int re = 0;
  int im = 0;
};

bool operator==(const Cplx& a, const Cplx& b) { return a.re == b.re && a.im == b.im; }

int sign_extend(uint32_t value, int width) {
  uint32_t mask = (1u << width) - 1;
  value &= mask;
  return (value & (1u << (width - 1))) ? static_cast<int>(value) - (1 << width) : static_cast<int>(value);
}

// Code chips +1/-1 from the transmitter's preamble symbol, one pulse every fourth chip
std::vector<int> code_chips(int code) {
  std::vector<int8_t> symbol = al::preamble_symbol(code);
  std::vector<int> chips(kCodeLen);
  for (int k = 0; k < kCodeLen; k++) chips[k] = symbol.at(4 * k);
  return chips;
}

// Samples by window index, drawn on demand
class Stream {
 public:
  enum Fill { kUniform, kExtreme, kSmall };

  void reset(uint32_t origin, Fill fill, std::mt19937* rng) {
    origin_ = origin;
    fill_ = fill;
    rng_ = rng;
    data_.clear();
  }

  void set_fill(Fill fill) { fill_ = fill; }

  const Cplx& at(uint32_t index) {
    ensure(index);
    return data_[static_cast<uint32_t>(index - origin_)];
  }

  void set(uint32_t index, Cplx value) {
    ensure(index);
    data_[static_cast<uint32_t>(index - origin_)] = value;
  }

  uint32_t origin() const { return origin_; }

 private:
  int draw() {
    switch (fill_) {
      case kExtreme:
        return ((*rng_)() & 1) ? kSampleMax : kSampleMin;
      case kSmall:
        return static_cast<int>((*rng_)() % 9) - 4;
      default:
        return static_cast<int>((*rng_)() % 64) + kSampleMin;
    }
  }

  void ensure(uint32_t index) {
    uint32_t offset = static_cast<uint32_t>(index - origin_);
    while (data_.size() <= offset) {
      Cplx v;
      v.re = draw();
      v.im = draw();
      data_.push_back(v);
    }
  }

  uint32_t origin_ = 0;
  Fill fill_ = kUniform;
  std::mt19937* rng_ = nullptr;
  std::vector<Cplx> data_;
};

// One data symbol's descriptor
struct Burst {
  uint32_t start = 0;
  bool long_len = true;
  bool fast = false;
  int slot = 0;
  std::vector<uint8_t> chips;

  int half_len() const { return long_len ? 512 : 128; }
  int chip_count() const { return fast ? half_len() / 4 : half_len() / 8; }
  uint32_t half_start(int half) const {
    uint32_t first = start + (fast ? 0u : static_cast<uint32_t>(2 * slot * chip_count()));
    return first + static_cast<uint32_t>(half * half_len());
  }
  uint32_t half_end(int half) const { return half_start(half) + static_cast<uint32_t>(2 * chip_count() + 32); }
};

// Direct correlations, the definitions of the bank's results
Cplx preamble_result(Stream* s, uint32_t base, int tap, const std::vector<int>& chips) {
  Cplx r;
  for (int k = 0; k < kCodeLen; k++) {
    const Cplx& v = s->at(base + static_cast<uint32_t>((kPulseSamples * k + tap) % kSymbolSamples));
    r.re += chips[k] * v.re;
    r.im += chips[k] * v.im;
  }
  return r;
}

Cplx burst_result(Stream* s, const Burst& b, int half, int tap) {
  Cplx r;
  uint32_t first = b.half_start(half);
  for (int n = 0; n < b.chip_count(); n++) {
    int w = b.chips[n] ? -1 : 1;
    const Cplx& v = s->at(first + static_cast<uint32_t>(2 * n + tap));
    r.re += w * v.re;
    r.im += w * v.im;
  }
  return r;
}

struct Group {
  int kind = 0;
  uint32_t symbol = 0;
  uint32_t start = 0;
  std::vector<Cplx> values;
  int64_t ready_cycle = -1;
  int code = 0;
  std::vector<uint8_t> chips;
  std::vector<Cplx> input;
};

struct PendingBurst {
  Burst burst;
  uint32_t symbol = 0;
  bool done[2] = {false, false};
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Val_rx_corr_bank_tb>(context_);
    for (int c = 0; c < kCodes; c++) chips_[c] = code_chips(c);
    stream_.reset(0, Stream::kUniform, &rng_);
    clear_inputs();
  }

  ~Bench() {
    dut_->final();
    al_coverage_dump(context_, "rx_bank");
  }

  std::mt19937& rng() { return rng_; }
  Stream& stream() { return stream_; }
  bool watchdog_expired() const { return cycles_ > kWatchdogCycles; }
  int64_t cycles() const { return cycles_; }
  int max_latency() const { return max_latency_; }
  int smallest() const { return smallest_; }
  int largest() const { return largest_; }
  int64_t groups_checked() const { return groups_checked_; }

  // Case bookkeeping
  void begin_case(const std::string& name) {
    case_name_ = name;
    case_failures_ = 0;
    case_groups_ = 0;
    std::printf("case %s\n", name.c_str());
    std::fflush(stdout);
  }

  bool end_case() {
    drain();
    for (int k = 0; k < kKinds; k++) {
      if (!expected_[k].empty()) {
        fail("%zu %s groups never arrived, first symbol %u start %u", expected_[k].size(), kKindNames[k],
             expected_[k].front().symbol, expected_[k].front().start);
        expected_[k].clear();
      }
    }
    if (!bursts_to_send_.empty()) fail("%zu descriptors never taken", bursts_to_send_.size());
    bool ok = case_failures_ == 0;
    std::printf("  %s: %lld groups checked, %s\n", case_name_.c_str(), static_cast<long long>(case_groups_),
                ok ? "pass" : "FAIL");
    std::fflush(stdout);
    return ok;
  }

  void fail(const char* format, ...) {
    if (case_failures_ < 12) {
      char text[400];
      va_list args;
      va_start(args, format);
      vsnprintf(text, sizeof text, format, args);
      va_end(args);
      std::printf("  FAIL [%s] cycle %lld: %s\n", case_name_.c_str(), static_cast<long long>(cycles_), text);
    }
    case_failures_++;
  }

  // Reset with a new window of samples starting at origin
  void reset(int cycles) {
    dut_->i_rst_n = 0;
    for (int i = 0; i < cycles; i++) tick();
    dut_->i_rst_n = 1;
    forget(true);
  }

  void new_window(uint32_t origin, Stream::Fill fill) {
    stream_.reset(origin, fill, &rng_);
    next_index_ = origin;
    since_word_ = 0;
  }

  void set_word_gaps(bool random_gaps) { random_gaps_ = random_gaps; }

  // Results are not defined while a rule is broken on purpose, so they are only collected
  void set_errors_expected(bool expected) {
    errors_expected_ = expected;
    dut_->i_errors_expected = expected;
  }

  bool error_flag() const { return dut_->o_error; }

  // Every checked group's samples, weights and expected values go to a file for the Python check
  void set_vector_file(FILE* file) { vectors_ = file; }

  uint32_t next_index() const { return next_index_; }

  // Preamble engine commands, taken in the next cycle
  void pre_start(uint32_t base, bool wide, int code) {
    start_ = true;
    start_base_ = base;
    start_wide_ = wide;
    start_code_ = code;
  }

  void pre_stop() { stop_ = true; }

  void abort() { abort_ = true; }

  void queue_burst(const Burst& b) { bursts_to_send_.push_back(b); }

  // Symbol of the preamble engine that has not completed yet, in the model
  bool model_running() const { return run_; }
  uint32_t model_base() const { return seg_base_; }
  uint32_t model_end() const { return seg_base_ + kSymbolSamples; }
  bool model_pending() const { return pend_; }

  // Run until the next word's index reaches the given index
  void run_until(uint32_t index) {
    while (static_cast<int32_t>(next_index_ - index) < 0 && !watchdog_expired()) tick();
  }

  void run_cycles(int n) {
    for (int i = 0; i < n && !watchdog_expired(); i++) tick();
  }

  // Let the stream run until every expected group has left
  void drain() {
    if (run_) {
      pre_stop();
      tick();
    }
    int idle = 0;
    for (int i = 0; i < kDrainLimit && !watchdog_expired(); i++) {
      bool outstanding = !bursts_to_send_.empty() || !pending_bursts_.empty() || !expected_empty();
      if (!outstanding && !dut_->o_valid) {
        if (++idle > 8) break;
      } else {
        idle = 0;
      }
      tick();
    }
  }

  // One clock cycle with the bench's words, descriptors and commands
  void tick() {
    // Word of five samples
    bool send_word = false;
    int gap = random_gaps_ ? ((rng_() % 3 == 0) ? 3 : 2) : 2;
    if (since_word_ + 1 >= gap && dut_->i_rst_n) {
      send_word = true;
      for (int l = 0; l < kLanes; l++) {
        const Cplx& v = stream_.at(next_index_ + static_cast<uint32_t>(l));
        set_lane(l, v);
      }
      dut_->i_word_index = next_index_;
      check_burst_deadline(next_index_ + kLanes - 1);
    }
    dut_->i_word_valid = send_word;

    // Descriptor beat
    bool offer = false;
    if (!bursts_to_send_.empty() && dut_->i_rst_n && (burst_holding_ || rng_() % 4 != 0)) {
      const Burst& b = bursts_to_send_.front();
      int beats = b.chip_count() / kBeatChips;
      uint32_t chips = 0;
      for (int i = 0; i < kBeatChips; i++) chips |= static_cast<uint32_t>(b.chips[burst_beat_ * kBeatChips + i]) << i;
      dut_->i_burst_start = b.start;
      dut_->i_burst_long = b.long_len;
      dut_->i_burst_fast = b.fast;
      dut_->i_burst_slot = b.slot;
      dut_->i_burst_chips = chips;
      dut_->i_burst_last = burst_beat_ == beats - 1;
      offer = true;
    }
    dut_->i_burst_valid = offer;
    bool taken = offer && dut_->o_burst_ready;
    burst_holding_ = offer && !taken;

    // Commands
    dut_->i_pre_start = start_;
    dut_->i_pre_stop = stop_;
    dut_->i_pre_base = start_base_;
    dut_->i_pre_wide = start_wide_;
    dut_->i_pre_code = start_code_;
    dut_->i_abort = abort_;
    dut_->i_errors_expected = errors_expected_;

    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    cycles_++;

    // Model the cycle: commands first, then the descriptor beat, then the word
    if (abort_) {
      handle_abort();
    } else if (dut_->i_rst_n) {
      if (stop_ && !start_) {
        run_ = false;
        pend_ = false;
      }
      if (start_) model_start();
      if (taken) take_burst_beat();
      if (send_word && !errors_expected_) model_word(next_index_ + kLanes);
      if (errors_expected_) pending_bursts_.clear();
    }
    if (send_word) {
      next_index_ += kLanes;
      since_word_ = 0;
    } else {
      since_word_++;
    }
    start_ = false;
    stop_ = false;
    abort_ = false;

    observe();
  }

 private:
  void clear_inputs() {
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    dut_->i_abort = 0;
    dut_->i_word_valid = 0;
    dut_->i_pre_start = 0;
    dut_->i_pre_stop = 0;
    dut_->i_burst_valid = 0;
    dut_->i_errors_expected = 0;
  }

  void set_lane(int lane, const Cplx& v) {
    uint64_t mask = (1u << kAdcW) - 1;
    uint64_t re = dut_->i_word_re;
    uint64_t im = dut_->i_word_im;
    re &= ~(mask << (kAdcW * lane));
    im &= ~(mask << (kAdcW * lane));
    re |= (static_cast<uint64_t>(v.re) & mask) << (kAdcW * lane);
    im |= (static_cast<uint64_t>(v.im) & mask) << (kAdcW * lane);
    dut_->i_word_re = re;
    dut_->i_word_im = im;
  }

  bool expected_empty() const {
    for (int k = 0; k < kKinds; k++)
      if (!expected_[k].empty()) return false;
    return true;
  }

  // Model of the preamble engine
  void model_start() {
    if (!run_ || stop_) {
      run_ = true;
      pend_ = false;
      seg_base_ = start_base_;
      seg_wide_ = start_wide_;
      seg_code_ = start_code_;
      seg_symbol_ = 0;
    } else {
      pend_ = true;
      pend_base_ = start_base_;
      pend_wide_ = start_wide_;
      pend_code_ = start_code_;
    }
  }

  void model_word(uint32_t head) {
    while (run_ && static_cast<int32_t>(head - (seg_base_ + kSymbolSamples)) >= 0) {
      Group g;
      g.kind = kKindPreamble;
      g.symbol = seg_symbol_ & 0xFFFF;
      g.start = seg_base_;
      g.ready_cycle = cycles_;
      int taps = seg_wide_ ? kWideTaps : kRakeTaps;
      for (int t = 0; t < taps; t++) g.values.push_back(preamble_result(&stream_, seg_base_, t, chips_[seg_code_]));
      if (vectors_) {
        g.code = seg_code_;
        for (int i = 0; i < kSymbolSamples; i++) g.input.push_back(stream_.at(seg_base_ + static_cast<uint32_t>(i)));
      }
      expected_[kKindPreamble].push_back(g);
      seg_symbol_++;
      if (pend_) {
        pend_ = false;
        seg_base_ = pend_base_;
        seg_wide_ = pend_wide_;
        seg_code_ = pend_code_;
      } else {
        seg_base_ += kSymbolSamples;
      }
    }
    for (auto it = pending_bursts_.begin(); it != pending_bursts_.end();) {
      for (int h = 0; h < 2; h++) {
        if (!it->done[h] && static_cast<int32_t>(head - it->burst.half_end(h)) >= 0) {
          Group g;
          g.kind = h == 0 ? kKindHalf0 : kKindHalf1;
          g.symbol = it->symbol & 0xFFFF;
          g.start = it->burst.half_start(h);
          g.ready_cycle = cycles_;
          for (int t = 0; t < kRakeTaps; t++) g.values.push_back(burst_result(&stream_, it->burst, h, t));
          if (vectors_) {
            g.chips = it->burst.chips;
            int span = 2 * it->burst.chip_count() + kRakeTaps - 2;
            for (int i = 0; i < span; i++) g.input.push_back(stream_.at(g.start + static_cast<uint32_t>(i)));
          }
          expected_[g.kind].push_back(g);
          it->done[h] = true;
        }
      }
      if (it->done[0] && it->done[1]) {
        it = pending_bursts_.erase(it);
      } else {
        ++it;
      }
    }
  }

  void take_burst_beat() {
    const Burst& b = bursts_to_send_.front();
    burst_beat_++;
    if (burst_beat_ == b.chip_count() / kBeatChips) {
      PendingBurst p;
      p.burst = b;
      p.symbol = burst_count_++;
      pending_bursts_.push_back(p);
      bursts_to_send_.pop_front();
      burst_beat_ = 0;
    }
  }

  void check_burst_deadline(uint32_t newest) {
    if (bursts_to_send_.empty()) return;
    const Burst& b = bursts_to_send_.front();
    if (static_cast<int32_t>(newest - b.half_start(0)) >= 0) {
      fail("descriptor for start %u not taken before its samples", b.start);
      bursts_to_send_.pop_front();
      burst_beat_ = 0;
    }
  }

  // Drop the model's work, with the checks an abort or reset allows
  void forget(bool from_reset) {
    for (int k = 0; k < kKinds; k++) {
      if (!current_[k].values.empty()) {
        if (expected_[k].empty()) {
          fail("unexpected cut %s group symbol %u", kKindNames[k], current_[k].symbol);
        } else {
          compare_prefix(current_[k], expected_[k].front());
          expected_[k].pop_front();
        }
      }
      current_[k] = Group();
      for (const Group& g : expected_[k]) {
        if (g.ready_cycle + kAbortGraceCycles < cycles_) {
          fail("%s group symbol %u completed %lld cycles before the %s but never left", kKindNames[k], g.symbol,
               static_cast<long long>(cycles_ - g.ready_cycle), from_reset ? "reset" : "abort");
        }
      }
      expected_[k].clear();
    }
    run_ = false;
    pend_ = false;
    pending_bursts_.clear();
    bursts_to_send_.clear();
    burst_beat_ = 0;
    burst_holding_ = false;
    burst_count_ = 0;
    check_quiet_ = true;
  }

  void handle_abort() { forget(false); }

  void compare_prefix(const Group& got, const Group& want) {
    if (got.symbol != want.symbol || got.start != want.start) {
      fail("cut %s group symbol %u start %u, expected symbol %u start %u", kKindNames[got.kind], got.symbol, got.start,
           want.symbol, want.start);
      return;
    }
    for (size_t t = 0; t < got.values.size() && t < want.values.size(); t++) {
      if (!(got.values[t] == want.values[t])) {
        fail("cut %s group symbol %u tap %zu got (%d,%d) expected (%d,%d)", kKindNames[got.kind], got.symbol, t,
             got.values[t].re, got.values[t].im, want.values[t].re, want.values[t].im);
        return;
      }
    }
  }

  // Collect result beats into groups and check each against the model
  void observe() {
    if (dut_->o_error && !errors_expected_) fail("error flag set");
    if (check_quiet_ && dut_->i_rst_n) {
      check_quiet_ = false;
      if (dut_->o_valid) fail("result beat after abort or reset");
      if (!dut_->o_burst_ready) fail("descriptor port not ready after abort or reset");
      if (dut_->o_error) fail("error flag still set after abort or reset");
    }
    if (!dut_->o_valid || !dut_->i_rst_n || errors_expected_) return;
    int kind = dut_->o_kind;
    if (kind >= kKinds) {
      fail("result kind %d", kind);
      return;
    }
    Group& g = current_[kind];
    int tap = dut_->o_tap;
    if (g.values.empty()) {
      g.kind = kind;
      g.symbol = dut_->o_symbol;
      g.start = dut_->o_start;
      first_cycle_[kind] = cycles_;
    }
    if (tap != static_cast<int>(g.values.size())) fail("%s tap %d out of order", kKindNames[kind], tap);
    if (dut_->o_symbol != g.symbol || dut_->o_start != g.start) fail("%s meta data changed within a group", kKindNames[kind]);
    Cplx v;
    v.re = sign_extend(dut_->o_re, kAccW);
    v.im = sign_extend(dut_->o_im, kAccW);
    g.values.push_back(v);
    if (dut_->o_last) {
      finish_group(g);
      g = Group();
    }
  }

  void finish_group(const Group& got) {
    std::deque<Group>& queue = expected_[got.kind];
    if (queue.empty()) {
      fail("unexpected %s group symbol %u start %u", kKindNames[got.kind], got.symbol, got.start);
      return;
    }
    Group want = queue.front();
    queue.pop_front();
    write_vector(want);
    groups_checked_++;
    case_groups_++;
    if (got.symbol != want.symbol || got.start != want.start || got.values.size() != want.values.size()) {
      fail("%s group symbol %u start %u taps %zu, expected symbol %u start %u taps %zu", kKindNames[got.kind],
           got.symbol, got.start, got.values.size(), want.symbol, want.start, want.values.size());
      return;
    }
    int wrong = 0;
    for (const Cplx& v : want.values) {
      smallest_ = std::min({smallest_, v.re, v.im});
      largest_ = std::max({largest_, v.re, v.im});
    }
    for (size_t t = 0; t < got.values.size(); t++) {
      if (!(got.values[t] == want.values[t])) {
        if (wrong++ < 3)
          fail("%s symbol %u tap %zu got (%d,%d) expected (%d,%d)", kKindNames[got.kind], got.symbol, t,
               got.values[t].re, got.values[t].im, want.values[t].re, want.values[t].im);
      }
    }
    // First beat within the latency bound whenever the stream was free
    int64_t latency = first_cycle_[got.kind] - want.ready_cycle;
    if (previous_group_end_ < want.ready_cycle) {
      max_latency_ = std::max<int>(max_latency_, static_cast<int>(latency));
      if (latency > kLatencyMax || latency < kLatencyMin)
        fail("%s group symbol %u first beat %lld cycles after its last sample", kKindNames[got.kind], got.symbol,
             static_cast<long long>(latency));
    }
    previous_group_end_ = cycles_;
  }

  void write_vector(const Group& g) {
    if (!vectors_) return;
    if (g.kind == kKindPreamble) {
      std::fprintf(vectors_, "preamble %d %zu\n", g.code, g.values.size());
    } else {
      std::fprintf(vectors_, "burst %zu %zu\n", g.chips.size(), g.values.size());
      for (uint8_t c : g.chips) std::fprintf(vectors_, "%d ", c);
      std::fprintf(vectors_, "\n");
    }
    for (const Cplx& v : g.input) std::fprintf(vectors_, "%d %d ", v.re, v.im);
    std::fprintf(vectors_, "\n");
    for (const Cplx& v : g.values) std::fprintf(vectors_, "%d %d ", v.re, v.im);
    std::fprintf(vectors_, "\n");
  }

  VerilatedContext* context_;
  std::unique_ptr<Val_rx_corr_bank_tb> dut_;
  FILE* vectors_ = nullptr;
  std::mt19937 rng_;
  std::vector<int> chips_[kCodes];
  Stream stream_;
  int64_t cycles_ = 0;

  // Stimulus
  uint32_t next_index_ = 0;
  int since_word_ = 0;
  bool random_gaps_ = false;
  bool start_ = false;
  bool stop_ = false;
  bool abort_ = false;
  uint32_t start_base_ = 0;
  bool start_wide_ = false;
  int start_code_ = 0;
  std::deque<Burst> bursts_to_send_;
  int burst_beat_ = 0;
  bool burst_holding_ = false;
  bool errors_expected_ = false;

  // Model
  bool run_ = false;
  bool pend_ = false;
  uint32_t seg_base_ = 0;
  bool seg_wide_ = false;
  int seg_code_ = 0;
  uint32_t seg_symbol_ = 0;
  uint32_t pend_base_ = 0;
  bool pend_wide_ = false;
  int pend_code_ = 0;
  uint32_t burst_count_ = 0;
  std::deque<PendingBurst> pending_bursts_;
  std::deque<Group> expected_[kKinds];

  // Observed results
  Group current_[kKinds];
  int64_t first_cycle_[kKinds] = {0, 0, 0};
  int64_t previous_group_end_ = -1;
  bool check_quiet_ = false;
  int max_latency_ = 0;
  int smallest_ = 0;
  int largest_ = 0;

  // Case results
  std::string case_name_;
  int case_failures_ = 0;
  int64_t case_groups_ = 0;
  int64_t groups_checked_ = 0;
};

// Random descriptor of one data symbol
Burst random_burst(std::mt19937& rng, uint32_t start, bool long_len, bool fast) {
  Burst b;
  b.start = start;
  b.long_len = long_len;
  b.fast = fast;
  b.slot = fast ? 0 : static_cast<int>(rng() % 4);
  b.chips.resize(b.chip_count());
  for (auto& c : b.chips) c = rng() & 1;
  return b;
}

// Base at least lead samples ahead of the next word, with the given residues mod 5 and mod 16
uint32_t base_with_residues(uint32_t origin, uint32_t next, int lead, int mod5, int mod16) {
  uint32_t base = next + static_cast<uint32_t>(lead);
  while (static_cast<int>((base - origin) % 5) != mod5 || static_cast<int>(base % 16) != mod16) base++;
  return base;
}

// Wait until the model's symbol in flight is well under way, then return its end
uint32_t mid_symbol(Bench& b, int into) {
  while (b.model_pending() && !b.watchdog_expired()) b.tick();
  uint32_t target = b.model_base() + static_cast<uint32_t>(into);
  b.run_until(target);
  return b.model_end();
}

// Case: every code, every base residue, back-to-back wide symbols
bool case_wide_bases(Bench& b) {
  b.begin_case("wide symbols over every base residue and code");
  int combo = 0;
  for (int mod5 = 0; mod5 < 5; mod5++) {
    for (int mod16 = 0; mod16 < 16; mod16++) {
      int code = combo % kCodes;
      b.stream().set_fill(combo % 3 == 1 ? Stream::kExtreme : Stream::kUniform);
      uint32_t base = base_with_residues(b.stream().origin(), b.next_index(), 8, mod5, mod16);
      b.pre_stop();
      b.pre_start(base, true, code);
      b.tick();
      b.run_until(base + 2 * kSymbolSamples + 100);
      combo++;
    }
  }
  b.pre_stop();
  b.tick();
  b.stream().set_fill(Stream::kUniform);
  return b.end_case();
}

// Case: a full-scale matched pulse train on one tap, with a wrap past the symbol end
bool case_full_scale(Bench& b) {
  b.begin_case("full-scale matched preamble");
  const int code = 5;
  std::vector<int> chips = code_chips(code);
  uint32_t base = b.next_index() + 40;
  const int taps[2] = {0, 127};
  for (int m = 0; m < 3; m++) {
    int tap = taps[m % 2];
    for (int k = 0; k < kCodeLen; k++) {
      uint32_t index = base + static_cast<uint32_t>(m * kSymbolSamples + (kPulseSamples * k + tap) % kSymbolSamples);
      Cplx v;
      v.re = chips[k] > 0 ? kSampleMin : kSampleMax;
      v.im = chips[k] > 0 ? kSampleMax : kSampleMin;
      b.stream().set(index, v);
    }
  }
  b.pre_start(base, true, code);
  b.tick();
  b.run_until(base + 3 * kSymbolSamples + 10);
  b.pre_stop();
  b.tick();
  return b.end_case();
}

// Case: data symbols in one burst mode and length, with timing steps and a full-scale burst
bool case_data(Bench& b, bool long_len, bool fast, int symbols) {
  char name[96];
  snprintf(name, sizeof name, "data symbols L=%d %s", long_len ? 512 : 128, fast ? "124.8 MHz" : "62.4 MHz");
  b.begin_case(name);
  int ls = long_len ? 512 : 128;
  uint32_t start = b.next_index() + 200;
  for (int m = 0; m < symbols; m++) {
    Burst burst = random_burst(b.rng(), start, long_len, fast);
    if (m == 2) {
      // Full scale on tap 9 of both halves, all chips +1 for the most negative sum
      std::fill(burst.chips.begin(), burst.chips.end(), 0);
      for (int h = 0; h < 2; h++) {
        for (int n = 0; n < burst.chip_count(); n++) {
          Cplx v;
          v.re = kSampleMin;
          v.im = kSampleMax;
          b.stream().set(burst.half_start(h) + static_cast<uint32_t>(2 * n + 9), v);
        }
      }
    }
    if (m == 3) {
      // Full scale matched to random chips on tap 30
      for (int h = 0; h < 2; h++) {
        for (int n = 0; n < burst.chip_count(); n++) {
          Cplx v;
          v.re = burst.chips[n] ? kSampleMax : kSampleMin;
          v.im = burst.chips[n] ? kSampleMin : kSampleMax;
          b.stream().set(burst.half_start(h) + static_cast<uint32_t>(2 * n + 30), v);
        }
      }
    }
    b.queue_burst(burst);
    int step = static_cast<int>(b.rng()() % 5);
    start += static_cast<uint32_t>(2 * ls + (step == 0 ? -1 : (step == 1 ? 1 : 0)));
  }
  b.run_until(start + 600);
  return b.end_case();
}

// Case: wide symbols, then rake symbols with PHR hypotheses and timing steps, then data symbols
bool case_combined(Bench& b, bool fast, bool data_long, int rake_symbols) {
  char name[96];
  snprintf(name, sizeof name, "combined %s over %d symbols then data L=%d", fast ? "124.8 MHz" : "62.4 MHz",
           rake_symbols, data_long ? 512 : 128);
  b.begin_case(name);
  const int code = static_cast<int>(b.rng()() % kCodes);
  uint32_t base = b.next_index() + 30 + b.rng()() % 8;
  b.pre_start(base, true, code);
  b.tick();

  // Three wide symbols, then the rake window from a tap of the last one
  mid_symbol(b, 300);
  mid_symbol(b, 1016 + 300);
  uint32_t end = mid_symbol(b, 2 * 1016 + 300);
  uint32_t rake = end + b.rng()() % 97;
  b.pre_start(rake, false, code);
  b.tick();

  // Rake symbols, each with a PHR hypothesis for the next one and some with a timing step
  uint32_t sym_base = rake;
  uint32_t next_base = rake;
  for (int m = 0; m < rake_symbols; m++) {
    b.run_until(sym_base + 40);
    if (b.model_base() != sym_base) b.fail("bench lost the symbol grid at %u", sym_base);
    int step = static_cast<int>(b.rng()() % 4);
    int slip = step == 0 ? -1 : (step == 1 ? 1 : 0);
    next_base = sym_base + static_cast<uint32_t>(kSymbolSamples + slip);
    b.queue_burst(random_burst(b.rng(), next_base, true, fast));
    b.run_until(sym_base + 500);
    if (slip != 0) {
      b.pre_start(next_base, false, code);
      b.tick();
    }
    sym_base = next_base;
  }

  // SFD found: the preamble stops and data symbols follow the last hypothesis
  b.run_until(next_base + 300);
  b.pre_stop();
  b.tick();
  uint32_t start = next_base + 2 * 512;
  for (int m = 0; m < 4; m++) {
    bool long_len = m < 2 ? true : data_long;
    b.queue_burst(random_burst(b.rng(), start, long_len, fast));
    start += static_cast<uint32_t>(2 * (long_len ? 512 : 128));
  }
  b.run_until(start + 600);
  return b.end_case();
}

// Case: starts held for the symbol end with every kind of change
bool case_reconfigure(Bench& b) {
  b.begin_case("reconfiguration between symbols");
  int code = 3;
  uint32_t base = b.next_index() + 25;
  b.pre_start(base, true, code);
  b.tick();

  struct Change {
    int offset;
    bool wide;
    int code;
  };
  const Change changes[] = {
      {0, true, 11},  {37, false, 11}, {-4, true, 11}, {1, true, 11},  {-1, true, 2},  {700, false, 2},
      {-1, false, 17}, {1, false, 17},  {0, true, 0},   {-3, false, 9}, {5, true, 9},
  };
  for (const Change& c : changes) {
    uint32_t end = mid_symbol(b, 250);
    b.pre_start(end + static_cast<uint32_t>(c.offset), c.wide, c.code);
    b.tick();
  }

  // A second start replaces the first
  uint32_t end = mid_symbol(b, 250);
  b.pre_start(end + 13, false, 4);
  b.tick();
  b.run_cycles(20);
  b.pre_start(end + 2, true, 6);
  b.tick();

  // Stop in mid-symbol, start again from idle, then restart in one cycle
  mid_symbol(b, 1016 + 400);
  b.pre_stop();
  b.tick();
  b.run_cycles(50);
  b.pre_start(b.next_index() + 3, true, 8);
  b.tick();
  mid_symbol(b, 1016 + 600);
  b.pre_stop();
  b.pre_start(b.next_index() + 10, false, 13);
  b.tick();
  mid_symbol(b, 1016 + 100);
  b.pre_stop();
  b.tick();
  return b.end_case();
}

// Case: abort or reset in the middle of each kind of work, then exact results again
bool case_abort(Bench& b, bool use_reset) {
  b.begin_case(use_reset ? "reset in mid-symbol" : "abort in mid-symbol");
  auto interrupt = [&]() {
    if (use_reset) {
      b.reset(3);
    } else {
      b.abort();
      b.tick();
    }
    b.new_window(b.rng()(), Stream::kUniform);
  };

  // During accumulation
  uint32_t base = b.next_index() + 20;
  b.pre_start(base, true, 7);
  b.tick();
  mid_symbol(b, 1016 + 500);
  interrupt();

  // While a symbol leaves the bank
  base = b.next_index() + 20;
  b.pre_start(base, true, 1);
  b.tick();
  b.run_until(base + kSymbolSamples + 40);
  interrupt();

  // During a descriptor and a burst
  uint32_t start = b.next_index() + 100;
  b.queue_burst(random_burst(b.rng(), start, true, false));
  b.queue_burst(random_burst(b.rng(), start + 1024, true, false));
  b.run_cycles(3);
  interrupt();
  start = b.next_index() + 100;
  b.queue_burst(random_burst(b.rng(), start, false, true));
  b.run_until(start + 60);
  interrupt();

  // Clean work afterwards
  base = b.next_index() + 20;
  b.pre_start(base, false, 12);
  b.tick();
  mid_symbol(b, 300);
  uint32_t end = mid_symbol(b, 1016 + 300);
  b.pre_stop();
  b.tick();
  start = end + 50;
  for (int m = 0; m < 3; m++) b.queue_burst(random_burst(b.rng(), start + static_cast<uint32_t>(m * 256), false, false));
  b.run_until(start + 3 * 256 + 300);
  return b.end_case();
}

// Case: indices that wrap past 2^32 with uneven word spacing
bool case_wrap_and_gaps(Bench& b) {
  b.begin_case("index wrap and word gaps");
  b.abort();
  b.tick();
  b.new_window(0xFFFFF000u, Stream::kUniform);
  b.set_word_gaps(true);
  uint32_t base = b.next_index() + 33;
  b.pre_start(base, true, 16);
  b.tick();
  mid_symbol(b, 300);
  mid_symbol(b, 1016 + 300);
  uint32_t end = mid_symbol(b, 2 * 1016 + 300);
  b.pre_start(end + 7, false, 16);
  b.tick();
  uint32_t next = end + 7 + kSymbolSamples;
  for (int m = 0; m < 3; m++) {
    b.queue_burst(random_burst(b.rng(), next, true, m % 2 == 1));
    b.run_until(next - 600);
    next += kSymbolSamples;
  }
  b.run_until(next + 300);
  b.pre_stop();
  b.tick();
  b.set_word_gaps(false);
  return b.end_case();
}

// Case: rules broken on purpose raise the error flag until the next abort
bool case_errors(Bench& b) {
  b.begin_case("error flag on an overrun and on a late start");
  b.set_errors_expected(true);

  // A burst that completes while a wide symbol's taps are still leaving
  uint32_t base = b.next_index() + 20;
  b.pre_start(base, true, 10);
  b.tick();
  uint32_t end = mid_symbol(b, 500);
  b.run_until(end - 60);
  Burst early = random_burst(b.rng(), end + 20, false, false);
  early.slot = 0;
  b.queue_burst(early);
  b.run_until(end + 10);
  b.pre_stop();
  b.tick();
  b.run_until(end + 200);
  b.run_cycles(20);
  if (!b.error_flag()) b.fail("no error flag after an overrun");
  b.abort();
  b.tick();
  b.run_cycles(5);
  if (b.error_flag()) b.fail("error flag survives an abort");

  // A start whose base has already left the window
  b.run_cycles(40);
  b.pre_start(b.next_index() - 60, false, 3);
  b.tick();
  b.run_cycles(10);
  if (!b.error_flag()) b.fail("no error flag after a late start");
  b.abort();
  b.tick();
  b.set_errors_expected(false);
  b.run_cycles(5);
  if (b.error_flag()) b.fail("error flag survives an abort");
  return b.end_case();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  FILE* vectors = nullptr;
  uint32_t seed = 20251;
  for (int i = 1; i + 1 < argc; i++) {
    if (std::string(argv[i]) == "--seed") seed = static_cast<uint32_t>(std::stoul(argv[i + 1]));
    if (std::string(argv[i]) == "--vectors") {
      vectors = std::fopen(argv[i + 1], "w");
      if (!vectors) {
        std::printf("cannot write %s\n0 passed, 1 failed\n", argv[i + 1]);
        return 1;
      }
    }
  }
  int passed = 0;
  int failed = 0;
  {
    Bench bench(context.get(), seed);
    bench.set_vector_file(vectors);
    bench.new_window(1000, Stream::kUniform);
    bench.reset(4);
    std::printf("correlator bank bench\n");

    std::vector<std::function<bool()>> cases = {
        [&] { return case_wide_bases(bench); },
        [&] { return case_full_scale(bench); },
        [&] { return case_data(bench, true, false, 6); },
        [&] { return case_data(bench, true, true, 6); },
        [&] { return case_data(bench, false, false, 12); },
        [&] { return case_data(bench, false, true, 12); },
        [&] { return case_combined(bench, false, false, 7); },
        [&] { return case_combined(bench, true, true, 24); },
        [&] { return case_reconfigure(bench); },
        [&] { return case_abort(bench, false); },
        [&] { return case_abort(bench, true); },
        [&] { return case_wrap_and_gaps(bench); },
        [&] { return case_errors(bench); },
    };
    for (auto& run : cases) {
      bool ok = run() && !bench.watchdog_expired();
      ok ? passed++ : failed++;
      if (bench.watchdog_expired()) {
        std::printf("watchdog expired after %lld cycles\n", static_cast<long long>(bench.cycles()));
        break;
      }
    }
    std::printf("%lld cycles, %lld groups checked, results from %d to %d, largest first-beat latency %d cycles\n",
                static_cast<long long>(bench.cycles()), static_cast<long long>(bench.groups_checked()),
                bench.smallest(), bench.largest(), bench.max_latency());
  }
  if (vectors) std::fclose(vectors);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
