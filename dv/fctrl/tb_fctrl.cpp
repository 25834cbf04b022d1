// Frame control testbench

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_fctrl.h"
#include "verilated.h"
#include "../cov/coverage_dump.h"

namespace {

// Constants of the interface specification
constexpr int kDecideLatency = 4;
constexpr int kAbortHold = 16;
constexpr int kAbortTail = 12;
constexpr int kRecordLatency = 4;
constexpr int kChipFifoDepth = 8;
constexpr int kTagDepth = 8;
constexpr uint64_t kTimeMask = (uint64_t{1} << 40) - 1;

// Frame control forms a repetition's time in the cycle after the previous decision, and sees a LATE
// tag behind the tag FIFO head one cycle late
constexpr int kRepeatArmGap = 2;

// Bench constants for the units played here
constexpr int kShaperDelay = 9;
constexpr int kStarveCycles = 150;
constexpr long kWatchdog = 400000;
constexpr int kMaxMessages = 12;

enum Status : int { kPending = -1, kSent = 0, kLate = 1, kAborted = 2, kUnderrun = 4, kNoPoll = 5 };
enum Timing : int { kImmediate = 0, kAtTime = 1, kAtSlot = 2, kResponse = 3 };
enum StsMode : int { kStsOff = 0, kStsBefore = 1, kStsAfter = 2 };
enum Stage { kStageNone, kStageDecide, kStagePreamble, kStageStsBefore, kStageMapper, kStageStsAfter };
enum GearMode { kGearIdle, kGearActive, kGearDiscard };
enum SourceId : int { kPre = 0, kSts = 1, kMap = 2, kSources = 3 };

const char* status_name(int s) {
  switch (s) {
    case kSent: return "SENT";
    case kLate: return "LATE";
    case kAborted: return "ABORTED";
    case kUnderrun: return "UNDERRUN";
    case kNoPoll: return "NO_POLL";
    default: return "?";
  }
}

// One descriptor as a test queues it
struct Spec {
  int timing = kAtTime;
  uint64_t time = 0;
  uint16_t antd = 0;
  int buffer = 0;
  uint16_t tag = 0;
  bool late = false;
  uint64_t t_r = 0;
  int pre_words = 4;
  int sts_words = 0;
  int map_words = 8;
  int sts_mode = kStsOff;
  int starve_at = -1;
  int pre_stall = 0;
  bool cancel = false;
  uint64_t poll_time = 0;
};

// Model state of one armed frame
struct Frame {
  Spec spec;
  int uid = 0;
  uint8_t seq = 0;
  bool repetition = false;
  int rep_index = -1;
  long arm = -1;
  long decide = -1;
  long tag_cycle = -1;
  int status = kPending;
  uint64_t ts = 0;
  long ready = -1;
  long recorded = -1;
  int missed = 0;
  int parity = -1;
  bool keep = false;
};

struct Word {
  uint8_t data;
  bool first;
  bool rmarker;
  bool last;
  int frame;
};

// A frame end from the gearbox or the shaper. A trailing one follows an underrun and must be dropped.
struct Event {
  long cycle;
  int parity;
  int frame;
  bool trailing;
};

struct Source {
  int index = 0;
  bool held = false;
  int stall = 0;
};

uint8_t word_data(int uid, int index) { return static_cast<uint8_t>(uid * 73 + index * 29 + 11); }

// Words a source sends for a frame, and where its section starts in the frame
int source_words(const Spec& s, int source) {
  if (source == kPre) return s.pre_words;
  if (source == kSts) return s.sts_mode == kStsOff ? 0 : s.sts_words;
  return s.map_words;
}

int section_base(const Spec& s, int source) {
  if (source == kPre) return 0;
  if (source == kSts) return s.sts_mode == kStsBefore ? s.pre_words : s.pre_words + s.map_words;
  return s.pre_words + (s.sts_mode == kStsBefore ? s.sts_words : 0);
}

// Slack in cycles with ready high before a due record must be written
int record_slack(int status) {
  if (status == kSent || status == kUnderrun) return kRecordLatency - 2;
  return 0;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vtb_fctrl{context}) {}

  ~Bench() { top_->final(); }

  // Knobs a test sets
  double rec_ready_p = 1.0;
  double src_valid_p = 0.8;
  int go_delay = 24;
  bool decide_in_abort = false;
  bool slot_ready = true;
  bool test_hold = false;
  bool repeat_mode = false;
  uint32_t repeat_interval = 0;
  bool poll_ready = false;
  bool poll_cancel = false;
  uint64_t poll_time = 0;
  int poll_blocked_cycles = 0;
  int response_dones = 0;
  int no_poll_records = 0;
  std::function<bool(int)> rep_late;
  std::function<bool(Bench&, bool)> abort_trigger;
  std::function<bool(Bench&)> reset_trigger;
  std::function<void(Bench&)> hook;

  std::mt19937_64 rng;
  long t = 0;
  int errors = 0;
  int arms = 0;
  int records = 0;
  int aborts = 0;
  long tag_full_cycles = 0;
  long first_arm_after_reset = -1;
  long reset_end = -1;
  int sts_words_pushed = 0;
  int slot_pending_cycles = 0;
  int hold_blocked_cycles = 0;
  int slot_blocked_cycles = 0;
  int starved_starts = 0;
  int claims = 0;
  int rep_arms = 0;
  int releases = 0;
  int keep_releases = 0;
  int late_blocked_cycles = 0;
  long last_rep_arm = -1;
  long last_release = -1;
  std::deque<Spec> queue;
  std::vector<Frame> frames;
  std::deque<Word> fifo;

  void fail(const char* fmt, ...) {
    ++errors;
    if (errors > kMaxMessages) return;
    char buffer[512];
    va_list args;
    va_start(args, fmt);
    vsnprintf(buffer, sizeof buffer, fmt, args);
    va_end(args);
    printf("    ERROR cycle %ld: %s\n", t, buffer);
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
  uint64_t time40() { return rng() & kTimeMask; }

  Spec random_spec(double late_p) {
    Spec s;
    s.timing = chance(0.7) ? kAtTime : kImmediate;
    s.time = time40();
    s.antd = static_cast<uint16_t>(rng());
    s.buffer = range(0, 1);
    s.tag = static_cast<uint16_t>(rng());
    s.late = s.timing == kAtTime && chance(late_p);
    s.t_r = time40();
    s.pre_words = range(1, 6);
    s.map_words = range(1, 24);
    return s;
  }

  // A frame with any timing mode and STS position
  Spec random_frame(double late_p) {
    Spec s = random_spec(late_p);
    if (chance(0.2)) {
      s.timing = kAtSlot;
      s.late = chance(late_p);
    }
    s.sts_mode = range(0, 2);
    s.sts_words = range(1, 16);
    return s;
  }

  // Start a test from reset with a fresh model
  void begin(uint64_t seed) {
    rng.seed(seed);
    errors = 0;
    arms = 0;
    records = 0;
    aborts = 0;
    tag_full_cycles = 0;
    sts_words_pushed = 0;
    slot_pending_cycles = 0;
    hold_blocked_cycles = 0;
    slot_blocked_cycles = 0;
    starved_starts = 0;
    claims = 0;
    rep_arms = 0;
    releases = 0;
    keep_releases = 0;
    late_blocked_cycles = 0;
    last_rep_arm = -1;
    last_release = -1;
    abort_trigger = nullptr;
    reset_trigger = nullptr;
    hook = nullptr;
    rep_late = nullptr;
    rec_ready_p = 1.0;
    src_valid_p = 0.8;
    go_delay = 24;
    decide_in_abort = false;
    slot_ready = true;
    test_hold = false;
    repeat_mode = false;
    repeat_interval = 0;
    poll_ready = false;
    poll_cancel = false;
    poll_time = 0;
    poll_blocked_cycles = 0;
    response_dones = 0;
    no_poll_records = 0;
    queue.clear();
    reset(3);
  }

  // Hold reset for a number of cycles, checking outputs after the first
  void reset(int cycles) {
    for (int i = 0; i < cycles; ++i) {
      drive_idle();
      top_->i_rst_n = 0;
      top_->i_clk = 0;
      eval();
      if (i > 0) {
        if (top_->o_rec_valid || top_->o_cw_valid || top_->o_tx_busy || top_->o_src_start ||
            top_->o_pre_ready || top_->o_map_ready || top_->o_sts_ready || top_->o_slot_pending ||
            top_->o_repeat_active || top_->o_release || top_->o_seq_take || top_->o_desc_pop)
          fail("output high in reset");
      }
      top_->i_clk = 1;
      eval();
      ++t;
    }
    clear_model();
    reset_end = t;
    first_arm_after_reset = -1;
  }

  // Run until every armed frame has its record, the queue is empty and no repeat is held
  bool drain() {
    const long limit = t + kWatchdog;
    while (t < limit) {
      if (queue.empty() && outstanding() == 0 && front_stage_ == kStageNone && !rep_active_ &&
          t >= last_abort_ + kAbortHold)
        return true;
      step();
    }
    fail("watchdog: %d frames without a record", outstanding());
    return false;
  }

  void run(long cycles) {
    for (long i = 0; i < cycles; ++i) step();
  }

  int outstanding() const {
    int n = 0;
    for (const Frame& f : frames)
      if (f.recorded < 0) ++n;
    return n;
  }

  bool fifo_has_two_frames() const {
    return !fifo.empty() && fifo.front().frame != fifo.back().frame;
  }

  int stage() const { return front_stage_; }
  bool repeat_active() const { return rep_active_; }
  int rep_outstanding() const { return rep_outstanding_; }

  // Record valid is registered, so a hook sees the offer of the coming cycle
  bool record_offered() const { return top_->o_rec_valid; }

  // Frame whose tag is at the head of the tag FIFO, or -1
  int tag_head() const {
    for (size_t i = 0; i < frames.size(); ++i) {
      const Frame& f = frames[i];
      if (f.tag_cycle >= 0 && f.tag_cycle < t && f.recorded < 0) return static_cast<int>(i);
    }
    return -1;
  }

  // One clock cycle of the bench and the design
  void step() {
    if (reset_trigger && reset_trigger(*this)) {
      reset(range(1, 4));
      return;
    }
    if (hook) hook(*this);

    const int stage_now = front_stage_;
    if (tag_count() == kTagDepth) ++tag_full_cycles;

    // Arms from the queue or from the repeat context
    const bool arm_open = !front_busy_ && t >= last_abort_ + kAbortHold && tag_count() < kTagDepth && !test_hold;
    const bool head_waits = !queue.empty() && ((queue.front().timing == kAtSlot && !slot_ready) ||
                                               (queue.front().timing == kResponse && !poll_ready));
    const bool queue_arm = arm_open && !queue.empty() && !rep_active_ && !head_waits;
    const bool late_now = late_behind();
    const bool late_wait = late_seen_;
    const bool rep_ready = arm_open && rep_active_ && !late_wait && t >= rep_decided_ + kRepeatArmGap;
    const bool abort = abort_trigger && abort_trigger(*this, queue_arm || (rep_ready && !rep_stop_ && repeat_mode));
    const bool stop_now = rep_active_ && (rep_stop_ || !repeat_mode || abort);
    const bool rep_arm = rep_ready && !stop_now;
    const bool claim = queue_arm && repeat_mode;
    const bool arm = queue_arm || rep_arm;
    const int reps_open = rep_outstanding_;
    const bool release_due = stop_now && reps_open == 0;
    if (!front_busy_ && test_hold && (!queue.empty() || rep_active_)) ++hold_blocked_cycles;
    if (!front_busy_ && head_waits && !rep_active_) {
      if (queue.front().timing == kResponse) ++poll_blocked_cycles;
      else ++slot_blocked_cycles;
    }
    if (arm_open && rep_active_ && !stop_now && late_wait) ++late_blocked_cycles;

    // Scheduler decision
    bool decide = false;
    int decide_frame = -1;
    if (sched_frame_ >= 0 && sched_cycle_ == t) {
      decide = !abort || decide_in_abort;
      decide_frame = sched_frame_;
      sched_frame_ = -1;
    }

    // Source words, holding a raised valid until it is taken
    std::array<bool, kSources> valid{};
    if (src_frame_ >= 0) {
      const Spec& s = frames[src_frame_].spec;
      for (int k = 0; k < kSources; ++k) {
        Source& q = src_[k];
        if (q.index >= source_words(s, k)) continue;
        if (k == kMap && q.index == s.starve_at && !src_starved_) {
          src_starved_ = true;
          q.stall = kStarveCycles;
        }
        if (q.stall > 0) {
          --q.stall;
          continue;
        }
        valid[k] = q.held || chance(src_valid_p);
      }
    }

    // Gearbox start at the go, on an empty FIFO as well. The scheduler's lead puts every go well after
    // the previous frame's last tap and record, so the bench holds a go that would come earlier.
    int go_frame = -1;
    bool go_starved = false;
    const bool tail_pending =
        std::any_of(done_events_.begin(), done_events_.end(), [](const Event& e) { return !e.trailing; }) ||
        std::any_of(frames.begin(), frames.end(), [](const Frame& f) {
          return f.recorded < 0 && (f.status == kSent || f.status == kUnderrun);
        });
    if (gear_mode_ == kGearIdle && !go_queue_.empty() && go_queue_.front().first <= t && !abort && !tail_pending) {
      go_frame = go_queue_.front().second;
      go_queue_.pop_front();
      gear_frame_ = go_frame;
      if (fifo.empty()) {
        go_starved = true;
        ++starved_starts;
        gear_mode_ = kGearDiscard;
        const int parity = frames[go_frame].parity;
        underrun_event_ = {t + 1, parity, go_frame, false};
        done_events_.push_back({t + 1 + kShaperDelay, parity, go_frame, true});
      } else {
        gear_mode_ = kGearActive;
        gear_credit_ = 16;
      }
    }
    const bool need = !abort && ((gear_mode_ == kGearActive && gear_credit_ >= 16) ||
                                 gear_mode_ == kGearDiscard);

    // Frame ends from the shaper and the gearbox
    Event done{-1, 0, -1, false};
    for (const Event& e : done_events_) {
      if (e.cycle == t && (done.frame < 0 || done.trailing)) done = e;
    }
    done_events_.erase(std::remove_if(done_events_.begin(), done_events_.end(),
                                      [this](const Event& e) { return e.cycle == t; }),
                       done_events_.end());
    Event underrun{-1, 0, -1, false};
    if (underrun_event_.frame >= 0 && underrun_event_.cycle == t) {
      underrun = underrun_event_;
      underrun_event_.frame = -1;
    }
    const bool rec_ready = chance(rec_ready_p);

    // Drive the design
    top_->i_rst_n = 1;
    top_->i_abort = abort;
    top_->i_desc_valid = !queue.empty();
    if (!queue.empty()) {
      const Spec& h = queue.front();
      top_->i_desc_timing = h.timing;
      top_->i_desc_time = h.time;
      top_->i_desc_antd = h.antd;
      top_->i_desc_buffer = h.buffer;
      top_->i_desc_tag = h.tag;
      top_->i_desc_sts_mode = h.sts_mode;
    }
    top_->i_seq = seq_next_;
    top_->i_decide = decide;
    top_->i_late = decide && frames[decide_frame].spec.late;
    top_->i_t_r = decide ? frames[decide_frame].spec.t_r : time40();
    top_->i_pre_valid = valid[kPre];
    top_->i_sts_valid = valid[kSts];
    top_->i_map_valid = valid[kMap];
    if (src_frame_ >= 0) {
      const Frame& f = frames[src_frame_];
      top_->i_pre_chips = word_data(f.uid, section_base(f.spec, kPre) + src_[kPre].index);
      top_->i_pre_last = src_[kPre].index == source_words(f.spec, kPre) - 1;
      top_->i_sts_chips = word_data(f.uid, section_base(f.spec, kSts) + src_[kSts].index);
      top_->i_sts_last = src_[kSts].index == source_words(f.spec, kSts) - 1;
      top_->i_map_chips = word_data(f.uid, section_base(f.spec, kMap) + src_[kMap].index);
      top_->i_map_last = src_[kMap].index == source_words(f.spec, kMap) - 1;
    }
    top_->i_test_hold = test_hold;
    top_->i_slot_ready = slot_ready;
    top_->i_repeat_mode = repeat_mode;
    top_->i_repeat_interval = repeat_interval;
    top_->i_poll_ready = poll_ready;
    top_->i_poll_cancel = poll_cancel;
    top_->i_poll_time = poll_time;
    top_->i_cw_ready = need;
    top_->i_frame_done = done.frame >= 0;
    top_->i_frame_done_parity = done.parity;
    top_->i_underrun = underrun.frame >= 0;
    top_->i_underrun_parity = underrun.parity;
    top_->i_rec_ready = rec_ready;
    top_->i_clk = 0;
    eval();

    // Busy from frames armed and not yet recorded
    const int open = outstanding();
    if (open > 0 && !top_->o_tx_busy) fail("o_tx_busy low with %d frames open", open);
    if (open == 0 && t >= last_abort_ + kAbortHold && front_stage_ == kStageNone && top_->o_tx_busy)
      fail("o_tx_busy high with no frame open");

    // Registered state the design shows
    if (top_->o_slot_pending != slot_pending_) fail("o_slot_pending %d, expected %d", top_->o_slot_pending, slot_pending_);
    if (slot_pending_) ++slot_pending_cycles;
    const bool active_due = rep_active_ || rep_released_last_;
    if (top_->o_repeat_active != active_due) fail("o_repeat_active %d, expected %d", top_->o_repeat_active, active_due);
    if (top_->o_release != release_due) fail("o_release %d, expected %d", top_->o_release, release_due);
    if (release_due && top_->o_release_buffer != rep_ctx_.buffer) fail("o_release_buffer is not the repeat buffer");

    // Arm
    if (top_->o_desc_pop != queue_arm) fail("o_desc_pop %d, expected %d", top_->o_desc_pop, queue_arm);
    if (top_->o_seq_take != arm) fail("o_seq_take %d, expected %d", top_->o_seq_take, arm);
    if (top_->o_arm != (arm && !abort)) fail("o_arm %d, expected %d", top_->o_arm, arm && !abort);
    if (queue_arm) {
      const Spec& h = queue.front();
      if (top_->o_arm_tag != h.tag || top_->o_arm_timing != h.timing || top_->o_arm_time != h.time ||
          top_->o_arm_antd != h.antd || top_->o_arm_buffer != h.buffer)
        fail("o_arm_desc is not the queue head");
    }
    const bool response_arm = queue_arm && queue.front().timing == kResponse;
    if (top_->o_response_arm != response_arm) fail("o_response_arm %d, expected %d", top_->o_response_arm, response_arm);
    if (response_arm && (top_->o_arm_poll_time != poll_time || top_->o_arm_cancel != poll_cancel))
      fail("response armed with poll time %010llx cancel %d, expected %010llx %d",
           static_cast<unsigned long long>(top_->o_arm_poll_time), top_->o_arm_cancel,
           static_cast<unsigned long long>(poll_time), poll_cancel);
    if (rep_arm) {
      if (top_->o_arm_tag != rep_ctx_.tag || top_->o_arm_buffer != rep_ctx_.buffer || top_->o_arm_timing != kAtTime ||
          top_->o_arm_time != rep_next_ || top_->o_arm_antd != 0)
        fail("repetition %d armed at %010llx antd %u timing %u, expected at %010llx antd 0 at time", rep_index_,
             static_cast<unsigned long long>(top_->o_arm_time), top_->o_arm_antd, top_->o_arm_timing,
             static_cast<unsigned long long>(rep_next_));
    }
    bool slot_pending_next = slot_pending_;
    if (arm) {
      Frame f;
      if (queue_arm) {
        f.spec = queue.front();
        queue.pop_front();
        if (f.spec.timing == kResponse) {
          // The scheduler decides a cancelled response late
          f.spec.cancel = poll_cancel;
          f.spec.poll_time = poll_time;
          f.spec.late = f.spec.late || poll_cancel;
        }
      } else {
        f.spec = rep_ctx_;
        f.spec.timing = kAtTime;
        f.spec.time = rep_next_;
        f.spec.antd = 0;
        f.spec.t_r = rep_next_;
        f.spec.late = rep_late && rep_late(rep_index_);
        ++rep_arms;
        last_rep_arm = t;
      }
      if (claim) {
        rep_ctx_ = f.spec;
        rep_index_ = 0;
        rep_released_ = false;
        ++claims;
      }
      f.repetition = claim || rep_arm;
      if (f.repetition) {
        f.rep_index = rep_index_++;
        ++rep_outstanding_;
      }
      f.uid = next_uid_++;
      f.seq = seq_next_++;
      f.arm = t;
      if (queue_arm && !abort && f.spec.timing == kAtSlot) slot_pending_next = true;
      frames.push_back(f);
      ++arms;
      if (first_arm_after_reset < 0) first_arm_after_reset = t;
      ctx_frame_ = static_cast<int>(frames.size()) - 1;
      front_frame_ = ctx_frame_;
      front_busy_ = true;
      front_stage_ = kStageDecide;
      if (!abort) {
        sched_frame_ = front_frame_;
        sched_cycle_ = t + kDecideLatency;
      }
    } else if (ctx_frame_ >= 0) {
      const Frame& c = frames[ctx_frame_];
      if (top_->o_ctx_tag != c.spec.tag || top_->o_ctx_seq != c.seq || top_->o_ctx_buffer != c.spec.buffer)
        fail("frame context does not hold the armed descriptor");
      if (c.spec.timing == kResponse && !c.spec.cancel &&
          top_->o_ctx_t_r != ((c.spec.time + c.spec.poll_time) & kTimeMask))
        fail("o_ctx_t_r %010llx is not T_p + D", static_cast<unsigned long long>(top_->o_ctx_t_r));
    }

    // Decision, which toggles the parity for a frame that starts
    if (decide) {
      Frame& f = frames[decide_frame];
      f.decide = t;
      f.tag_cycle = t;
      f.ts = f.spec.cancel ? 0 : f.spec.t_r;
      slot_pending_next = false;
      if (f.repetition) {
        rep_next_ = (f.spec.t_r + repeat_interval) & kTimeMask;
        rep_decided_ = t;
      }
      if (f.spec.late) {
        f.status = f.spec.cancel ? kNoPoll : kLate;
        f.ready = t + 1;
        front_busy_ = false;
        front_stage_ = kStageNone;
      } else if (!abort) {
        start_frame_ = decide_frame;
        start_cycle_ = t + 1;
        front_stage_ = kStagePreamble;
        if (model_parity_ >= 0) model_parity_ ^= 1;
        f.parity = model_parity_;
        parity_frame_ = decide_frame;
      }
    }
    if (abort) slot_pending_next = false;

    // Go parity is the newest started frame's, checked in the cycle after its decision
    if (parity_frame_ >= 0 && frames[parity_frame_].decide == t - 1) {
      Frame& f = frames[parity_frame_];
      if (model_parity_ < 0) {
        model_parity_ = top_->o_go_parity;
        f.parity = model_parity_;
      } else if (top_->o_go_parity != f.parity) {
        fail("o_go_parity %d, expected %d for seq %u", top_->o_go_parity, f.parity, f.seq);
      }
      parity_frame_ = -1;
    }
    if (go_starved && top_->o_go_parity != frames[go_frame].parity)
      fail("o_go_parity %d at a go on an empty FIFO, expected %d", top_->o_go_parity, frames[go_frame].parity);

    // Source start
    const bool start_due = start_frame_ >= 0 && start_cycle_ == t && !abort;
    if (top_->o_src_start != start_due) fail("o_src_start %d, expected %d", top_->o_src_start, start_due);
    if (start_due) {
      src_frame_ = start_frame_;
      src_ = {};
      src_[kPre].stall = frames[src_frame_].spec.pre_stall;
      src_starved_ = false;
      go_queue_.push_back({t + go_delay, start_frame_});
      start_frame_ = -1;
    }

    // Chip FIFO input, one source at a time in section order
    const bool room = !abort && static_cast<int>(fifo.size()) < kChipFifoDepth;
    const std::array<bool, kSources> ready_due = {
        room && stage_now == kStagePreamble,
        room && (stage_now == kStageStsBefore || stage_now == kStageStsAfter),
        room && stage_now == kStageMapper};
    const std::array<bool, kSources> ready_out = {static_cast<bool>(top_->o_pre_ready),
                                                  static_cast<bool>(top_->o_sts_ready),
                                                  static_cast<bool>(top_->o_map_ready)};
    static const char* const kSourceNames[kSources] = {"o_pre_ready", "o_sts_ready", "o_map_ready"};
    int push_source = -1;
    for (int k = 0; k < kSources; ++k) {
      if (ready_out[k] != ready_due[k]) fail("%s %d, expected %d", kSourceNames[k], ready_out[k], ready_due[k]);
      const bool push = valid[k] && ready_out[k];
      src_[k].held = valid[k] && !push;
      if (push) push_source = k;
    }

    // Chip FIFO output
    const bool cw_valid_due = !abort && !fifo.empty();
    if (top_->o_cw_valid != cw_valid_due) fail("o_cw_valid %d, expected %d", top_->o_cw_valid, cw_valid_due);
    if (need && top_->o_cw_valid) pop_word();
    if (gear_mode_ == kGearActive) {
      if (need && !top_->o_cw_valid) {
        const int parity = frames[gear_frame_].parity;
        underrun_event_ = {t + 1, parity, gear_frame_, false};
        done_events_.push_back({t + 1 + kShaperDelay, parity, gear_frame_, true});
        gear_mode_ = kGearDiscard;
      } else {
        gear_credit_ += 5;
      }
    }
    if (push_source >= 0) push_word(push_source);

    // Abort marks every open frame
    if (abort) apply_abort();

    // Frame ends, ignored while an abort drains or when they trail an underrun
    const bool ends_open = t >= last_abort_ + kAbortHold;
    if (done.frame >= 0 && ends_open && !done.trailing) finish(done.frame, kSent);
    if (underrun.frame >= 0 && ends_open) finish(underrun.frame, kUnderrun);

    // Records, then the repeat context
    const bool keep_release = check_record(rec_ready, stop_now, reps_open);
    if (top_->o_release) ++releases;
    const bool release_event = release_due || keep_release;
    if (release_event) {
      if (rep_released_) fail("second release of the repeat buffer");
      rep_released_ = true;
      last_release = t;
    }
    rep_stop_ = !release_event && (stop_now || (claim && abort));
    rep_released_last_ = release_event;
    if (claim) {
      rep_active_ = true;
    } else if (release_event) {
      rep_active_ = false;
    }
    slot_pending_ = slot_pending_next;
    late_seen_ = late_now;

    top_->i_clk = 1;
    eval();
    ++t;
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_fctrl> top_;
  uint8_t seq_next_ = 0;
  int next_uid_ = 1;
  long last_abort_ = -1000;
  long last_record_ = -1000;
  size_t rec_index_ = 0;
  bool front_busy_ = false;
  int front_stage_ = kStageNone;
  int front_frame_ = -1;
  int ctx_frame_ = -1;
  int sched_frame_ = -1;
  long sched_cycle_ = -1;
  int start_frame_ = -1;
  long start_cycle_ = -1;
  int src_frame_ = -1;
  std::array<Source, kSources> src_{};
  bool src_starved_ = false;
  GearMode gear_mode_ = kGearIdle;
  int gear_frame_ = -1;
  int gear_credit_ = 0;
  std::deque<std::pair<long, int>> go_queue_;
  std::vector<Event> done_events_;
  Event underrun_event_{-1, 0, -1, false};
  int model_parity_ = -1;
  int parity_frame_ = -1;
  bool slot_pending_ = false;
  bool late_seen_ = false;

  // Repeat context
  bool rep_active_ = false;
  bool rep_stop_ = false;
  bool rep_released_ = false;
  bool rep_released_last_ = false;
  Spec rep_ctx_;
  int rep_index_ = 0;
  int rep_outstanding_ = 0;
  uint64_t rep_next_ = 0;
  long rep_decided_ = -1000;

  // Count a failed design assertion as a bench error and go on
  void eval() {
    top_->eval();
    if (context_->gotError()) {
      fail("design assertion failed");
      context_->gotError(false);
    }
  }

  void drive_idle() {
    top_->i_poll_ready = 0;
    top_->i_desc_valid = 0;
    top_->i_abort = 0;
    top_->i_decide = 0;
    top_->i_pre_valid = 0;
    top_->i_sts_valid = 0;
    top_->i_map_valid = 0;
    top_->i_cw_ready = 0;
    top_->i_frame_done = 0;
    top_->i_underrun = 0;
    top_->i_rec_ready = 0;
    top_->i_test_hold = 0;
    top_->i_slot_ready = 0;
    top_->i_repeat_mode = 0;
  }

  // Reset drops every frame without a record
  void clear_model() {
    frames.clear();
    fifo.clear();
    seq_next_ = 0;
    last_abort_ = -1000;
    last_record_ = -1000;
    rec_index_ = 0;
    front_busy_ = false;
    front_stage_ = kStageNone;
    front_frame_ = -1;
    ctx_frame_ = -1;
    sched_frame_ = -1;
    start_frame_ = -1;
    src_frame_ = -1;
    gear_mode_ = kGearIdle;
    go_queue_.clear();
    done_events_.clear();
    underrun_event_.frame = -1;
    model_parity_ = -1;
    parity_frame_ = -1;
    slot_pending_ = false;
    late_seen_ = false;
    rep_active_ = false;
    rep_stop_ = false;
    rep_released_ = false;
    rep_released_last_ = false;
    rep_outstanding_ = 0;
    rep_decided_ = -1000;
    repeat_mode = false;
  }

  int tag_count() const {
    int n = 0;
    for (const Frame& f : frames)
      if (f.tag_cycle >= 0 && f.tag_cycle < t && f.recorded < 0) ++n;
    return n;
  }

  // A LATE tag behind the head of the tag FIFO holds the next repetition
  bool late_behind() const {
    bool head = true;
    for (const Frame& f : frames) {
      if (f.tag_cycle < 0 || f.tag_cycle >= t || f.recorded >= 0) continue;
      if (!head && (f.status == kLate || f.status == kNoPoll)) return true;
      head = false;
    }
    return false;
  }

  // A source word enters the chip FIFO with the flags its place in the frame gives it
  void push_word(int source) {
    const Frame& f = frames[src_frame_];
    const Spec& s = f.spec;
    Source& q = src_[source];
    const bool section_last = q.index == source_words(s, source) - 1;
    Word w;
    w.data = word_data(f.uid, section_base(s, source) + q.index);
    w.first = source == kPre && q.index == 0;
    w.rmarker = q.index == 0 && (source == kSts ? s.sts_mode == kStsBefore : source == kMap && s.sts_mode != kStsBefore);
    w.last = section_last && (source == kSts ? s.sts_mode == kStsAfter : source == kMap && s.sts_mode != kStsAfter);
    w.frame = src_frame_;
    fifo.push_back(w);
    if (source == kSts) ++sts_words_pushed;
    ++q.index;
    if (!section_last) return;

    // Next section
    if (source == kPre) {
      front_stage_ = s.sts_mode == kStsBefore ? kStageStsBefore : kStageMapper;
    } else if (source == kSts && s.sts_mode == kStsBefore) {
      front_stage_ = kStageMapper;
    } else if (source == kMap && s.sts_mode == kStsAfter) {
      front_stage_ = kStageStsAfter;
    } else {
      front_busy_ = false;
      front_stage_ = kStageNone;
      src_frame_ = -1;
    }
  }

  // Gearbox takes the FIFO head
  void pop_word() {
    if (fifo.empty()) {
      fail("chip FIFO popped while the model holds no word");
      return;
    }
    const Word w = fifo.front();
    fifo.pop_front();
    if (top_->o_cw_chips != w.data || top_->o_cw_first != w.first || top_->o_cw_rmarker != w.rmarker ||
        top_->o_cw_last != w.last)
      fail("chip word %02x f%d r%d l%d, expected %02x f%d r%d l%d", top_->o_cw_chips, top_->o_cw_first,
           top_->o_cw_rmarker, top_->o_cw_last, w.data, w.first, w.rmarker, w.last);

    // Every word carries its frame's parity
    const Frame& f = frames[w.frame];
    if (f.parity >= 0 && top_->o_cw_parity != f.parity)
      fail("word of seq %u has parity %d, expected %d", f.seq, top_->o_cw_parity, f.parity);

    if (w.frame != gear_frame_) fail("gearbox took a word of another frame");
    if (gear_mode_ == kGearActive) {
      gear_credit_ -= 16;
      if (w.last) {
        done_events_.push_back({t + kShaperDelay, f.parity, w.frame, false});
        gear_mode_ = kGearIdle;
      }
    } else if (gear_mode_ == kGearDiscard && w.last) {
      gear_mode_ = kGearIdle;
    }
  }

  void finish(int index, int status) {
    Frame& f = frames[index];
    if (f.status != kPending) {
      fail("frame end for a frame already %s", status_name(f.status));
      return;
    }
    f.status = status;
    f.ready = t + 1;
  }

  void apply_abort() {
    ++aborts;
    last_abort_ = t;
    for (Frame& f : frames) {
      if (f.recorded >= 0 || f.status != kPending) continue;
      f.status = kAborted;
      f.ready = t + 1;
      if (f.decide < 0) {
        f.tag_cycle = t;
        f.ts = f.spec.timing == kAtTime ? (f.spec.time + f.spec.antd) & kTimeMask : 0;
        if (f.spec.timing == kResponse && !f.spec.cancel) f.ts = (f.spec.time + f.spec.poll_time) & kTimeMask;
      }
    }
    fifo.clear();
    front_busy_ = false;
    front_stage_ = kStageNone;
    sched_frame_ = -1;
    start_frame_ = -1;
    src_frame_ = -1;
    gear_mode_ = kGearIdle;
    go_queue_.clear();
    underrun_event_.frame = -1;
    std::vector<Event> kept;
    for (const Event& e : done_events_)
      if (e.cycle <= t + kAbortTail) kept.push_back(e);
    done_events_ = kept;
  }

  // Records in arm order, each from its own frame. A repetition's record keeps its buffer unless it
  // is the last one and the repeat is stopped in this cycle, which holds for a record on offer too.
  // Returns whether the record written in this cycle released the repeat buffer.
  bool check_record(bool rec_ready, bool stop_now, int reps_open) {
    Frame* head = rec_index_ < frames.size() ? &frames[rec_index_] : nullptr;
    long due = -1;
    if (head && head->status != kPending) due = std::max(head->ready, last_record_ + 1);

    const bool done_due = top_->o_rec_valid && rec_ready && head && head->spec.timing == kResponse;
    if (top_->o_response_done != done_due) fail("o_response_done %d, expected %d", top_->o_response_done, done_due);
    if (done_due) ++response_dones;

    if (top_->o_rec_valid) {
      bool keep = false;
      if (head && head->repetition) keep = !(stop_now && reps_open == 1);
      if (!head || due < 0 || t < due) {
        fail("record offered before it is due");
      } else if (top_->o_rec_status != head->status || top_->o_rec_seq != head->seq ||
                 top_->o_rec_buffer != head->spec.buffer || top_->o_rec_timestamp != head->ts ||
                 top_->o_rec_keep != keep) {
        fail("record %s seq %u buf %u ts %010llx keep %u, expected %s seq %u buf %d ts %010llx keep %d",
             status_name(top_->o_rec_status), top_->o_rec_seq, top_->o_rec_buffer,
             static_cast<unsigned long long>(top_->o_rec_timestamp), top_->o_rec_keep, status_name(head->status),
             head->seq, head->spec.buffer, static_cast<unsigned long long>(head->ts), keep);
      }
      if (rec_ready && head) {
        if (head->status == kNoPoll) ++no_poll_records;
        head->recorded = t;
        head->keep = top_->o_rec_keep;
        last_record_ = t;
        ++rec_index_;
        ++records;
        if (head->repetition) {
          --rep_outstanding_;
          if (!top_->o_rec_keep) {
            ++keep_releases;
            return true;
          }
        }
        return false;
      }
    }
    if (head && due >= 0 && t >= due && rec_ready && !top_->o_rec_valid) {
      if (++head->missed > record_slack(head->status))
        fail("%s record of seq %u is late", status_name(head->status), head->seq);
    }
    return false;
  }
};

struct Result {
  int passed = 0;
  int failed = 0;
};

void report(Result& result, const char* name, Bench& bench, bool covered, const char* coverage) {
  if (!covered) bench.fail("scenario not reached: %s", coverage);
  const bool ok = bench.errors == 0;
  printf("  %-30s %s  (%d frames, %d records, %d aborts, cycle %ld)\n", name, ok ? "PASS" : "FAIL", bench.arms,
         bench.records, bench.aborts, bench.t);
  fflush(stdout);
  if (ok)
    ++result.passed;
  else
    ++result.failed;
}

int count_status(const Bench& b, int status) {
  int n = 0;
  for (const Frame& f : b.frames) n += f.status == status;
  return n;
}

// Repetition k's timestamp on the grid of repetition 0's, and the single release
bool repeat_grid_ok(Bench& b, uint32_t interval) {
  const Frame* first = nullptr;
  bool ok = true;
  for (const Frame& f : b.frames) {
    if (!f.repetition) continue;
    if (!first) first = &f;
    if (f.status == kAborted && f.decide < 0 && f.rep_index == 0) continue;
    const uint64_t expect = (first->ts + static_cast<uint64_t>(f.rep_index) * interval) & kTimeMask;
    if (f.rep_index > 0 && f.ts != expect) {
      b.fail("repetition %d timestamp %010llx, expected %010llx", f.rep_index,
             static_cast<unsigned long long>(f.ts), static_cast<unsigned long long>(expect));
      ok = false;
    }
  }
  if (b.releases + b.keep_releases != b.claims) {
    b.fail("%d releases for %d repeats", b.releases + b.keep_releases, b.claims);
    ok = false;
  }
  return ok;
}

// Back-to-back frames alternate buffers, records in order
void test_back_to_back(Bench& b, Result& r) {
  b.begin(101);
  for (int i = 0; i < 6; ++i) {
    Spec s = b.random_spec(0.0);
    s.buffer = i & 1;
    s.late = false;
    s.map_words = b.range(10, 24);
    b.queue.push_back(s);
  }
  const bool drained = b.drain();
  report(r, "back_to_back", b, drained && count_status(b, kSent) == 6 && b.records == 6, "six SENT records");
}

// A late frame behind a frame on the air
void test_late_behind_air(Bench& b, Result& r) {
  b.begin(202);
  Spec on_air = b.random_spec(0.0);
  on_air.late = false;
  on_air.buffer = 0;
  on_air.map_words = 40;
  Spec late = b.random_spec(0.0);
  late.timing = kAtTime;
  late.late = true;
  late.buffer = 1;
  Spec after = b.random_spec(0.0);
  after.late = false;
  after.buffer = 1;
  b.queue = {on_air, late, after};
  const bool drained = b.drain();
  const bool covered = drained && b.frames.size() == 3 && b.frames[1].decide < b.frames[0].ready &&
                       b.frames[0].recorded < b.frames[1].recorded && b.frames[1].status == kLate;
  report(r, "late_behind_air", b, covered, "LATE decided while the earlier frame was on the air");
}

// Abort while two frames share the chip FIFO
void test_abort_overlap(Bench& b, Result& r) {
  b.begin(303);
  for (int i = 0; i < 3; ++i) {
    Spec s = b.random_spec(0.0);
    s.late = false;
    s.buffer = i & 1;
    s.pre_words = 6;
    s.map_words = 30;
    b.queue.push_back(s);
  }
  bool fired = false;
  b.abort_trigger = [&fired](Bench& bench, bool) {
    if (fired || !bench.fifo_has_two_frames()) return false;
    fired = true;
    return true;
  };
  const bool drained = b.drain();
  report(r, "abort_two_frames_in_fifo", b, drained && fired && count_status(b, kAborted) == 2,
         "two ABORTED records");
}

// Abort at the arm and between arm and decision
void test_abort_before_decision(Bench& b, Result& r) {
  for (int offset = 0; offset < kDecideLatency; ++offset) {
    for (int timing = kImmediate; timing <= kAtSlot; ++timing) {
      b.begin(timing == kAtSlot ? 440 + offset : 400 + offset * 2 + timing);
      Spec s = b.random_spec(0.0);
      s.timing = timing;
      s.late = false;
      Spec next = b.random_spec(0.0);
      next.late = false;
      b.queue = {s, next};
      long arm_cycle = -1;
      bool fired = false;
      b.abort_trigger = [&](Bench& bench, bool arm_due) {
        if (fired) return false;
        if (arm_cycle < 0 && arm_due) arm_cycle = bench.t;
        if (arm_cycle >= 0 && bench.t == arm_cycle + offset) {
          fired = true;
          return true;
        }
        return false;
      };
      const bool drained = b.drain();
      const bool ok = drained && fired && b.frames.size() == 2 && b.frames[0].status == kAborted &&
                      b.frames[1].status == kSent && b.frames[1].arm >= arm_cycle + offset + kAbortHold;
      static const char* const kTimingNames[] = {"immediate", "at_time", "at_slot"};
      char name[64];
      snprintf(name, sizeof name, "abort_arm_plus_%d_%s", offset, kTimingNames[timing]);
      report(r, name, b, ok, "armed frame ABORTED, next one armed after the hold");
    }
  }
}

// Abort in the decision cycle, late and on time
void test_abort_at_decision(Bench& b, Result& r) {
  for (int late = 0; late < 2; ++late) {
    b.begin(450 + late);
    b.decide_in_abort = true;
    Spec s = b.random_spec(0.0);
    s.timing = kAtTime;
    s.late = late;
    Spec next = b.random_spec(0.0);
    next.late = false;
    b.queue = {s, next};
    long arm_cycle = -1;
    bool fired = false;
    b.abort_trigger = [&](Bench& bench, bool arm_due) {
      if (fired) return false;
      if (arm_cycle < 0 && arm_due) arm_cycle = bench.t;
      if (arm_cycle >= 0 && bench.t == arm_cycle + kDecideLatency) {
        fired = true;
        return true;
      }
      return false;
    };
    const bool drained = b.drain();
    const bool ok = drained && fired && b.frames.size() == 2 && b.frames[0].decide == arm_cycle + kDecideLatency &&
                    b.frames[0].status == (late ? kLate : kAborted) && b.frames[1].status == kSent;
    report(r, late ? "abort_at_late_decision" : "abort_at_decision", b, ok,
           "decision in the abort cycle keeps LATE, else ABORTED with T_r");
  }
}

// Abort with a frame on the air and one undecided behind it
void test_abort_air_and_armed(Bench& b, Result& r) {
  b.begin(500);
  Spec a = b.random_spec(0.0);
  a.late = false;
  a.map_words = 20;
  Spec c = b.random_spec(0.0);
  c.late = false;
  b.queue = {a, c};
  bool fired = false;
  b.abort_trigger = [&fired](Bench& bench, bool) {
    if (fired || bench.frames.size() != 2 || bench.stage() != kStageDecide) return false;
    fired = true;
    return true;
  };
  const bool drained = b.drain();
  const bool ok = drained && fired && b.frames[0].status == kAborted && b.frames[1].status == kAborted;
  report(r, "abort_air_and_undecided", b, ok, "frame on the air and undecided frame ABORTED");
}

// STS in one position for every frame, or mixed, back to back
void test_sts(Bench& b, Result& r) {
  static const char* const kNames[] = {"sts_mixed_back_to_back", "sts_before_phr", "sts_after_psdu"};
  for (int mode = 0; mode <= kStsAfter; ++mode) {
    b.begin(900 + mode);
    for (int i = 0; i < 8; ++i) {
      Spec s = b.random_spec(0.0);
      s.late = false;
      s.buffer = i & 1;
      s.sts_mode = mode == 0 ? b.range(0, 2) : mode;
      s.sts_words = b.range(1, 20);
      // A PHR-only blink has a short mapper section
      if (i == 3) s.map_words = 1;
      b.queue.push_back(s);
    }
    const bool drained = b.drain();
    report(r, kNames[mode], b, drained && count_status(b, kSent) == 8 && b.sts_words_pushed > 8,
           "eight SENT frames with STS words");
  }
}

// Abort while the chip FIFO is taking STS words, before the PHR and after the payload
void test_abort_in_sts(Bench& b, Result& r) {
  for (int mode = kStsBefore; mode <= kStsAfter; ++mode) {
    b.begin(950 + mode);
    Spec s = b.random_spec(0.0);
    s.late = false;
    s.sts_mode = mode;
    s.sts_words = 30;
    s.map_words = 12;
    Spec next = b.random_spec(0.0);
    next.late = false;
    next.sts_mode = mode;
    next.sts_words = 6;
    b.queue = {s, next};
    const int stage = mode == kStsBefore ? kStageStsBefore : kStageStsAfter;
    bool fired = false;
    b.abort_trigger = [&](Bench& bench, bool) {
      if (fired || bench.stage() != stage || bench.sts_words_pushed < 10) return false;
      fired = true;
      return true;
    };
    const bool drained = b.drain();
    const bool ok = drained && fired && b.frames.size() == 2 && b.frames[0].status == kAborted &&
                    b.frames[1].status == kSent;
    report(r, mode == kStsBefore ? "abort_in_sts_before_phr" : "abort_in_sts_after_psdu", b, ok,
           "abort in the STS, next frame SENT");
  }
}

// A slot frame waits at the head until the slot timer offers its starts
void test_slot_hold(Bench& b, Result& r) {
  b.begin(1000);
  b.slot_ready = false;
  Spec slot = b.random_spec(0.0);
  slot.timing = kAtSlot;
  slot.late = false;
  Spec late_slot = slot;
  late_slot.late = true;
  late_slot.tag = 77;
  Spec after = b.random_spec(0.0);
  after.late = false;
  b.queue = {slot, late_slot, after};
  const long ready_at = b.t + 60;
  b.hook = [ready_at](Bench& bench) {
    if (bench.t == ready_at) bench.slot_ready = true;
  };
  const bool drained = b.drain();
  const bool ok = drained && b.frames.size() == 3 && b.frames[0].arm >= ready_at && b.frames[0].status == kSent &&
                  b.frames[1].status == kLate && b.frames[2].status == kSent && b.slot_blocked_cycles >= 50 &&
                  b.slot_pending_cycles >= 2 * kDecideLatency;
  report(r, "slot_head_waits_for_timer", b, ok, "slot frames held until ready, pending to their decisions");
}

// A slot frame aborted before its decision has timestamp 0
void test_slot_abort(Bench& b, Result& r) {
  b.begin(1010);
  Spec slot = b.random_spec(0.0);
  slot.timing = kAtSlot;
  slot.late = false;
  Spec next = slot;
  next.tag = 5;
  b.queue = {slot, next};
  long arm_cycle = -1;
  bool fired = false;
  b.abort_trigger = [&](Bench& bench, bool arm_due) {
    if (fired) return false;
    if (arm_cycle < 0 && arm_due) arm_cycle = bench.t;
    if (arm_cycle >= 0 && bench.t == arm_cycle + 2) {
      fired = true;
      return true;
    }
    return false;
  };
  const bool drained = b.drain();
  const bool ok = drained && fired && b.frames.size() == 2 && b.frames[0].status == kAborted &&
                  b.frames[0].ts == 0 && b.frames[1].status == kSent;
  report(r, "slot_abort_before_decision", b, ok, "ABORTED slot frame with timestamp 0");
}

// Nothing is armed while CW or PN holds the transmitter
void test_test_hold(Bench& b, Result& r) {
  b.begin(1100);
  b.test_hold = true;
  for (int i = 0; i < 3; ++i) {
    Spec s = b.random_spec(0.0);
    s.late = false;
    b.queue.push_back(s);
  }
  const long free_at = b.t + 80;
  long hold_again = -1;
  b.hook = [&hold_again, free_at](Bench& bench) {
    if (bench.t == free_at) bench.test_hold = false;
    if (hold_again < 0 && bench.frames.size() == 1 && bench.stage() == kStageMapper) {
      hold_again = bench.t;
      bench.test_hold = true;
    }
    if (hold_again >= 0 && bench.t == hold_again + 200) bench.test_hold = false;
  };
  const bool drained = b.drain();
  const bool ok = drained && b.frames.size() == 3 && b.frames[0].arm >= free_at && hold_again > 0 &&
                  b.frames[1].arm >= hold_again + 200 && count_status(b, kSent) == 3 &&
                  b.hold_blocked_cycles >= 200;
  report(r, "test_hold", b, ok, "arms held while CW or PN runs, queue order kept");
}

// Mapper starves the gearbox in mid-frame
void test_underrun(Bench& b, Result& r) {
  b.begin(600);
  Spec s = b.random_spec(0.0);
  s.late = false;
  s.pre_words = 3;
  s.map_words = 20;
  s.starve_at = 10;
  Spec next = b.random_spec(0.0);
  next.late = false;
  b.queue = {s, next};
  b.src_valid_p = 1.0;
  const bool drained = b.drain();
  const bool ok = drained && b.frames.size() == 2 && b.frames[0].status == kUnderrun &&
                  b.frames[1].status == kSent;
  report(r, "underrun", b, ok, "UNDERRUN record then SENT");
}

// The chip FIFO is still empty when the gearbox starts, then the next frames run
void test_underrun_at_start(Bench& b, Result& r) {
  for (int mode = kStsOff; mode <= kStsAfter; ++mode) {
    b.begin(650 + mode);
    Spec s = b.random_spec(0.0);
    s.late = false;
    s.sts_mode = mode;
    s.sts_words = 5;
    s.pre_words = 4;
    s.map_words = 10;
    s.pre_stall = b.go_delay + 20;
    Spec next = b.random_spec(0.0);
    next.late = false;
    Spec third = b.random_spec(0.0);
    third.late = false;
    third.sts_mode = mode;
    third.sts_words = 3;
    b.queue = {s, next, third};
    const bool drained = b.drain();
    const bool ok = drained && b.starved_starts == 1 && b.frames.size() == 3 && b.frames[0].status == kUnderrun &&
                    b.frames[1].status == kSent && b.frames[2].status == kSent;
    static const char* const kNames[] = {"underrun_at_start", "underrun_at_start_sts_before",
                                         "underrun_at_start_sts_after"};
    report(r, kNames[mode], b, ok, "gearbox started on an empty FIFO, UNDERRUN then SENT");
  }
}

// Record backpressure with late frames queued behind
void test_backpressure(Bench& b, Result& r) {
  b.begin(700);
  b.rec_ready_p = 0.25;
  for (int i = 0; i < 24; ++i) b.queue.push_back(b.random_spec(0.5));
  const bool drained = b.drain();
  report(r, "record_backpressure", b, drained && b.records == 24, "24 records under backpressure");
}

// Many late frames fill the tag FIFO behind a long frame
void test_tag_fifo_full(Bench& b, Result& r) {
  b.begin(750);
  b.rec_ready_p = 0.05;
  Spec a = b.random_spec(0.0);
  a.late = false;
  a.map_words = 60;
  b.queue.push_back(a);
  for (int i = 0; i < 11; ++i) {
    Spec s = b.random_spec(0.0);
    s.timing = kAtTime;
    s.late = true;
    b.queue.push_back(s);
  }
  const bool drained = b.drain();
  report(r, "tag_fifo_full", b, drained && b.records == 12 && b.tag_full_cycles > 0,
         "arm held while the tag FIFO is full");
}

// Reset in mid-frame, then an arm in the first cycle after reset
void test_reset_mid_frame(Bench& b, Result& r) {
  b.begin(800);
  for (int i = 0; i < 4; ++i) {
    Spec s = b.random_spec(0.3);
    s.map_words = 20;
    b.queue.push_back(s);
  }
  bool fired = false;
  b.reset_trigger = [&fired](Bench& bench) {
    if (fired || bench.fifo.size() < 4 || bench.outstanding() < 2) return false;
    fired = true;
    bench.queue.clear();
    Spec s = bench.random_spec(0.0);
    s.late = false;
    bench.queue.push_back(s);
    return true;
  };
  const bool drained = b.drain();
  const bool ok = drained && fired && b.first_arm_after_reset == b.reset_end && b.frames.size() == 1 &&
                  b.frames[0].status == kSent;
  report(r, "reset_mid_frame", b, ok, "arm in the first cycle after reset");
}

// Repeated descriptor D with E queued behind it, the mode entered while idle
Spec repeat_descriptor(Bench& b, int timing) {
  Spec d = b.random_spec(0.0);
  d.timing = timing;
  d.late = false;
  d.buffer = 1;
  d.tag = 0xD00D;
  d.pre_words = 5;
  d.map_words = 14;
  d.sts_mode = kStsAfter;
  d.sts_words = 4;
  return d;
}

void start_repeat(Bench& b, uint64_t seed, int timing, uint32_t interval) {
  b.begin(seed);
  b.repeat_mode = true;
  b.repeat_interval = interval;
  Spec d = repeat_descriptor(b, timing);
  Spec e = b.random_spec(0.0);
  e.late = false;
  e.buffer = 0;
  e.tag = 0xE;
  b.queue = {d, e};
}

// The frame queued behind the repeat arms only after the release, as an ordinary frame
bool queued_after_release(const Bench& b) {
  const Frame& e = b.frames.back();
  return !e.repetition && e.spec.tag == 0xE && e.status == kSent && !e.keep && b.last_release < e.arm &&
         std::all_of(b.frames.begin(), b.frames.end() - 1, [&](const Frame& f) { return f.repetition && f.recorded < e.arm; });
}

// On-time repetitions, stopped with one armed and undecided
void test_repeat_on_time(Bench& b, Result& r) {
  for (int timing = kImmediate; timing <= kAtSlot; ++timing) {
    const uint32_t interval = 0x9000000u + 1234u * timing;
    start_repeat(b, 1200 + timing, timing, interval);
    b.hook = [](Bench& bench) {
      if (bench.rep_arms == 5 && bench.t == bench.last_rep_arm + 1) bench.repeat_mode = false;
    };
    const bool drained = b.drain();
    int keeps = 0;
    for (const Frame& f : b.frames) keeps += f.repetition && f.keep;
    const bool ok = drained && repeat_grid_ok(b, interval) && b.claims == 1 && b.frames.size() == 7 &&
                    count_status(b, kSent) == 7 && keeps == 5 && b.keep_releases == 1 && b.releases == 0 &&
                    queued_after_release(b);
    static const char* const kNames[] = {"repeat_on_time_immediate", "repeat_on_time_at_time",
                                         "repeat_on_time_at_slot"};
    report(r, kNames[timing], b, ok, "six SENT repetitions, last one releases, E after it");
  }
}

// Late repetitions wait behind the frame on the air, one at a time
void test_repeat_late(Bench& b, Result& r) {
  for (int pattern = 0; pattern < 2; ++pattern) {
    const uint32_t interval = 0x4000u + 80u * pattern;
    start_repeat(b, 1250 + pattern, kAtTime, interval);
    b.rep_late = [pattern](int k) { return pattern == 0 ? k % 3 != 0 : true; };
    b.hook = [](Bench& bench) {
      if (bench.rep_arms == 14) bench.repeat_mode = false;
    };
    const bool drained = b.drain();
    const bool ok = drained && repeat_grid_ok(b, interval) && count_status(b, kLate) >= 9 &&
                    b.late_blocked_cycles > 0 && b.keep_releases == 1 && queued_after_release(b);
    report(r, pattern == 0 ? "repeat_late_every_third_sent" : "repeat_all_late", b, ok,
           "LATE repetitions held behind the frame on the air");
  }
}

// A stop request in the cycle of a repetition's arm sends that one and arms no later one
void test_repeat_stop_at_arm(Bench& b, Result& r) {
  start_repeat(b, 1300, kAtTime, 0x1000000u);
  long stop_at = -1;
  b.hook = [&stop_at](Bench& bench) {
    if (stop_at < 0 && bench.rep_arms == 3 && bench.t == bench.last_rep_arm + 1) {
      stop_at = bench.t;
      bench.repeat_mode = false;
    }
  };
  const bool drained = b.drain();
  const bool ok = drained && stop_at > 0 && b.rep_arms == 3 && b.frames.size() == 5 &&
                  b.frames[3].keep == false && b.frames[3].status == kSent && b.keep_releases == 1 &&
                  repeat_grid_ok(b, 0x1000000u) && queued_after_release(b);
  report(r, "repeat_stop_in_arm_cycle", b, ok, "repetition armed with the stop is the last");
}

// Stop with a LATE repetition waiting behind the frame on the air
void test_repeat_stop_late_waiting(Bench& b, Result& r) {
  start_repeat(b, 1310, kAtTime, 0x20000u);
  b.rep_late = [](int k) { return k == 4; };
  bool stopped = false;
  b.hook = [&stopped](Bench& bench) {
    if (stopped || bench.frames.size() < 5) return;
    const Frame& late = bench.frames[4];
    if (late.status == kLate && late.recorded < 0 && bench.tag_head() == 3) {
      stopped = true;
      bench.repeat_mode = false;
    }
  };
  const bool drained = b.drain();
  const bool ok = drained && stopped && b.frames.size() == 6 && b.frames[4].status == kLate && !b.frames[4].keep &&
                  b.frames[3].keep && b.keep_releases == 1 && queued_after_release(b);
  report(r, "repeat_stop_late_waiting", b, ok, "LATE record behind the frame on the air releases");
}

// Stop with nothing armed or waiting, which releases in the cycle of the stop request. With the
// last record held back, the stop makes that record the releasing one when it is written.
void test_repeat_stop_idle(Bench& b, Result& r) {
  for (int stall = 0; stall < 2; ++stall) {
    start_repeat(b, 1320 + stall, kAtTime, 0x3000000u);
    long hold_at = -1;
    long stop_at = -1;
    b.hook = [&, stall](Bench& bench) {
      // A test hold keeps further repetitions from arming so that the repeat drains
      if (hold_at < 0 && bench.rep_arms == 2) {
        hold_at = bench.t;
        bench.test_hold = true;
      }
      if (hold_at < 0 || stop_at >= 0) return;
      const bool last_offered = bench.rep_outstanding() == 1 && bench.tag_head() >= 0 &&
                                bench.frames[bench.tag_head()].status != kPending;
      if (stall && last_offered && bench.rec_ready_p > 0.5) {
        bench.rec_ready_p = 0.0;
      } else if (stall && bench.rec_ready_p < 0.5 && !bench.repeat_mode) {
        bench.rec_ready_p = 1.0;
        stop_at = bench.t;
      } else if (stall && bench.rec_ready_p < 0.5) {
        bench.repeat_mode = false;
      } else if (!stall && bench.rep_outstanding() == 0) {
        bench.repeat_mode = false;
        stop_at = bench.t;
      }
      if (stop_at >= 0) bench.test_hold = false;
    };
    const bool drained = b.drain();
    const bool by_record = stall && b.keep_releases == 1 && b.releases == 0 && !b.frames[2].keep &&
                           b.frames[2].recorded == stop_at;
    const bool by_release = !stall && b.releases == 1 && b.keep_releases == 0;
    const bool ok = drained && stop_at > 0 && (by_record || by_release) && b.rep_arms == 2 &&
                    b.last_release == stop_at && queued_after_release(b);
    report(r, stall ? "repeat_stop_with_stalled_record" : "repeat_stop_nothing_armed", b, ok,
           stall ? "held record releases when written" : "release without a record in the stop cycle");
  }
}

// A LATE last repetition waits behind the SENT record of the one on the air and is then held back by
// record backpressure. The stop comes in the cycle before its first offer, while it is held, or in
// the cycle it is written, and in each case the record releases the buffer in its write cycle. A
// reset after the stop, with the record still held, drops the repeat without a release.
void test_repeat_stop_held_late(Bench& b, Result& r) {
  static const char* const kNames[] = {"repeat_stop_before_held_late", "repeat_stop_while_held_late",
                                       "repeat_stop_at_held_late_write", "repeat_reset_held_late"};
  for (int variant = 0; variant < 4; ++variant) {
    start_repeat(b, 1330 + variant, kAtTime, 0x3000000u);
    b.rep_late = [](int k) { return k == 2; };
    long offer_at = -1;
    long stop_at = -1;
    long write_at = -1;
    bool waited = false;
    b.hook = [&, variant](Bench& bench) {
      // Arm no repetition after the LATE one
      if (write_at >= 0) return;
      if (bench.rep_arms == 2) bench.test_hold = true;
      if (bench.frames.size() < 3) return;
      const Frame& sent = bench.frames[1];
      const Frame& late = bench.frames[2];
      if (late.status == kLate && sent.recorded < 0 && bench.tag_head() == 1) waited = true;

      // SENT record written in this cycle, so the LATE one is first offered in the next
      if (variant == 0 && stop_at < 0 && late.status == kLate && sent.recorded < 0 && bench.record_offered() &&
          bench.tag_head() == 1) {
        stop_at = bench.t;
        bench.repeat_mode = false;
      }

      // Hold the LATE record back from its first offer
      if (offer_at < 0 && sent.recorded >= 0 && bench.record_offered()) {
        offer_at = bench.t;
        bench.rec_ready_p = 0.0;
      }
      if (offer_at < 0) return;
      if ((variant == 1 || variant == 3) && bench.t == offer_at + 2) {
        stop_at = bench.t;
        bench.repeat_mode = false;
      }
      if (bench.t == offer_at + 4) {
        if (variant == 2) {
          stop_at = bench.t;
          bench.repeat_mode = false;
        }
        write_at = bench.t;
        bench.rec_ready_p = 1.0;
        bench.test_hold = false;
      }
    };

    // Reset with the stopped record held, and an ordinary frame for the first cycle after it
    bool fired = false;
    if (variant == 3) {
      b.reset_trigger = [&](Bench& bench) {
        if (fired || offer_at < 0 || bench.t != offer_at + 3) return false;
        fired = true;
        write_at = bench.t;
        bench.rec_ready_p = 1.0;
        bench.test_hold = false;
        Spec s = bench.random_spec(0.0);
        s.late = false;
        bench.queue = {s};
        return true;
      };
    }
    const bool drained = b.drain();
    if (variant == 3) {
      const bool ok = drained && fired && b.first_arm_after_reset == b.reset_end && b.frames.size() == 1 &&
                      !b.frames[0].repetition && b.frames[0].status == kSent && b.releases == 0 &&
                      b.keep_releases == 0;
      report(r, kNames[variant], b, ok, "reset drops the held record and the repeat, arm right after");
      continue;
    }
    const Frame* late = b.frames.size() > 2 ? &b.frames[2] : nullptr;
    printf("    LATE record first offered in cycle %ld, stop in %ld, written in %ld, released in %ld\n", offer_at,
           stop_at, late ? late->recorded : -1L, b.last_release);
    const bool ok = drained && waited && stop_at > 0 && b.rep_arms == 2 && late && late->status == kLate &&
                    !late->keep && late->recorded == write_at && b.frames[1].keep && b.keep_releases == 1 &&
                    b.releases == 0 && b.last_release == write_at && queued_after_release(b);
    report(r, kNames[variant], b, ok, "held LATE record of a stopped repeat releases when written");
  }
}

// Abort during a repetition, which ends the armed ones ABORTED and releases with the last
void test_repeat_abort(Bench& b, Result& r) {
  static const char* const kNames[] = {"repeat_abort_on_air", "repeat_abort_undecided", "repeat_abort_mode_late",
                                       "repeat_abort_at_claim", "repeat_abort_at_arm_mode_off"};
  for (int variant = 0; variant < 5; ++variant) {
    start_repeat(b, 1400 + variant, kAtTime, 0x800000u);
    bool fired = false;
    long abort_at = -1;
    b.abort_trigger = [&, variant](Bench& bench, bool arm_due) {
      if (fired) return false;
      bool now = false;
      if (variant == 0) now = bench.rep_arms == 3 && bench.stage() == kStageMapper;
      if (variant == 1) now = bench.rep_arms == 2 && bench.stage() == kStageDecide && bench.t == bench.last_rep_arm + 2;
      if (variant == 2) now = bench.rep_arms == 2 && bench.stage() == kStagePreamble;
      if (variant >= 3) now = arm_due && bench.frames.empty();
      if (!now) return false;
      fired = true;
      abort_at = bench.t;
      // The host clears the mode with the abort, and two variants keep it a few cycles longer
      if (variant != 2 && variant != 3) bench.repeat_mode = false;
      return true;
    };
    b.hook = [&abort_at](Bench& bench) {
      if (abort_at >= 0 && bench.t == abort_at + 3) bench.repeat_mode = false;
    };
    const bool drained = b.drain();
    int aborted = 0;
    for (const Frame& f : b.frames) aborted += f.repetition && f.status == kAborted;
    const Frame* last = nullptr;
    for (const Frame& f : b.frames)
      if (f.repetition) last = &f;
    bool ok = drained && fired && aborted >= 1 && last && last->status == kAborted && !last->keep &&
              b.keep_releases == 1 && b.releases == 0 && queued_after_release(b) &&
              (variant != 1 || last->ts == last->spec.time);
    // Mode already off at the arm, so the head is an ordinary frame
    if (variant == 4) {
      ok = drained && fired && b.claims == 0 && b.frames.size() == 2 && !b.frames[0].repetition &&
           b.frames[0].status == kAborted && !b.frames[0].keep && b.frames[1].status == kSent &&
           b.keep_releases == 0 && b.releases == 0;
    }
    report(r, kNames[variant], b, ok, "ABORTED repetitions, one release, E after it");
  }
}

// A stop before the claim leaves nothing to repeat: the head is sent once as usual
void test_repeat_stop_before_claim(Bench& b, Result& r) {
  start_repeat(b, 1500, kAtTime, 0x100000u);
  b.test_hold = true;
  b.hook = [](Bench& bench) {
    if (bench.t == bench.reset_end + 20) bench.repeat_mode = false;
    if (bench.t == bench.reset_end + 21) bench.test_hold = false;
  };
  const bool drained = b.drain();
  const bool ok = drained && b.claims == 0 && b.frames.size() == 2 && !b.frames[0].repetition &&
                  count_status(b, kSent) == 2 && b.releases == 0 && b.keep_releases == 0;
  report(r, "repeat_stop_before_claim", b, ok, "head sent once as an ordinary frame");
}

// Reset in the middle of a repeat, then ordinary frames
void test_repeat_reset(Bench& b, Result& r) {
  start_repeat(b, 1550, kAtTime, 0x100000u);
  bool fired = false;
  b.reset_trigger = [&fired](Bench& bench) {
    if (fired || bench.rep_arms < 3 || bench.stage() != kStageMapper) return false;
    fired = true;
    bench.queue.clear();
    Spec s = bench.random_spec(0.0);
    s.late = false;
    bench.queue.push_back(s);
    return true;
  };
  const bool drained = b.drain();
  const bool ok = drained && fired && b.frames.size() == 1 && !b.frames[0].repetition && b.frames[0].status == kSent;
  report(r, "repeat_reset", b, ok, "reset drops the repeat without a release");
}

// A response waits at the head for its outcome and holds the frames behind it
void test_response_wait(Bench& b, Result& r) {
  for (int cancel = 0; cancel < 2; ++cancel) {
    b.begin(1700 + cancel);
    Spec resp = b.random_spec(0.0);
    resp.timing = kResponse;
    resp.late = false;
    Spec after = b.random_spec(0.0);
    after.late = false;
    b.queue = {resp, after};
    const long outcome_at = b.t + 70;
    b.hook = [outcome_at, cancel](Bench& bench) {
      if (bench.t == outcome_at) {
        bench.poll_ready = true;
        bench.poll_cancel = cancel != 0;
        bench.poll_time = bench.time40();
      }
    };
    const bool drained = b.drain();
    const bool ok = drained && b.frames.size() == 2 && b.frames[0].arm == outcome_at &&
                    b.frames[0].status == (cancel ? kNoPoll : kSent) && b.frames[0].ts == (cancel ? 0 : b.frames[0].spec.t_r) &&
                    b.frames[1].status == kSent && b.frames[1].arm > b.frames[0].arm && b.poll_blocked_cycles >= 60 &&
                    b.response_dones == 1 && (cancel == 0 || b.frames[0].parity < 0);
    report(r, cancel ? "response_cancel_no_poll" : "response_trigger_sent", b, ok,
           cancel ? "NO_POLL record, nothing sent, frame behind armed after" : "response armed in the outcome cycle");
  }
}

// Abort between a response's arm and its decision, triggered and cancelled
void test_response_abort(Bench& b, Result& r) {
  for (int cancel = 0; cancel < 2; ++cancel) {
    b.begin(1710 + cancel);
    b.poll_ready = true;
    b.poll_cancel = cancel != 0;
    b.poll_time = b.time40();
    Spec resp = b.random_spec(0.0);
    resp.timing = kResponse;
    resp.late = false;
    b.queue = {resp};
    long arm_cycle = -1;
    bool fired = false;
    b.abort_trigger = [&](Bench& bench, bool arm_due) {
      if (fired) return false;
      if (arm_cycle < 0 && arm_due) arm_cycle = bench.t;
      if (arm_cycle >= 0 && bench.t == arm_cycle + 2) {
        fired = true;
        return true;
      }
      return false;
    };
    const bool drained = b.drain();
    const uint64_t want_ts = cancel ? 0 : (resp.time + b.poll_time) & kTimeMask;
    const bool ok = drained && fired && b.frames.size() == 1 && b.frames[0].status == kAborted &&
                    b.frames[0].ts == want_ts && b.response_dones == 1;
    report(r, cancel ? "response_cancel_aborted" : "response_trigger_aborted", b, ok,
           "ABORTED response with T_p + D, or 0 when cancelled");
  }
}

// Random traffic with aborts, late frames, underruns, backpressure and resets
void test_random(Bench& b, Result& r, uint64_t seed) {
  b.begin(seed);
  b.rec_ready_p = 0.7;
  b.decide_in_abort = true;
  b.abort_trigger = [](Bench& bench, bool) { return bench.chance(0.002); };
  b.reset_trigger = [](Bench& bench) { return bench.chance(0.0003); };
  long pushed = 0;
  while (pushed < 300 && b.t < 2000000) {
    if (b.queue.size() < 4 && b.chance(0.05)) {
      Spec s = b.random_spec(0.25);
      if (b.chance(0.05)) s.starve_at = b.range(0, s.map_words - 1);
      b.queue.push_back(s);
      ++pushed;
    }
    b.step();
  }
  b.abort_trigger = nullptr;
  b.reset_trigger = nullptr;
  const bool drained = b.drain();
  char name[64];
  snprintf(name, sizeof name, "random_seed_%llu", static_cast<unsigned long long>(seed));
  report(r, name, b, drained && b.aborts > 0, "random traffic with aborts");
}

// Random traffic over every section order, timing mode and hold, with starved starts
void test_random_modes(Bench& b, Result& r, uint64_t seed) {
  b.begin(seed);
  b.rec_ready_p = 0.8;
  b.decide_in_abort = true;
  b.abort_trigger = [](Bench& bench, bool) { return bench.chance(0.002); };
  b.reset_trigger = [](Bench& bench) { return bench.chance(0.0002); };
  b.hook = [](Bench& bench) {
    if (bench.chance(0.04)) {
      bench.poll_ready = !bench.poll_ready;
      bench.poll_cancel = bench.chance(0.5);
      bench.poll_time = bench.time40();
    }
    if (bench.chance(0.01)) bench.slot_ready = !bench.slot_ready;
    if (bench.chance(bench.test_hold ? 0.05 : 0.003)) bench.test_hold = !bench.test_hold;
  };
  long pushed = 0;
  int responses = 0;
  while (pushed < 300 && b.t < 2000000) {
    if (b.queue.size() < 4 && b.chance(0.05)) {
      Spec s = b.random_frame(0.25);
      if (b.chance(0.15)) {
        s.timing = kResponse;
        ++responses;
      }
      if (b.chance(0.04)) s.starve_at = b.range(0, s.map_words - 1);
      if (b.chance(0.04)) s.pre_stall = b.go_delay + b.range(1, 30);
      b.queue.push_back(s);
      ++pushed;
    }
    b.step();
  }
  b.abort_trigger = nullptr;
  b.reset_trigger = nullptr;
  b.hook = nullptr;
  b.slot_ready = true;
  b.test_hold = false;
  b.poll_ready = true;
  const bool drained = b.drain();
  char name[64];
  snprintf(name, sizeof name, "random_modes_seed_%llu", static_cast<unsigned long long>(seed));
  printf("    %d responses pushed, %d NO_POLL records\n", responses, b.no_poll_records);
  report(r, name, b, drained && b.aborts > 0 && b.starved_starts > 0 && b.sts_words_pushed > 0 &&
         b.no_poll_records > 0 && b.response_dones > 0,
         "mixed modes with aborts, starved starts and responses");
}

// Repeats entered one after another with random stops, aborts, late tries and record backpressure
void test_random_repeat(Bench& b, Result& r, uint64_t seed) {
  b.begin(seed);
  b.rec_ready_p = 0.8;
  b.rep_late = [&b](int) { return b.chance(0.4); };
  int repeats = 0;
  b.abort_trigger = [](Bench& bench, bool) {
    if (!bench.repeat_active() || !bench.chance(0.004)) return false;
    bench.repeat_mode = false;
    return true;
  };
  b.hook = [](Bench& bench) {
    if (bench.repeat_active() && bench.chance(0.0015)) bench.repeat_mode = false;
  };
  while (repeats < 25 && b.t < 2000000) {
    // Enter the mode while idle, with the repeated descriptor and a few behind it
    if (b.queue.empty() && b.outstanding() == 0 && !b.repeat_active() && b.stage() == kStageNone) {
      b.run(kAbortHold);
      b.repeat_mode = true;
      b.repeat_interval = static_cast<uint32_t>(b.rng());
      Spec d = b.random_frame(0.3);
      d.timing = b.range(kImmediate, kAtSlot);
      b.queue.push_back(d);
      for (int i = b.range(0, 3); i > 0; --i) b.queue.push_back(b.random_frame(0.3));
      ++repeats;
    }
    b.step();
  }
  b.abort_trigger = nullptr;
  b.hook = nullptr;
  b.repeat_mode = false;
  const bool drained = b.drain();
  char name[64];
  snprintf(name, sizeof name, "random_repeat_seed_%llu", static_cast<unsigned long long>(seed));
  printf("    %d repeats, %d repetitions armed, %d released by record, %d by o_release\n", b.claims, b.rep_arms,
         b.keep_releases, b.releases);
  const bool ok = drained && b.claims >= 20 && b.rep_arms > 50 && b.aborts > 0 &&
                  b.releases + b.keep_releases == b.claims;
  report(r, name, b, ok, "repeats with stops, aborts and late tries, one release each");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench bench{context.get()};
  Result result;

  printf("frame control testbench\n");
  test_back_to_back(bench, result);
  test_late_behind_air(bench, result);
  test_abort_overlap(bench, result);
  test_abort_before_decision(bench, result);
  test_abort_at_decision(bench, result);
  test_abort_air_and_armed(bench, result);
  test_sts(bench, result);
  test_abort_in_sts(bench, result);
  test_slot_hold(bench, result);
  test_slot_abort(bench, result);
  test_test_hold(bench, result);
  test_underrun(bench, result);
  test_underrun_at_start(bench, result);
  test_backpressure(bench, result);
  test_tag_fifo_full(bench, result);
  test_reset_mid_frame(bench, result);
  test_repeat_on_time(bench, result);
  test_repeat_late(bench, result);
  test_repeat_stop_at_arm(bench, result);
  test_repeat_stop_late_waiting(bench, result);
  test_repeat_stop_idle(bench, result);
  test_repeat_stop_held_late(bench, result);
  test_repeat_abort(bench, result);
  test_repeat_stop_before_claim(bench, result);
  test_repeat_reset(bench, result);
  test_response_wait(bench, result);
  test_response_abort(bench, result);
  for (uint64_t seed : {11u, 12u, 13u}) test_random(bench, result, seed);
  for (uint64_t seed : {14u, 15u}) test_random_modes(bench, result, seed);
  for (uint64_t seed : {21u, 22u}) test_random_repeat(bench, result, seed);

  al_coverage_dump(context.get(), "fctrl");
  printf("%d passed, %d failed\n", result.passed, result.failed);
  return result.failed == 0 ? 0 : 1;
}
