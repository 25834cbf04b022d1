// Frame control testbench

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

// Bench constants for the units played here
constexpr int kShaperDelay = 9;
constexpr int kStarveCycles = 150;
constexpr long kWatchdog = 400000;
constexpr int kMaxMessages = 12;

enum Status : int { kPending = -1, kSent = 0, kLate = 1, kAborted = 2, kUnderrun = 4 };
enum Stage { kStageNone, kStageDecide, kStagePreamble, kStageMapper };
enum GearMode { kGearIdle, kGearActive, kGearDiscard };

const char* status_name(int s) {
  switch (s) {
    case kSent: return "SENT";
    case kLate: return "LATE";
    case kAborted: return "ABORTED";
    case kUnderrun: return "UNDERRUN";
    default: return "?";
  }
}

// One descriptor as a test queues it
struct Spec {
  bool at_time = true;
  uint64_t time = 0;
  uint16_t antd = 0;
  int buffer = 0;
  uint16_t tag = 0;
  bool late = false;
  uint64_t t_r = 0;
  int pre_words = 4;
  int map_words = 8;
  int starve_at = -1;
};

// Model state of one armed frame
struct Frame {
  Spec spec;
  int uid = 0;
  uint8_t seq = 0;
  long arm = -1;
  long decide = -1;
  long tag_cycle = -1;
  int status = kPending;
  uint64_t ts = 0;
  long ready = -1;
  long recorded = -1;
  int missed = 0;
  int parity = -1;
};

struct Word {
  uint8_t data;
  bool first;
  bool rmarker;
  bool last;
  int frame;
};

struct Event {
  long cycle;
  int parity;
  int frame;
};

uint8_t word_data(int uid, int index) { return static_cast<uint8_t>(uid * 73 + index * 29 + 11); }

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
  std::function<bool(Bench&, bool)> abort_trigger;
  std::function<bool(Bench&)> reset_trigger;

  std::mt19937_64 rng;
  long t = 0;
  int errors = 0;
  int arms = 0;
  int records = 0;
  int aborts = 0;
  long tag_full_cycles = 0;
  long first_arm_after_reset = -1;
  long reset_end = -1;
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
    s.at_time = chance(0.7);
    s.time = time40();
    s.antd = static_cast<uint16_t>(rng());
    s.buffer = range(0, 1);
    s.tag = static_cast<uint16_t>(rng());
    s.late = s.at_time && chance(late_p);
    s.t_r = time40();
    s.pre_words = range(1, 6);
    s.map_words = range(1, 24);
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
    abort_trigger = nullptr;
    reset_trigger = nullptr;
    rec_ready_p = 1.0;
    src_valid_p = 0.8;
    go_delay = 24;
    decide_in_abort = false;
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
            top_->o_pre_ready || top_->o_map_ready)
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

  // Run until every armed frame has its record and the queue is empty
  bool drain() {
    const long limit = t + kWatchdog;
    while (t < limit) {
      if (queue.empty() && outstanding() == 0 && front_stage_ == kStageNone &&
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

  // One clock cycle of the bench and the design
  void step() {
    if (reset_trigger && reset_trigger(*this)) {
      reset(range(1, 4));
      return;
    }

    const int stage_now = front_stage_;
    if (tag_count() == kTagDepth) ++tag_full_cycles;
    const bool arm_due = !queue.empty() && !front_busy_ && t >= last_abort_ + kAbortHold &&
                         tag_count() < kTagDepth;
    const bool abort = abort_trigger && abort_trigger(*this, arm_due);

    // Scheduler decision
    bool decide = false;
    int decide_frame = -1;
    if (sched_frame_ >= 0 && sched_cycle_ == t) {
      decide = !abort || decide_in_abort;
      decide_frame = sched_frame_;
      sched_frame_ = -1;
    }

    // Source words, holding a raised valid until it is taken
    bool pre_valid = false;
    bool map_valid = false;
    if (src_frame_ >= 0) {
      const Spec& s = frames[src_frame_].spec;
      if (src_pre_ < s.pre_words) pre_valid = pre_held_ || chance(src_valid_p);
      if (src_map_ < s.map_words) {
        if (src_map_ == s.starve_at && !src_starved_) {
          src_starved_ = true;
          src_stall_ = kStarveCycles;
        }
        if (src_stall_ > 0) {
          --src_stall_;
        } else {
          map_valid = map_held_ || chance(src_valid_p);
        }
      }
    }

    // Gearbox demand, starting a frame only once its first word is waiting
    if (gear_mode_ == kGearIdle && !go_queue_.empty() && go_queue_.front().first <= t &&
        !fifo.empty() && !abort) {
      gear_mode_ = kGearActive;
      gear_frame_ = go_queue_.front().second;
      gear_credit_ = 16;
      go_queue_.pop_front();
    }
    const bool need = !abort && ((gear_mode_ == kGearActive && gear_credit_ >= 16) ||
                                 gear_mode_ == kGearDiscard);

    // Frame ends from the shaper and the gearbox
    int done_frame = -1;
    int done_parity = 0;
    for (auto it = done_events_.begin(); it != done_events_.end(); ++it) {
      if (it->cycle == t) {
        done_frame = it->frame;
        done_parity = it->parity;
        done_events_.erase(it);
        break;
      }
    }
    int underrun_frame = -1;
    int underrun_parity = 0;
    if (underrun_event_.frame >= 0 && underrun_event_.cycle == t) {
      underrun_frame = underrun_event_.frame;
      underrun_parity = underrun_event_.parity;
      underrun_event_.frame = -1;
    }
    const bool rec_ready = chance(rec_ready_p);

    // Drive the design
    top_->i_rst_n = 1;
    top_->i_abort = abort;
    top_->i_desc_valid = !queue.empty();
    if (!queue.empty()) {
      const Spec& h = queue.front();
      top_->i_desc_at_time = h.at_time;
      top_->i_desc_time = h.time;
      top_->i_desc_antd = h.antd;
      top_->i_desc_buffer = h.buffer;
      top_->i_desc_tag = h.tag;
    }
    top_->i_seq = seq_next_;
    top_->i_decide = decide;
    top_->i_late = decide && frames[decide_frame].spec.late;
    top_->i_t_r = decide ? frames[decide_frame].spec.t_r : time40();
    top_->i_pre_valid = pre_valid;
    top_->i_map_valid = map_valid;
    if (src_frame_ >= 0) {
      const Frame& f = frames[src_frame_];
      top_->i_pre_chips = word_data(f.uid, src_pre_);
      top_->i_pre_last = src_pre_ == f.spec.pre_words - 1;
      top_->i_map_chips = word_data(f.uid, f.spec.pre_words + src_map_);
      top_->i_map_last = src_map_ == f.spec.map_words - 1;
    }
    top_->i_cw_ready = need;
    top_->i_frame_done = done_frame >= 0;
    top_->i_frame_done_parity = done_parity;
    top_->i_underrun = underrun_frame >= 0;
    top_->i_underrun_parity = underrun_parity;
    top_->i_rec_ready = rec_ready;
    top_->i_clk = 0;
    eval();

    // Busy from frames armed and not yet recorded
    const int open = outstanding();
    if (open > 0 && !top_->o_tx_busy) fail("o_tx_busy low with %d frames open", open);
    if (open == 0 && t >= last_abort_ + kAbortHold && front_stage_ == kStageNone &&
        top_->o_tx_busy)
      fail("o_tx_busy high with no frame open");

    // Arm
    if (top_->o_desc_pop != arm_due) fail("o_desc_pop %d, expected %d", top_->o_desc_pop, arm_due);
    if (top_->o_arm != (arm_due && !abort)) fail("o_arm %d with abort %d", top_->o_arm, abort);
    if (arm_due) {
      if (top_->o_arm_tag != queue.front().tag) fail("o_arm_desc is not the queue head");
      Frame f;
      f.spec = queue.front();
      f.uid = next_uid_++;
      f.seq = seq_next_++;
      f.arm = t;
      frames.push_back(f);
      queue.pop_front();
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
      if (top_->o_ctx_tag != c.spec.tag || top_->o_ctx_seq != c.seq ||
          top_->o_ctx_buffer != c.spec.buffer)
        fail("frame context does not hold the armed descriptor");
    }

    // Decision
    if (decide) {
      Frame& f = frames[decide_frame];
      f.decide = t;
      f.tag_cycle = t;
      f.ts = f.spec.t_r;
      if (f.spec.late) {
        f.status = kLate;
        f.ready = t + 1;
        front_busy_ = false;
        front_stage_ = kStageNone;
      } else if (!abort) {
        start_frame_ = decide_frame;
        start_cycle_ = t + 1;
        front_stage_ = kStagePreamble;
      }
    }

    // Source start
    const bool start_due = start_frame_ >= 0 && start_cycle_ == t && !abort;
    if (top_->o_src_start != start_due) fail("o_src_start %d, expected %d", top_->o_src_start, start_due);
    if (start_due) {
      src_frame_ = start_frame_;
      src_pre_ = 0;
      src_map_ = 0;
      src_starved_ = false;
      src_stall_ = 0;
      pre_held_ = false;
      map_held_ = false;
      go_queue_.push_back({t + go_delay, start_frame_});
      start_frame_ = -1;
    }

    // Chip FIFO input
    const int depth = static_cast<int>(fifo.size());
    const bool pre_ready_due = !abort && stage_now == kStagePreamble && depth < kChipFifoDepth;
    const bool map_ready_due = !abort && stage_now == kStageMapper && depth < kChipFifoDepth;
    if (top_->o_pre_ready != pre_ready_due) fail("o_pre_ready %d, expected %d", top_->o_pre_ready, pre_ready_due);
    if (top_->o_map_ready != map_ready_due) fail("o_map_ready %d, expected %d", top_->o_map_ready, map_ready_due);
    const bool pre_push = pre_valid && top_->o_pre_ready;
    const bool map_push = map_valid && top_->o_map_ready;
    pre_held_ = pre_valid && !pre_push;
    map_held_ = map_valid && !map_push;

    // Chip FIFO output
    const bool cw_valid_due = !abort && !fifo.empty();
    if (top_->o_cw_valid != cw_valid_due) fail("o_cw_valid %d, expected %d", top_->o_cw_valid, cw_valid_due);
    if (need && top_->o_cw_valid) pop_word();
    if (gear_mode_ == kGearActive) {
      if (need && !top_->o_cw_valid) {
        underrun_event_ = {t + 1, frames[gear_frame_].parity, gear_frame_};
        gear_mode_ = kGearDiscard;
      } else {
        gear_credit_ += 5;
      }
    }
    if (pre_push) {
      const Frame& f = frames[src_frame_];
      fifo.push_back({word_data(f.uid, src_pre_), src_pre_ == 0, false, false, src_frame_});
      if (src_pre_ == f.spec.pre_words - 1) front_stage_ = kStageMapper;
      ++src_pre_;
    }
    if (map_push) {
      const Frame& f = frames[src_frame_];
      const bool last = src_map_ == f.spec.map_words - 1;
      fifo.push_back({word_data(f.uid, f.spec.pre_words + src_map_), false, src_map_ == 0, last, src_frame_});
      ++src_map_;
      if (last) {
        front_busy_ = false;
        front_stage_ = kStageNone;
        src_frame_ = -1;
      }
    }

    // Abort marks every open frame
    if (abort) apply_abort();

    // Frame ends, ignored while an abort drains
    const bool ends_open = t >= last_abort_ + kAbortHold;
    if (done_frame >= 0 && ends_open) finish(done_frame, kSent);
    if (underrun_frame >= 0 && ends_open) finish(underrun_frame, kUnderrun);

    check_record(rec_ready);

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
  int src_pre_ = 0;
  int src_map_ = 0;
  bool src_starved_ = false;
  int src_stall_ = 0;
  bool pre_held_ = false;
  bool map_held_ = false;
  GearMode gear_mode_ = kGearIdle;
  int gear_frame_ = -1;
  int gear_credit_ = 0;
  std::deque<std::pair<long, int>> go_queue_;
  std::vector<Event> done_events_;
  Event underrun_event_{-1, 0, -1};
  int last_parity_ = -1;
  int last_parity_frame_ = -1;

  // Count a failed design assertion as a bench error and go on
  void eval() {
    top_->eval();
    if (context_->gotError()) {
      fail("design assertion failed");
      context_->gotError(false);
    }
  }

  void drive_idle() {
    top_->i_desc_valid = 0;
    top_->i_abort = 0;
    top_->i_decide = 0;
    top_->i_pre_valid = 0;
    top_->i_map_valid = 0;
    top_->i_cw_ready = 0;
    top_->i_frame_done = 0;
    top_->i_underrun = 0;
    top_->i_rec_ready = 0;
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
    last_parity_ = -1;
    last_parity_frame_ = -1;
  }

  int tag_count() const {
    int n = 0;
    for (const Frame& f : frames)
      if (f.tag_cycle >= 0 && f.tag_cycle < t && f.recorded < 0) ++n;
    return n;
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

    // Parity is one value per frame and alternates between frames
    Frame& f = frames[w.frame];
    const int parity = top_->o_cw_parity;
    if (f.parity < 0) {
      if (last_parity_ >= 0 && last_parity_frame_ != w.frame && parity == last_parity_)
        fail("frame parity did not alternate");
      f.parity = parity;
      last_parity_ = parity;
      last_parity_frame_ = w.frame;
    } else if (f.parity != parity) {
      fail("parity changed within a frame");
    }

    if (gear_mode_ == kGearActive) {
      if (w.frame != gear_frame_) fail("gearbox took a word of another frame");
      gear_credit_ -= 16;
      if (w.last) {
        done_events_.push_back({t + kShaperDelay, parity, w.frame});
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
        f.ts = f.spec.at_time ? (f.spec.time + f.spec.antd) & kTimeMask : 0;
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
    last_parity_ = -1;
    last_parity_frame_ = -1;
  }

  // Records in arm order, each from its own frame
  void check_record(bool rec_ready) {
    Frame* head = rec_index_ < frames.size() ? &frames[rec_index_] : nullptr;
    long due = -1;
    if (head && head->status != kPending) due = std::max(head->ready, last_record_ + 1);

    if (top_->o_rec_valid) {
      if (!head || due < 0 || t < due) {
        fail("record offered before it is due");
      } else if (top_->o_rec_status != head->status || top_->o_rec_seq != head->seq ||
                 top_->o_rec_buffer != head->spec.buffer || top_->o_rec_timestamp != head->ts) {
        fail("record %s seq %u buf %u ts %010llx, expected %s seq %u buf %d ts %010llx",
             status_name(top_->o_rec_status), top_->o_rec_seq, top_->o_rec_buffer,
             static_cast<unsigned long long>(top_->o_rec_timestamp), status_name(head->status), head->seq,
             head->spec.buffer, static_cast<unsigned long long>(head->ts));
      }
      if (rec_ready && head) {
        head->recorded = t;
        last_record_ = t;
        ++rec_index_;
        ++records;
        return;
      }
    }
    if (head && due >= 0 && t >= due && rec_ready && !top_->o_rec_valid) {
      if (++head->missed > record_slack(head->status))
        fail("%s record of seq %u is late", status_name(head->status), head->seq);
    }
  }
};

struct Result {
  int passed = 0;
  int failed = 0;
};

void report(Result& result, const char* name, Bench& bench, bool covered, const char* coverage) {
  if (!covered) bench.fail("scenario not reached: %s", coverage);
  const bool ok = bench.errors == 0;
  printf("  %-28s %s  (%d frames, %d records, %d aborts, cycle %ld)\n", name, ok ? "PASS" : "FAIL",
         bench.arms, bench.records, bench.aborts, bench.t);
  if (ok)
    ++result.passed;
  else
    ++result.failed;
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
  bool ordered = true;
  for (const Frame& f : b.frames) ordered = ordered && f.status == kSent;
  report(r, "back_to_back", b, drained && ordered && b.records == 6, "six SENT records");
}

// A late frame behind a frame on the air
void test_late_behind_air(Bench& b, Result& r) {
  b.begin(202);
  Spec on_air = b.random_spec(0.0);
  on_air.late = false;
  on_air.buffer = 0;
  on_air.map_words = 40;
  Spec late = b.random_spec(0.0);
  late.at_time = true;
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
  int aborted = 0;
  for (const Frame& f : b.frames) aborted += f.status == kAborted;
  report(r, "abort_two_frames_in_fifo", b, drained && fired && aborted == 2, "two ABORTED records");
}

// Abort at the arm and between arm and decision
void test_abort_before_decision(Bench& b, Result& r) {
  bool all = true;
  for (int offset = 0; offset < kDecideLatency; ++offset) {
    for (int at_time = 0; at_time < 2; ++at_time) {
      b.begin(400 + offset * 2 + at_time);
      Spec s = b.random_spec(0.0);
      s.at_time = at_time;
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
      all = all && ok;
      char name[64];
      snprintf(name, sizeof name, "abort_arm_plus_%d_%s", offset, at_time ? "at_time" : "immediate");
      report(r, name, b, ok, "armed frame ABORTED, next one armed after the hold");
    }
  }
  (void)all;
}

// Abort in the decision cycle, late and on time
void test_abort_at_decision(Bench& b, Result& r) {
  for (int late = 0; late < 2; ++late) {
    b.begin(450 + late);
    b.decide_in_abort = true;
    Spec s = b.random_spec(0.0);
    s.at_time = true;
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

// Mapper starves the gearbox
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
    s.at_time = true;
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
  test_underrun(bench, result);
  test_backpressure(bench, result);
  test_tag_fifo_full(bench, result);
  test_reset_mid_frame(bench, result);
  for (uint64_t seed : {11u, 12u, 13u}) test_random(bench, result, seed);

  al_coverage_dump(context.get(), "fctrl");
  printf("%d passed, %d failed\n", result.passed, result.failed);
  return result.failed == 0 ? 0 : 1;
}
