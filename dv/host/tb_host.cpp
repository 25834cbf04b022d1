// Host port testbench

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhost.h"
#include "al_uwb_tx_regs.h"
#include "host_model.h"
#include "verilated.h"
#include "../cov/coverage_dump.h"

namespace {

// Check the firmware header's identification and slot limits
static_assert(AL_ID_VALUE == 0x414C5558u && AL_VERSION_VALUE == 0x00010004u, "header");
static_assert(AL_SLOT_PERIOD_MIN == host::kPeriodMin && AL_SLOT_ENABLE_LEAD_UNITS == host::kEnableLead, "header");

using host::In;
using host::Out;

constexpr int kDescBits = host::kDescBits;
constexpr int kBufferBit = 74;  // position of desc_t.buffer counted from the top
constexpr int kMaxMessages = 20;
constexpr int kStallLimit = 64;
constexpr long kWatchdog = 600000;
constexpr long kTraceCycles = 40;
constexpr int kDecideLatency = 4;

enum Owner { kNone, kUs, kOther };

// One AHB-Lite transfer and its outcome
struct Xfer {
  int trans = 2;
  bool sel = true;
  uint32_t addr = 0;
  bool write = false;
  int size = 2;
  uint32_t wdata = 0;
  int other_waits = 0;
  int idle_before = 0;
  bool busy_before = false;
  bool other_error = false;   // the other slave answers ERROR after its waits
  bool cancel = false;        // cancelled once in the second cycle of an ERROR ahead of it
  bool cancel_moves = false;  // the cancelling IDLE also carries another address and control
  std::function<void(In&)> on_first;  // inputs of its first data-phase cycle
  std::function<void(In&)> on_after;  // inputs of the cycle after its data phase
  // Outcome
  long ap_cycle = -1;
  bool done = false;
  bool error = false;
  uint32_t rdata = 0;
  int waits = 0;
  int resp_cycles = 0;  // cycles with HRESP high
  int cancels = 0;
};
using XferPtr = std::shared_ptr<Xfer>;

struct FcPolicy {
  int pop_percent = 0;
  int rec_percent = 0;
  int busy_percent = 0;
  int underrun_per_mille = 0;
  int builder_percent = 0;
  bool busy_while_inflight = true;
  int rep_percent = 0;            // repetition arms per cycle in repeated-frame mode
  int wind_down_max = 0;          // cycles CW or PN stays active after the mode is left
  bool auto_release = true;       // drop the repeat reference once the mode is left
  int release_by_record_percent = 0;
};

class Bench {
 public:
  long failures = 0;
  long cycle = 0;
  host::Model model;

  // A failed design assertion is counted as a failure and the run goes on to its summary
  explicit Bench(VerilatedContext* ctx) : ctx_(ctx), dut_(new Vhost{ctx}), rng_(12345) { ctx->fatalOnError(false); }
  ~Bench() { dut_->final(); }

  void fail(const char* fmt, ...) {
    failures++;
    if (messages_++ < kMaxMessages) {
      va_list ap;
      va_start(ap, fmt);
      std::printf("  FAIL cycle %ld: ", cycle);
      std::vprintf(fmt, ap);
      std::printf("\n");
      va_end(ap);
    }
  }

  uint32_t rand32() { return rng_(); }
  int rand_int(int n) { return int(rng_() % uint32_t(n)); }
  bool chance(int percent) { return rand_int(100) < percent; }

  FcPolicy fc;
  bool random_idle = false;
  std::function<void(In&)> every_cycle;

  // Queue a transfer to this block
  XferPtr access(uint32_t addr, bool write, uint32_t wdata = 0, int size = 2) {
    auto x = std::make_shared<Xfer>();
    x->addr = addr;
    x->write = write;
    x->wdata = wdata;
    x->size = size;
    if (random_idle) {
      x->idle_before = chance(30) ? rand_int(3) : 0;
      x->busy_before = chance(10);
      x->trans = chance(50) ? 3 : 2;
    }
    program_.push_back(x);
    return x;
  }
  XferPtr wr(uint32_t addr, uint32_t data) { return access(addr, true, data); }
  XferPtr rd(uint32_t addr) { return access(addr, false); }

  // Queue a transfer to the other slave on the bus
  XferPtr other(int waits) {
    auto x = std::make_shared<Xfer>();
    x->sel = false;
    x->addr = rand32() & 0xFFC;
    x->write = chance(50);
    x->other_waits = waits;
    program_.push_back(x);
    return x;
  }

  // Run until every queued transfer is done
  void drain(long limit = 20000) {
    long end = cycle + limit;
    while ((!program_.empty() || ap_ || dp_) && cycle < end) step();
    if (cycle >= end) fail("bus did not drain");
  }
  void idle(int n) {
    for (int i = 0; i < n; i++) step();
  }

  // Reset for n cycles, with the bus left running
  void reset(int n) {
    rst_cycles_ = n;
    first_reset_cycle_ = true;
  }
  void reset_now(int n) {
    reset(n);
    while (rst_cycles_ > 0) step();
  }
  bool in_reset() const { return rst_cycles_ > 0; }

  void step();

  // Apply an input change k cycles from now, 0 being the next step
  void later(size_t k, std::function<void(In&)> fn) {
    if (later_.size() <= k) later_.resize(k + 1);
    auto prev = later_[k];
    later_[k] = [prev, fn](In& in) {
      if (prev) prev(in);
      fn(in);
    };
  }

  // Fill both buffers so every word is known
  void fill_buffers() {
    for (int b = 0; b < 2; b++) {
      for (int w = 0; w < 256; w++) wr(txreg::kTxBuf0 + 0x400 * b + 4 * w, rand32());
    }
    drain();
  }

  // Read both buffers back through the bus and compare with the model
  void audit_buffers(const char* when) {
    std::vector<XferPtr> reads;
    for (int w = 0; w < 512; w++) reads.push_back(rd(txreg::kTxBuf0 + 4 * w));
    drain();
    int bad = 0;
    for (int w = 0; w < 512; w++) {
      uint32_t want = model.mem[w / 256][w % 256], known = model.known[w / 256][w % 256];
      if (reads[w]->error || ((reads[w]->rdata ^ want) & known)) {
        if (bad++ < 3) fail("%s: buffer word %d reads 0x%08x, written 0x%08x", when, w, reads[w]->rdata, want);
      }
    }
  }

  // Stage a valid descriptor on a buffer
  void stage_valid(int buffer) {
    wr(txreg::kDTiming, rand_int(2));
    wr(txreg::kDTimeLo, rand32());
    wr(txreg::kDTimeHi, rand32());
    wr(txreg::kDSlotOffset, rand32());
    wr(txreg::kDFrame, (uint32_t(buffer) << 12) | (chance(50) ? 0x10000u : 0) | (5 + rand_int(1000)));
    wr(txreg::kDPhy, (uint32_t(1 + rand_int(255)) << 16) | (uint32_t(rand_int(18)) << 8) |
                         (uint32_t(rand_int(2)) << 4) | uint32_t(rand_int(3)));
    wr(txreg::kDPreamble, 16 + rand_int(1009));
    wr(txreg::kDSts, (uint32_t(rand_int(3)) << 4) | uint32_t(rand_int(3)));
    for (int i = 0; i < 4; i++) wr(txreg::kDStsKey0 + 4 * i, rand32());
    for (int i = 0; i < 3; i++) wr(txreg::kDStsIv0 + 4 * i, rand32());
    wr(txreg::kDShape, rand32());
    wr(txreg::kDAntd, rand32());
    wr(txreg::kDTag, rand32());
    wr(txreg::kDScrambler, 1 + rand_int(0x7FFE));
    wr(txreg::kDTxEn, rand32());
    wr(txreg::kDPaEn, rand32());
    wr(txreg::kDLoEn, rand32());
    wr(txreg::kDResponse, 0);
  }

  void expect_ok(const XferPtr& x, const char* what) {
    if (!x->done || x->error) fail("%s: expected OKAY", what);
  }
  void expect_error(const XferPtr& x, const char* what) {
    if (!x->done || !x->error) fail("%s: expected ERROR", what);
  }
  void expect_read(const XferPtr& x, uint32_t value, const char* what) {
    expect_ok(x, what);
    if (x->rdata != value) fail("%s: read 0x%08x, expected 0x%08x", what, x->rdata, value);
  }

  // Read a register now and return its value
  uint32_t peek(uint32_t addr) {
    auto x = rd(addr);
    drain();
    return x->rdata;
  }

  size_t inflight() const { return inflight_.size(); }
  bool repeat_held() const { return repeat_ctx_; }
  uint64_t time_now() const { return time_; }
  const Out& last_out() const { return last_out_; }
  const std::unique_ptr<Vhost>& dut() const { return dut_; }
  long time_loads = 0;
  long reset_end = -1;  // first cycle after the last reset

 private:
  VerilatedContext* ctx_;
  std::unique_ptr<Vhost> dut_;
  std::mt19937 rng_;
  std::deque<XferPtr> program_;
  XferPtr ap_;
  XferPtr dp_;
  Owner owner_ = kNone;
  int other_left_ = 0;
  int idle_left_ = 0;
  bool busy_done_ = false;
  bool dp_first_ = false;
  bool error_first_ = false;  // the last cycle was the first of an ERROR
  std::function<void(In&)> after_hook_;
  int rst_cycles_ = 0;
  bool first_reset_cycle_ = false;
  int messages_ = 0;
  bool state_known_ = false;
  // HOST_TRACE=N prints the bus from cycle N on
  long trace_from_ = getenv("HOST_TRACE") ? atol(getenv("HOST_TRACE")) : -1;
  uint64_t time_ = 0;
  struct Inflight {
    int buffer = 0;
    bool keep = false;
    bool ends_repeat = false;
    bool response = false;
  };
  std::deque<Inflight> inflight_;
  bool rec_offer_ = false;
  host::Record rec_;
  bool rec_ends_repeat_ = false;
  bool repeat_ctx_ = false;
  int repeat_buffer_ = 0;
  bool release_by_record_ = false;
  bool was_running_ = false;
  int wind_down_ = 0;
  int pending_left_ = 0;
  uint64_t slot_next_ = 0;
  uint32_t slot_count_ = 0;
  std::deque<std::function<void(In&)>> later_;
  bool busy_level_ = false;
  int afe_ = 0;
  // Response state as frame control and the trigger latch keep it
  bool response_active_ = false;
  bool response_queued_ = false;
  Out last_out_;

  void drive(const In& in);
  void compare(const In& in, const Out& exp);
};

void Bench::drive(const In& in) {
  dut_->i_rst_n = in.rst_n;
  dut_->i_hsel = in.hsel;
  dut_->i_haddr = in.haddr & 0xFFF;
  dut_->i_htrans = in.htrans;
  dut_->i_hwrite = in.hwrite;
  dut_->i_hsize = in.hsize;
  dut_->i_hburst = rand_int(8);
  dut_->i_hprot = rand_int(16);
  dut_->i_hwdata = in.hwdata;
  dut_->i_hready = in.hready;
  dut_->i_time = in.time;
  dut_->i_tx_busy = in.tx_busy;
  dut_->i_desc_pop = in.desc_pop;
  dut_->i_rec_valid = in.rec_valid;
  dut_->i_rec = in.rec.pack();
  dut_->i_underrun = in.underrun;
  dut_->i_afe_en = in.afe_en;
  dut_->i_buf_rd_en = in.rd_en;
  dut_->i_buf_rd_sel = in.rd_sel;
  dut_->i_buf_rd_addr = in.rd_addr;
  dut_->i_slot_next = in.slot_next;
  dut_->i_slot_count = in.slot_count;
  dut_->i_slot_pending = in.slot_pending;
  dut_->i_test_active = in.test_active;
  dut_->i_repeat_active = in.repeat_active;
  dut_->i_release = in.release;
  dut_->i_release_buffer = in.release_buffer;
  dut_->i_seq_take = in.seq_take;
  dut_->i_response_active = in.response_active;
}

// Bits lo to lo + n - 1 of a wide Verilator signal
template <typename Wide>
uint64_t field(const Wide& w, int lo, int n) {
  uint64_t v = 0;
  for (int i = 0; i < n; i++) v |= uint64_t((w[(lo + i) / 32] >> ((lo + i) % 32)) & 1) << i;
  return v;
}

void Bench::compare(const In& in, const Out& exp) {
  auto check = [&](const char* name, uint64_t got, uint64_t want, uint64_t mask = ~uint64_t{0}) {
    if ((got ^ want) & mask) {
      fail("%s is 0x%llx, model 0x%llx", name, (unsigned long long)got, (unsigned long long)want);
    }
  };
  check("o_hreadyout", dut_->o_hreadyout, exp.hreadyout);
  check("o_hresp", dut_->o_hresp, exp.hresp);
  check("o_hrdata", dut_->o_hrdata, exp.hrdata, exp.hrdata_known);
  if (!state_known_) {
    if (in.rst_n || dut_->o_hreadyout || dut_->o_hresp || dut_->o_hrdata) fail("AHB-Lite outputs in the first reset cycle");
    return;
  }
  check("o_irq", dut_->o_irq, exp.irq);
  check("o_time_load", dut_->o_time_load, exp.time_load);
  if (exp.time_load) check("o_time_load_value", dut_->o_time_load_value, exp.time_load_value);
  check("o_abort", dut_->o_abort, exp.abort);
  check("o_desc_valid", dut_->o_desc_valid, exp.desc_valid);
  check("o_seq", dut_->o_seq, exp.seq);
  check("o_rec_ready", dut_->o_rec_ready, exp.rec_ready);
  check("o_buf_rd_data", dut_->o_buf_rd_data, exp.buf_rd_data, exp.buf_rd_known);
  check("o_slot_enable", dut_->o_slot_enable, exp.slot_enable);
  check("o_slot_disable", dut_->o_slot_disable, exp.slot_disable);
  if (exp.slot_enable) {
    // slot_cfg_t from bit 0: seed, width, jitter, corr, period, start
    check("o_slot_cfg.jitter_seed", field(dut_->o_slot_cfg, 0, 16), exp.slot_cfg.seed);
    check("o_slot_cfg.jitter_width", field(dut_->o_slot_cfg, 16, 5), exp.slot_cfg.width);
    check("o_slot_cfg.jitter_en", field(dut_->o_slot_cfg, 21, 1), exp.slot_cfg.jitter);
    check("o_slot_cfg.corr", field(dut_->o_slot_cfg, 22, 32), exp.slot_cfg.corr);
    check("o_slot_cfg.period", field(dut_->o_slot_cfg, 54, 32), exp.slot_cfg.period);
    check("o_slot_cfg.start", field(dut_->o_slot_cfg, 86, 40), exp.slot_cfg.start);
  }
  check("o_test_mode", dut_->o_test_mode, exp.test_mode);
  check("o_test_cw", dut_->o_test_cw, exp.test_cw);
  check("o_test_pn_seed", dut_->o_test_pn_seed, exp.pn_seed);
  check("o_test_pn_shape", dut_->o_test_pn_shape, exp.pn_shape);
  check("o_test_pn_gain", dut_->o_test_pn_gain, exp.pn_gain);
  check("o_repeat_interval", dut_->o_repeat_interval, exp.repeat_interval);
  for (int k = 0; k < kDescBits; k++) {
    int bit = kDescBits - 1 - k;
    bool got = (dut_->o_desc[bit / 32] >> (bit % 32)) & 1;
    if (got != exp.desc[k]) {
      fail("o_desc bit %d is %d, model %d", bit, int(got), int(exp.desc[k]));
      break;
    }
  }

  if (!state_known_) return;

  // Every output is low in reset once the reset has been seen
  if (!in.rst_n) {
    bool ahb_low = !dut_->o_hreadyout && !dut_->o_hresp && dut_->o_hrdata == 0 && !dut_->o_time_load &&
                   !dut_->o_rec_ready;
    if (!ahb_low) fail("AHB-Lite outputs not low in reset");
    if (!first_reset_cycle_) {
      bool flops_low = !dut_->o_irq && !dut_->o_abort && !dut_->o_desc_valid && dut_->o_seq == 0 &&
                       dut_->o_buf_rd_data == 0 && dut_->o_time_load_value == 0 && !dut_->o_slot_enable &&
                       !dut_->o_slot_disable && dut_->o_test_mode == 0 && dut_->o_test_cw == 0 &&
                       dut_->o_test_pn_seed == 0 && !dut_->o_test_pn_shape && dut_->o_test_pn_gain == 0 &&
                       dut_->o_repeat_interval == 0;
      for (int w = 0; w < (kDescBits + 31) / 32; w++) flops_low = flops_low && dut_->o_desc[w] == 0;
      if (!flops_low) fail("outputs not low in reset");
    }
  }
}

void Bench::step() {
  In in;
  in.rst_n = rst_cycles_ == 0;
  in.time = time_;

  // Address phase from the program
  if (!ap_ && !program_.empty()) {
    ap_ = program_.front();
    program_.pop_front();
    idle_left_ = ap_->idle_before;
    busy_done_ = !ap_->busy_before;
  }
  bool presenting = false;
  if (ap_) {
    if (idle_left_ > 0) {
      idle_left_--;
      in.hsel = chance(50);
      in.htrans = 0;
      in.haddr = rand32();
    } else if (!busy_done_) {
      in.hsel = true;
      in.htrans = 1;
      in.haddr = ap_->addr;
      busy_done_ = true;
    } else if (ap_->cancel && error_first_) {
      ap_->cancel = false;
      ap_->cancels++;
      in.hsel = ap_->sel;
      in.htrans = 0;
      in.haddr = ap_->cancel_moves ? ap_->addr ^ 0x004 : ap_->addr;
      in.hwrite = ap_->cancel_moves ? !ap_->write : ap_->write;
      in.hsize = ap_->cancel_moves ? (ap_->size + 1) % 3 : ap_->size;
    } else {
      presenting = true;
      in.hsel = ap_->sel;
      in.htrans = ap_->trans;
      in.haddr = ap_->addr;
      in.hwrite = ap_->write;
      in.hsize = ap_->size;
    }
  } else {
    in.hsel = chance(50);
    in.htrans = chance(20) ? 1 : 0;
    in.haddr = rand32();
    in.hwrite = chance(50);
  }
  in.hwdata = (dp_ && dp_->write) ? dp_->wdata : rand32();

  // Hooks of the transfer in its data phase
  if (dp_ && owner_ == kUs && dp_first_ && dp_->on_first && in.rst_n) dp_->on_first(in);
  if (after_hook_ && in.rst_n) {
    after_hook_(in);
    after_hook_ = nullptr;
  }

  // Apply inputs scheduled by a test
  if (!later_.empty()) {
    if (later_.front() && in.rst_n) later_.front()(in);
    later_.pop_front();
  }

  // Frame control, timebase, slot timer, test modes and frame builder played by the bench
  const int mode = model.mode();
  bool rep_arm = false;
  if (in.rst_n) {
    // CW and PN stay active for a while after the mode is left, and nothing is armed meanwhile
    const bool running = mode == txreg::kModeCw || mode == txreg::kModePn;
    if (running) {
      was_running_ = true;
    } else if (was_running_) {
      was_running_ = false;
      wind_down_ = fc.wind_down_max ? rand_int(fc.wind_down_max + 1) : 0;
    }
    in.test_active = in.test_active || running || wind_down_ > 0;
    in.repeat_active = in.repeat_active || repeat_ctx_;
    const bool pop_wanted = in.desc_pop || chance(fc.pop_percent);
    in.desc_pop = model.queue_size() > 0 && pop_wanted && !in.test_active && !repeat_ctx_;
    rep_arm = repeat_ctx_ && mode == txreg::kModeRepeat && chance(fc.rep_percent);
    in.seq_take = in.seq_take || in.desc_pop || rep_arm;

    // Release the repeat reference after a stop, or let the last record do it
    if (repeat_ctx_ && mode != txreg::kModeRepeat && fc.auto_release && !release_by_record_) {
      int last_keep = -1;
      for (size_t i = 0; i < inflight_.size(); i++) {
        if (inflight_[i].keep) last_keep = int(i);
      }
      if (last_keep < 0) {
        in.release = true;
        in.release_buffer = repeat_buffer_;
      } else if ((last_keep > 0 || !rec_offer_) && chance(fc.release_by_record_percent)) {
        inflight_[last_keep].keep = false;
        inflight_[last_keep].ends_repeat = true;
        release_by_record_ = true;
      }
    }

    if (!rec_offer_ && !inflight_.empty() && (in.rec_valid || chance(fc.rec_percent))) {
      rec_offer_ = true;
      static const int kStatus[] = {0, 1, 2, 4};
      rec_.status = kStatus[rand_int(4)];
      rec_.keep = inflight_.front().keep;
      rec_.buffer = inflight_.front().buffer;
      rec_.seq = rand_int(256);
      rec_.ts = (uint64_t(rand32()) << 8 ^ rand32()) & host::kTimeMask;
      rec_ends_repeat_ = inflight_.front().ends_repeat;
    }
    in.rec_valid = rec_offer_;
    in.rec = rec_;
    if (chance(5)) busy_level_ = chance(fc.busy_percent);
    in.tx_busy = in.tx_busy || busy_level_ || (fc.busy_while_inflight && !inflight_.empty());
    in.underrun = in.underrun || rand_int(1000) < fc.underrun_per_mille;
    if (chance(3)) afe_ = rand_int(8);
    in.afe_en = afe_;
    for (int b = 0; b < 2; b++) {
      if (model.refs(b) > 0 && !in.rd_en && chance(fc.builder_percent)) {
        in.rd_en = true;
        in.rd_sel = b;
        in.rd_addr = rand_int(256);
      }
    }
    in.slot_pending = in.slot_pending || pending_left_ > 0;
    if (chance(10)) {
      slot_next_ = (slot_next_ + rand32() + (uint64_t(rand_int(4)) << 32)) & host::kTimeMask;
      slot_count_ = (slot_count_ + 1) & 0xFFFFFF;
    }
    in.slot_next = slot_next_;
    in.slot_count = slot_count_;
  } else {
    in.desc_pop = false;
    in.seq_take = false;
    in.rec_valid = false;
    in.underrun = false;
    in.release = false;
    in.slot_pending = false;
    in.test_active = false;
    in.repeat_active = false;
  }
  if (every_cycle) every_cycle(in);

  in.response_active = in.rst_n && response_active_;

  // Interconnect: HREADY is the HREADYOUT of the data-phase owner
  drive(in);
  dut_->i_clk = 0;
  dut_->eval();
  in.hready = owner_ == kUs ? bool(dut_->o_hreadyout) : owner_ == kOther ? other_left_ == 0 : true;
  dut_->i_hready = in.hready;
  dut_->eval();

  Out exp = model.cycle(in);
  if (trace_from_ >= 0 && cycle >= trace_from_ && cycle < trace_from_ + kTraceCycles) {
    std::printf("  trace %ld: rst %d sel %d addr %03x trans %d wr %d size %d hready %d wd %08x | out %d %d %08x model %d %d %08x\n",
                cycle, in.rst_n, in.hsel, in.haddr & 0xFFF, in.htrans, in.hwrite, in.hsize, in.hready, in.hwdata,
                dut_->o_hreadyout, dut_->o_hresp, dut_->o_hrdata, exp.hreadyout, exp.hresp, exp.hrdata);
  }
  compare(in, exp);
  last_out_ = exp;
  const bool time_load = dut_->o_time_load;
  const uint64_t time_load_value = dut_->o_time_load_value;
  const bool rec_taken = in.rec_valid && dut_->o_rec_ready;
  const bool push_response = dut_->o_push_response;
  const bool flush = dut_->o_flush;
  const bool hresp = dut_->o_hresp;
  const uint32_t hrdata = dut_->o_hrdata;

  dut_->i_clk = 1;
  dut_->eval();
  dut_->i_clk = 0;
  dut_->eval();
  // Clear the finish flag with the error flag. The first failed assertion sets both, and while
  // the finish flag stays set every later failure is printed but no longer flagged.
  if (ctx_->gotError()) {
    fail("design assertion failed");
    ctx_->gotError(false);
    ctx_->gotFinish(false);
  }
  cycle++;

  // Bus bookkeeping
  error_first_ = false;
  if (dp_ && owner_ == kUs && hresp) dp_->resp_cycles++;
  if (dp_) {
    if (in.hready) {
      if (owner_ == kUs) {
        dp_->done = true;
        dp_->error = hresp;
        dp_->rdata = hrdata;
        if (dp_->on_after) after_hook_ = dp_->on_after;
      } else {
        dp_->done = true;
      }
      dp_ = nullptr;
      owner_ = kNone;
    } else {
      dp_->waits++;
      dp_first_ = false;
      if (owner_ == kOther && other_left_ > 0) other_left_--;
      error_first_ = in.rst_n && (owner_ == kUs ? hresp : dp_->other_error && other_left_ == 0);
      if (dp_->waits > kStallLimit && in.rst_n) {
        fail("data phase stalled");
        dp_ = nullptr;
        owner_ = kNone;
      }
    }
  }
  if (in.hready && presenting) {
    ap_->ap_cycle = cycle - 1;
    dp_ = ap_;
    ap_ = nullptr;
    owner_ = dp_->sel ? kUs : kOther;
    other_left_ = dp_->other_waits;
    dp_first_ = true;
  } else if (dp_ && owner_ == kUs && !in.rst_n) {
    dp_first_ = true;  // performed from its start after reset
  }

  // Frame control bookkeeping
  if (!in.rst_n) {
    inflight_.clear();
    response_active_ = false;
    response_queued_ = false;
    rec_offer_ = false;
    repeat_ctx_ = false;
    release_by_record_ = false;
    was_running_ = false;
    wind_down_ = 0;
    pending_left_ = 0;
  } else {
    if (rec_taken) {
      rec_offer_ = false;
      if (inflight_.front().response) response_active_ = false;
      inflight_.pop_front();
      if (rec_ends_repeat_) {
        repeat_ctx_ = false;
        release_by_record_ = false;
      }
    }
    if (in.release && repeat_ctx_ && in.release_buffer == repeat_buffer_) repeat_ctx_ = false;
    if (wind_down_ > 0 && !was_running_) wind_down_--;
    if (pending_left_ > 0) pending_left_--;
    if (in.desc_pop) {
      const int buffer = exp.desc[kBufferBit] ? 1 : 0;
      if (mode == txreg::kModeRepeat && !repeat_ctx_) {
        repeat_ctx_ = true;
        repeat_buffer_ = buffer;
      } else {
        const bool response = exp.desc[0] && exp.desc[1];
        inflight_.push_back({buffer, false, false, response});
        if (response) response_queued_ = false;
      }
      if (exp.desc[0] && !exp.desc[1]) pending_left_ = kDecideLatency;
    }
    if (rep_arm) inflight_.push_back({repeat_buffer_, true, false, false});

    // A flush drops a response still in the queue, and a taken push starts the next one
    if (flush && response_queued_) {
      response_queued_ = false;
      response_active_ = false;
    }
    if (push_response) {
      response_queued_ = true;
      response_active_ = true;
    }
  }
  time_ = time_load ? (time_load_value & host::kTimeMask) : ((time_ + 80) & host::kTimeMask);
  if (!in.rst_n) time_ = 0;
  if (time_load) time_loads++;
  if (!in.rst_n) state_known_ = true;
  if (!in.rst_n && rst_cycles_ == 1) reset_end = cycle;
  if (rst_cycles_ > 0) {
    rst_cycles_--;
    first_reset_cycle_ = false;
  }
  if (cycle > kWatchdog) {
    std::printf("watchdog: %ld cycles\n", cycle);
    std::printf("0 passed, 1 failed\n");
    std::exit(1);
  }
}

// Tests

using Test = std::function<void(Bench&)>;

// Place S_0 `lead` units after the time of the SLOT_CTRL data phase, then write SLOT_CTRL
XferPtr enable_slot(Bench& b, uint64_t lead, uint32_t ctrl) {
  b.drain();
  const uint64_t planned = (b.time_now() + 3 * 80) & host::kTimeMask;
  const uint64_t start = (planned + lead) & host::kTimeMask;
  b.wr(txreg::kSlotStartLo, uint32_t(start));
  b.wr(txreg::kSlotStartHi, uint32_t(start >> 32));
  auto x = b.wr(txreg::kSlotCtrl, ctrl);
  auto seen_time = std::make_shared<uint64_t>(~uint64_t{0});
  x->on_first = [seen_time](In& in) { *seen_time = in.time; };
  b.drain();
  if (*seen_time != planned) {
    b.fail("SLOT_CTRL data phase at time 0x%llx, planned 0x%llx", (unsigned long long)*seen_time,
           (unsigned long long)planned);
  }
  return x;
}

// Check an ERROR response and its error bit, then clear ERROR
void expect_refusal(Bench& b, const XferPtr& x, uint32_t bit, const char* what) {
  auto e = b.rd(txreg::kError);
  b.drain();
  b.expect_error(x, what);
  if (x->resp_cycles != 2) b.fail("%s: ERROR took %d cycles with HRESP high", what, x->resp_cycles);
  b.expect_read(e, bit, what);
  b.wr(txreg::kError, txreg::kErrAll);
  b.drain();
}

void test_reset_values(Bench& b) {
  b.every_cycle = [](In& in) { in.afe_en = 0; };
  struct {
    uint32_t off, value;
  } expect[] = {
      {txreg::kId, 0x414C5558},    {txreg::kVersion, 0x00010004}, {txreg::kCtrl, 0},       {txreg::kStatus, 0},
      {txreg::kIrqStatus, 0},      {txreg::kIrqEnable, 0},        {txreg::kError, 0},      {txreg::kSystimeHi, 0},
      {txreg::kTimeLoadLo, 0},     {txreg::kTimeLoadHi, 0},       {txreg::kSeqNext, 0},    {txreg::kQueueStatus, 0},
      {txreg::kRecStatus, 0},      {txreg::kRecTsLo, 0},          {txreg::kRecTsHi, 0},    {txreg::kSlotCtrl, 0},
      {txreg::kSlotStartLo, 0},    {txreg::kSlotStartHi, 0},      {txreg::kSlotPeriod, 0}, {txreg::kSlotCorr, 0},
      {txreg::kSlotJitterSeed, 0}, {txreg::kSlotNextLo, 0},       {txreg::kSlotNextHi, 0}, {txreg::kTestCtrl, 0},
      {txreg::kTestCw, 0},         {txreg::kTestPn, 0},           {txreg::kTestRepeat, 0}};
  for (auto& e : expect) {
    auto x = b.rd(e.off);
    b.drain();
    char name[32];
    std::snprintf(name, sizeof name, "reset value 0x%03x", e.off);
    b.expect_read(x, e.value, name);
  }
  for (uint32_t off = txreg::kDTiming; off <= txreg::kDResponse; off += 4) {
    if (!host::is_staging(off)) continue;
    auto x = b.rd(off);
    b.drain();
    b.expect_read(x, 0, "staging reset value");
  }
  b.every_cycle = nullptr;
}

void test_register_rw(Bench& b) {
  std::vector<uint32_t> offs;
  for (uint32_t off = 0; off < 0x190; off += 4) {
    if (host::rw_mask(off) != 0) offs.push_back(off);
  }
  for (int pass = 0; pass < 3; pass++) {
    for (uint32_t off : offs) {
      uint32_t v = b.rand32();
      b.wr(off, v);
      auto x = b.rd(off);
      b.drain();
      b.expect_read(x, v & host::rw_mask(off), "read back");
    }
  }

  // Store the SLOT_CTRL jitter fields while the timer is off
  for (int pass = 0; pass < 8; pass++) {
    uint32_t v = b.rand32() & ~1u;
    b.wr(txreg::kSlotCtrl, v);
    auto x = b.rd(txreg::kSlotCtrl);
    b.drain();
    b.expect_read(x, v & 0x1F02, "SLOT_CTRL fields while off");
  }

  // Write the STS key, which reads 0 and still reaches the descriptor
  for (int i = 0; i < 4; i++) {
    auto w = b.wr(txreg::kDStsKey0 + 4 * i, b.rand32() | 1);
    auto x = b.rd(txreg::kDStsKey0 + 4 * i);
    b.drain();
    b.expect_ok(w, "STS key write");
    b.expect_read(x, 0, "STS key reads zero");
  }
  b.stage_valid(1);
  b.wr(txreg::kDescPush, 0);
  b.drain();
  b.fc.pop_percent = 100;
  b.fc.rec_percent = 100;
  b.idle(12);
  b.fc = FcPolicy{};

  // Read-only registers ignore writes
  for (uint32_t off : {txreg::kId, txreg::kVersion, txreg::kStatus, txreg::kSystimeHi, txreg::kQueueStatus,
                       txreg::kRecStatus, txreg::kRecTsLo, txreg::kRecTsHi, txreg::kSlotNextLo, txreg::kSlotNextHi}) {
    uint32_t before = b.peek(off);
    auto w = b.wr(off, b.rand32());
    auto x = b.rd(off);
    b.drain();
    b.expect_ok(w, "write to read-only");
    b.expect_read(x, before, "read-only unchanged");
  }

  // Narrow reads return the whole word
  auto byte = b.access(txreg::kId + 2, false, 0, 0);
  auto half = b.access(txreg::kVersion + 2, false, 0, 1);
  b.drain();
  b.expect_read(byte, 0x414C5558, "byte read of ID");
  b.expect_read(half, 0x00010004, "halfword read of VERSION");

  // SYSTIME_HI holds bits 39:32 from the last SYSTIME_LO read
  b.wr(txreg::kTimeLoadLo, 0xFFFFFF00u);
  b.wr(txreg::kTimeLoadHi, 0x5A);
  auto load = b.wr(txreg::kTimeLoad, 0);
  b.drain();
  b.expect_ok(load, "TIME_LOAD");
  b.idle(40);
  auto lo = b.rd(txreg::kSystimeLo);
  auto hi = b.rd(txreg::kSystimeHi);
  b.drain();
  b.expect_read(hi, 0x5B, "SYSTIME_HI after a carry into bit 32");
  (void)lo;
}

void test_bad_access(Bench& b) {
  struct Case {
    uint32_t addr;
    bool write;
    int size;
  } cases[] = {{0x01C, false, 2}, {0x038, true, 2},  {0x03C, false, 2}, {0x070, true, 2},
               {0x07C, false, 2}, {0x0FC, true, 2},  {0x13C, false, 2}, {0x170, false, 2},
               {0x168, false, 2}, {0x17C, true, 2},  {0x190, false, 2}, {0x7FC, true, 2},
               {0x001, false, 2}, {0x102, false, 2}, {0x105, false, 1}, {0x000, false, 3},
               {0x800, true, 3},  {0x802, true, 2},  {0xC01, false, 1}, {0x148, true, 0},
               {0x148, true, 1},  {0x034, true, 0},  {0x160, true, 1},  {0x008, true, 0},
               {0x040, true, 0},  {0x060, true, 1},  {0x06C, true, 0},  {0x059, false, 1}};
  for (auto& c : cases) {
    uint32_t seq = b.peek(txreg::kSeqNext);
    b.wr(txreg::kError, txreg::kErrAll);
    auto x = b.access(c.addr, c.write, 0xFFFFFFFFu, c.size);
    auto err = b.rd(txreg::kError);
    b.drain();
    char name[48];
    std::snprintf(name, sizeof name, "access 0x%03x size %d", c.addr, c.size);
    b.expect_error(x, name);
    if (x->rdata != 0) b.fail("%s: ERROR read returned data", name);
    b.expect_read(err, txreg::kErrBadAccess, name);
    if (b.peek(txreg::kSeqNext) != seq) b.fail("%s: had an effect", name);
  }
}

// Cancel a write queued behind an ERROR, this block's own or another slave's, and present it again
void test_error_cancel(Bench& b) {
  for (int form = 0; form < 4; form++) {
    const bool own = form < 2;
    char name[64];
    std::snprintf(name, sizeof name, "%s ERROR, %s", own ? "own" : "other slave's",
                  form % 2 ? "control changed" : "control held");
    b.wr(txreg::kError, txreg::kErrAll);
    b.drain();

    // Queue the ERROR and the write behind it back to back
    const uint32_t value = b.rand32();
    XferPtr ahead;
    if (own) {
      ahead = b.wr(0x08C, b.rand32());
    } else {
      ahead = b.other(1);
      ahead->other_error = true;
    }
    auto tag = b.wr(txreg::kDTag, value);
    tag->cancel = true;
    tag->cancel_moves = form % 2;
    auto back = b.rd(txreg::kDTag);
    auto error = b.rd(txreg::kError);
    b.drain();

    // Check the cancel and the outcome
    if (own) {
      b.expect_error(ahead, name);
      if (ahead->resp_cycles != 2) b.fail("%s: ERROR took %d cycles with HRESP high", name, ahead->resp_cycles);
    }
    if (tag->cancels != 1) b.fail("%s: write cancelled %d times", name, tag->cancels);
    if (tag->ap_cycle != ahead->ap_cycle + 3) {
      b.fail("%s: write taken %ld cycles after the ERROR's address phase", name, tag->ap_cycle - ahead->ap_cycle);
    }
    b.expect_ok(tag, name);
    b.expect_read(back, value & host::rw_mask(txreg::kDTag), name);
    b.expect_read(error, own ? txreg::kErrBadAccess : 0, name);
  }
}

void test_push(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.busy_while_inflight = false;
  b.stage_valid(0);
  auto p = b.wr(txreg::kDescPush, 0);
  b.drain();
  b.expect_ok(p, "valid push");
  if (b.peek(txreg::kQueueStatus) != 1) b.fail("queue count after push");

  // Each invalid field refuses the push
  struct Bad {
    uint32_t off, value;
  } bad[] = {{txreg::kDTiming, 2},      {txreg::kDResponse, 1},    {txreg::kDFrame, 1},      {txreg::kDFrame, 0x10001},
             {txreg::kDFrame, 0x10004}, {txreg::kDPhy, 0x010003},  {txreg::kDPhy, 0x011200}, {txreg::kDPhy, 0x000000},
             {txreg::kDPreamble, 15},   {txreg::kDPreamble, 1025}, {txreg::kDPreamble, 0},   {txreg::kDSts, 3},
             {txreg::kDSts, 0x13},      {txreg::kDSts, 0x30},      {txreg::kDSts, 0x31},     {txreg::kDScrambler, 0}};
  for (auto& c : bad) {
    b.stage_valid(1);
    b.wr(c.off, c.value);
    b.wr(txreg::kError, txreg::kErrAll);
    auto x = b.wr(txreg::kDescPush, 0);
    auto e = b.rd(txreg::kError);
    auto q = b.rd(txreg::kQueueStatus);
    b.drain();
    char name[48];
    std::snprintf(name, sizeof name, "invalid 0x%03x = 0x%x", c.off, c.value);
    b.expect_error(x, name);
    b.expect_read(e, txreg::kErrPushInvalid, name);
    b.expect_read(q, 1, name);
  }

  // Edge values that are valid
  struct Good {
    uint32_t off, value;
  } good[] = {{txreg::kDFrame, 0},       {txreg::kDFrame, 0x10000}, {txreg::kDFrame, 2},
              {txreg::kDFrame, 0x10005}, {txreg::kDPreamble, 16},   {txreg::kDPreamble, 1024},
              {txreg::kDSts, 0x01},      {txreg::kDSts, 0x12},      {txreg::kDSts, 0x22}};
  for (auto& c : good) {
    b.stage_valid(1);
    b.wr(c.off, c.value);
    auto x = b.wr(txreg::kDescPush, 0);
    b.drain();
    b.expect_ok(x, "valid edge push");
    if (b.model.queue_size() == 4) {
      b.fc.pop_percent = 100;
      b.idle(8);
      b.fc.pop_percent = 0;
    }
  }

  // Staging writes after a push reach only later pushes
  b.fc.pop_percent = 100;
  b.idle(8);
  b.fc.pop_percent = 0;
  b.stage_valid(0);
  b.wr(txreg::kDescPush, 0);
  b.stage_valid(1);
  b.drain();
  b.idle(4);
}

// Response pushes: block limits, one response at a time, and the order of the checks
void test_response_push(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.busy_while_inflight = false;
  auto flush_all = [&b]() {
    b.wr(txreg::kCtrl, 2);
    b.drain();
    b.idle(8);
  };

  // Block limits against the FCS and the header
  struct Limit {
    uint32_t timing, frame, response;
    bool ok;
  } limits[] = {{3, 40, 0x001A0001, true},         {3, 40, 0x001B0001, false},         {3, 0x10028, 0x00030001, true},
                {3, 0x10028, 0x00020001, false},   {3, 0x10028, 0x001A0001, true},     {3, 0, 0x00000001, false},
                {3, 14, 0x00000001, true},         {3, 13, 0x00000001, false},         {1, 40, 0x00030001, false},
                {0, 40, 0x00000001, false},        {3, 40, 0x00000000, true},          {3, 1023, 0x03F10001, true},
                {3, 1023, 0x03F20001, false},      {3, 0, 0x00000000, true}};
  for (auto& c : limits) {
    b.stage_valid(1);
    b.wr(txreg::kDTiming, c.timing);
    b.wr(txreg::kDFrame, (1u << 12) | c.frame);
    b.wr(txreg::kDResponse, c.response);
    b.wr(txreg::kError, txreg::kErrAll);
    auto x = b.wr(txreg::kDescPush, 0);
    auto e = b.rd(txreg::kError);
    auto st = b.rd(txreg::kStatus);
    b.drain();
    char name[80];
    std::snprintf(name, sizeof name, "response limit mode %u frame 0x%05x response 0x%08x", c.timing, c.frame,
                  c.response);
    if (c.ok) {
      b.expect_read(e, 0, name);
      b.expect_ok(x, name);
      if (c.timing == 3 && !(st->rdata & txreg::kStatusResponse)) b.fail("%s: STATUS.RESPONSE not set", name);
    } else {
      b.expect_error(x, name);
      b.expect_read(e, txreg::kErrPushInvalid, name);
    }
    flush_all();
  }

  // A second response while one is queued, then precedence of FULL and INVALID over RESPONSE_BUSY
  b.stage_valid(0);
  b.wr(txreg::kDTiming, 3);
  auto first = b.wr(txreg::kDescPush, 0);
  b.wr(txreg::kError, txreg::kErrAll);
  auto second = b.wr(txreg::kDescPush, 0);
  auto e = b.rd(txreg::kError);
  auto q = b.rd(txreg::kQueueStatus);
  b.drain();
  b.expect_ok(first, "first response");
  b.expect_error(second, "second response");
  b.expect_read(e, txreg::kErrResponseBusy, "second response");
  b.expect_read(q, 1, "second response");
  b.wr(txreg::kDTiming, 1);
  auto behind = b.wr(txreg::kDescPush, 0);
  b.drain();
  b.expect_ok(behind, "frame behind the response");
  b.wr(txreg::kDTiming, 3);
  b.wr(txreg::kDResponse, 1);
  b.wr(txreg::kDFrame, 5);
  b.wr(txreg::kError, txreg::kErrAll);
  auto invalid = b.wr(txreg::kDescPush, 0);
  e = b.rd(txreg::kError);
  b.drain();
  b.expect_error(invalid, "invalid response while busy");
  b.expect_read(e, txreg::kErrPushInvalid, "invalid response while busy");
  b.stage_valid(1);
  b.wr(txreg::kDescPush, 0);
  b.wr(txreg::kDescPush, 0);
  b.wr(txreg::kDTiming, 3);
  b.wr(txreg::kError, txreg::kErrAll);
  auto full = b.wr(txreg::kDescPush, 0);
  e = b.rd(txreg::kError);
  b.drain();
  b.expect_error(full, "response to a full queue");
  b.expect_read(e, txreg::kErrPushFull, "response to a full queue");

  // The response leaves the queue and its record ends the response state
  b.fc.pop_percent = 100;
  b.fc.rec_percent = 100;
  b.idle(40);
  if (b.peek(txreg::kStatus) & txreg::kStatusResponse) b.fail("STATUS.RESPONSE still set after the record");
  b.stage_valid(0);
  b.wr(txreg::kDTiming, 3);
  auto again = b.wr(txreg::kDescPush, 0);
  b.drain();
  b.expect_ok(again, "response after the record");
  b.fc = FcPolicy{};
  flush_all();
  if (b.peek(txreg::kStatus) & txreg::kStatusResponse) b.fail("STATUS.RESPONSE still set after the flush");
}

void test_queue_full(Bench& b) {
  b.fc = FcPolicy{};
  b.stage_valid(0);
  for (int i = 0; i < 4; i++) b.wr(txreg::kDescPush, 0);
  auto full = b.wr(txreg::kDescPush, 0);
  auto e = b.rd(txreg::kError);
  b.drain();
  b.expect_error(full, "push to a full queue");
  b.expect_read(e, txreg::kErrPushFull, "PUSH_FULL");

  // A push meeting an arm sees the count before it
  b.wr(txreg::kError, txreg::kErrAll);
  auto meet = b.wr(txreg::kDescPush, 0);
  meet->on_first = [](In& in) { in.desc_pop = true; };
  auto q = b.rd(txreg::kQueueStatus);
  b.drain();
  b.expect_error(meet, "push in the arm cycle of a full queue");
  b.expect_read(q, 3, "queue after the arm");
  auto again = b.wr(txreg::kDescPush, 0);
  b.drain();
  b.expect_ok(again, "push after the arm");
}

void test_time_load(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.busy_while_inflight = false;
  long before = b.time_loads;
  b.wr(txreg::kTimeLoadLo, 0x12345678);
  b.wr(txreg::kTimeLoadHi, 0xAB);
  auto x = b.wr(txreg::kTimeLoad, 0);
  b.drain();
  b.expect_ok(x, "idle TIME_LOAD");
  if (b.time_loads != before + 1) b.fail("idle TIME_LOAD not taken");

  // Busy through frame control
  b.every_cycle = [](In& in) { in.tx_busy = true; };
  b.wr(txreg::kError, txreg::kErrAll);
  b.wr(txreg::kTimeLoad, 0);
  auto e = b.rd(txreg::kError);
  b.drain();
  b.every_cycle = nullptr;
  b.expect_read(e, txreg::kErrTimeLoadBusy, "TIME_LOAD while busy");
  if (b.time_loads != before + 1) b.fail("busy TIME_LOAD taken");

  // Busy through a push just before it
  b.stage_valid(0);
  b.wr(txreg::kError, txreg::kErrAll);
  b.wr(txreg::kDescPush, 0);
  b.wr(txreg::kTimeLoad, 0);
  auto e2 = b.rd(txreg::kError);
  b.drain();
  b.expect_read(e2, txreg::kErrTimeLoadBusy, "TIME_LOAD after a push");
  if (b.time_loads != before + 1) b.fail("TIME_LOAD after a push taken");
}

void test_seq(Bench& b) {
  b.fc = FcPolicy{};
  b.wr(txreg::kSeqNext, 0xFE);
  b.stage_valid(1);
  for (int i = 0; i < 3; i++) b.wr(txreg::kDescPush, 0);
  b.drain();
  b.fc.pop_percent = 100;
  b.idle(6);
  b.fc.pop_percent = 0;
  if (b.peek(txreg::kSeqNext) != 0x01) b.fail("SEQ_NEXT after three arms");

  // A write in an arm cycle wins
  b.wr(txreg::kDescPush, 0);
  b.drain();
  auto w = b.wr(txreg::kSeqNext, 0x40);
  w->on_first = [](In& in) { in.desc_pop = true; };
  auto r = b.rd(txreg::kSeqNext);
  b.drain();
  b.expect_read(r, 0x40, "SEQ_NEXT written in the arm cycle");

  // Take a number on a repetition arm without a pop
  b.wr(txreg::kDescPush, 0);
  auto t = b.rd(txreg::kId);
  t->on_first = [](In& in) { in.seq_take = true; };
  auto r2 = b.rd(txreg::kSeqNext);
  auto q2 = b.rd(txreg::kQueueStatus);
  b.drain();
  b.expect_read(r2, 0x41, "SEQ_NEXT after a repetition arm");
  b.expect_read(q2, 1, "queue untouched by a repetition arm");
  auto w2 = b.wr(txreg::kSeqNext, 0x80);
  w2->on_first = [](In& in) { in.seq_take = true; };
  auto r3 = b.rd(txreg::kSeqNext);
  b.drain();
  b.expect_read(r3, 0x80, "SEQ_NEXT written in a repetition arm");
}

void test_irq(Bench& b) {
  b.fc = FcPolicy{};
  b.wr(txreg::kIrqEnable, 0x4);
  b.every_cycle = [](In& in) { in.underrun = false; };
  b.drain();
  b.every_cycle = nullptr;
  auto u = b.rd(txreg::kId);
  u->on_first = [](In& in) { in.underrun = true; };
  b.drain();
  b.idle(2);
  if (!b.dut()->o_irq) b.fail("o_irq low with ERROR pending and enabled");
  if (b.peek(txreg::kError) != txreg::kErrUnderrun) b.fail("UNDERRUN not set");

  // Clear meeting a new set keeps the bit
  auto c1 = b.wr(txreg::kError, txreg::kErrUnderrun);
  c1->on_first = [](In& in) { in.underrun = true; };
  auto c2 = b.wr(txreg::kIrqStatus, txreg::kIrqError);
  c2->on_first = [](In& in) { in.underrun = true; };
  auto e = b.rd(txreg::kError);
  auto s = b.rd(txreg::kIrqStatus);
  b.drain();
  b.expect_read(e, txreg::kErrUnderrun, "ERROR cleared while set");
  b.expect_read(s, txreg::kIrqError, "IRQ_STATUS cleared while set");

  // Plain clear drops the interrupt
  b.wr(txreg::kError, txreg::kErrAll);
  b.wr(txreg::kIrqStatus, 0x7);
  b.drain();
  b.idle(2);
  if (b.dut()->o_irq) b.fail("o_irq high after clear");
  b.wr(txreg::kIrqEnable, 0x0);
  b.drain();
}

void test_records(Bench& b) {
  b.fc = FcPolicy{};
  b.wr(txreg::kIrqEnable, 0x7);
  b.stage_valid(0);
  for (int i = 0; i < 4; i++) b.wr(txreg::kDescPush, 0);
  b.drain();
  b.fc.pop_percent = 100;
  b.idle(6);
  b.fc.pop_percent = 0;
  b.fc.rec_percent = 100;
  b.idle(10);
  auto st = b.rd(txreg::kStatus);
  b.drain();
  if (((st->rdata >> 4) & 0xF) != 4) b.fail("record count 4 expected, STATUS 0x%08x", st->rdata);
  if (st->rdata & (1u << 11)) b.fail("buffer 0 still owned after its records");

  // Pop meeting a record write
  b.stage_valid(1);
  b.wr(txreg::kDescPush, 0);
  b.drain();
  b.fc.rec_percent = 0;
  b.fc.pop_percent = 100;
  b.idle(3);
  b.fc.pop_percent = 0;
  auto pop = b.wr(txreg::kRecPop, 0);
  pop->on_first = [](In& in) { in.rec_valid = true; };
  b.fc.rec_percent = 0;
  b.drain();
  b.fc.rec_percent = 100;
  b.idle(4);
  b.fc.rec_percent = 0;

  // Overflow drops the record but releases the buffer
  b.stage_valid(1);
  for (int round = 0; round < 3; round++) {
    for (int i = 0; i < 4; i++) b.wr(txreg::kDescPush, 0);
    b.drain();
    b.fc.pop_percent = 100;
    b.idle(6);
    b.fc.pop_percent = 0;
    b.fc.rec_percent = 100;
    b.idle(12);
    b.fc.rec_percent = 0;
  }
  auto e = b.rd(txreg::kError);
  auto s2 = b.rd(txreg::kStatus);
  b.drain();
  if (!(e->rdata & txreg::kErrRecordOvf)) b.fail("RECORD_OVF not set");
  if (((s2->rdata >> 4) & 0xF) != 8) b.fail("record FIFO not full");
  if (s2->rdata & (3u << 11)) b.fail("buffers owned after dropped records");

  // Pop of a full FIFO makes room for a record in the same cycle
  b.wr(txreg::kError, txreg::kErrAll);
  b.wr(txreg::kDescPush, 0);
  b.drain();
  b.fc.pop_percent = 100;
  b.idle(3);
  b.fc.pop_percent = 0;
  auto full_pop = b.wr(txreg::kRecPop, 0);
  full_pop->on_first = [](In& in) { in.rec_valid = true; };
  auto e3 = b.rd(txreg::kError);
  auto s3 = b.rd(txreg::kStatus);
  b.drain();
  b.expect_read(e3, 0, "record written beside a pop of a full FIFO");
  if (((s3->rdata >> 4) & 0xF) != 8) b.fail("record FIFO count after pop and write");
  for (int i = 0; i < 9; i++) b.wr(txreg::kRecPop, 0);
  b.drain();
}

void test_flush(Bench& b) {
  b.fc = FcPolicy{};
  b.wr(txreg::kRecPop, 0);
  for (int i = 0; i < 8; i++) b.wr(txreg::kRecPop, 0);
  for (int i = 0; i < 3; i++) {
    b.stage_valid(i & 1);
    b.wr(txreg::kDescPush, 0);
  }
  auto f = b.wr(txreg::kCtrl, 2);
  b.drain();
  b.expect_ok(f, "FLUSH");
  b.idle(6);
  for (int i = 0; i < 3; i++) {
    auto r = b.rd(txreg::kRecStatus);
    auto lo = b.rd(txreg::kRecTsLo);
    b.wr(txreg::kRecPop, 0);
    b.drain();
    uint32_t want = 1u | (3u << 1) | (uint32_t(i & 1) << 4);
    b.expect_read(r, want, "FLUSHED record");
    b.expect_read(lo, 0, "FLUSHED timestamp");
  }
  if (b.peek(txreg::kStatus) & ((3u << 11) | 0xE)) b.fail("queue or buffers left after a flush");

  // Flush meeting an arm keeps the armed descriptor
  for (int i = 0; i < 4; i++) {
    b.stage_valid(i & 1);
    b.wr(txreg::kDescPush, 0);
  }
  auto f2 = b.wr(txreg::kCtrl, 2);
  f2->on_after = [](In& in) { in.desc_pop = true; };
  b.drain();
  b.idle(8);
  b.fc.rec_percent = 100;
  b.idle(20);
  b.fc.rec_percent = 0;
  for (int i = 0; i < 8; i++) b.wr(txreg::kRecPop, 0);
  b.drain();

  // Abort with flush: frame control records first
  for (int i = 0; i < 3; i++) {
    b.stage_valid(i & 1);
    b.wr(txreg::kDescPush, 0);
  }
  b.drain();
  b.fc.pop_percent = 100;
  b.idle(2);
  b.fc.pop_percent = 0;
  auto f3 = b.wr(txreg::kCtrl, 3);
  f3->on_after = [](In& in) { in.rec_valid = true; };
  b.drain();
  b.fc.rec_percent = 100;
  b.idle(20);
  b.fc.rec_percent = 0;
  for (int i = 0; i < 8; i++) b.wr(txreg::kRecPop, 0);
  b.drain();
}

void test_buffers(Bench& b) {
  b.fc = FcPolicy{};
  b.fill_buffers();

  // Back-to-back bursts on one buffer
  for (int n = 0; n < 4; n++) {
    int buf = n & 1;
    uint32_t base = txreg::kTxBuf0 + 0x400 * buf + 4 * b.rand_int(200);
    std::vector<XferPtr> reads;
    std::vector<uint32_t> data;
    for (int i = 0; i < 8; i++) {
      data.push_back(b.rand32());
      auto w = b.wr(base + 4 * i, data.back());
      w->trans = i ? 3 : 2;
      auto r = b.rd(base + 4 * i);
      r->trans = 3;
      reads.push_back(r);
    }
    for (int i = 0; i < 8; i++) {
      auto r = b.rd(base + 4 * i);
      r->trans = i ? 3 : 2;
      reads.push_back(r);
    }
    b.drain();
    for (int i = 0; i < 16; i++) b.expect_read(reads[i], data[i % 8], "burst read");
    for (int i = 0; i < 8; i++) {
      if (reads[i]->waits != 1) b.fail("read after write waited %d cycles", reads[i]->waits);
      if (reads[8 + i]->waits != 0) b.fail("read burst waited %d cycles", reads[8 + i]->waits);
    }
  }

  // Word writes have no wait state, narrow writes one
  uint32_t addr = txreg::kTxBuf1 + 0x40;
  auto w = b.wr(addr, 0x11223344);
  auto b0 = b.access(addr + 1, true, 0xAABBCCDD, 0);
  auto h1 = b.access(addr + 2, true, 0x55667788, 1);
  auto r = b.rd(addr);
  b.drain();
  if (w->waits != 0) b.fail("word write waited");
  if (b0->waits != 1 || h1->waits != 1) b.fail("narrow write waits %d %d", b0->waits, h1->waits);
  b.expect_read(r, 0x5566CC44, "narrow writes merged");

  // Owned buffer refuses the host
  b.stage_valid(0);
  auto push = b.wr(txreg::kDescPush, 0);
  auto right_after = b.rd(txreg::kTxBuf0);
  auto ow = b.wr(txreg::kTxBuf0 + 8, 0xDEADBEEF);
  auto on = b.access(txreg::kTxBuf0 + 9, true, 0, 0);
  auto other_buf = b.rd(txreg::kTxBuf1 + 0x40);
  b.drain();
  b.expect_ok(push, "push on buffer 0");
  b.expect_error(right_after, "read in the push data phase");
  b.expect_error(ow, "write to an owned buffer");
  b.expect_error(on, "byte write to an owned buffer");
  if (right_after->rdata != 0) b.fail("owned read returned data");
  b.expect_read(other_buf, 0x5566CC44, "other buffer still free");
  b.fc.builder_percent = 80;
  b.idle(50);
  b.fc.builder_percent = 0;
  b.fc.pop_percent = 100;
  b.fc.rec_percent = 100;
  b.idle(10);
  b.fc = FcPolicy{};
  auto free_again = b.rd(txreg::kTxBuf0 + 8);
  b.drain();
  b.expect_ok(free_again, "buffer free after its record");
}

void test_reset_edges(Bench& b) {
  b.fc = FcPolicy{};
  // Transfer presented while another slave stalls the bus in reset, taken in the last reset cycle
  b.wr(txreg::kSeqNext, 0x11);
  b.drain();
  b.reset(6);
  auto o1 = b.other(4);
  auto x = b.wr(txreg::kSeqNext, 0x5A);
  auto y = b.rd(txreg::kSeqNext);
  b.drain();
  b.expect_ok(x, "write held through reset");
  b.expect_read(y, 0x5A, "read in the first cycle after reset");
  if (x->ap_cycle != b.reset_end - 1) b.fail("write not taken in the last reset cycle");
  if (y->ap_cycle != b.reset_end) b.fail("read not taken in the first cycle after reset");
  if (!o1->done) b.fail("other slave transfer lost");

  // Taken early in reset and held for several reset cycles
  b.reset(8);
  b.idle(1);
  auto z = b.wr(txreg::kIrqEnable, 0x5);
  auto zr = b.rd(txreg::kIrqEnable);
  b.drain();
  b.expect_ok(z, "write held from early in reset");
  b.expect_read(zr, 0x5, "held write performed on the reset state");
  if (z->waits < 6) b.fail("write in reset was not held, %d waits", z->waits);

  // A buffer read and a narrow write held through reset
  b.reset(5);
  auto br = b.rd(txreg::kTxBuf1 + 0x40);
  auto bw = b.access(txreg::kTxBuf1 + 0x41, true, 0x0000EE00, 0);
  auto br2 = b.rd(txreg::kTxBuf1 + 0x40);
  b.drain();
  b.expect_ok(br, "buffer read held through reset");
  b.expect_ok(bw, "byte write after reset");
  if (((br2->rdata >> 8) & 0xFF) != 0xEE) b.fail("byte write after reset lost");

  // Reset with CW on and the slot timer running, and read both as reset ends
  b.wr(txreg::kSlotPeriod, host::kPeriodMin);
  b.expect_ok(enable_slot(b, uint64_t{1} << 20, 1), "enable before reset");
  b.wr(txreg::kTestCw, 0x7F);
  b.wr(txreg::kTestCtrl, txreg::kModeCw);
  b.drain();
  b.reset(6);
  b.other(4);
  auto last = b.rd(txreg::kSlotCtrl);
  auto first = b.rd(txreg::kTestCtrl);
  auto status = b.rd(txreg::kStatus);
  b.drain();
  b.expect_read(last, 0, "SLOT_CTRL read held through reset");
  b.expect_read(first, 0, "TEST_CTRL read in the first cycle after reset");
  if (status->rdata & ~0x700u) b.fail("STATUS after reset 0x%08x", status->rdata);
  if (first->ap_cycle != b.reset_end) b.fail("TEST_CTRL read not taken in the first cycle after reset");

  // Enter repeated-frame mode in the first cycle after reset and push
  b.reset(3);
  b.idle(3);
  b.wr(txreg::kTestRepeat, 0xFFFFFFFFu);
  b.drain();
  b.reset(4);
  b.idle(4);
  auto entry = b.wr(txreg::kTestCtrl, txreg::kModeRepeat);
  b.drain();
  if (entry->ap_cycle != b.reset_end) b.fail("entry not taken in the first cycle after reset");
  b.expect_ok(entry, "entry right after reset");
  b.stage_valid(0);
  auto waited = b.wr(txreg::kDescPush, 0);
  b.drain();
  if (waited->waits != host::kRepeatPushWait + 1) b.fail("push after a reset-time entry waited %d cycles", waited->waits);
  b.expect_error(waited, "repeat push with the interval reset to 0");

  // A push presented in the first cycle after reset
  b.stage_valid(1);
  b.drain();
  b.reset(4);
  b.idle(4);
  b.stage_valid(0);
  auto p = b.wr(txreg::kDescPush, 0);
  b.drain();
  b.expect_ok(p, "push after reset");
  b.idle(4);
}

void test_reset_midtraffic(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.pop_percent = 10;
  b.fc.rec_percent = 20;
  b.fc.builder_percent = 30;
  b.fc.underrun_per_mille = 5;
  b.fc.rep_percent = 20;
  b.fc.wind_down_max = 5;
  for (int round = 0; round < 10; round++) {
    // Start some rounds with the slot timer on or a test mode entered
    if (b.chance(50)) {
      b.wr(txreg::kSlotPeriod, host::kPeriodMin + b.rand32() % 1000000);
      b.wr(txreg::kSlotJitterSeed, 1 + b.rand_int(0xFFFF));
      enable_slot(b, host::kEnableLead + b.rand_int(1 << 20), b.chance(50) ? 0x0803 : 1);
    }
    if (b.chance(60)) {
      b.wr(txreg::kTestPn, b.rand32() | 1);
      b.wr(txreg::kTestRepeat, b.rand32() | 0x80000000u);
      b.wr(txreg::kTestCtrl, 1 + b.rand_int(3));
    }
    for (int i = 0; i < 4; i++) {
      b.stage_valid(b.rand_int(2));
      if (b.chance(30)) b.wr(txreg::kDTiming, 2);
      b.wr(txreg::kDescPush, 0);
      b.wr(txreg::kTxBuf0 + 0x400 * b.rand_int(2) + 4 * b.rand_int(256), b.rand32());
      if (b.chance(20)) b.wr(txreg::kTestCtrl, 0);
    }
    for (int i = 0; i < 40 && !b.in_reset(); i++) b.step();
    b.reset(1 + b.rand_int(5));
    b.drain();
    b.idle(5);
  }
}

void test_random(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.pop_percent = 8;
  b.fc.rec_percent = 15;
  b.fc.busy_percent = 30;
  b.fc.underrun_per_mille = 3;
  b.fc.builder_percent = 40;
  b.fc.rep_percent = 10;
  b.fc.wind_down_max = 8;
  b.fc.release_by_record_percent = 30;
  b.random_idle = true;
  static const uint32_t kRegs[] = {
      txreg::kSlotCtrl,       txreg::kSlotCtrl,   txreg::kSlotStartLo, txreg::kSlotStartHi, txreg::kSlotPeriod,
      txreg::kSlotJitterSeed, txreg::kSlotNextLo, txreg::kSlotNextHi,  txreg::kTestCtrl,    txreg::kTestCtrl,
      txreg::kTestCw,         txreg::kTestPn,     txreg::kTestRepeat,  txreg::kId,          txreg::kStatus,
      txreg::kIrqStatus,      txreg::kIrqEnable,  txreg::kError,       txreg::kSystimeLo,   txreg::kSystimeHi,
      txreg::kTimeLoad,       txreg::kSeqNext,    txreg::kDFrame,      txreg::kDPhy,        txreg::kDPreamble,
      txreg::kDescPush,       txreg::kDescPush,   txreg::kDescPush,    txreg::kQueueStatus, txreg::kRecStatus,
      txreg::kRecTsLo,        txreg::kRecTsHi,    txreg::kRecPop,      txreg::kRecPop,      txreg::kCtrl,
      txreg::kDScrambler,     txreg::kDTiming,    txreg::kDSts,        txreg::kDResponse};
  const int n = sizeof kRegs / sizeof kRegs[0];
  b.stage_valid(0);
  b.drain();
  for (int i = 0; i < 12000; i++) {
    int kind = b.rand_int(100);
    if (kind < 45) {
      uint32_t off = kRegs[b.rand_int(n)];
      bool write = b.chance(50);
      uint32_t v = b.rand32();
      if (off == txreg::kDFrame) v = (v & 0x11000) | (b.chance(90) ? 5 + b.rand_int(1000) : b.rand_int(5));
      if (off == txreg::kDPreamble) v = b.chance(90) ? 16 + b.rand_int(1009) : v;
      if (off == txreg::kDPhy) v = (v & 0xFF0000) | (b.rand_int(19) << 8) | (v & 0x13);
      if (off == txreg::kDScrambler && b.chance(90)) v |= 1;
      if (off == txreg::kDTiming || off == txreg::kDSts) v = b.chance(60) ? 0 : v;
      if (off == txreg::kDResponse) v = b.chance(60) ? 0 : (v & 0x03FF0001u);
      if (off == txreg::kCtrl) v = b.chance(70) ? 0 : v & 3;
      if (off == txreg::kSlotCtrl) v &= b.chance(50) ? 0x1003 : 0x1F03;
      if (off == txreg::kTestCtrl) v = b.chance(50) ? 0 : v & 3;
      if (off == txreg::kTestPn && b.chance(90)) v |= 1;
      b.access(off, write, v);
    } else if (kind < 85) {
      int size = b.chance(70) ? 2 : b.rand_int(3);
      uint32_t addr = txreg::kTxBuf0 + 0x400 * b.rand_int(2) + 4 * b.rand_int(16);
      addr += size == 0 ? b.rand_int(4) : size == 1 ? 2 * b.rand_int(2) : 0;
      b.access(addr, b.chance(50), b.rand32(), size);
    } else if (kind < 92) {
      b.other(b.rand_int(4));
    } else if (kind < 97) {
      b.access(b.rand32() & 0xFFF, b.chance(50), b.rand32(), b.rand_int(4));
    } else {
      b.idle(1);
    }
    if (b.rand_int(1500) == 0) b.reset(1 + b.rand_int(4));
    if (i % 200 == 199) b.drain();
    if (i % 3000 == 2999) std::printf("  random: %d transfers, cycle %ld\n", i + 1, b.cycle);
  }
  b.drain();
  b.random_idle = false;
}


void test_slot_timer(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.busy_while_inflight = false;

  // Refuse an enable at each boundary
  b.wr(txreg::kSlotPeriod, host::kPeriodMin - 1);
  b.wr(txreg::kSlotCorr, 859000);
  b.wr(txreg::kSlotJitterSeed, 0);
  expect_refusal(b, enable_slot(b, host::kEnableLead, 1), txreg::kErrSlotRefused, "period below the minimum");
  b.wr(txreg::kSlotPeriod, host::kPeriodMin);
  expect_refusal(b, enable_slot(b, host::kEnableLead - 1, 1), txreg::kErrSlotRefused, "start inside the lead");
  expect_refusal(b, enable_slot(b, 0, 1), txreg::kErrSlotRefused, "start now");
  expect_refusal(b, enable_slot(b, host::kHalfRange, 1), txreg::kErrSlotRefused, "start half the range ahead");
  expect_refusal(b, enable_slot(b, host::kTimeMask + 1 - 80, 1), txreg::kErrSlotRefused, "start in the past");
  expect_refusal(b, enable_slot(b, host::kEnableLead, 0x1003), txreg::kErrSlotRefused, "jitter with seed 0");
  b.wr(txreg::kSlotJitterSeed, 0xACE1);
  expect_refusal(b, enable_slot(b, host::kEnableLead, 0x1103), txreg::kErrSlotRefused, "jitter width 17");
  if (b.peek(txreg::kSlotCtrl) != 0 || (b.peek(txreg::kStatus) & txreg::kStatusSlotOn))
    b.fail("timer on after refusals");

  // Accept the smallest lead with the widest jitter
  auto on = enable_slot(b, host::kEnableLead, 0x1003);
  b.expect_ok(on, "enable with the smallest lead");
  auto ctrl = b.rd(txreg::kSlotCtrl);
  auto status = b.rd(txreg::kStatus);
  b.drain();
  b.expect_read(ctrl, 0x1003, "SLOT_CTRL while on");
  if (!(status->rdata & txreg::kStatusSlotOn)) b.fail("STATUS.SLOT_ON clear while on");

  // Refuse slot register writes while on
  for (uint32_t off :
       {txreg::kSlotStartLo, txreg::kSlotStartHi, txreg::kSlotPeriod, txreg::kSlotCorr, txreg::kSlotJitterSeed}) {
    uint32_t before = b.peek(off);
    auto w = b.wr(off, ~before);
    expect_refusal(b, w, txreg::kErrSlotRefused, "slot register write while on");
    if (b.peek(off) != before) b.fail("slot register 0x%03x changed while on", off);
  }

  // Take an enable that changes nothing, refuse a jitter change
  auto same = b.wr(txreg::kSlotCtrl, 0x1003);
  b.drain();
  b.expect_ok(same, "SLOT_CTRL rewritten unchanged");
  expect_refusal(b, b.wr(txreg::kSlotCtrl, 0x1001), txreg::kErrSlotRefused, "jitter turned off while on");
  expect_refusal(b, b.wr(txreg::kSlotCtrl, 0x0F03), txreg::kErrSlotRefused, "jitter width changed while on");

  // Refuse a time load while on
  long loads = b.time_loads;
  auto load = b.wr(txreg::kTimeLoad, 0);
  auto e = b.rd(txreg::kError);
  b.drain();
  b.expect_ok(load, "TIME_LOAD while the timer is on");
  b.expect_read(e, txreg::kErrTimeLoadBusy, "TIME_LOAD_BUSY while the timer is on");
  if (b.time_loads != loads) b.fail("time loaded while the timer is on");
  b.wr(txreg::kError, txreg::kErrAll);

  // Keep the timer on for slot frames queued anywhere or armed and undecided
  b.stage_valid(0);
  b.wr(txreg::kDTiming, 1);
  b.wr(txreg::kDescPush, 0);
  b.wr(txreg::kDTiming, 2);
  auto slot_push = b.wr(txreg::kDescPush, 0);
  b.drain();
  b.expect_ok(slot_push, "slot push while on");
  expect_refusal(b, b.wr(txreg::kSlotCtrl, 0x1002), txreg::kErrSlotRefused,
                 "disable with a slot frame second in the queue");
  b.fc.pop_percent = 100;
  b.idle(1);
  b.fc.pop_percent = 0;
  expect_refusal(b, b.wr(txreg::kSlotCtrl, 0x1002), txreg::kErrSlotRefused, "disable with a slot frame at the head");
  b.fc.pop_percent = 100;
  b.idle(2);
  b.fc.pop_percent = 0;
  auto off_pending = b.wr(txreg::kSlotCtrl, 0x1002);
  off_pending->on_first = [](In& in) { in.slot_pending = true; };
  expect_refusal(b, off_pending, txreg::kErrSlotRefused, "disable with a slot frame undecided");
  b.fc.rec_percent = 100;
  b.idle(10);
  b.fc.rec_percent = 0;
  auto off = b.wr(txreg::kSlotCtrl, 0x1002);
  auto ctrl_off = b.rd(txreg::kSlotCtrl);
  b.drain();
  b.expect_ok(off, "disable");
  b.expect_read(ctrl_off, 0x1002, "SLOT_CTRL after disable");
  b.wr(txreg::kError, txreg::kErrAll);
  auto slot_off_push = b.wr(txreg::kDescPush, 0);
  expect_refusal(b, slot_off_push, txreg::kErrPushInvalid, "slot push while off");

  // Copy the rest of the next slot into SLOT_NEXT_HI on a SLOT_NEXT_LO read
  b.wr(txreg::kDTiming, 0);
  b.expect_ok(enable_slot(b, uint64_t{1} << 30, 1), "enable for SLOT_NEXT");
  b.every_cycle = [](In& in) {
    in.slot_next = 0xAB12345678ull;
    in.slot_count = 0x123456;
  };
  auto lo = b.rd(txreg::kSlotNextLo);
  auto hi = b.rd(txreg::kSlotNextHi);
  b.drain();
  b.expect_read(lo, 0x12345678, "SLOT_NEXT_LO");
  b.expect_read(hi, 0x123456AB, "SLOT_NEXT_HI copied by the LO read");
  b.every_cycle = [](In& in) {
    in.slot_next = 0xCD87654321ull;
    in.slot_count = 0x654321;
  };
  auto hi_old = b.rd(txreg::kSlotNextHi);
  auto lo_new = b.rd(txreg::kSlotNextLo);
  auto hi_new = b.rd(txreg::kSlotNextHi);
  b.drain();
  b.expect_read(hi_old, 0x123456AB, "SLOT_NEXT_HI holds its copy");
  b.expect_read(lo_new, 0x87654321, "SLOT_NEXT_LO follows the timer");
  b.expect_read(hi_new, 0x654321CD, "SLOT_NEXT_HI after a new copy");
  auto off2 = b.wr(txreg::kSlotCtrl, 0);
  auto hi_off = b.rd(txreg::kSlotNextHi);
  auto lo_off = b.rd(txreg::kSlotNextLo);
  b.drain();
  b.every_cycle = nullptr;
  b.expect_ok(off2, "disable after SLOT_NEXT");
  b.expect_read(hi_off, 0, "SLOT_NEXT_HI while off");
  b.expect_read(lo_off, 0, "SLOT_NEXT_LO while off");

  // Take the lead across the 40-bit wrap and up to half the range
  b.wr(txreg::kTimeLoadLo, 0xFFFFF000u);
  b.wr(txreg::kTimeLoadHi, 0xFF);
  b.wr(txreg::kTimeLoad, 0);
  b.drain();
  b.expect_ok(enable_slot(b, uint64_t{1} << 16, 1), "enable across the time wrap");
  b.wr(txreg::kSlotCtrl, 0);
  b.expect_ok(enable_slot(b, host::kHalfRange - 1, 1), "enable just under half the range ahead");
  b.wr(txreg::kSlotCtrl, 0);
  b.drain();

  // Enable in the cycle right after a time load, against the loaded time
  const uint64_t loaded = 0x3456789AB0ull;
  for (uint64_t lead : {host::kEnableLead - 1, host::kEnableLead}) {
    const uint64_t start = loaded + lead;
    b.wr(txreg::kSlotStartLo, uint32_t(start));
    b.wr(txreg::kSlotStartHi, uint32_t(start >> 32));
    b.wr(txreg::kTimeLoadLo, uint32_t(loaded));
    b.wr(txreg::kTimeLoadHi, uint32_t(loaded >> 32));
    b.wr(txreg::kTimeLoad, 0);
    auto x = b.wr(txreg::kSlotCtrl, 1);
    auto seen_time = std::make_shared<uint64_t>(0);
    x->on_first = [seen_time](In& in) { *seen_time = in.time; };
    b.drain();
    if (*seen_time != loaded) b.fail("SLOT_CTRL not in the cycle after the time load");
    if (lead < host::kEnableLead) {
      expect_refusal(b, x, txreg::kErrSlotRefused, "enable one unit short after a time load");
    } else {
      b.expect_ok(x, "enable at the lead after a time load");
    }
  }
  b.wr(txreg::kSlotCtrl, 0);
  b.drain();
}

void test_test_modes(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.busy_while_inflight = false;
  b.fc.wind_down_max = 6;
  auto refuse = [&b](uint32_t value, const char* what) {
    expect_refusal(b, b.wr(txreg::kTestCtrl, value), txreg::kErrModeRefused, what);
  };
  auto snapshot = [&b](uint32_t cw, uint32_t pn, uint32_t interval, const char* what) {
    const auto& d = b.dut();
    if (d->o_test_cw != cw || d->o_test_pn_seed != (pn & 0x7FFF) || d->o_test_pn_shape != ((pn >> 16) & 1) ||
        d->o_test_pn_gain != ((pn >> 24) & 0x3F) || d->o_repeat_interval != interval) {
      b.fail("%s: test registers not as taken at entry", what);
    }
  };

  // Enter CW and take the test registers
  b.wr(txreg::kTestCw, 0x5A);
  b.wr(txreg::kTestPn, 0x2A014321);
  b.wr(txreg::kTestRepeat, 0x12345678);
  auto enter = b.wr(txreg::kTestCtrl, 1);
  auto ctrl = b.rd(txreg::kTestCtrl);
  auto status = b.rd(txreg::kStatus);
  b.drain();
  b.expect_ok(enter, "CW entry");
  b.expect_read(ctrl, 0x11, "TEST_CTRL in CW");
  if ((status->rdata & (txreg::kStatusBusy | txreg::kStatusTestActive)) !=
      (txreg::kStatusBusy | txreg::kStatusTestActive))
    b.fail("STATUS in CW 0x%08x", status->rdata);
  snapshot(0x5A, 0x2A014321, 0x12345678, "CW entry");

  // Keep the snapshot through later writes and a write of the mode already set
  b.wr(txreg::kTestCw, 0x33);
  b.wr(txreg::kTestRepeat, 7);
  auto again = b.wr(txreg::kTestCtrl, 1);
  auto e = b.rd(txreg::kError);
  b.drain();
  b.expect_ok(again, "CW written again");
  b.expect_read(e, 0, "CW written again");
  snapshot(0x5A, 0x2A014321, 0x12345678, "CW written again");
  refuse(2, "PN while CW is on");
  refuse(3, "repeated frame while CW is on");

  // Abort, push and load the time during CW
  b.wr(txreg::kCtrl, 1);
  b.stage_valid(0);
  auto push = b.wr(txreg::kDescPush, 0);
  auto load = b.wr(txreg::kTimeLoad, 0);
  auto ctrl2 = b.rd(txreg::kTestCtrl);
  auto e2 = b.rd(txreg::kError);
  b.drain();
  b.expect_read(ctrl2, 0x11, "CW after an abort");
  b.expect_ok(push, "push during CW");
  b.expect_ok(load, "TIME_LOAD during CW");
  if (push->waits != 0) b.fail("push during CW waited %d cycles", push->waits);
  b.expect_read(e2, txreg::kErrTimeLoadBusy, "TIME_LOAD during CW");
  b.fc.pop_percent = 100;
  b.idle(10);
  if (b.model.queue_size() != 1) b.fail("descriptor armed during CW");

  // Leave CW, which reads 0 at once, and let the queue move after the wind-down
  auto leave = b.wr(txreg::kTestCtrl, 0);
  auto ctrl3 = b.rd(txreg::kTestCtrl);
  b.drain();
  b.expect_ok(leave, "leave CW");
  if (ctrl3->rdata & 3) b.fail("MODE reads %u after the leaving write", ctrl3->rdata & 3);
  b.fc.rec_percent = 100;
  b.idle(20);
  b.fc.pop_percent = 0;
  b.fc.rec_percent = 0;
  b.wr(txreg::kError, txreg::kErrAll);

  // Refuse entry for each reason the transmitter is busy
  b.stage_valid(1);
  b.wr(txreg::kDescPush, 0);
  refuse(1, "CW with a queued descriptor");
  b.fc.pop_percent = 100;
  b.fc.rec_percent = 100;
  b.idle(10);
  b.fc.pop_percent = 0;
  b.fc.rec_percent = 0;
  b.every_cycle = [](In& in) { in.tx_busy = true; };
  refuse(2, "PN while frame control is busy");
  b.every_cycle = [](In& in) { in.test_active = true; };
  refuse(1, "CW while the last mode winds down");
  auto active = b.rd(txreg::kTestCtrl);
  auto busy = b.rd(txreg::kStatus);
  b.drain();
  b.expect_read(active, 0x10, "ACTIVE from the test-mode unit");
  if (!(busy->rdata & txreg::kStatusBusy)) b.fail("BUSY clear while a mode winds down");
  b.every_cycle = [](In& in) { in.repeat_active = true; };
  refuse(3, "repeated frame while a repeat context is held");
  b.every_cycle = nullptr;

  // Refuse PN without a seed, then enter it
  b.wr(txreg::kTestPn, 0x3F010000);
  refuse(2, "PN with seed 0");
  b.wr(txreg::kTestPn, 0x00007FFF);
  auto pn = b.wr(txreg::kTestCtrl, 2);
  b.drain();
  b.expect_ok(pn, "PN entry");
  snapshot(0x33, 0x00007FFF, 7, "PN entry");
  if (b.dut()->o_test_mode != txreg::kModePn) b.fail("o_test_mode not PN");
  b.wr(txreg::kTestCtrl, 0);
  b.idle(10);
  auto ctrl4 = b.rd(txreg::kTestCtrl);
  b.drain();
  b.expect_read(ctrl4, 0, "TEST_CTRL after PN wound down");
}

// Enter repeated-frame mode with an interval and push the staged descriptor
XferPtr repeat_push(Bench& b, uint32_t interval) {
  b.wr(txreg::kTestRepeat, interval);
  auto enter = b.wr(txreg::kTestCtrl, txreg::kModeRepeat);
  auto push = b.wr(txreg::kDescPush, 0);
  b.drain();
  b.expect_ok(enter, "repeated-frame entry");
  return push;
}

void expect_waited_ok(Bench& b, const XferPtr& x, const char* what) {
  b.expect_ok(x, what);
  if (x->waits != host::kRepeatPushWait || x->resp_cycles != 0) {
    b.fail("%s: %d waits, %d with HRESP high", what, x->waits, x->resp_cycles);
  }
}

void expect_waited_error(Bench& b, const XferPtr& x, const char* what) {
  b.expect_error(x, what);
  if (x->waits != host::kRepeatPushWait + 1 || x->resp_cycles != 2) {
    b.fail("%s: %d waits, %d with HRESP high", what, x->waits, x->resp_cycles);
  }
  auto e = b.rd(txreg::kError);
  b.drain();
  b.expect_read(e, txreg::kErrPushInvalid, what);
  b.wr(txreg::kError, txreg::kErrAll);
  b.drain();
}

// Leave the mode and let frame control take everything queued
void settle(Bench& b) {
  b.wr(txreg::kTestCtrl, 0);
  b.drain();
  const FcPolicy saved = b.fc;
  b.fc.pop_percent = 100;
  b.fc.rec_percent = 100;
  for (int i = 0; i < 400 && (b.model.queue_size() || b.inflight() || b.repeat_held()); i++) b.step();
  if (b.model.queue_size() || b.inflight() || b.repeat_held()) b.fail("frame control did not settle");
  b.fc = saved;
  for (int i = 0; i < 8; i++) b.wr(txreg::kRecPop, 0);
  b.wr(txreg::kError, txreg::kErrAll);
  b.drain();
}

void test_repeat_push(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.busy_while_inflight = false;
  b.stage_valid(0);
  b.wr(txreg::kDTiming, 1);
  b.wr(txreg::kDFrame, 20);
  b.drain();

  // Wait on the first push after entry only
  auto first = repeat_push(b, 0xFFFFFFFFu);
  auto second = b.wr(txreg::kDescPush, 0);
  b.drain();
  expect_waited_ok(b, first, "first repeat push");
  b.expect_ok(second, "second repeat push");
  if (second->waits != 0) b.fail("second repeat push waited %d cycles", second->waits);
  settle(b);

  // Wait again after a refused first push
  b.wr(txreg::kDScrambler, 0);
  expect_waited_error(b, repeat_push(b, 0xFFFFFFFFu), "first repeat push with an invalid field");
  b.wr(txreg::kDScrambler, 0x1234);
  auto retry = b.wr(txreg::kDescPush, 0);
  auto third = b.wr(txreg::kDescPush, 0);
  b.drain();
  expect_waited_ok(b, retry, "repeat push after a refusal");
  if (third->waits != 0) b.fail("push after the repeated one waited");
  settle(b);

  // Refuse a long frame, then take a shorter one that fits
  b.wr(txreg::kDFrame, 1000);
  b.wr(txreg::kDPhy, 0x5A0000);
  b.drain();
  const uint64_t long_air = b.model.staging().airtime();
  b.wr(txreg::kDFrame, 100);
  b.drain();
  const uint64_t short_air = b.model.staging().airtime();
  b.wr(txreg::kDFrame, 1000);
  expect_waited_error(b, repeat_push(b, uint32_t(short_air)), "long frame against a short interval");
  b.wr(txreg::kDFrame, 100);
  auto fits = b.wr(txreg::kDescPush, 0);
  b.drain();
  expect_waited_ok(b, fits, "short frame against its own airtime");
  if (long_air <= short_air) b.fail("airtime does not grow with the PSDU");
  settle(b);

  // End the wait by leaving or by an abort
  b.wr(txreg::kTestCtrl, txreg::kModeRepeat);
  b.wr(txreg::kTestCtrl, 0);
  auto after_leave = b.wr(txreg::kDescPush, 0);
  b.drain();
  b.expect_ok(after_leave, "push after leaving");
  if (after_leave->waits != 0) b.fail("push after leaving waited");
  settle(b);
  b.wr(txreg::kTestCtrl, txreg::kModeRepeat);
  b.wr(txreg::kCtrl, 1);
  auto ctrl = b.rd(txreg::kTestCtrl);
  auto after_abort = b.wr(txreg::kDescPush, 0);
  b.drain();
  b.expect_read(ctrl, 0, "abort is a stop request in repeated-frame mode");
  b.expect_ok(after_abort, "push after an abort");
  if (after_abort->waits != 0) b.fail("push after an abort waited");
  settle(b);

  // Reset in the middle of the wait, so the push is performed on the reset state
  b.wr(txreg::kTestRepeat, 0xFFFFFFFFu);
  b.wr(txreg::kTestCtrl, txreg::kModeRepeat);
  auto held = b.wr(txreg::kDescPush, 0);
  for (int i = 0; i < 100 && held->ap_cycle < 0; i++) b.step();
  b.idle(2);
  b.reset(3);
  b.drain();
  b.expect_error(held, "repeat push across a reset");
  b.idle(2);
}

// Every PSDU length against an interval one unit short of its airtime and one exactly equal
void test_repeat_airtime(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.busy_while_inflight = false;
  b.stage_valid(0);
  b.wr(txreg::kDTiming, 0);
  b.drain();
  for (int psdu = 0; psdu <= 1023; psdu++) {
    // A PSDU of one byte is refused for itself, so its airtime cannot be seen
    if (psdu == 1) continue;
    b.wr(txreg::kDFrame, uint32_t(psdu));
    b.wr(txreg::kDPhy,
         (0x5Au << 16) | (uint32_t(b.rand_int(18)) << 8) | (uint32_t(b.rand_int(2)) << 4) | uint32_t(b.rand_int(3)));
    b.wr(txreg::kDPreamble, b.chance(10) ? 1024 : 16 + b.rand_int(1009));
    b.wr(txreg::kDSts, (uint32_t(b.rand_int(3)) << 4) | uint32_t(b.rand_int(3)));
    b.drain();
    const uint64_t airtime = b.model.staging().airtime();
    char name[48];
    std::snprintf(name, sizeof name, "PSDU %d interval A - 1", psdu);
    expect_waited_error(b, repeat_push(b, uint32_t(airtime - 1)), name);
    b.wr(txreg::kTestCtrl, 0);
    std::snprintf(name, sizeof name, "PSDU %d interval A", psdu);
    expect_waited_ok(b, repeat_push(b, uint32_t(airtime)), name);
    settle(b);
    if (psdu % 256 == 255) std::printf("  airtime: PSDU lengths up to %d checked, cycle %ld\n", psdu, b.cycle);
  }
}

void test_release_keep(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.busy_while_inflight = false;
  b.stage_valid(0);
  b.wr(txreg::kDTiming, 1);
  b.wr(txreg::kDFrame, 50);
  b.drain();

  // Keep the buffer owned through repetitions
  expect_waited_ok(b, repeat_push(b, 0xFFFFFFFFu), "repeated descriptor");
  b.fc.pop_percent = 100;
  b.fc.rep_percent = 25;
  b.fc.rec_percent = 50;
  b.idle(80);
  b.fc.rep_percent = 0;
  b.fc.rec_percent = 0;
  b.idle(4);
  if (!b.repeat_held()) b.fail("repeat context not taken");
  auto records = b.rd(txreg::kStatus);
  for (int i = 0; i < 8; i++) b.wr(txreg::kRecPop, 0);
  b.wr(txreg::kError, txreg::kErrAll);
  auto status = b.rd(txreg::kStatus);
  auto write = b.wr(txreg::kTxBuf0 + 16, 0x12345678);
  b.drain();
  if (!(status->rdata & (1u << 11))) b.fail("buffer 0 free during repetitions");
  if (((records->rdata >> 4) & 0xF) == 0) b.fail("no repetition records");
  expect_refusal(b, write, txreg::kErrBufOwned, "write to the repeated buffer");

  // Hold descriptors pushed behind the repeated one
  b.stage_valid(1);
  b.wr(txreg::kDFrame, 0x1000 | 30);
  auto behind = b.wr(txreg::kDescPush, 0);
  b.drain();
  b.expect_ok(behind, "push behind the repeated descriptor");
  if (behind->waits != 0) b.fail("push behind the repeated descriptor waited");
  b.idle(20);
  if (b.model.queue_size() != 1) b.fail("descriptor armed behind the repeated one");

  // Stop, and release once after the last repetition record
  b.fc.rec_percent = 100;
  b.wr(txreg::kTestCtrl, 0);
  b.drain();
  b.idle(40);
  if (b.repeat_held() || b.model.refs(0) != 0) b.fail("repeat reference not released");
  auto active = b.rd(txreg::kTestCtrl);
  b.drain();
  b.expect_read(active, 0, "ACTIVE after the release");
  settle(b);

  // Release by the last repetition record, with keep clear
  b.wr(txreg::kDFrame, 50);
  expect_waited_ok(b, repeat_push(b, 0xFFFFFFFFu), "repeated descriptor again");
  b.fc.pop_percent = 100;
  b.fc.rep_percent = 30;
  b.fc.rec_percent = 0;
  b.idle(30);
  b.fc.rep_percent = 0;
  b.fc.release_by_record_percent = 100;
  b.wr(txreg::kTestCtrl, 0);
  b.drain();
  b.fc.rec_percent = 100;
  b.idle(40);
  if (b.repeat_held() || b.model.refs(0) != 0) b.fail("repeat reference not released by its record");
  b.fc.release_by_record_percent = 0;
  settle(b);

  // Release in the cycle of a FLUSHED record on the same buffer
  expect_waited_ok(b, repeat_push(b, 0xFFFFFFFFu), "repeated descriptor for the flush");
  b.fc.pop_percent = 100;
  b.idle(4);
  b.fc.pop_percent = 0;
  if (!b.repeat_held()) b.fail("repeat context not taken before the flush");
  b.wr(txreg::kDescPush, 0);
  b.fc.auto_release = false;
  b.wr(txreg::kTestCtrl, 0);
  auto flush = b.wr(txreg::kCtrl, 2);
  flush->on_after = [&b](In&) {
    b.later(1, [](In& in) {
      in.release = true;
      in.release_buffer = 0;
    });
  };
  b.drain();
  b.idle(4);
  b.fc.auto_release = true;
  auto freed = b.rd(txreg::kStatus);
  b.drain();
  if (freed->rdata & (1u << 11)) b.fail("buffer 0 owned after release and flush");
  if (b.model.refs(0) != 0) b.fail("model holds buffer 0 after release and flush");
  settle(b);
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  Bench b(ctx.get());

  struct Named {
    const char* name;
    Test run;
  } tests[] = {{"reset values", test_reset_values},
               {"register read and write", test_register_rw},
               {"bad accesses", test_bad_access},
               {"cancel after ERROR", test_error_cancel},
               {"descriptor push", test_push},
               {"response push", test_response_push},
               {"queue full", test_queue_full},
               {"time load", test_time_load},
               {"sequence number", test_seq},
               {"interrupts", test_irq},
               {"records", test_records},
               {"flush", test_flush},
               {"tx buffers", test_buffers},
               {"slot timer", test_slot_timer},
               {"test modes", test_test_modes},
               {"repeat push", test_repeat_push},
               {"repeat airtime, every P", test_repeat_airtime},
               {"release and keep", test_release_keep},
               {"reset edges", test_reset_edges},
               {"reset in mid-traffic", test_reset_midtraffic},
               {"random traffic", test_random}};

  int passed = 0, failed = 0;
  b.reset_now(3);
  b.fill_buffers();
  b.reset_now(2);

  // Each test ends with a reset of its own, whose first cycle still shows the test's state
  for (auto& t : tests) {
    long before = b.failures;
    b.fc = FcPolicy{};
    b.audit_buffers(t.name);
    t.run(b);
    b.drain();
    b.idle(4);
    b.fc = FcPolicy{};
    b.every_cycle = nullptr;
    b.reset_now(2 + b.rand_int(3));
    bool ok = b.failures == before;
    std::printf("%-26s %s (cycle %ld)\n", t.name, ok ? "pass" : "FAIL", b.cycle);
    (ok ? passed : failed)++;
  }

  // Every rule the port decides was met at least once
  const host::Seen& s = b.model.seen;
  struct Cover {
    const char* name;
    long count;
  } cover[] = {{"BAD_ACCESS", s.bad_access},
               {"BUF_OWNED", s.buf_owned},
               {"PUSH_FULL", s.push_full},
               {"PUSH_FULL in an arm cycle", s.push_full_at_pop},
               {"PUSH_INVALID", s.push_invalid},
               {"TIME_LOAD taken", s.time_load_taken},
               {"TIME_LOAD_BUSY", s.time_load_busy},
               {"SEQ_NEXT write in an arm cycle", s.seq_write_at_pop},
               {"W1C meets a set", s.w1c_meets_set},
               {"REC_POP meets a record", s.pop_meets_write},
               {"REC_POP meets a record, FIFO full", s.pop_meets_write_full},
               {"record overflow", s.overflow},
               {"FLUSHED records", s.flush_records},
               {"flush in an arm cycle", s.flush_at_pop},
               {"flush with abort", s.flush_with_abort},
               {"read meets a write", s.word_writes_then_read},
               {"narrow writes", s.narrow_writes},
               {"transfer held in reset", s.reset_held},
               {"abort pulses", s.abort_pulses},
               {"interrupt high", s.irq_high},
               {"slot timer enabled", s.slot_enables},
               {"slot timer disabled", s.slot_disables},
               {"SLOT_REFUSED", s.slot_refused},
               {"TIME_LOAD with the slot timer on", s.slot_time_load},
               {"SLOT_NEXT_HI copies", s.slot_next_copies},
               {"slot frame pushed", s.slot_push},
               {"test mode entered", s.mode_enters},
               {"MODE_REFUSED", s.mode_refused},
               {"mode written again", s.mode_same},
               {"BUSY from ACTIVE alone", s.busy_by_active},
               {"repeat push wait cycles", s.repeat_waits},
               {"repeat push refused on airtime", s.airtime_refused},
               {"abort in repeated-frame mode", s.repeat_abort},
               {"records with keep", s.keep_records},
               {"releases", s.releases},
               {"release meets a record", s.release_meets_record}};
  bool covered = true;
  for (auto& c : cover) {
    if (c.count == 0) {
      std::printf("  not covered: %s\n", c.name);
      covered = false;
    }
  }
  std::printf("%-26s %s\n", "coverage of rules", covered ? "pass" : "FAIL");
  (covered ? passed : failed)++;

  al_coverage_dump(ctx.get(), "host");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
