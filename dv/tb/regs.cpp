// Random register traffic against the register table

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "bench.h"
#include "tests.h"

namespace {

constexpr uint64_t kTimeRange = (uint64_t{1} << 40) - 1;
constexpr uint64_t kHalfRange = uint64_t{1} << 39;
constexpr uint64_t kFarMin = uint64_t{1} << 36;
constexpr uint64_t kFarMax = uint64_t{1} << 38;
constexpr uint64_t kUnitsPerCycle = 80;
constexpr uint64_t kSymbolUnits = 32512;
constexpr uint64_t kPnFallMin = 8;   // cycles from c_s to tap 31 of the first word's last chip
constexpr uint64_t kPnFallMax = 10;  // cycles from the last word's tap 0 to the enables' fall

using reg::Access;
using reg::find_register;
using reg::is_staging;
using reg::kRegisterCount;
using reg::kRegisters;
using reg::kStagingCount;
using reg::Register;

const char* register_name(uint32_t address) {
  if (address >= reg::kTxBuf1) return "TX buffer 1";
  if (address >= reg::kTxBuf0) return "TX buffer 0";
  const Register* r = find_register(address & ~3u);
  return r ? r->name : "unmapped";
}

// Staging registers as DESC_PUSH latches them
using Staging = std::array<uint32_t, kStagingCount>;

uint32_t& field(Staging& staging, uint32_t address) { return staging[(address - reg::kDTiming) / 4]; }
uint32_t field(const Staging& staging, uint32_t address) { return staging[(address - reg::kDTiming) / 4]; }

// Time from the first chip of the staged descriptor to its RMARKER
uint64_t lead_span(const Staging& staging) {
  return (static_cast<uint64_t>(field(staging, reg::kDPreamble) & 0x7FF) + 8) * kSymbolUnits;
}

uint64_t staged_time(const Staging& staging) {
  return (static_cast<uint64_t>(field(staging, reg::kDTimeHi) & 0xFF) << 32) | field(staging, reg::kDTimeLo);
}

// Push checks on staged fields, the repetition interval aside
bool fields_invalid(const Staging& staging, bool slot_on, bool repeat_mode) {
  uint32_t timing = field(staging, reg::kDTiming) & 3;
  if ((timing == 2 && !slot_on) || (timing == 3 && repeat_mode)) return true;
  uint32_t frame = field(staging, reg::kDFrame);
  uint32_t length = frame & 0x3FF;
  bool header = (frame >> 16) & 1;
  if (length == 1 || (header && length >= 1 && length <= 4)) return true;

  // Response block inside the PSDU, clear of the header and the FCS
  uint32_t response = field(staging, reg::kDResponse);
  if (response & AL_D_RESPONSE_ENABLE) {
    int offset = static_cast<int>((response & AL_D_RESPONSE_OFFSET_MASK) >> AL_D_RESPONSE_OFFSET_SHIFT);
    if (timing != 3 || offset + 12 > static_cast<int>(length) - 2 || (header && offset < 3)) return true;
  }
  uint32_t phy = field(staging, reg::kDPhy);
  if ((phy & 3) == 3 || ((phy >> 8) & 0x1F) > 17 || ((phy >> 16) & 0xFF) == 0) return true;
  uint32_t preamble = field(staging, reg::kDPreamble) & 0x7FF;
  if (preamble < 16 || preamble > 1024) return true;
  uint32_t sts = field(staging, reg::kDSts);
  if ((sts & 3) == 3 || ((sts >> 4) & 3) == 3) return true;
  return (field(staging, reg::kDScrambler) & 0x7FFF) == 0;
}

// Airtime of a valid staged descriptor in time units
uint64_t airtime(const Staging& staging) {
  uint64_t preamble = field(staging, reg::kDPreamble) & 0x7FF;
  uint32_t symbol_code = field(staging, reg::kDPhy) & 3;
  uint64_t symbol = symbol_code == 0 ? 512 : symbol_code == 1 ? 128 : 32;
  uint64_t phr_symbol = std::min<uint64_t>(4 * symbol, 512);
  uint32_t sts = field(staging, reg::kDSts);
  uint64_t segments = ((sts >> 4) & 3) == 0 ? 1 : ((sts >> 4) & 3) == 1 ? 2 : 4;
  uint64_t sts_chips = (sts & 3) == 0 ? 0 : 32768 * segments + 512 * (segments + 1);
  uint64_t length = field(staging, reg::kDFrame) & 0x3FF;
  uint64_t payload_chips = 0;
  if (length > 0) {
    uint64_t data = (8 * length + 5) / 6;
    uint64_t blocks = (data + 54) / 55;
    uint64_t coded = data + 8 * blocks;
    payload_chips = (6 * coded + 6) * symbol;
  }
  return 64 * (508 * (preamble + 8) + sts_chips + 78 * phr_symbol + payload_chips);
}

// One enabled stretch of the slot timer
struct TimerRun {
  uint64_t enable_cycle = 0;
  uint64_t enable_time = 0;
  uint64_t start = 0;
  uint32_t period = 0;
  int32_t correction = 0;
  uint32_t seed = 0;
  bool jitter = false;
  uint32_t width = 0;
  bool far = false;  // S_0 so far ahead that no slot start is reached and slot frames are never late
};

uint64_t slot_start(const TimerRun& run, uint64_t k) {
  __int128 step = static_cast<__int128>(k) * run.period;
  __int128 product = step * run.correction;
  __int128 whole = product / (static_cast<__int128>(1) << 32);
  if (product < 0 && whole * (static_cast<__int128>(1) << 32) != product) whole -= 1;
  return static_cast<uint64_t>(static_cast<__int128>(run.start) + step + whole) & kTimeRange;
}

uint64_t reach_cycle(const TimerRun& run, uint64_t k) {
  uint64_t distance = (slot_start(run, k) - run.enable_time) & kTimeRange;
  return run.enable_cycle + (distance + kUnitsPerCycle - 1) / kUnitsPerCycle;
}

// Index of the first slot start offered in a cycle
uint64_t offered_index(const TimerRun& run, uint64_t cycle) {
  uint64_t k = 0;
  while (k < 100000 && reach_cycle(run, k) + kSlotStepLatency <= cycle) k++;
  return k;
}

uint32_t slot_jitter(const TimerRun& run, uint64_t k) {
  if (!run.jitter) return 0;
  uint32_t x = run.seed & 0xFFFF;
  for (uint64_t i = 0; i < k; i++) {
    uint32_t taps = x & 0xB400;
    uint32_t parity = 0;
    while (taps) {
      parity ^= taps & 1;
      taps >>= 1;
    }
    x = ((x << 1) & 0xFFFF) | parity;
  }
  uint32_t keep = run.width >= 16 ? 0xFFFF : (1u << run.width) - 1;
  return x & keep;
}

struct QueueEntry {
  int buffer = 0;
  uint32_t timing = 1;
  uint64_t t_r = 0;  // at time: T_s + T_antd
  uint32_t slot_offset = 0;
  uint32_t antd = 0;
  bool response = false;
};

struct Completion {
  int status = 0;
  int buffer = 0;
  uint32_t seq = 0;
  uint64_t timestamp = 0;
};

struct State {
  uint32_t irq = 0;
  uint32_t irq_enable = 0;
  uint32_t error = 0;
  uint32_t time_load_lo = 0;
  uint32_t time_load_hi = 0;
  uint32_t seq_next = 0;
  uint32_t systime_copy = 0;

  // Slot timer
  bool slot_on = false;
  uint32_t slot_fields = 0;
  uint32_t slot_start_lo = 0;
  uint32_t slot_start_hi = 0;
  uint32_t slot_period = 0;
  uint32_t slot_correction = 0;
  uint32_t slot_seed = 0;
  TimerRun run;
  uint32_t next_copy = 0;
  bool next_copied = false;  // a SLOT_NEXT_LO read in this run

  // Test modes
  uint32_t mode = 0;
  bool active = false;
  uint32_t test_cw = 0;
  uint32_t test_pn = 0;
  uint32_t test_repeat = 0;
  uint32_t taken_repeat = 0;
  bool repeat_wait = false;
  uint64_t mode_entry = 0;

  // Descriptors, frames and records
  Staging staged{};
  std::deque<QueueEntry> queue;
  bool armed = false;
  QueueEntry armed_entry;
  uint32_t armed_seq = 0;
  bool decided = false;
  std::deque<Completion> records;
  int record_drops = 0;
  int quiet_drops = 0;  // drops with IRQ_STATUS.DONE clear
  int error_repeats = 0;
  std::array<int, 2> refs{};
  bool hold = false;
  bool response = false;  // a response queued or armed
  bool latched = false;   // its window outcome is latched
};

bool busy(const State& s) { return !s.queue.empty() || s.armed || s.hold || s.active; }

bool slot_frame_waiting(const State& s) {
  for (const QueueEntry& e : s.queue)
    if (e.timing == 2) return true;
  return s.armed && s.armed_entry.timing == 2 && !s.decided;
}

// Every ERROR event sets IRQ_STATUS.ERROR, also when its bit is already set
void set_error(State& s, uint32_t bit) {
  if ((s.error & bit) && !(s.irq & reg::kIrqError)) s.error_repeats++;
  s.error |= bit;
  s.irq |= reg::kIrqError;
}

// A record stored in the FIFO, or dropped when it is full without DONE
void write_record(State& s, const Completion& record) {
  if (s.records.size() < 8) {
    s.records.push_back(record);
    s.irq |= reg::kIrqDone;
  } else {
    if (!(s.irq & reg::kIrqDone)) s.quiet_drops++;
    set_error(s, reg::kErrRecordOvf);
    s.record_drops++;
  }
  s.refs[static_cast<size_t>(record.buffer)]--;
}

struct Stats {
  int accesses = 0;
  int reads = 0;
  int writes = 0;
  int errors = 0;
  int bad_access = 0;
  int ignored_writes = 0;
  int pushes_taken = 0;
  int push_full = 0;
  int push_invalid = 0;
  int push_interval = 0;
  int response_pushes = 0;
  int response_busy = 0;
  int no_poll = 0;
  int cancels = 0;
  int repeat_pushes = 0;
  int time_taken = 0;
  int time_refused = 0;
  int slot_taken = 0;
  int slot_refused = 0;
  int mode_entries = 0;
  int mode_refused = 0;
  int aborts = 0;
  int flushes = 0;
  int records = 0;
  int popped = 0;
  int owned_refusals = 0;
  int buffer_accesses = 0;
  int resets = 0;
  int held = 0;
  int noise = 0;
  int owned_bad_access = 0;
  int narrow_repeat_pushes = 0;
  int narrow_buffer_reads = 0;
  int held_arms = 0;
  int irq_checks = 0;
  int abort_requests = 0;
  int owned_edges = 0;
  int empty_record_reads = 0;
  int write_only_reads = 0;
  int next_hi_before_copy = 0;
};

struct Alternative {
  uint32_t value;
  uint32_t mask;
  uint32_t copy;  // what a SYSTIME_LO or SLOT_NEXT_LO read copies into its high register
};

class Model {
 public:
  explicit Model(Bench& bench) : bench_(bench) {}

  void reset(uint64_t epoch, uint64_t reset_start);
  void settle(uint64_t cycle);
  bool pending() const { return !events_.empty(); }
  bool open_at(uint64_t cycle) const;
  uint64_t pending_until() const;
  const State& state() const { return state_; }
  Stats& stats() { return stats_; }
  uint64_t time_at(uint64_t cycle) const;
  void check(const Beat& beat);
  void check_irq_line();
  void check_outputs();
  int record_drops() const { return drops_ + state_.record_drops; }
  int quiet_drops() const { return quiet_drops_ + state_.quiet_drops; }
  int error_repeats() const { return repeats_ + state_.error_repeats; }

 private:
  // An event is seen by reads from a cycle in [first, last]. PN events take that cycle from the
  // enables' fall, max(fall, floor) + extra, once the bench has passed it.
  using Action = std::function<void(State&, uint64_t)>;  // state, cycle from which reads see it
  struct Event {
    uint64_t first;
    uint64_t last;
    Action apply;
    bool pn = false;
    uint64_t floor = 0;
    uint64_t extra = 0;
  };
  struct Epoch {
    uint64_t from;
    uint64_t time;
  };

  void schedule(uint64_t first, uint64_t last, Action apply);
  void schedule_pn(uint64_t floor, uint64_t extra, Action apply);
  void schedule_arm(uint64_t arm_cycle);
  void schedule_arm_after_pn(uint64_t floor);
  void resolve_pn();
  void expect_response(const Beat& beat, bool error, const char* reason);
  void read_register(const Beat& beat, const Register& r);
  bool write_register(const Register& r, uint32_t value, uint64_t cycle);
  void buffer_access(const Beat& beat, uint32_t address, bool aligned, bool owned_before);
  void control(uint32_t value, uint64_t cycle);
  bool push(uint64_t cycle);

 public:
  void cancel(uint64_t cycle);

 private:
  void schedule_cancel(uint64_t arm_cycle);
  bool slot_control(uint32_t value, uint64_t cycle);
  bool test_control(uint32_t value, uint64_t cycle);
  void leave_mode(uint64_t cycle);
  std::vector<Alternative> alternatives(const State& s, uint32_t address, uint64_t cycle) const;
  std::string describe(const Beat& beat) const;

  Bench& bench_;
  State state_;
  std::vector<Event> events_;
  std::vector<Epoch> epochs_;
  std::array<uint8_t, 2048> buffers_{};
  std::vector<std::pair<uint64_t, uint64_t>> output_windows_;
  Stats stats_;
  uint64_t arm_free_from_ = 0;  // first cycle after the last abort's hold
  bool pn_leaving_ = false;     // PN left, enables not yet seen to fall
  uint64_t pn_leave_cycle_ = 0;
  uint64_t pn_fall_latest_ = 0;
  int drops_ = 0;
  int quiet_drops_ = 0;
  int repeats_ = 0;
};

void Model::reset(uint64_t epoch, uint64_t reset_start) {
  drops_ += state_.record_drops;
  quiet_drops_ += state_.quiet_drops;
  repeats_ += state_.error_repeats;
  state_ = State();
  events_.clear();
  arm_free_from_ = 0;
  pn_leaving_ = false;
  epochs_.assign(1, {epoch, 0});
  for (auto& window : output_windows_) window.second = std::min(window.second, reset_start + 1);
}

uint64_t Model::time_at(uint64_t cycle) const {
  for (size_t i = epochs_.size(); i-- > 0;) {
    if (cycle >= epochs_[i].from) return (epochs_[i].time + kUnitsPerCycle * (cycle - epochs_[i].from)) & kTimeRange;
  }
  return 0;
}

// Fix the PN events on the cycle in which tx_en falls after the leaving write
void Model::resolve_pn() {
  if (!pn_leaving_) return;
  uint64_t fall = 0;
  bool seen = false;
  for (const auto& edge : bench_.enable_edges(0)) {
    if (!edge.second && edge.first > pn_leave_cycle_) {
      fall = edge.first;
      seen = true;
      break;
    }
  }
  if (seen && fall > pn_fall_latest_)
    bench_.fail("PN enables fall in cycle %llu, after the bound of cycle %llu", static_cast<unsigned long long>(fall),
                static_cast<unsigned long long>(pn_fall_latest_));

  // Without the edge the fall is no earlier than the cycle the bench has not yet monitored
  uint64_t known = seen ? fall : bench_.cycle();
  for (Event& e : events_) {
    if (!e.pn) continue;
    uint64_t at = std::max(known, e.floor) + e.extra;
    if (seen) {
      e.first = at;
      e.last = at;
      e.pn = false;
    } else {
      e.first = std::max(e.first, at);
    }
  }
  if (seen) pn_leaving_ = false;
  std::stable_sort(events_.begin(), events_.end(), [](const Event& a, const Event& b) { return a.first < b.first; });
}

// Apply the events that every read from this cycle on sees
void Model::settle(uint64_t cycle) {
  resolve_pn();
  while (!events_.empty() && events_.front().last <= cycle) {
    Event e = events_.front();
    events_.erase(events_.begin());
    e.apply(state_, e.first);
  }
}

bool Model::open_at(uint64_t cycle) const {
  for (const Event& e : events_)
    if (e.first <= cycle) return true;
  return false;
}

uint64_t Model::pending_until() const {
  uint64_t until = 0;
  for (const Event& e : events_) until = std::max(until, e.last);
  return until;
}

void Model::schedule(uint64_t first, uint64_t last, Action apply) {
  auto at = std::find_if(events_.begin(), events_.end(), [&](const Event& e) { return e.first > first; });
  events_.insert(at, Event{first, last, std::move(apply)});
}

// Seen from max(fall, floor) + extra, with the fall between its bounds until the bench shows it
void Model::schedule_pn(uint64_t floor, uint64_t extra, Action apply) {
  Event e{0, 0, std::move(apply)};
  e.pn = true;
  e.floor = floor;
  e.extra = extra;
  uint64_t earliest = std::max(state_.mode_entry + kPnStartDelay + kPnFallMin, pn_leave_cycle_ + 1);
  e.first = std::max(earliest, floor) + extra;
  e.last = std::max(pn_fall_latest_, floor) + extra;
  auto at = std::find_if(events_.begin(), events_.end(), [&](const Event& x) { return x.first > e.first; });
  events_.insert(at, std::move(e));
}

// Arm the queue head. No window outcome reaches these cases, so a response at the head waits with
// everything behind it.
void arm_head(State& s, uint64_t /*seen*/) {
  if (s.armed || s.queue.empty() || s.queue.front().response) return;
  s.armed_entry = s.queue.front();
  s.queue.pop_front();
  s.armed = true;
  s.armed_seq = s.seq_next;
  s.seq_next = (s.seq_next + 1) & 0xFF;
  s.decided = false;
}

// A slot frame takes the pair offered in its arm cycle
void decide_head(State& s, uint64_t seen) {
  if (!s.armed || s.decided) return;
  QueueEntry& e = s.armed_entry;
  if (e.timing == 2) {
    uint64_t k = offered_index(s.run, seen - 1 - kDecideLatency);
    e.t_r = (slot_start(s.run, k) + e.slot_offset + slot_jitter(s.run, k) + e.antd) & kTimeRange;
  }
  s.decided = true;
}

// An arm in a known cycle, seen from the next one
void Model::schedule_arm(uint64_t arm_cycle) {
  schedule(arm_cycle + 1, arm_cycle + 1, arm_head);
  schedule(arm_cycle + 1 + kDecideLatency, arm_cycle + 1 + kDecideLatency, decide_head);
}

// An arm in the cycle in which PN's enables fall, or when the abort hold ends if that is later
void Model::schedule_arm_after_pn(uint64_t floor) {
  schedule_pn(floor, 1, arm_head);
  schedule_pn(floor, 1 + kDecideLatency, decide_head);
}

std::string Model::describe(const Beat& beat) const {
  char text[200];
  uint32_t address = beat.addr & 0xFFF;
  unsigned long long cycle = static_cast<unsigned long long>(beat.data_cycle);
  if (beat.write)
    std::snprintf(text, sizeof text, "write of 0x%08x to %s (0x%03x, HSIZE %d) with data phase in cycle %llu", beat.wdata,
                  register_name(address), address, beat.size, cycle);
  else
    std::snprintf(text, sizeof text, "read of %s (0x%03x, HSIZE %d) with data phase in cycle %llu", register_name(address),
                  address, beat.size, cycle);
  return text;
}

void Model::expect_response(const Beat& beat, bool error, const char* reason) {
  if (error) stats_.errors++;
  if (beat.error != error)
    bench_.fail("%s: expected %s (%s), got %s", describe(beat).c_str(), error ? "ERROR" : "OKAY", reason,
                beat.error ? "ERROR" : "OKAY");
}

// Check one finished beat and apply it. The bench gives the last cycle of the data phase, and a
// transfer takes effect in the first ERROR cycle; a TX buffer access checks ownership in its first
// data-phase cycle and in its address phase.
void Model::check(const Beat& beat) {
  uint64_t d = beat.data_cycle;
  bool transfer = beat.trans == kNonSeq || beat.trans == kSeq;
  if (!beat.sel || !transfer) {
    settle(d);
    stats_.noise++;
    return;
  }
  stats_.accesses++;
  if (beat.write) stats_.writes++;
  else stats_.reads++;

  uint32_t address = beat.addr & 0xFFF;
  bool aligned = beat.size <= 2 && (address & ((1u << beat.size) - 1)) == 0;
  if (address >= reg::kTxBuf0) {
    uint64_t first = d - static_cast<uint64_t>(beat.waits);
    settle(first - 1);
    int buffer = address >= reg::kTxBuf1 ? 1 : 0;
    bool owned_before = state_.refs[static_cast<size_t>(buffer)] > 0;
    settle(first);
    buffer_access(beat, address, aligned, owned_before);
    return;
  }
  d = beat.error ? d - 1 : d;
  settle(d);

  // Unaligned, too wide, unmapped or narrow writes
  const Register* r = find_register(address & ~3u);
  if (!aligned || !r || (beat.write && beat.size != 2)) {
    expect_response(beat, true, "BAD_ACCESS");
    set_error(state_, reg::kErrBadAccess);
    stats_.bad_access++;
    if ((address & ~3u) == reg::kDescPush && beat.write && state_.repeat_wait) stats_.narrow_repeat_pushes++;
    return;
  }

  if (!beat.write) {
    read_register(beat, *r);
    return;
  }
  bool error = write_register(*r, beat.wdata, d);
  expect_response(beat, error, error ? "refused write" : "write");
}

std::vector<Alternative> Model::alternatives(const State& s, uint32_t address, uint64_t cycle) const {
  auto exact = [](uint32_t value) { return std::vector<Alternative>{{value, 0xFFFFFFFF, 0}}; };
  switch (address) {
    case reg::kId:
      return exact(0x414C5558);
    case reg::kVersion:
      return exact(0x00010004);
    case reg::kCtrl:
    case reg::kTimeLoad:
    case reg::kDescPush:
    case reg::kRecPop:
      return exact(0);
    case reg::kStatus: {
      uint32_t value = busy(s) ? 1 : 0;
      value |= static_cast<uint32_t>(s.queue.size()) << 1;
      value |= static_cast<uint32_t>(s.records.size()) << 4;
      for (int e = 0; e < 3; e++)
        if (bench_.enable_at(e, cycle)) value |= 1u << (8 + e);
      if (s.refs[0] > 0) value |= 1u << 11;
      if (s.refs[1] > 0) value |= 1u << 12;
      if (s.slot_on) value |= 1u << 13;
      if (s.active) value |= 1u << 14;
      if (s.response) value |= reg::kStatusResponse;
      return exact(value);
    }
    case reg::kIrqStatus:
      return exact(s.irq);
    case reg::kIrqEnable:
      return exact(s.irq_enable);
    case reg::kError:
      return exact(s.error);
    case reg::kSystimeLo: {
      uint64_t t = time_at(cycle);
      return {{static_cast<uint32_t>(t), 0xFFFFFFFF, static_cast<uint32_t>(t >> 32) & 0xFF}};
    }
    case reg::kSystimeHi:
      return exact(s.systime_copy);
    case reg::kTimeLoadLo:
      return exact(s.time_load_lo);
    case reg::kTimeLoadHi:
      return exact(s.time_load_hi);
    case reg::kSeqNext:
      return exact(s.seq_next);
    case reg::kSlotCtrl:
      return exact((s.slot_on ? 1u : 0u) | s.slot_fields);
    case reg::kSlotStartLo:
      return exact(s.slot_start_lo);
    case reg::kSlotStartHi:
      return exact(s.slot_start_hi);
    case reg::kSlotPeriod:
      return exact(s.slot_period);
    case reg::kSlotCorr:
      return exact(s.slot_correction);
    case reg::kSlotJitterSeed:
      return exact(s.slot_seed);
    case reg::kSlotNextLo: {
      // The first pair is offered from SLOT_READY_LATENCY cycles after the enabling write
      if (!s.slot_on || cycle < s.run.enable_cycle + kSlotReadyLatency) return exact(0);
      uint64_t k = offered_index(s.run, cycle);
      uint64_t start = slot_start(s.run, k);
      uint32_t copy = static_cast<uint32_t>((start >> 32) & 0xFF) | static_cast<uint32_t>((k & 0xFFFFFF) << 8);
      return {{static_cast<uint32_t>(start), 0xFFFFFFFF, copy}};
    }
    case reg::kSlotNextHi:
      return exact(s.slot_on ? s.next_copy : 0);
    case reg::kTestCtrl:
      return exact(s.mode | (s.active ? 0x10u : 0u));
    case reg::kTestCw:
      return exact(s.test_cw);
    case reg::kTestPn:
      return exact(s.test_pn);
    case reg::kTestRepeat:
      return exact(s.test_repeat);
    case reg::kQueueStatus:
      return exact(static_cast<uint32_t>(s.queue.size()));
    case reg::kRecStatus:
    case reg::kRecTsLo:
    case reg::kRecTsHi: {
      // Every field reads 0 while the FIFO is empty
      if (s.records.empty()) return exact(0);
      const Completion& head = s.records.front();
      if (address == reg::kRecTsLo) return exact(static_cast<uint32_t>(head.timestamp));
      if (address == reg::kRecTsHi) return exact(static_cast<uint32_t>(head.timestamp >> 32) & 0xFF);
      return exact(1u | (static_cast<uint32_t>(head.status) << 1) | (static_cast<uint32_t>(head.buffer) << 4) |
                   (head.seq << 8));
    }
    default:
      break;
  }
  if (address >= reg::kDStsKey0 && address <= reg::kDStsKey3) return exact(0);
  if (is_staging(address)) return exact(field(s.staged, address));
  bench_.fail("register 0x%03x has no read rule in the model", address);
  return {{0, 0, 0}};
}

// Reads return the state of their data-phase cycle. The events that a read may or may not see
// are those still open in that cycle, taken in any order their windows allow.
void Model::read_register(const Beat& beat, const Register& r) {
  uint64_t d = beat.data_cycle;
  expect_response(beat, false, "read");

  std::vector<const Event*> open_events;
  for (const Event& e : events_)
    if (e.first <= d) open_events.push_back(&e);
  size_t count = std::min<size_t>(open_events.size(), 12);
  std::vector<uint32_t> subsets;
  for (uint32_t subset = 0; subset < (1u << count); subset++) {
    bool possible = true;
    for (size_t i = 0; i < count && possible; i++) {
      if (!(subset >> i & 1)) continue;
      for (size_t j = 0; j < count; j++)
        if (!(subset >> j & 1) && open_events[j]->last < open_events[i]->first) possible = false;
    }
    if (possible) subsets.push_back(subset);
  }

  bool matched = false;
  Alternative hit{0, 0, 0};
  Alternative shown{0, 0, 0};
  bool have_shown = false;
  for (uint32_t subset : subsets) {
    State s = state_;
    for (size_t i = 0; i < count; i++)
      if (subset >> i & 1) open_events[i]->apply(s, open_events[i]->first);
    for (const Alternative& alt : alternatives(s, r.address, d)) {
      if (!have_shown) {
        shown = alt;
        have_shown = true;
      }
      if (((beat.rdata ^ alt.value) & alt.mask) == 0) {
        matched = true;
        hit = alt;
        break;
      }
    }
    if (matched) break;
  }
  if (!matched) {
    bench_.fail("%s: read 0x%08x, expected 0x%08x under mask 0x%08x", describe(beat).c_str(), beat.rdata, shown.value,
                shown.mask);
    hit = shown;
  }

  // Copies into the high registers
  if (r.address == reg::kSystimeLo) state_.systime_copy = hit.copy;
  if (r.address == reg::kSlotNextLo && state_.slot_on) {
    state_.next_copy = hit.copy;
    state_.next_copied = true;
  }

  // Reads whose value the specification gives for an empty FIFO, a write-only register or a new run
  bool record = r.address >= reg::kRecStatus && r.address <= reg::kRecTsHi;
  if (record && state_.records.empty()) stats_.empty_record_reads++;
  if (r.access == Access::kWriteOnly) stats_.write_only_reads++;
  if (r.address == reg::kSlotNextHi && state_.slot_on && !state_.next_copied) stats_.next_hi_before_copy++;
}

void Model::buffer_access(const Beat& beat, uint32_t address, bool aligned, bool owned_before) {
  int buffer = address >= reg::kTxBuf1 ? 1 : 0;
  bool owned_now = state_.refs[static_cast<size_t>(buffer)] > 0;
  bool owned = owned_before || owned_now;
  if (owned_before != owned_now) stats_.owned_edges++;
  stats_.buffer_accesses++;

  // The access check comes before ownership
  if (!aligned) {
    expect_response(beat, true, "BAD_ACCESS");
    set_error(state_, reg::kErrBadAccess);
    stats_.bad_access++;
    if (owned) stats_.owned_bad_access++;
    return;
  }
  if (owned) {
    expect_response(beat, true, "BUF_OWNED");
    if (!beat.write && beat.rdata != 0)
      bench_.fail("%s: owned buffer read returns 0x%08x, expected 0", describe(beat).c_str(), beat.rdata);
    set_error(state_, reg::kErrBufOwned);
    stats_.owned_refusals++;
    return;
  }
  expect_response(beat, false, "buffer access");

  // Bytes on their lanes, little-endian; a read of any size returns the whole word
  size_t word = 1024 * static_cast<size_t>(buffer) + (address & 0x3FC);
  uint32_t lane = address & 3;
  uint32_t bytes = 1u << beat.size;
  if (beat.write) {
    for (uint32_t j = lane; j < lane + bytes; j++) buffers_[word + j] = static_cast<uint8_t>(beat.wdata >> (8 * j));
    return;
  }
  if (beat.size < 2) stats_.narrow_buffer_reads++;
  for (uint32_t j = 0; j < 4; j++) {
    if (static_cast<uint8_t>(beat.rdata >> (8 * j)) != buffers_[word + j]) {
      bench_.fail("%s: byte lane %u reads 0x%02x, expected 0x%02x%s", describe(beat).c_str(), j,
                  static_cast<uint8_t>(beat.rdata >> (8 * j)), buffers_[word + j],
                  j >= lane && j < lane + bytes ? "" : " (a lane outside the access)");
      break;
    }
  }
}

// Returns true when the write must get an ERROR response
bool Model::write_register(const Register& r, uint32_t value, uint64_t cycle) {
  State& s = state_;
  switch (r.address) {
    case reg::kCtrl:
      control(value, cycle);
      return false;
    case reg::kIrqStatus:
      s.irq &= ~(value & reg::kIrqAll);
      return false;
    case reg::kIrqEnable:
      s.irq_enable = value & reg::kIrqAll;
      return false;
    case reg::kError:
      s.error &= ~(value & reg::kErrAll);
      return false;
    case reg::kTimeLoadLo:
      s.time_load_lo = value & r.mask;
      return false;
    case reg::kTimeLoadHi:
      s.time_load_hi = value & r.mask;
      return false;
    case reg::kTimeLoad:
      if (busy(s) || s.slot_on) {
        set_error(s, reg::kErrTimeLoadBusy);
        stats_.time_refused++;
      } else {
        epochs_.push_back({cycle + 1, (static_cast<uint64_t>(s.time_load_hi) << 32) | s.time_load_lo});
        stats_.time_taken++;
      }
      return false;
    case reg::kSeqNext:
      s.seq_next = value & r.mask;
      return false;
    case reg::kSlotCtrl:
      return slot_control(value, cycle);
    case reg::kSlotStartLo:
    case reg::kSlotStartHi:
    case reg::kSlotPeriod:
    case reg::kSlotCorr:
    case reg::kSlotJitterSeed: {
      if (s.slot_on) {
        set_error(s, reg::kErrSlotRefused);
        stats_.slot_refused++;
        return true;
      }
      uint32_t kept = value & r.mask;
      if (r.address == reg::kSlotStartLo) s.slot_start_lo = kept;
      if (r.address == reg::kSlotStartHi) s.slot_start_hi = kept;
      if (r.address == reg::kSlotPeriod) s.slot_period = kept;
      if (r.address == reg::kSlotCorr) s.slot_correction = kept;
      if (r.address == reg::kSlotJitterSeed) s.slot_seed = kept;
      return false;
    }
    case reg::kTestCtrl:
      return test_control(value, cycle);
    case reg::kTestCw:
      s.test_cw = value & r.mask;
      return false;
    case reg::kTestPn:
      s.test_pn = value & r.mask;
      return false;
    case reg::kTestRepeat:
      s.test_repeat = value;
      return false;
    case reg::kDescPush:
      return push(cycle);
    case reg::kRecPop:
      if (!s.records.empty()) {
        s.records.pop_front();
        stats_.popped++;
      }
      return false;
    default:
      break;
  }
  if (is_staging(r.address)) {
    field(s.staged, r.address) = value & r.mask;
    return false;
  }

  // Read-only registers ignore writes
  if (r.access != Access::kReadOnly) bench_.fail("register %s has no write rule in the model", r.name);
  stats_.ignored_writes++;
  return false;
}

void Model::control(uint32_t value, uint64_t cycle) {
  State& s = state_;
  bool abort = value & 1;
  bool flush = value & 2;
  uint64_t applied = cycle + 1;
  int aborted = 0;

  // Abort: busy from c_a + 1 to c_a + ABORT_HOLD - 1, the armed frame, and a stop request in
  // repeated-frame mode, which leaves the mode at once because no repeated descriptor is armed
  if (abort) {
    stats_.aborts++;
    arm_free_from_ = applied + kAbortHold;
    schedule(applied + 1, applied + 1, [](State& x, uint64_t) { x.hold = true; });
    schedule(applied + kAbortHold, applied + kAbortHold, [](State& x, uint64_t) { x.hold = false; });
    if (s.armed) {
      Completion record;
      record.status = reg::kRecAborted;
      record.buffer = s.armed_entry.buffer;
      record.seq = s.armed_seq;
      record.timestamp = s.armed_entry.timing == 2 && !s.decided ? 0 : s.armed_entry.t_r;
      schedule(applied + 2, applied + 2, [record](State& x, uint64_t) {
        x.armed = false;
        write_record(x, record);
      });
      aborted = 1;
      stats_.records++;
    }
    if (s.mode == reg::kModeRepeat) {
      s.mode = 0;
      s.repeat_wait = false;
      s.active = false;
    }
  }

  // Flush: the queue empties in c_a and its records follow one per cycle
  if (flush) {
    stats_.flushes++;
    std::vector<Completion> flushed;
    for (const QueueEntry& e : s.queue) {
      Completion record;
      record.status = reg::kRecFlushed;
      record.buffer = e.buffer;
      flushed.push_back(record);
    }
    bool response = std::any_of(s.queue.begin(), s.queue.end(), [](const QueueEntry& e) { return e.response; });
    if (!flushed.empty())
      schedule(applied + 1, applied + 1, [response](State& x, uint64_t) {
        x.queue.clear();
        if (response) {
          x.response = false;
          x.latched = false;
        }
      });
    for (size_t i = 0; i < flushed.size(); i++) {
      uint64_t seen = applied + 2 + static_cast<uint64_t>(aborted) + i;
      Completion record = flushed[i];
      schedule(seen, seen, [record](State& x, uint64_t) { write_record(x, record); });
      stats_.records++;
    }
  }

  // Queued descriptors are armed again when the hold ends, unless CW or PN holds them longer
  bool test_output = s.active && (s.mode == reg::kModeCw || s.mode == reg::kModePn);
  if (abort && !flush && !s.queue.empty() && !test_output) {
    if (!s.queue.front().response) schedule_arm(arm_free_from_);
    else if (s.latched) schedule_cancel(arm_free_from_);
  }
}

bool Model::push(uint64_t cycle) {
  State& s = state_;
  if (s.queue.size() >= 4) {
    set_error(s, reg::kErrPushFull);
    stats_.push_full++;
    return true;
  }
  if (s.repeat_wait) stats_.repeat_pushes++;
  bool invalid = fields_invalid(s.staged, s.slot_on, s.mode == reg::kModeRepeat);
  if (!invalid && s.repeat_wait && s.taken_repeat < airtime(s.staged)) {
    invalid = true;
    stats_.push_interval++;
  }
  if (invalid) {
    set_error(s, reg::kErrPushInvalid);
    stats_.push_invalid++;
    return true;
  }
  uint32_t timing = field(s.staged, reg::kDTiming) & 3;
  if (timing == 3 && s.response) {
    set_error(s, reg::kErrResponseBusy);
    stats_.response_busy++;
    return true;
  }
  if (s.repeat_wait)
    bench_.fail("traffic let a repeated descriptor through in cycle %llu", static_cast<unsigned long long>(cycle));

  // Latch the staged fields
  QueueEntry e;
  e.buffer = static_cast<int>((field(s.staged, reg::kDFrame) >> 12) & 1);
  e.timing = field(s.staged, reg::kDTiming) & 3;
  e.antd = field(s.staged, reg::kDAntd) & 0xFFFF;
  e.slot_offset = field(s.staged, reg::kDSlotOffset);
  e.t_r = (staged_time(s.staged) + e.antd) & kTimeRange;
  e.response = timing == 3;
  if (e.response) {
    s.response = true;
    stats_.response_pushes++;
  }
  bool idle_before = !s.armed && s.queue.empty() && !s.active && !s.hold;
  s.queue.push_back(e);
  s.refs[static_cast<size_t>(e.buffer)]++;
  stats_.pushes_taken++;

  // On an idle transmitter the arm follows at once, or when an abort's hold or the slot timer's
  // first pair allows it
  if (idle_before) {
    uint64_t arm = std::max(cycle + kArmLatency, arm_free_from_);
    if (arm > cycle + kArmLatency) stats_.held_arms++;
    if (e.timing == 2) arm = std::max(arm, s.run.enable_cycle + kSlotReadyLatency);
    schedule_arm(arm);
  }
  return false;
}

// A cancel latched in a given cycle. A response alone at the head of an idle transmitter is armed
// POLL_ARM_LATENCY later, and one behind an armed frame when an abort ends that frame.
void Model::cancel(uint64_t cycle) {
  State& s = state_;
  s.latched = true;
  if (!s.armed && !s.queue.empty() && s.queue.front().response) schedule_cancel(cycle + kPollArmLatency);
  stats_.cancels++;
}

// NO_POLL in the cycle after the decision, then the descriptors behind it armed after that record
void Model::schedule_cancel(uint64_t arm) {
  uint64_t decision = arm + kDecideLatency;
  schedule(arm + 1, arm + 1, [](State& x, uint64_t) {
    if (x.armed || x.queue.empty() || !x.queue.front().response) return;
    x.armed_entry = x.queue.front();
    x.queue.pop_front();
    x.armed = true;
    x.armed_seq = x.seq_next;
    x.seq_next = (x.seq_next + 1) & 0xFF;
    x.decided = false;
  });
  schedule(decision + 1, decision + 1, decide_head);
  schedule(decision + 2, decision + 2, [](State& x, uint64_t) {
    if (!x.armed || !x.armed_entry.response) return;
    Completion record;
    record.status = reg::kRecNoPoll;
    record.buffer = x.armed_entry.buffer;
    record.seq = x.armed_seq;
    record.timestamp = 0;
    x.armed = false;
    x.response = false;
    x.latched = false;
    write_record(x, record);
  });
  schedule(decision + 2, decision + 9, arm_head);
  schedule(decision + 2 + kDecideLatency, decision + 9 + kDecideLatency, decide_head);
  stats_.records++;
  stats_.no_poll++;
}

bool Model::slot_control(uint32_t value, uint64_t cycle) {
  State& s = state_;
  bool enable = value & 1;
  uint32_t fields = value & 0x1F02;
  auto refuse = [&]() {
    set_error(s, reg::kErrSlotRefused);
    stats_.slot_refused++;
    return true;
  };

  // Timer on
  if (s.slot_on) {
    if (enable) return fields == s.slot_fields ? false : refuse();
    if (slot_frame_waiting(s)) return refuse();
    s.slot_on = false;
    s.slot_fields = fields;
    s.next_copy = 0;
    return false;
  }

  // Timer off
  if (!enable) {
    s.slot_fields = fields;
    return false;
  }
  uint64_t start = (static_cast<uint64_t>(s.slot_start_hi) << 32) | s.slot_start_lo;
  uint64_t now = time_at(cycle);
  uint64_t ahead = (start - now) & kTimeRange;
  bool jitter = value & 2;
  uint32_t width = (value >> 8) & 0x1F;
  if (s.slot_period < kSlotPeriodMin || ahead < kSlotEnableLead * kUnitsPerCycle || ahead >= kHalfRange ||
      (jitter && (s.slot_seed == 0 || width > 16)))
    return refuse();
  s.slot_on = true;
  s.slot_fields = fields;
  s.next_copy = 0;
  s.next_copied = false;
  s.run = TimerRun();
  s.run.enable_cycle = cycle;
  s.run.enable_time = now;
  s.run.start = start;
  s.run.period = s.slot_period;
  s.run.correction = static_cast<int32_t>(s.slot_correction);
  s.run.seed = s.slot_seed;
  s.run.jitter = jitter;
  s.run.width = width;
  s.run.far = ahead >= kFarMin && ahead <= kFarMax;
  stats_.slot_taken++;
  return false;
}

bool Model::test_control(uint32_t value, uint64_t cycle) {
  State& s = state_;
  uint32_t mode = value & 3;
  if (mode == 0) {
    if (s.mode != 0) leave_mode(cycle);
    return false;
  }
  if (mode == s.mode) return false;
  if (s.mode != 0 || busy(s) || (mode == reg::kModePn && (s.test_pn & 0x7FFF) == 0)) {
    set_error(s, reg::kErrModeRefused);
    stats_.mode_refused++;
    return true;
  }

  // Entry takes the test registers
  s.mode = mode;
  s.active = true;
  s.taken_repeat = s.test_repeat;
  s.repeat_wait = mode == reg::kModeRepeat;
  s.mode_entry = cycle;
  stats_.mode_entries++;
  if (mode != reg::kModeRepeat) output_windows_.push_back({cycle, UINT64_MAX});
  return false;
}

// ACTIVE falls CW_LATENCY cycles after leaving CW, with PN's enables, and at once in repeated-frame
// mode, whose descriptor is never armed here. Descriptors queued meanwhile are armed in that cycle.
void Model::leave_mode(uint64_t cycle) {
  State& s = state_;
  uint32_t mode = s.mode;
  s.mode = 0;
  bool arm = !s.queue.empty() && !s.armed;
  if (mode == reg::kModeCw) {
    uint64_t fall = cycle + kCwLatency;
    schedule(fall, fall, [](State& x, uint64_t) { x.active = false; });
    if (!output_windows_.empty()) output_windows_.back().second = fall + 1;
    if (arm) schedule_arm(std::max(fall, arm_free_from_));
  } else if (mode == reg::kModePn) {
    // The last word starts by max(c_s, c_l + PN_STOP_BOUND), and its enables fall within 10 cycles
    pn_leaving_ = true;
    pn_leave_cycle_ = cycle;
    pn_fall_latest_ = std::max(s.mode_entry + kPnStartDelay, cycle + kPnStopBound) + kPnFallMax;
    schedule_pn(0, 0, [](State& x, uint64_t) { x.active = false; });
    if (!output_windows_.empty()) output_windows_.back().second = pn_fall_latest_ + 1;
    if (arm) schedule_arm_after_pn(arm_free_from_);
  } else {
    s.repeat_wait = false;
    s.active = false;
  }
}

// o_irq against IRQ_STATUS and IRQ_ENABLE in the current cycle, which no open event may change
void Model::check_irq_line() {
  uint64_t now = bench_.cycle();
  settle(now);
  if (open_at(now)) return;
  const State& s = state_;
  stats_.irq_checks++;
  bool want = (s.irq & s.irq_enable) != 0;
  if (bench_.irq_out() != want)
    bench_.fail("o_irq is %d in cycle %llu with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x", bench_.irq_out() ? 1 : 0,
                static_cast<unsigned long long>(now), s.irq, s.irq_enable);
}

// Nothing reaches the lane bus or the enables outside CW and PN
void Model::check_outputs() {
  auto inside = [&](uint64_t cycle) {
    for (const auto& w : output_windows_)
      if (cycle >= w.first && cycle <= w.second) return true;
    return false;
  };
  for (const auto& sample : bench_.seen()) {
    uint64_t cycle = static_cast<uint64_t>(sample.first) / 5;
    if (!inside(cycle)) {
      bench_.fail("lane bus carries %d in cycle %llu outside every CW or PN window", sample.second,
                  static_cast<unsigned long long>(cycle));
      break;
    }
  }
  for (int e = 0; e < 3; e++) {
    for (const auto& edge : bench_.enable_edges(e)) {
      if (edge.second && !inside(edge.first)) {
        bench_.fail("enable %d rises in cycle %llu outside every CW or PN window", e,
                    static_cast<unsigned long long>(edge.first));
        break;
      }
    }
  }
  if (!bench_.rmarkers().empty())
    bench_.fail("o_rmarker high in cycle %lld, though no frame was due",
                static_cast<long long>(bench_.rmarkers().front() / 5));
}

// Traffic

struct Options {
  uint64_t seed;
  int accesses;
  int resets;
  double other_waits;
};

enum Operation {
  kReads,
  kStagingWrite,
  kBadAccess,
  kReadOnlyWrite,
  kClear,
  kTimeLoadOp,
  kPush,
  kControl,
  kRecords,
  kTestMode,
  kSlot,
  kSequence,
  kBuffer,
  kIdle,
  kIrqEnableOp,
  kOverflow,
  kOperationCount
};

constexpr int kWeights[kOperationCount] = {22, 15, 6, 3, 5, 5, 10, 5, 5, 5, 6, 2, 5, 3, 2, 2};

// Operations whose outcome depends on state that scheduled events change
bool needs_quiet(int op) {
  return op == kClear || op == kTimeLoadOp || op == kPush || op == kControl || op == kRecords || op == kTestMode ||
         op == kSlot || op == kSequence || op == kBuffer || op == kOverflow;
}

class Traffic {
 public:
  Traffic(Bench& bench, const Options& options) : b_(bench), model_(bench), rng_(options.seed), options_(options) {}
  void run();

 private:
  uint32_t random32() { return static_cast<uint32_t>(rng_()); }
  uint32_t below(uint32_t n) { return static_cast<uint32_t>(rng_() % n); }
  bool chance(uint32_t percent) { return below(100) < percent; }

  void read(uint32_t address, uint8_t size = 2);
  void write(uint32_t address, uint32_t data, uint8_t size = 2);
  void stage(uint32_t address, uint32_t data);
  void noise();
  void random_reads(int count);
  void watch(int count);
  void read_burst();
  uint32_t any_register();
  uint32_t staging_value(uint32_t address);
  uint64_t next_data_cycle() const;
  bool buffer_owned(int buffer) const { return model_.state().refs[static_cast<size_t>(buffer)] > 0; }

  void step();
  void send();
  void reset();
  void progress(bool last);

  void op_reads();
  void op_staging_write();
  void op_bad_access();
  void op_read_only_write();
  void op_clear();
  void op_time_load();
  void op_push();
  void make_valid();
  void break_field();
  void make_safe();
  void op_control();
  void abort_then_request();
  void op_records();
  void op_test_mode();
  void op_slot();
  void op_sequence();
  void op_buffer();
  void op_idle();
  bool cancel_response();
  void op_irq_enable();
  void op_overflow();

  Bench& b_;
  Model model_;
  std::mt19937_64 rng_;
  Options options_;
  std::vector<Beat> beats_;
  Staging plan_{};
  int next_report_ = 1000;
};

void Traffic::read(uint32_t address, uint8_t size) { beats_.push_back(read_beat(address, size)); }

void Traffic::write(uint32_t address, uint32_t data, uint8_t size) { beats_.push_back(write_beat(address, data, size)); }

// A staging write, tracked in the plan so that later steps see the staged value
void Traffic::stage(uint32_t address, uint32_t data) {
  write(address, data);
  field(plan_, address) = data & find_register(address)->mask;
}

// An IDLE beat to this slave, or a transfer to another slave
void Traffic::noise() {
  Beat beat;
  beat.addr = kRegisters[below(static_cast<uint32_t>(kRegisterCount))].address;
  beat.write = chance(50);
  beat.wdata = random32();
  if (chance(50)) beat.trans = kIdle;
  else beat.sel = false;
  beats_.push_back(beat);
}

uint32_t Traffic::any_register() {
  static const uint32_t hot[] = {reg::kStatus,     reg::kError,     reg::kIrqStatus, reg::kQueueStatus,
                                 reg::kRecStatus,  reg::kSystimeLo, reg::kSystimeHi, reg::kSlotNextLo,
                                 reg::kSlotNextHi, reg::kTestCtrl,  reg::kSeqNext,   reg::kSlotCtrl};
  if (chance(35)) return hot[below(sizeof hot / sizeof hot[0])];
  return kRegisters[below(static_cast<uint32_t>(kRegisterCount))].address;
}

// Reads of any size, each on an address its size allows
void Traffic::random_reads(int count) {
  for (int i = 0; i < count; i++) {
    if (chance(10)) noise();
    uint32_t address = any_register();
    uint32_t pick = below(100);
    if (pick < 70) read(address, 2);
    else if (pick < 85) read(address + 2 * below(2), 1);
    else read(address + below(4), 0);
  }
}

// Back-to-back reads of the registers that show holds, arms and test-mode exits
void Traffic::watch(int count) {
  static const uint32_t watched[] = {reg::kStatus,  reg::kStatus,   reg::kQueueStatus,
                                     reg::kSeqNext, reg::kTestCtrl, reg::kSystimeLo};
  for (int k = 0; k < count; k++) read(watched[below(sizeof watched / sizeof watched[0])]);
}

// An incrementing burst of reads, with a BUSY beat inside
void Traffic::read_burst() {
  uint32_t start = 4 * below(0x190 / 4);
  int length = 3 + static_cast<int>(below(6));
  int busy_at = chance(50) ? 1 + static_cast<int>(below(static_cast<uint32_t>(length - 1))) : -1;
  for (int k = 0; k < length; k++) {
    Beat beat;
    beat.addr = start + 4 * static_cast<uint32_t>(k);
    beat.trans = k == 0 ? kNonSeq : kSeq;
    if (k == busy_at) {
      Beat pause = beat;
      pause.trans = kBusy;
      beats_.push_back(pause);
    }
    beats_.push_back(beat);
  }
}

uint64_t Traffic::next_data_cycle() const { return b_.cycle() + beats_.size() + 1; }

// Field values around the limits, with reserved bits set now and then
uint32_t Traffic::staging_value(uint32_t address) {
  uint32_t reserved = chance(40) ? random32() : 0;
  switch (address) {
    case reg::kDTiming:
      return below(4) | (reserved & ~3u);
    case reg::kDFrame: {
      uint32_t length = chance(40) ? below(7) : chance(10) ? 1023 : below(1024);
      return length | (below(2) << 12) | (below(2) << 16) | (reserved & ~0x113FFu);
    }
    case reg::kDPhy: {
      uint32_t code = chance(70) ? below(18) : below(32);
      uint32_t sfd = chance(10) ? 0 : below(256);
      return below(4) | (below(2) << 4) | (code << 8) | (sfd << 16) | (reserved & ~0xFF1F13u);
    }
    case reg::kDPreamble: {
      static const uint32_t edges[] = {0, 15, 16, 17, 1023, 1024, 1025, 2047};
      uint32_t preamble = chance(40) ? edges[below(8)] : 16 + below(1009);
      return preamble | (reserved & ~0x7FFu);
    }
    case reg::kDSts:
      return below(4) | (below(4) << 4) | (reserved & ~0x33u);
    case reg::kDScrambler: {
      uint32_t pick = below(10);
      return pick == 0 ? 0 : pick == 1 ? 0x8000 : 1 + below(0x7FFF);
    }
    case reg::kDResponse: {
      uint32_t offset = chance(50) ? below(16) : below(1024);
      return below(2) | (offset << AL_D_RESPONSE_OFFSET_SHIFT) | (reserved & ~(AL_D_RESPONSE_ENABLE | AL_D_RESPONSE_OFFSET_MASK));
    }
    default:
      return random32();
  }
}

// A batch holds either word writes to DESC_PUSH, which wait in repeated-frame mode, or narrow
// ones, which the bench then checks for an ERROR without wait states
void Traffic::send() {
  bool narrow_push = false;
  for (const Beat& beat : beats_)
    if (beat.write && (beat.addr & 0xFFF) == reg::kDescPush && beat.size != 2) narrow_push = true;
  b_.set_push_waits(model_.state().repeat_wait && !narrow_push ? kRepeatPushWait : 0);
  b_.transfer(beats_);
  for (const Beat& beat : beats_) model_.check(beat);
  beats_.clear();
  model_.check_irq_line();
}

void Traffic::step() {
  model_.settle(b_.cycle());
  bool quiet = !model_.pending();
  plan_ = model_.state().staged;

  int total = 0;
  for (int w : kWeights) total += w;
  int pick = static_cast<int>(below(static_cast<uint32_t>(total)));
  int op = 0;
  while (pick >= kWeights[op]) pick -= kWeights[op++];

  // While events are due, wait for them or keep to reads and plain writes
  if (needs_quiet(op) && !quiet) {
    if (chance(50)) {
      uint64_t until = model_.pending_until() + 3;
      b_.idle(until > b_.cycle() ? until - b_.cycle() : 1);
      return;
    }
    static const int safe[] = {kReads, kStagingWrite, kBadAccess, kReadOnlyWrite};
    op = safe[below(4)];
  }

  switch (op) {
    case kReads: op_reads(); break;
    case kStagingWrite: op_staging_write(); break;
    case kBadAccess: op_bad_access(); break;
    case kReadOnlyWrite: op_read_only_write(); break;
    case kClear: op_clear(); break;
    case kTimeLoadOp: op_time_load(); break;
    case kPush: op_push(); break;
    case kControl: op_control(); break;
    case kRecords: op_records(); break;
    case kTestMode: op_test_mode(); break;
    case kSlot: op_slot(); break;
    case kSequence: op_sequence(); break;
    case kBuffer: op_buffer(); break;
    case kIdle: op_idle(); break;
    case kIrqEnableOp: op_irq_enable(); break;
    default: op_overflow(); break;
  }
  if (!beats_.empty()) send();
}

void Traffic::op_reads() {
  if (chance(20)) read_burst();
  random_reads(1 + static_cast<int>(below(5)));
}

void Traffic::op_staging_write() {
  static const uint32_t plain[] = {reg::kTimeLoadLo, reg::kTimeLoadHi, reg::kTestCw,        reg::kTestPn,
                                   reg::kTestRepeat, reg::kIrqEnable,  reg::kSlotStartLo,   reg::kSlotStartHi,
                                   reg::kSlotPeriod, reg::kSlotCorr,   reg::kSlotJitterSeed};

  // A write burst over the staging registers, past the unmapped words among them
  if (chance(15)) {
    uint32_t start = reg::kDTiming + 4 * below(18);
    int length = 2 + static_cast<int>(below(5));
    for (int k = 0; k < length && start + 4 * static_cast<uint32_t>(k) <= reg::kDLoEn + 4; k++) {
      Beat beat;
      beat.addr = start + 4 * static_cast<uint32_t>(k);
      beat.trans = k == 0 ? kNonSeq : kSeq;
      beat.write = true;
      beat.wdata = is_staging(beat.addr) ? staging_value(beat.addr) : random32();
      beats_.push_back(beat);
    }
    random_reads(static_cast<int>(below(3)));
    return;
  }

  uint32_t address;
  if (chance(70)) {
    do {
      address = reg::kDTiming + 4 * below(static_cast<uint32_t>(kStagingCount));
    } while (!find_register(address));
  } else {
    address = plain[below(sizeof plain / sizeof plain[0])];
  }
  write(address, is_staging(address) ? staging_value(address) : random32());
  if (chance(70)) {
    uint8_t size = static_cast<uint8_t>(below(3));
    read(address + (size == 0 ? below(4) : size == 1 ? 2 * below(2) : 0), size);
  }
  random_reads(static_cast<int>(below(2)));
}

void Traffic::op_bad_access() {
  // While pushes wait in repeated-frame mode, DESC_PUSH often gets a narrow or unaligned write
  bool repeat = model_.state().repeat_wait;
  uint32_t address = kRegisters[below(static_cast<uint32_t>(kRegisterCount))].address;
  uint32_t variant = below(5);
  if (repeat && chance(70)) {
    address = reg::kDescPush;
    variant = below(2);
  }

  switch (variant) {
    case 0:
      // Narrow write to a register
      if (chance(50)) write(address + below(4), random32(), 0);
      else write(address + 2 * below(2), random32(), 1);
      break;
    case 1:
      // Unaligned access
      if (chance(50)) {
        Beat beat;
        beat.addr = address + 1 + 2 * below(2);
        beat.size = 1;
        beat.write = chance(50);
        beat.wdata = random32();
        beats_.push_back(beat);
      } else {
        Beat beat;
        beat.addr = address + 1 + below(3);
        beat.write = chance(50);
        beat.wdata = random32();
        beats_.push_back(beat);
      }
      break;
    case 2: {
      // HSIZE above a word
      Beat beat;
      beat.addr = address;
      beat.size = static_cast<uint8_t>(3 + below(5));
      beat.write = chance(50);
      beat.wdata = random32();
      beats_.push_back(beat);
      break;
    }
    case 3: {
      // Unmapped word
      uint32_t hole;
      do {
        hole = 4 * below(0x800 / 4);
      } while (find_register(hole));
      Beat beat;
      beat.addr = hole;
      beat.write = chance(50);
      beat.wdata = random32();
      beat.size = static_cast<uint8_t>(below(3));
      beats_.push_back(beat);
      break;
    }
    default: {
      // Unaligned or too wide on a buffer, owned or free, which gets BAD_ACCESS alone
      int buffer = static_cast<int>(below(2));
      Beat beat;
      beat.addr = (buffer ? reg::kTxBuf1 : reg::kTxBuf0) + 4 * below(256);
      beat.write = chance(50);
      beat.wdata = random32();
      if (chance(50)) beat.size = static_cast<uint8_t>(3 + below(5));
      else beat.addr += 1 + below(3);
      beats_.push_back(beat);
      break;
    }
  }
  random_reads(static_cast<int>(below(3)));
}

void Traffic::op_read_only_write() {
  static const uint32_t read_only[] = {reg::kId,        reg::kVersion,    reg::kStatus,     reg::kSystimeLo,
                                       reg::kSystimeHi, reg::kSlotNextLo, reg::kSlotNextHi, reg::kQueueStatus,
                                       reg::kRecStatus, reg::kRecTsLo,    reg::kRecTsHi};
  uint32_t address = read_only[below(sizeof read_only / sizeof read_only[0])];
  write(address, chance(50) ? 0xFFFFFFFF : random32());
  read(address);
  random_reads(static_cast<int>(below(2)));
}

void Traffic::op_clear() {
  uint32_t mask = chance(40) ? 0xFFFFFFFF : random32();
  if (chance(50))
    write(reg::kError, mask);
  else
    write(reg::kIrqStatus, mask);
  read(reg::kError);
  read(reg::kIrqStatus);
  random_reads(static_cast<int>(below(2)));
}

void Traffic::op_time_load() {
  if (chance(80)) {
    uint32_t low = chance(20) ? 0xFFFFFFFF - below(1u << 20) : random32();
    write(reg::kTimeLoadLo, low);
    write(reg::kTimeLoadHi, chance(20) ? 0xFF | (random32() & ~0xFFu) : random32());
  }
  write(reg::kTimeLoad, random32());
  read(reg::kSystimeLo);
  read(reg::kSystimeHi);
  read(reg::kError);
  random_reads(static_cast<int>(below(2)));
}

// Valid values for every staged field that fails a push check
void Traffic::make_valid() {
  const State& s = model_.state();
  uint32_t timing = field(plan_, reg::kDTiming) & 3;
  if ((timing == 3 && (s.mode == reg::kModeRepeat || chance(70))) || (timing == 2 && !s.slot_on)) {
    stage(reg::kDTiming, 1);
    timing = 1;
  }

  uint32_t frame = field(plan_, reg::kDFrame);
  uint32_t length = frame & 0x3FF;
  bool header = (frame >> 16) & 1;
  if (length == 1 || (header && length >= 1 && length <= 4) || chance(25)) {
    header = chance(50);
    length = chance(30) ? 0 : (header ? 5 : 2) + below(header ? 1019 : 1022);
    stage(reg::kDFrame, length | (below(2) << 12) | (header ? 1u << 16 : 0));
  }

  uint32_t phy = field(plan_, reg::kDPhy);
  if ((phy & 3) == 3 || ((phy >> 8) & 0x1F) > 17 || ((phy >> 16) & 0xFF) == 0)
    stage(reg::kDPhy, below(3) | (below(2) << 4) | (below(18) << 8) | ((1 + below(255)) << 16));

  uint32_t preamble = field(plan_, reg::kDPreamble);
  if (preamble < 16 || preamble > 1024) stage(reg::kDPreamble, 16 + below(1009));

  uint32_t sts = field(plan_, reg::kDSts);
  if ((sts & 3) == 3 || ((sts >> 4) & 3) == 3) stage(reg::kDSts, below(3) | (below(3) << 4));

  if (field(plan_, reg::kDScrambler) == 0) stage(reg::kDScrambler, 1 + below(0x7FFF));

  // A response block only where it fits, else none
  uint32_t response = field(plan_, reg::kDResponse);
  if (response & AL_D_RESPONSE_ENABLE) {
    uint32_t psdu = field(plan_, reg::kDFrame) & 0x3FF;
    uint32_t first = (field(plan_, reg::kDFrame) >> 16) & 1 ? 3 : 0;
    if (timing == 3 && psdu >= first + 14 && chance(70))
      stage(reg::kDResponse, AL_D_RESPONSE_ENABLE | ((first + below(psdu - first - 13)) << AL_D_RESPONSE_OFFSET_SHIFT));
    else
      stage(reg::kDResponse, response & ~AL_D_RESPONSE_ENABLE);
  }
}

// One field out of range
void Traffic::break_field() {
  const State& s = model_.state();
  uint32_t phy = field(plan_, reg::kDPhy);
  uint32_t frame = field(plan_, reg::kDFrame) & ~0x103FFu;
  uint32_t sts = field(plan_, reg::kDSts);
  uint32_t length = field(plan_, reg::kDFrame) & 0x3FF;
  switch (below(11)) {
    case 0:
      stage(reg::kDTiming, below(3) | (random32() & ~3u));
      stage(reg::kDResponse, AL_D_RESPONSE_ENABLE | (below(1024) << AL_D_RESPONSE_OFFSET_SHIFT));
      break;
    case 1:
      if (!s.slot_on) {
        stage(reg::kDTiming, 2);
      } else {
        // Response block one byte into the FCS, or over the header
        stage(reg::kDTiming, 3);
        uint32_t offset = length >= 13 ? length - 13 : below(1024);
        if (chance(50)) {
          stage(reg::kDFrame, (field(plan_, reg::kDFrame) & ~0x3FFu) | (20 + below(1000)) | (1u << 16));
          offset = below(3);
        }
        stage(reg::kDResponse, AL_D_RESPONSE_ENABLE | (offset << AL_D_RESPONSE_OFFSET_SHIFT));
      }
      break;
    case 2:
      stage(reg::kDFrame, frame | 1 | (below(2) << 16));
      break;
    case 3:
      stage(reg::kDFrame, frame | (1 + below(4)) | (1u << 16));
      break;
    case 4:
      stage(reg::kDPhy, phy | 3);
      break;
    case 5:
      stage(reg::kDPhy, (phy & ~0x1F00u) | ((18 + below(14)) << 8));
      break;
    case 6:
      stage(reg::kDPhy, phy & ~0xFF0000u);
      break;
    case 7: {
      static const uint32_t outside[] = {0, 15, 1025, 2047};
      stage(reg::kDPreamble, outside[below(4)]);
      break;
    }
    case 8:
      stage(reg::kDSts, sts | 3);
      break;
    case 9:
      stage(reg::kDSts, sts | 0x30);
      break;
    default:
      stage(reg::kDScrambler, chance(50) ? 0 : 0x8000);
      break;
  }
}

// An accepted descriptor must stay far in the future, so that no frame reaches the air
void Traffic::make_safe() {
  const State& s = model_.state();
  uint32_t timing = field(plan_, reg::kDTiming) & 3;
  bool slot_ready = s.slot_on && s.run.far && b_.cycle() > s.run.enable_cycle + kSlotReadyLatency + 4;
  if (timing == 0 || (timing == 2 && !slot_ready)) {
    stage(reg::kDTiming, 1);
    timing = 1;
  }
  if (timing != 1) return;
  uint64_t antd = field(plan_, reg::kDAntd) & 0xFFFF;
  uint64_t first = (staged_time(plan_) + antd - lead_span(plan_)) & kTimeRange;
  uint64_t now = model_.time_at(next_data_cycle() + 2);
  uint64_t ahead = (first - now) & kTimeRange;
  if (ahead >= kFarMin && ahead <= kHalfRange - kFarMin) return;
  first = (now + kFarMax + (rng_() & (kFarMin - 1))) & kTimeRange;
  uint64_t scheduled = (first + lead_span(plan_) - antd) & kTimeRange;
  stage(reg::kDTimeLo, static_cast<uint32_t>(scheduled));
  stage(reg::kDTimeHi, static_cast<uint32_t>(scheduled >> 32) | (chance(30) ? random32() & ~0xFFu : 0));
}

void Traffic::op_push() {
  const State& s = model_.state();
  uint32_t style = below(100);
  if (style < 45 || (s.repeat_wait && style < 80)) {
    make_valid();
  } else if (style < 80) {
    make_valid();
    break_field();
  }

  // On an idle transmitter, now and then a response
  if (!busy(s) && !s.response && s.mode == 0 && chance(20)) {
    make_valid();
    stage(reg::kDTiming, 3);
  }

  // A push the model would take: far in the future, and never a repeated descriptor
  bool taken = s.queue.size() < 4 && !fields_invalid(plan_, s.slot_on, s.mode == reg::kModeRepeat) &&
               !(s.repeat_wait && s.taken_repeat < airtime(plan_));
  if (taken && s.repeat_wait) break_field();
  else if (taken) make_safe();

  write(reg::kDescPush, random32());
  if (chance(60)) read(reg::kQueueStatus);
  if (chance(60)) read(reg::kError);
  if (chance(50)) read(reg::kStatus);
  random_reads(static_cast<int>(below(2)));

  // Most responses get their cancel soon after the push
  int responses = model_.stats().response_pushes;
  send();
  if (model_.stats().response_pushes > responses && chance(70)) {
    b_.idle(4);
    cancel_response();
    read(reg::kStatus);
    read(reg::kRecStatus);
    read(reg::kSeqNext);
  }
}

void Traffic::op_control() {
  const State& s = model_.state();
  if (!busy(s) && !model_.pending() && chance(35)) {
    abort_then_request();
    return;
  }
  // With the record FIFO full, clear the interrupt and error bits first, so that dropped records
  // show that they set RECORD_OVF and IRQ_STATUS.ERROR but not DONE
  bool full = s.records.size() == 8;
  if (full && chance(70)) {
    write(reg::kIrqStatus, reg::kIrqAll);
    if (chance(50)) write(reg::kError, reg::kErrAll);
  }
  static const uint32_t values[] = {1, 2, 3, 3, 3, 0};
  uint32_t value = chance(80) ? values[below(6)] : random32();
  write(reg::kCtrl, value);
  if ((value & 1) && s.mode == reg::kModeRepeat) read(reg::kTestCtrl);

  // Read the last flushed descriptor's buffer across its release, so that one access meets it,
  // or watch the end of an abort's hold
  if ((value & 2) && !s.queue.empty() && chance(60)) {
    uint32_t base = s.queue.back().buffer ? reg::kTxBuf1 : reg::kTxBuf0;
    for (int k = 0; k < 8; k++) read(base + 4 * below(256));
  } else if ((value & 1) && chance(s.queue.empty() ? 20 : 90)) {
    watch(20);
  }
  random_reads(static_cast<int>(below(3)));
  read(reg::kStatus);
  read(reg::kRecStatus);
  if (full) {
    for (int k = 0; k < 4; k++) read(reg::kIrqStatus);
    read(reg::kError);
  }
}

// An abort on an idle transmitter with a push, a time load or a mode entry in the cycle c_a in
// which it is applied, then STATUS and the other results in every cycle of the hold
void Traffic::abort_then_request() {
  uint32_t pick = below(3);
  if (pick == 0) {
    make_valid();
    make_safe();
  } else if (pick == 1 && chance(70)) {
    write(reg::kTimeLoadLo, random32());
    write(reg::kTimeLoadHi, random32());
  } else if (pick == 2 && chance(50)) {
    write(reg::kTestPn, (1 + below(0x7FFF)) | (random32() & ~0x7FFFu));
  }
  write(reg::kCtrl, 1 | (chance(30) ? 2u : 0u));
  if (pick == 0)
    write(reg::kDescPush, random32());
  else if (pick == 1)
    write(reg::kTimeLoad, random32());
  else
    write(reg::kTestCtrl, 1 + below(3));

  watch(20);
  read(reg::kError);
  model_.stats().abort_requests++;
}

void Traffic::op_records() {
  // Pop less often while the FIFO is half full, so that it overflows now and then
  int count = 1 + static_cast<int>(below(3));
  uint32_t pop = model_.state().records.size() >= 4 ? 40 : 85;
  for (int i = 0; i < count; i++) {
    read(reg::kRecStatus);
    read(reg::kRecTsLo);
    read(reg::kRecTsHi);
    if (chance(pop)) write(reg::kRecPop, random32());
  }
  read(reg::kStatus);
}

void Traffic::op_test_mode() {
  const State& s = model_.state();
  if (chance(30)) write(reg::kTestCw, random32());
  if (chance(35)) {
    uint32_t seed = chance(30) ? 0 : random32() & 0x7FFF;
    write(reg::kTestPn, seed | (random32() & ~0x7FFFu));
  }

  // Mode: leave, repeat the mode set, or ask for another
  uint32_t mode;
  if (s.mode != 0) {
    uint32_t pick = below(100);
    mode = pick < 50 ? 0 : pick < 70 ? s.mode : 1 + below(3);
  } else {
    mode = below(4);
  }

  // Repetition interval around the airtime of the staged descriptor
  if (mode == reg::kModeRepeat && s.mode == 0 && chance(75)) {
    uint32_t interval = random32();
    if (!fields_invalid(plan_, s.slot_on, true) && chance(70)) {
      uint64_t a = airtime(plan_);
      interval = static_cast<uint32_t>(a - 1 + below(2));
    } else if (chance(50)) {
      interval = below(1u << 20);
    }
    write(reg::kTestRepeat, interval);
  }
  write(reg::kTestCtrl, mode | (chance(30) ? random32() & ~3u : 0));
  read(reg::kTestCtrl);
  read(reg::kStatus);

  // Watch the exit, past the latest fall of PN's enables
  if (mode == 0 && s.mode != 0 && chance(s.queue.empty() ? 30 : 90)) watch(36);
  random_reads(static_cast<int>(below(2)));
}

void Traffic::op_slot() {
  const State& s = model_.state();
  uint32_t variant = below(100);
  uint32_t reserved = chance(30) ? random32() & ~0x1F03u : 0;
  uint32_t jitter = below(2);
  uint32_t width = chance(80) ? below(17) : chance(50) ? 17 : 31;

  if (variant < 45) {
    // Configure, then enable with S_0 placed against the time of the enabling write
    uint32_t pick = below(100);
    uint32_t period = random32();
    if (pick < 10) period = kSlotPeriodMin - 1;
    else if (pick < 20) period = kSlotPeriodMin;
    else if (pick < 70) period = kSlotPeriodMin + below(1u << 20);
    else if (pick < 80) period = below(kSlotPeriodMin);
    int32_t correction = static_cast<int32_t>(random32());
    if (chance(20)) correction = 0;
    else if (chance(70)) correction = static_cast<int32_t>(below(2000001)) - 1000000;
    uint32_t seed = chance(15) ? 0 : random32() & 0xFFFF;
    int refused = 0;
    if (chance(85)) {
      write(reg::kSlotPeriod, period);
      write(reg::kSlotCorr, static_cast<uint32_t>(correction));
      write(reg::kSlotJitterSeed, seed | (chance(30) ? random32() & ~0xFFFFu : 0));
      refused += s.slot_on ? 3 : 0;
    }
    uint64_t lead = kSlotEnableLead * kUnitsPerCycle;
    uint64_t ahead;
    switch (below(10)) {
      case 0: ahead = lead - 16; break;
      case 1: ahead = lead - 1; break;
      case 2: ahead = lead; break;
      case 3: ahead = lead + 1 + below(15); break;
      case 4: ahead = lead + below(1u << 22); break;
      case 5: ahead = kHalfRange - 1 - below(1000); break;
      case 6: ahead = kHalfRange + (rng_() & (kHalfRange - 1)); break;
      case 7: ahead = rng_() & kTimeRange; break;
      default: ahead = kFarMin + (rng_() & ((kFarMax - kFarMin) - 1)); break;
    }
    refused += s.slot_on ? 2 : 0;
    uint64_t enable_cycle = next_data_cycle() + 2 + static_cast<uint64_t>(refused);
    uint64_t start = (model_.time_at(enable_cycle) + ahead) & kTimeRange;
    write(reg::kSlotStartLo, static_cast<uint32_t>(start));
    write(reg::kSlotStartHi, static_cast<uint32_t>(start >> 32) | (chance(30) ? random32() & ~0xFFu : 0));
    write(reg::kSlotCtrl, 1 | (jitter << 1) | (width << 8) | reserved);

    // Read SLOT_NEXT_LO in every cycle up to the first pair, and SLOT_NEXT_HI before and after it
    if (chance(25)) {
      read(reg::kSlotNextHi);
      for (int k = 0; k < kSlotReadyLatency + 3; k++) read(reg::kSlotNextLo);
    }
  } else if (variant < 75) {
    // Turn off, storing the jitter fields
    write(reg::kSlotCtrl, (jitter << 1) | (width << 8) | reserved);
  } else if (variant < 90) {
    // Enabling write while on, with the fields kept or changed
    uint32_t fields = chance(60) ? s.slot_fields : (jitter << 1) | (width << 8);
    write(reg::kSlotCtrl, 1 | fields | reserved);
  } else {
    write(reg::kSlotPeriod, random32());
    write(reg::kSlotStartLo, random32());
  }
  read(reg::kSlotCtrl);
  read(reg::kStatus);
  if (chance(50)) read(reg::kSlotNextHi);
  read(reg::kSlotNextLo);
  read(reg::kSlotNextHi);
  read(reg::kError);
}

void Traffic::op_sequence() {
  write(reg::kSeqNext, random32());
  read(reg::kSeqNext, static_cast<uint8_t>(below(3)));
  random_reads(static_cast<int>(below(2)));
}

void Traffic::op_buffer() {
  int buffer = static_cast<int>(below(2));
  uint32_t base = buffer ? reg::kTxBuf1 : reg::kTxBuf0;

  // An owned buffer gets one access, which must be refused
  if (buffer_owned(buffer)) {
    uint8_t size = static_cast<uint8_t>(below(3));
    uint32_t offset = 4 * below(256) + (size == 0 ? below(4) : size == 1 ? 2 * below(2) : 0);
    if (chance(50)) write(base + offset, random32(), size);
    else read(base + offset, size);
    read(reg::kError);
    read(reg::kStatus);
    return;
  }

  // Word bursts with a BUSY beat, then single accesses of every size
  if (chance(30)) {
    uint32_t start = 4 * below(240);
    bool writing = chance(50);
    for (int k = 0; k < 8; k++) {
      Beat beat;
      beat.addr = base + start + 4 * static_cast<uint32_t>(k);
      beat.trans = k == 0 ? kNonSeq : kSeq;
      beat.write = writing;
      beat.wdata = random32();
      if (k == 4) {
        Beat pause = beat;
        pause.trans = kBusy;
        beats_.push_back(pause);
      }
      beats_.push_back(beat);
    }
  }
  int count = 1 + static_cast<int>(below(5));
  for (int i = 0; i < count; i++) {
    uint8_t size = static_cast<uint8_t>(below(3));
    uint32_t offset = 4 * below(256) + (size == 0 ? below(4) : size == 1 ? 2 * below(2) : 0);
    if (chance(50)) write(base + offset, random32(), size);
    else read(base + offset, size);
  }
}

void Traffic::op_idle() {
  uint32_t pick = below(100);
  uint64_t cycles = pick < 70 ? 3 + below(20) : pick < 97 ? 100 + below(3000) : 20000;

  cancel_response();
  b_.idle(cycles);
  model_.check_irq_line();
}

// Cancel a waiting response outside the test modes, and idle past its NO_POLL record where it is
// armed at once
bool Traffic::cancel_response() {
  model_.settle(b_.cycle());
  const State& s = model_.state();
  bool queued = std::any_of(s.queue.begin(), s.queue.end(), [](const QueueEntry& e) { return e.response; });
  if (model_.pending() || !queued || s.latched || s.hold || s.active || s.mode != 0) return false;
  uint64_t at = b_.cycle() + 2;
  b_.poll_at(at, false, 0, 0);
  model_.cancel(at);
  b_.idle(16);
  return true;
}

void Traffic::op_irq_enable() {
  write(reg::kIrqEnable, random32());
  read(reg::kIrqEnable);
  send();
  b_.idle(3);
  model_.check_irq_line();
}

// Fill the queue and abort and flush it, which fills the record FIFO within two rounds. With the
// FIFO full, IRQ_STATUS is cleared first, so that every record of the round is dropped with DONE clear.
void Traffic::op_overflow() {
  const State& s = model_.state();
  if (s.repeat_wait) {
    op_records();
    return;
  }
  make_valid();
  make_safe();
  for (size_t k = s.queue.size(); k < 4; k++) write(reg::kDescPush, random32());
  bool full = s.records.size() == 8;
  if (full) write(reg::kIrqStatus, reg::kIrqAll);
  write(reg::kCtrl, 3);
  for (int k = 0; k < 6; k++) read(k % 2 ? reg::kIrqStatus : reg::kStatus);
  read(reg::kError);
  read(reg::kRecStatus);
}

// Reset in mid-traffic, with an address phase in the last reset cycle or a transfer right after reset
void Traffic::reset() {
  uint64_t start = b_.cycle();
  int cycles = 1 + static_cast<int>(below(6));
  if (chance(40)) {
    std::printf("  reset for %d cycles in cycle %llu, then traffic from the first cycle after it\n", cycles,
                static_cast<unsigned long long>(start));
    b_.reset(cycles);
    model_.reset(b_.cycle(), start);
    model_.stats().resets++;
    random_reads(1 + static_cast<int>(below(4)));
    send();
    return;
  }

  // The held transfer is performed on the reset state
  std::printf("  reset for %d cycles in cycle %llu with an address phase in its last cycle\n", cycles,
              static_cast<unsigned long long>(start));
  switch (below(12)) {
    case 0:
      write(reg::kSeqNext, random32());
      break;
    case 1:
      write(reg::kDescPush, random32());
      break;
    case 2:
      write(reg::kTimeLoad, random32());
      break;
    case 3:
      write(reg::kTestCtrl, 1 + below(3));
      break;
    case 4:
      write(reg::kCtrl, 3);
      break;
    case 5:
      write(reg::kIrqEnable, 7);
      break;
    case 6:
      write(reg::kError, reg::kErrAll);
      break;
    case 7:
      write(reg::kDPhy, random32());
      break;
    case 8:
      write(reg::kSeqNext, random32(), 0);
      break;
    case 9:
      read(reg::kSystimeLo);
      break;
    case 10:
      read(reg::kStatus);
      break;
    default: read(any_register()); break;
  }
  random_reads(1 + static_cast<int>(below(3)));
  b_.set_push_waits(0);
  b_.reset_with_transfers(cycles, beats_);
  model_.reset(b_.reset_end(), start);
  model_.stats().resets++;
  model_.stats().held++;
  for (const Beat& beat : beats_) model_.check(beat);
  beats_.clear();
}

void Traffic::progress(bool last) {
  const Stats& st = model_.stats();
  std::printf("  %s%d accesses by cycle %llu: %d ERROR responses, pushes %d taken, %d full, %d invalid, %d resets\n",
              last ? "done, " : "", st.accesses, static_cast<unsigned long long>(b_.cycle()), st.errors, st.pushes_taken,
              st.push_full, st.push_invalid, st.resets);
  std::fflush(stdout);
}

void Traffic::run() {
  b_.set_other_slave_waits(options_.other_waits);

  // Only the register model follows the time loads, so the bench checks o_time just in and after reset
  b_.set_time_tracked(false);
  model_.reset(b_.reset_end(), b_.cycle());

  std::vector<int> reset_points;
  for (int i = 1; i <= options_.resets; i++) reset_points.push_back(options_.accesses * i / (options_.resets + 1));
  size_t next_reset = 0;

  while (model_.stats().accesses < options_.accesses) {
    if (b_.failures() >= 30) {
      std::printf("  stopping after %d failures\n", b_.failures());
      break;
    }
    if (next_reset < reset_points.size() && model_.stats().accesses >= reset_points[next_reset]) {
      next_reset++;
      reset();
      continue;
    }
    step();
    if (model_.stats().accesses >= next_report_) {
      progress(false);
      next_report_ += 1000;
    }
  }
  b_.set_other_slave_waits(0.0);
  b_.idle(4);
  model_.check_irq_line();
  model_.check_outputs();
  progress(true);

  // Every kind of outcome must have come up
  const Stats& st = model_.stats();
  const std::pair<const char*, int> outcomes[] = {
      {"accepted push", st.pushes_taken},      {"PUSH_FULL", st.push_full},          {"PUSH_INVALID", st.push_invalid},
      {"taken time load", st.time_taken},      {"refused time load", st.time_refused}, {"slot timer start", st.slot_taken},
      {"SLOT_REFUSED", st.slot_refused},       {"test-mode entry", st.mode_entries},  {"MODE_REFUSED", st.mode_refused},
      {"completion record", st.records},       {"BUF_OWNED", st.owned_refusals},      {"BAD_ACCESS", st.bad_access},
      {"ignored write", st.ignored_writes},    {"REC_POP", st.popped},                {"reset", st.resets},
      {"dropped record", model_.record_drops()},
      {"dropped record with DONE clear", model_.quiet_drops()},
      {"ERROR event on a set bit", model_.error_repeats()},
      {"BAD_ACCESS on an owned buffer", st.owned_bad_access},
      {"narrow push in repeated-frame mode", st.narrow_repeat_pushes},
      {"narrow buffer read", st.narrow_buffer_reads},
      {"request in c_a", st.abort_requests},
      {"arm held by an abort", st.held_arms},
      {"ownership change within a buffer access", st.owned_edges},
      {"record read with the FIFO empty", st.empty_record_reads},
      {"read of a write-only register", st.write_only_reads},
      {"SLOT_NEXT_HI read before the run's first copy", st.next_hi_before_copy},
      {"response push", st.response_pushes},
      {"RESPONSE_BUSY", st.response_busy},
      {"NO_POLL record", st.no_poll}};
  for (const auto& outcome : outcomes)
    if (outcome.second == 0) b_.fail("no %s in %d accesses", outcome.first, st.accesses);
  std::printf("  response pushes %d, RESPONSE_BUSY %d, cancels %d, NO_POLL records %d\n", st.response_pushes,
              st.response_busy, st.cancels, st.no_poll);
  std::printf("  reads %d, writes %d, noise beats %d, buffer accesses %d, aborts %d, flushes %d, records %d, pops %d, "
              "held transfers %d\n",
              st.reads, st.writes, st.noise, st.buffer_accesses, st.aborts, st.flushes, st.records, st.popped, st.held);
  std::printf("  time loads %d taken, %d refused; slot %d started, %d refused; modes %d entered, %d refused; "
              "repeat pushes %d, %d short of the airtime\n",
              st.time_taken, st.time_refused, st.slot_taken, st.slot_refused, st.mode_entries, st.mode_refused,
              st.repeat_pushes, st.push_interval);
  std::printf("  records dropped %d (%d with DONE clear), ERROR events on a set bit %d, BAD_ACCESS on owned "
              "buffers %d, narrow pushes in repeated-frame mode %d, narrow buffer reads %d, requests in c_a %d, "
              "arms held by a hold %d, buffer ownership changes within an access %d, o_irq checks %d\n",
              model_.record_drops(), model_.quiet_drops(), model_.error_repeats(), st.owned_bad_access,
              st.narrow_repeat_pushes, st.narrow_buffer_reads, st.abort_requests, st.held_arms, st.owned_edges,
              st.irq_checks);
  std::printf("  record reads with the FIFO empty %d, write-only reads %d, SLOT_NEXT_HI reads before a copy %d\n",
              st.empty_record_reads, st.write_only_reads, st.next_hi_before_copy);
}

void run_traffic(Bench& b, const Options& options) {
  std::printf("  seed %llu, %d accesses, %d resets, other slave waits %.2f\n", static_cast<unsigned long long>(options.seed),
              options.accesses, options.resets, options.other_waits);
  Traffic traffic(b, options);
  traffic.run();
}

}  // namespace

std::vector<Test> register_tests(const std::string& /*build*/) {
  return {
      {"regs_random_1", [](Bench& b) { run_traffic(b, {101, 16000, 2, 0.0}); }, ""},
      {"regs_random_2", [](Bench& b) { run_traffic(b, {202, 16000, 3, 0.0}); }, ""},
      {"regs_random_3", [](Bench& b) { run_traffic(b, {303, 16000, 8, 0.0}); }, ""},
      {"regs_random_4", [](Bench& b) { run_traffic(b, {404, 16000, 4, 0.3}); }, ""},
  };
}
