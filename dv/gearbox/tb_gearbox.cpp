// Gearbox testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Val_gearbox.h"
#include "verilated.h"
#include "../cov/coverage_dump.h"

namespace {

constexpr int kLanes = 5;
constexpr int kWordChips = 4;
constexpr int kFifoDepth = 8;
constexpr int kSlotsPerChip = 4;
constexpr uint8_t kChipCodes[3] = {0x0, 0x1, 0x3};

struct Word {
  uint8_t chips[kWordChips] = {};
  bool first = false;
  bool last = false;
  bool rmarker = false;
  bool parity = false;
  int frame = 0;
  int index = 0;
};

uint32_t pack(const Word& w) {
  uint32_t v = 0;
  for (int k = 0; k < kWordChips; k++) v |= static_cast<uint32_t>(w.chips[k]) << (2 * k);
  v |= static_cast<uint32_t>(w.first) << 8;
  v |= static_cast<uint32_t>(w.rmarker) << 9;
  v |= static_cast<uint32_t>(w.last) << 10;
  v |= static_cast<uint32_t>(w.parity) << 11;
  return v;
}

// What one lane-bus cycle of the gearbox must show
struct Expect {
  uint8_t slots[kLanes] = {};
  bool frame_start = false;
  bool rmarker = false;
  int rmarker_lane = 0;
  bool last = false;
  int last_lane = 0;
  bool last_parity = false;
  bool underrun = false;
  bool underrun_parity = false;
};

// One frame of a test and how the bench drives it
struct Plan {
  int words = 1;
  int lane = 0;
  bool parity = false;     // set by the bench, alternating as frame control does
  int rmarker_word = -1;
  int fill = kFifoDepth;   // words pushed before go
  int gap = 0;             // extra cycles before go
  int push_percent = 80;   // chance of a push per cycle while running
  int abort_after = -1;    // cycles after go
  int reset_after = -1;    // cycles after go
  int reset_cycles = 1;
  int stall_word = -1;     // first word held back
  int stall_cycles = 0;
};

struct Frame {
  Plan plan;
  std::vector<Word> words;
  std::vector<int64_t> push_cycle;
  int pushed = 0;
  int popped = 0;
  int64_t go_cycle = -1;
  int next_need = 0;
  bool killed = false;
  bool starved = false;
  int64_t end_cycle = -1;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Val_gearbox>(context_);
  }

  ~Bench() { dut_->final(); }

  // Frames started in the first cycle after an abort or a reset, and frames started on an empty FIFO
  int quick_restarts() const { return quick_restarts_; }
  int starved_gos() const { return starved_gos_; }

  void reset(int cycles) {
    for (int i = 0; i < cycles; i++) {
      rst_n_ = false;
      step();
    }
    rst_n_ = true;
  }

  // Run the plans in order and report whether every check held
  bool run(const std::vector<Plan>& plans, int expected_underruns, int64_t watchdog) {
    if (expected_underruns > 0) {
      printf("  expecting %d failures of the no-underrun assertion\n", expected_underruns);
      fflush(stdout);
    }
    frames_.clear();
    for (size_t f = 0; f < plans.size(); f++) frames_.push_back(make_frame(plans[f], static_cast<int>(f)));
    next_go_ = 0;
    errors_ = 0;
    underruns_seen_ = 0;
    int assertion_base = context_->errorCount();
    int64_t start = cycle_;

    while (!finished()) {
      if (cycle_ - start > watchdog) {
        fail("watchdog expired");
        break;
      }
      step();
    }

    // Let the outputs settle and the pipeline empty
    for (int i = 0; i < 8; i++) step();
    if (!expect_.empty() && expect_.rbegin()->first >= cycle_) fail("expected output never checked");

    for (const Frame& fr : frames_) {
      if (!fr.killed && fr.popped != static_cast<int>(fr.words.size())) {
        fail("frame " + std::to_string(fr.words[0].frame) + " popped " + std::to_string(fr.popped) +
             " of " + std::to_string(fr.words.size()) + " words");
      }
    }
    int assertions = context_->errorCount() - assertion_base;
    if (assertions != expected_underruns) {
      fail("assertion failures " + std::to_string(assertions) + ", expected " +
           std::to_string(expected_underruns));
    }
    if (underruns_seen_ != expected_underruns) {
      fail("underruns " + std::to_string(underruns_seen_) + ", expected " + std::to_string(expected_underruns));
    }
    return errors_ == 0;
  }

 private:
  Frame make_frame(const Plan& plan, int index) {
    Frame fr;
    fr.plan = plan;
    fr.plan.parity = next_parity_;
    next_parity_ = !next_parity_;
    std::uniform_int_distribution<int> code(0, 2);
    for (int w = 0; w < plan.words; w++) {
      Word word;
      for (int k = 0; k < kWordChips; k++) word.chips[k] = kChipCodes[code(rng_)];
      word.first = w == 0;
      word.last = w == plan.words - 1;
      word.rmarker = w == plan.rmarker_word;
      word.parity = fr.plan.parity;
      word.frame = index;
      word.index = w;
      fr.words.push_back(word);
    }
    fr.push_cycle.assign(plan.words, -1);
    return fr;
  }

  bool finished() const {
    for (const Frame& fr : frames_) {
      if (fr.killed) continue;
      if (fr.go_cycle < 0 || fr.popped < static_cast<int>(fr.words.size()) || fr.end_cycle < 0) return false;
      if (cycle_ <= fr.end_cycle) return false;
    }
    return fifo_.empty();
  }

  void fail(const std::string& what) {
    errors_++;
    if (errors_ <= 10) printf("  cycle %lld: %s\n", static_cast<long long>(cycle_), what.c_str());
  }

  int random(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  // Frame on the air in the model, or -1
  int active_frame() const {
    for (size_t f = 0; f < frames_.size(); f++) {
      const Frame& fr = frames_[f];
      if (!fr.killed && fr.go_cycle >= 0 && cycle_ < fr.end_cycle) return static_cast<int>(f);
    }
    return -1;
  }

  // Cycle in which word w of a frame must be at the FIFO head
  static int64_t need_cycle(const Frame& fr, int w) {
    return fr.go_cycle + (fr.plan.lane + kSlotsPerChip * kWordChips * w) / kLanes;
  }

  // Place every chip of a frame from its go on the slot grid
  void expect_frame(Frame& fr) {
    int64_t c = fr.go_cycle;
    int lane = fr.plan.lane;
    int chips = static_cast<int>(fr.words.size()) * kWordChips;
    expect_[c + 1].frame_start = true;
    for (int k = 0; k < chips; k++) {
      int64_t slot = static_cast<int64_t>(lane) + static_cast<int64_t>(kSlotsPerChip) * k;
      int64_t cyc = c + 1 + slot / kLanes;
      int l = static_cast<int>(slot % kLanes);
      const Word& w = fr.words[k / kWordChips];
      expect_[cyc].slots[l] = w.chips[k % kWordChips];
      if (k % kWordChips == 0 && w.rmarker) {
        expect_[cyc].rmarker = true;
        expect_[cyc].rmarker_lane = l;
      }
      if (k == chips - 1) {
        expect_[cyc].last = true;
        expect_[cyc].last_lane = l;
        expect_[cyc].last_parity = fr.plan.parity;
        fr.end_cycle = cyc;
      }
    }
  }

  // Take back every chip of a frame from word w on, and close the frame at that slot
  void expect_underrun(Frame& fr, int w) {
    int64_t c = fr.go_cycle;
    int lane = fr.plan.lane;
    int chips = static_cast<int>(fr.words.size()) * kWordChips;
    for (int k = w * kWordChips; k < chips; k++) {
      int64_t slot = static_cast<int64_t>(lane) + static_cast<int64_t>(kSlotsPerChip) * k;
      Expect& e = expect_[c + 1 + slot / kLanes];
      e.slots[slot % kLanes] = 0;
      if (k % kWordChips == 0) e.rmarker = false;
      e.last = false;
      e.last_lane = 0;
      e.last_parity = false;
    }
    int64_t slot = static_cast<int64_t>(lane) + static_cast<int64_t>(kSlotsPerChip) * kWordChips * w;
    Expect& e = expect_[c + 1 + slot / kLanes];
    e.underrun = true;
    e.underrun_parity = fr.plan.parity;
    e.last = true;
    e.last_lane = static_cast<int>(slot % kLanes);
    e.last_parity = fr.plan.parity;
    fr.end_cycle = c + 1 + slot / kLanes;
    fr.starved = true;
  }

  // Drop everything expected after cycle c
  void cut_after(int64_t c) {
    expect_.erase(expect_.upper_bound(c), expect_.end());
  }

  // Inputs of this cycle. An empty FIFO still shows a stale word, as the chip FIFO's storage does.
  void drive() {
    dut_->i_rst_n = rst_n_;
    dut_->i_go = 0;
    dut_->i_go_lane = 0;
    dut_->i_go_parity = 0;
    dut_->i_abort = 0;
    dut_->i_cw_valid = !fifo_.empty();
    dut_->i_cw = fifo_.empty() ? stale_ : pack(fifo_.front());
    if (!rst_n_) return;

    if (cycle_ == reset_cycle_) reset_pending_ = reset_length_;
    if (cycle_ == abort_cycle_) {
      dut_->i_abort = 1;
      return;
    }
    if (active_frame() >= 0) return;

    // Start the next frame once its words are at the head
    if (next_go_ >= static_cast<int>(frames_.size())) return;
    Frame& fr = frames_[next_go_];
    if (cycle_ < earliest_go_ + fr.plan.gap) return;
    int ready_words = std::min(fr.plan.fill, static_cast<int>(fr.words.size()));
    bool head_ok = ready_words == 0 ? fifo_.empty() : (!fifo_.empty() && fifo_.front().frame == next_go_ &&
                                                       fifo_.front().index == 0);
    int visible = 0;
    for (const Word& w : fifo_) visible += w.frame == next_go_;
    if (!head_ok || visible < ready_words) return;
    dut_->i_go = 1;
    dut_->i_go_lane = fr.plan.lane;
    dut_->i_go_parity = fr.plan.parity;
    fr.go_cycle = cycle_;
    if (fifo_.empty()) starved_gos_++;
    if (cycle_ == restart_cycle_) quick_restarts_++;
    expect_frame(fr);
    if (fr.plan.abort_after >= 0) abort_cycle_ = cycle_ + fr.plan.abort_after;
    if (fr.plan.reset_after >= 0) {
      reset_cycle_ = cycle_ + fr.plan.reset_after;
      reset_length_ = fr.plan.reset_cycles;
    }

    // Abort or reset in the go cycle itself
    if (cycle_ == abort_cycle_) dut_->i_abort = 1;
    if (cycle_ == reset_cycle_) reset_pending_ = reset_length_;
    next_go_++;
  }

  // Check the registered outputs of this cycle
  void check() {
    if (cycle_ == 0) return;
    Expect none;
    auto it = expect_.find(cycle_);
    const Expect& e = it == expect_.end() ? none : it->second;
    for (int l = 0; l < kLanes; l++) {
      int got = (dut_->o_slots >> (2 * l)) & 3;
      if (got != e.slots[l]) {
        fail("lane " + std::to_string(l) + " chip " + std::to_string(got) + ", expected " +
             std::to_string(e.slots[l]));
      }
    }
    if (dut_->o_frame_start != e.frame_start) fail("o_frame_start wrong");
    if (dut_->o_rmarker != e.rmarker || (e.rmarker && dut_->o_rmarker_lane != e.rmarker_lane)) {
      fail("o_rmarker " + std::to_string(dut_->o_rmarker) + " lane " + std::to_string(dut_->o_rmarker_lane));
    }
    bool parity_bad = dut_->o_last_parity != e.last_parity;
    if (dut_->o_last != e.last || (e.last && (dut_->o_last_lane != e.last_lane || parity_bad))) {
      fail("o_last " + std::to_string(dut_->o_last) + " lane " + std::to_string(dut_->o_last_lane) +
           ", expected " + std::to_string(e.last) + " lane " + std::to_string(e.last_lane));
    }
    if (dut_->o_underrun != e.underrun || (e.underrun && dut_->o_underrun_parity != e.underrun_parity)) {
      fail("o_underrun " + std::to_string(dut_->o_underrun) + " parity " +
           std::to_string(dut_->o_underrun_parity) + ", expected " + std::to_string(e.underrun) + " parity " +
           std::to_string(e.underrun_parity));
    }
    if (dut_->o_underrun) underruns_seen_++;
    if (!dut_->i_rst_n && dut_->o_cw_ready) fail("o_cw_ready high in reset");
    if (it != expect_.end()) expect_.erase(it);
  }

  // Find the words the frame on the air needs this cycle
  void model_needs() {
    int active = active_frame();
    if (active < 0 || !rst_n_ || dut_->i_abort) return;
    Frame& fr = frames_[active];
    int words = static_cast<int>(fr.words.size());
    if (fr.next_need >= words || fr.starved) return;
    if (need_cycle(fr, fr.next_need) != cycle_) return;
    int64_t pushed = fr.push_cycle[fr.next_need];
    if (pushed >= 0 && pushed < cycle_) {
      fr.next_need++;
    } else {
      expect_underrun(fr, fr.next_need);
    }
  }

  // Push one word of the stream when the plan allows it
  void produce() {
    for (size_t f = 0; f < frames_.size(); f++) {
      Frame& fr = frames_[f];
      if (fr.killed || fr.pushed >= static_cast<int>(fr.words.size())) continue;
      if (fifo_.size() >= kFifoDepth) return;
      if (fr.go_cycle < 0 || cycle_ < fr.go_cycle) {
        if (fr.pushed >= fr.plan.fill) return;
        if (!refill_ && random(0, 99) >= 50) return;
      } else {
        int64_t age = cycle_ - fr.go_cycle;
        if (fr.plan.stall_word >= 0 && fr.pushed >= fr.plan.stall_word && age < fr.plan.stall_cycles) return;
        bool low = fifo_.size() < 2 && fr.plan.stall_word < 0;
        if (!low && random(0, 99) >= fr.plan.push_percent) return;
      }
      fifo_.push_back(fr.words[fr.pushed]);
      fr.push_cycle[fr.pushed] = cycle_;
      fr.pushed++;
      return;
    }
  }

  // Kill every frame that has started, and send the words of a waiting frame again
  void kill_frames() {
    for (Frame& fr : frames_) {
      if (fr.killed) continue;
      if (fr.go_cycle < 0) {
        fr.pushed = 0;
        fr.push_cycle.assign(fr.words.size(), -1);
        continue;
      }
      bool started = fr.end_cycle > cycle_;
      bool partial = fr.popped < static_cast<int>(fr.words.size());
      if (started || partial) fr.killed = true;
    }
    fifo_.clear();
  }

  void step() {
    drive();
    dut_->i_clk = 0;
    dut_->eval();
    check();
    model_needs();

    bool pop = dut_->o_cw_ready && dut_->i_cw_valid;
    if (pop) {
      const Word& w = fifo_.front();
      Frame& fr = frames_[w.frame];
      if (fr.go_cycle < 0) fail("word taken before its frame's go");
      fr.popped++;
    }
    bool abort = dut_->i_abort;
    bool in_reset = !dut_->i_rst_n;

    dut_->i_clk = 1;
    dut_->eval();
    context_->timeInc(1);

    if (pop) {
      stale_ = pack(fifo_.front());
      fifo_.pop_front();
    }
    // Clear the FIFO as frame control does, and refill it at once for a go in the next cycle
    refill_ = abort || in_reset;
    if (refill_) {
      cut_after(cycle_);
      kill_frames();
      earliest_go_ = cycle_ + 1;
      restart_cycle_ = cycle_ + 1;
    }
    if (reset_pending_ > 0) {
      rst_n_ = false;
      reset_pending_--;
    } else {
      rst_n_ = true;
    }

    // Next frame may start once this one has placed its last chip
    int active = active_frame();
    if (active < 0 && !frames_.empty()) {
      for (const Frame& fr : frames_) {
        if (fr.end_cycle >= 0 && !fr.killed) earliest_go_ = std::max(earliest_go_, fr.end_cycle);
      }
    }
    for (const Frame& fr : frames_) {
      if (fr.starved && !fr.killed && fr.pushed < static_cast<int>(fr.words.size())) {
        earliest_go_ = std::max(earliest_go_, cycle_ + 2);
      }
    }
    produce();
    cycle_++;
  }

  VerilatedContext* context_;
  std::unique_ptr<Val_gearbox> dut_;
  std::mt19937 rng_;
  std::vector<Frame> frames_;
  std::deque<Word> fifo_;
  std::map<int64_t, Expect> expect_;
  int64_t cycle_ = 0;
  int64_t earliest_go_ = 0;
  int next_go_ = 0;
  int errors_ = 0;
  int underruns_seen_ = 0;
  int reset_pending_ = 0;
  int reset_length_ = 0;
  int64_t abort_cycle_ = -1;
  int64_t restart_cycle_ = -1;
  bool refill_ = false;
  int quick_restarts_ = 0;
  int starved_gos_ = 0;
  bool next_parity_ = false;
  uint32_t stale_ = 0;
  int64_t reset_cycle_ = -1;
  bool rst_n_ = false;
};

struct Tally {
  int passed = 0;
  int failed = 0;
  void record(const char* name, bool ok) {
    printf("%s: %s\n", ok ? "PASS" : "FAIL", name);
    fflush(stdout);
    ok ? passed++ : failed++;
  }
};

Plan plain(int words, int lane) {
  Plan p;
  p.words = words;
  p.lane = lane;
  p.rmarker_word = words > 1 ? 1 : -1;
  return p;
}

// A frame that can start as soon as its first word is in the FIFO
Plan quick(int words, int lane) {
  Plan p = plain(words, lane);
  p.fill = 1;
  return p;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // Count assertion failures instead of stopping, so the underrun test can see its own fire
  context->errorLimit(1000000);
  Tally tally;
  std::mt19937 rng(20261220);
  auto rand_int = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };

  Bench bench(context.get(), 11);
  bench.reset(4);

  // Every start lane against every frame length up to one full pattern
  {
    std::vector<Plan> plans;
    for (int lane = 0; lane < kLanes; lane++) {
      for (int words = 1; words <= 10; words++) {
        Plan p = plain(words, lane);
        p.rmarker_word = (words + lane) % words;
        plans.push_back(p);
      }
    }
    tally.record("start lanes and lengths, back-to-back", bench.run(plans, 0, 20000));
  }

  // Go in every cycle of the previous frame's closing pattern
  {
    std::vector<Plan> plans;
    for (int gap = 0; gap < 6; gap++) {
      for (int lane = 0; lane < kLanes; lane++) {
        Plan p = plain(3 + gap, lane);
        p.gap = gap;
        plans.push_back(p);
      }
    }
    tally.record("gaps of 0 to 5 cycles between frames", bench.run(plans, 0, 20000));
  }

  // Long frames with the FIFO filled at random before go
  {
    std::vector<Plan> plans;
    for (int i = 0; i < 6; i++) {
      Plan p = plain(rand_int(100, 400), rand_int(0, 4));
      p.fill = rand_int(1, kFifoDepth);
      p.gap = rand_int(0, 30);
      p.rmarker_word = rand_int(0, p.words - 1);
      p.push_percent = rand_int(50, 100);
      plans.push_back(p);
    }
    tally.record("long frames, random fill and push rate", bench.run(plans, 0, 40000));
  }

  // Random frames
  {
    std::vector<Plan> plans;
    for (int i = 0; i < 300; i++) {
      Plan p = plain(rand_int(1, 40), rand_int(0, 4));
      p.fill = rand_int(1, kFifoDepth);
      p.gap = rand_int(0, 3) == 0 ? rand_int(0, 20) : 0;
      p.rmarker_word = rand_int(-1, p.words - 1);
      p.push_percent = rand_int(50, 100);
      plans.push_back(p);
    }
    tally.record("300 random frames", bench.run(plans, 0, 100000));
  }

  // Abort at every point of a short frame, next go at the first chance
  {
    std::vector<Plan> plans;
    for (int lane = 0; lane < kLanes; lane++) {
      for (int at = 0; at < 14; at++) {
        Plan p = plain(4, lane);
        p.abort_after = at;
        plans.push_back(p);
        plans.push_back(quick(3, (lane + at) % kLanes));
      }
    }
    int before = bench.quick_restarts();
    bool ok = bench.run(plans, 0, 40000);
    printf("  %d frames started in the cycle after the abort\n", bench.quick_restarts() - before);
    tally.record("abort at every cycle of a frame", ok && bench.quick_restarts() > before);
  }

  // Abort in random long frames
  {
    std::vector<Plan> plans;
    for (int i = 0; i < 40; i++) {
      Plan p = plain(rand_int(5, 60), rand_int(0, 4));
      p.abort_after = rand_int(0, p.words * 3);
      p.fill = rand_int(1, kFifoDepth);
      plans.push_back(p);
      plans.push_back(quick(rand_int(1, 6), rand_int(0, 4)));
    }
    tally.record("abort in random frames", bench.run(plans, 0, 40000));
  }

  // Reset in mid-frame, go in the first cycle after it
  {
    std::vector<Plan> plans;
    for (int i = 0; i < 30; i++) {
      Plan p = plain(rand_int(3, 30), rand_int(0, 4));
      p.reset_after = rand_int(0, p.words * 3);
      p.reset_cycles = rand_int(1, 3);
      plans.push_back(p);
      plans.push_back(quick(rand_int(1, 6), rand_int(0, 4)));
    }
    int before = bench.quick_restarts();
    bool ok = bench.run(plans, 0, 40000);
    printf("  %d frames started in the first cycle after reset\n", bench.quick_restarts() - before);
    tally.record("reset in mid-frame", ok && bench.quick_restarts() > before);
  }

  // Starve a frame at each start lane and word, then run a clean frame behind it
  {
    std::vector<Plan> plans;
    int underruns = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      for (int word = 1; word < 5; word++) {
        Plan p = plain(8, lane);
        p.fill = word;
        p.stall_word = word;
        p.stall_cycles = 40;
        plans.push_back(p);
        underruns++;
        plans.push_back(plain(3, (lane + 2) % kLanes));
      }
    }
    tally.record("underrun in mid-frame", bench.run(plans, underruns, 40000));
  }

  // Starve a frame at its go
  {
    std::vector<Plan> plans;
    int underruns = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      Plan p = plain(3, lane);
      p.fill = 0;
      p.stall_word = 0;
      p.stall_cycles = 5;
      plans.push_back(p);
      underruns++;
      plans.push_back(plain(2, lane));
    }
    tally.record("underrun at go", bench.run(plans, underruns, 40000));
  }

  // Starve a long frame at its go, with the previous frame's last word still showing at the FIFO
  // head, then run two frames behind it
  {
    std::vector<Plan> plans;
    int underruns = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      plans.push_back(plain(5, (lane + 3) % kLanes));
      Plan p = plain(12, lane);
      p.fill = 0;
      p.stall_word = 0;
      p.stall_cycles = 20;
      plans.push_back(p);
      underruns++;
      plans.push_back(quick(6, (lane + 1) % kLanes));
      plans.push_back(plain(4, lane));
    }
    int before = bench.starved_gos();
    bool ok = bench.run(plans, underruns, 40000);
    printf("  %d frames started on an empty FIFO\n", bench.starved_gos() - before);
    tally.record("underrun at go behind a stale head", ok && bench.starved_gos() - before == underruns);
  }

  // Random frames, a third of them starved at a random word
  {
    std::vector<Plan> plans;
    int underruns = 0;
    for (int i = 0; i < 90; i++) {
      Plan p = plain(rand_int(2, 30), rand_int(0, 4));
      p.rmarker_word = rand_int(-1, p.words - 1);
      if (rand_int(0, 2) == 0) {
        int word = rand_int(0, std::min(p.words - 1, kFifoDepth));
        p.fill = word;
        p.stall_word = word;
        p.stall_cycles = kSlotsPerChip * kWordChips * word / kLanes + rand_int(2, 12);
        underruns++;
      } else {
        p.fill = rand_int(1, kFifoDepth);
        p.gap = rand_int(0, 3) == 0 ? rand_int(0, 10) : 0;
      }
      plans.push_back(p);
    }
    tally.record("random underruns between frames", bench.run(plans, underruns, 60000));
  }

  // Abort while a starved frame is being dropped
  {
    std::vector<Plan> plans;
    Plan p = plain(12, 2);
    p.fill = 2;
    p.stall_word = 2;
    p.stall_cycles = 30;
    p.abort_after = 25;
    plans.push_back(p);
    plans.push_back(plain(4, 0));
    tally.record("abort after an underrun", bench.run(plans, 1, 40000));
  }

  al_coverage_dump(context.get(), "gearbox");
  printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
