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

// Register header agrees with the bench
static_assert(AL_CTRL_OFFSET == host::kCtrl && AL_STATUS_OFFSET == host::kStatus, "header");
static_assert(AL_ERROR_OFFSET == host::kError && AL_SEQ_NEXT_OFFSET == host::kSeqNext, "header");
static_assert(AL_D_STS_KEY_OFFSET(0) == host::kDStsKey0 && AL_D_STS_IV_OFFSET(0) == host::kDStsIv0, "header");
static_assert(AL_D_LO_EN_OFFSET == host::kDLoEn && AL_DESC_PUSH_OFFSET == host::kDescPush, "header");
static_assert(AL_REC_POP_OFFSET == host::kRecPop && AL_TXBUF_OFFSET(1) == host::kTxBuf1, "header");
static_assert(AL_ERROR_UNDERRUN == host::kErrUnderrun && AL_IRQ_ERROR == host::kIrqError, "header");
static_assert(AL_ID_VALUE == 0x414C5558u, "header");

using host::In;
using host::Out;

constexpr int kDescBits = 467;
constexpr int kBufferBit = 74;  // position of desc_t.buffer counted from the top
constexpr int kMaxMessages = 20;
constexpr int kStallLimit = 64;
constexpr long kWatchdog = 200000;
constexpr long kTraceCycles = 40;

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
  std::function<void(In&)> on_first;  // inputs of its first data-phase cycle
  std::function<void(In&)> on_after;  // inputs of the cycle after its data phase
  // Outcome
  long ap_cycle = -1;
  bool done = false;
  bool error = false;
  uint32_t rdata = 0;
  int waits = 0;
};
using XferPtr = std::shared_ptr<Xfer>;

struct FcPolicy {
  int pop_percent = 0;
  int rec_percent = 0;
  int busy_percent = 0;
  int underrun_per_mille = 0;
  int builder_percent = 0;
  bool busy_while_inflight = true;
};

class Bench {
 public:
  long failures = 0;
  long cycle = 0;
  host::Model model;

  explicit Bench(VerilatedContext* ctx) : dut_(new Vhost{ctx}), rng_(12345) {}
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

  // Fill both buffers so every word is known
  void fill_buffers() {
    for (int b = 0; b < 2; b++) {
      for (int w = 0; w < 256; w++) wr(host::kTxBuf0 + 0x400 * b + 4 * w, rand32());
    }
    drain();
  }

  // Read both buffers back through the bus and compare with the model
  void audit_buffers(const char* when) {
    std::vector<XferPtr> reads;
    for (int w = 0; w < 512; w++) reads.push_back(rd(host::kTxBuf0 + 4 * w));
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
    wr(host::kDTiming, rand_int(2));
    wr(host::kDTimeLo, rand32());
    wr(host::kDTimeHi, rand32());
    wr(host::kDSlotOffset, rand32());
    wr(host::kDFrame, (uint32_t(buffer) << 12) | (chance(50) ? 0x10000u : 0) | (5 + rand_int(1000)));
    wr(host::kDPhy, (uint32_t(1 + rand_int(255)) << 16) | (uint32_t(rand_int(18)) << 8) |
                        (uint32_t(rand_int(2)) << 4) | uint32_t(rand_int(3)));
    wr(host::kDPreamble, 16 + rand_int(1009));
    wr(host::kDSts, uint32_t(rand_int(3)) << 4);
    for (int i = 0; i < 4; i++) wr(host::kDStsKey0 + 4 * i, rand32());
    for (int i = 0; i < 3; i++) wr(host::kDStsIv0 + 4 * i, rand32());
    wr(host::kDShape, rand32());
    wr(host::kDAntd, rand32());
    wr(host::kDTag, rand32());
    wr(host::kDScrambler, 1 + rand_int(0x7FFE));
    wr(host::kDTxEn, rand32());
    wr(host::kDPaEn, rand32());
    wr(host::kDLoEn, rand32());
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
  const Out& last_out() const { return last_out_; }
  const std::unique_ptr<Vhost>& dut() const { return dut_; }
  long time_loads = 0;
  long reset_end = -1;  // first cycle after the last reset

 private:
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
  std::function<void(In&)> after_hook_;
  int rst_cycles_ = 0;
  bool first_reset_cycle_ = false;
  int messages_ = 0;
  bool state_known_ = false;
  // HOST_TRACE=N prints the bus from cycle N on
  long trace_from_ = getenv("HOST_TRACE") ? atol(getenv("HOST_TRACE")) : -1;
  uint64_t time_ = 0;
  std::deque<int> inflight_;
  bool rec_offer_ = false;
  host::Record rec_;
  bool busy_level_ = false;
  int afe_ = 0;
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
                       dut_->o_buf_rd_data == 0 && dut_->o_time_load_value == 0;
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

  // Frame control, timebase and frame builder played by the bench
  if (in.rst_n) {
    in.desc_pop = model.queue_size() > 0 && (in.desc_pop || chance(fc.pop_percent));
    if (!rec_offer_ && !inflight_.empty() && (in.rec_valid || chance(fc.rec_percent))) {
      rec_offer_ = true;
      static const int kStatus[] = {0, 1, 2, 4};
      rec_.status = kStatus[rand_int(4)];
      rec_.buffer = inflight_.front();
      rec_.seq = rand_int(256);
      rec_.ts = (uint64_t(rand32()) << 8 ^ rand32()) & host::kTimeMask;
    }
    in.rec_valid = rec_offer_;
    in.rec = rec_;
    if (chance(5)) busy_level_ = chance(fc.busy_percent);
    in.tx_busy = busy_level_ || (fc.busy_while_inflight && !inflight_.empty());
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
  } else {
    in.desc_pop = false;
    in.rec_valid = false;
    in.underrun = false;
  }
  if (every_cycle) every_cycle(in);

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
  const bool hresp = dut_->o_hresp;
  const uint32_t hrdata = dut_->o_hrdata;

  dut_->i_clk = 1;
  dut_->eval();
  dut_->i_clk = 0;
  dut_->eval();
  cycle++;

  // Bus bookkeeping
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
    rec_offer_ = false;
  } else {
    if (rec_taken) {
      rec_offer_ = false;
      inflight_.pop_front();
    }
    if (in.desc_pop) inflight_.push_back(exp.desc[kBufferBit] ? 1 : 0);
  }
  time_ = time_load ? (time_load_value & host::kTimeMask) : ((time_ + 80) & host::kTimeMask);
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

void test_reset_values(Bench& b) {
  b.every_cycle = [](In& in) { in.afe_en = 0; };
  struct {
    uint32_t off, value;
  } expect[] = {{host::kId, 0x414C5558}, {host::kVersion, 0x00010000}, {host::kCtrl, 0},
                {host::kStatus, 0},      {host::kIrqStatus, 0},       {host::kIrqEnable, 0},
                {host::kError, 0},       {host::kSystimeHi, 0},       {host::kTimeLoadLo, 0},
                {host::kTimeLoadHi, 0},  {host::kSeqNext, 0},         {host::kQueueStatus, 0},
                {host::kRecStatus, 0},   {host::kRecTsLo, 0},         {host::kRecTsHi, 0}};
  for (auto& e : expect) {
    auto x = b.rd(e.off);
    b.drain();
    char name[32];
    std::snprintf(name, sizeof name, "reset value 0x%03x", e.off);
    b.expect_read(x, e.value, name);
  }
  for (uint32_t off = host::kDTiming; off <= host::kDLoEn; off += 4) {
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

  // Read-only registers ignore writes
  for (uint32_t off : {host::kId, host::kVersion, host::kStatus, host::kSystimeHi, host::kQueueStatus,
                       host::kRecStatus, host::kRecTsLo, host::kRecTsHi}) {
    uint32_t before = b.peek(off);
    auto w = b.wr(off, b.rand32());
    auto x = b.rd(off);
    b.drain();
    b.expect_ok(w, "write to read-only");
    b.expect_read(x, before, "read-only unchanged");
  }

  // Narrow reads return the whole word
  auto byte = b.access(host::kId + 2, false, 0, 0);
  auto half = b.access(host::kVersion + 2, false, 0, 1);
  b.drain();
  b.expect_read(byte, 0x414C5558, "byte read of ID");
  b.expect_read(half, 0x00010000, "halfword read of VERSION");

  // SYSTIME_HI holds bits 39:32 from the last SYSTIME_LO read
  b.wr(host::kTimeLoadLo, 0xFFFFFF00u);
  b.wr(host::kTimeLoadHi, 0x5A);
  auto load = b.wr(host::kTimeLoad, 0);
  b.drain();
  b.expect_ok(load, "TIME_LOAD");
  b.idle(40);
  auto lo = b.rd(host::kSystimeLo);
  auto hi = b.rd(host::kSystimeHi);
  b.drain();
  b.expect_read(hi, 0x5B, "SYSTIME_HI after a carry into bit 32");
  (void)lo;
}

void test_bad_access(Bench& b) {
  struct Case {
    uint32_t addr;
    bool write;
    int size;
  } cases[] = {{0x01C, false, 2}, {0x038, true, 2},  {0x040, false, 2}, {0x05C, true, 2},
               {0x060, false, 2}, {0x06C, true, 2},  {0x13C, false, 2}, {0x15C, false, 2},
               {0x168, false, 2}, {0x17C, true, 2},  {0x190, false, 2}, {0x7FC, true, 2},
               {0x001, false, 2}, {0x102, false, 2}, {0x105, false, 1}, {0x000, false, 3},
               {0x800, true, 3},  {0x802, true, 2},  {0xC01, false, 1}, {0x148, true, 0},
               {0x148, true, 1},  {0x034, true, 0},  {0x160, true, 1},  {0x008, true, 0}};
  for (auto& c : cases) {
    uint32_t seq = b.peek(host::kSeqNext);
    b.wr(host::kError, 0x7F);
    auto x = b.access(c.addr, c.write, 0xFFFFFFFFu, c.size);
    auto err = b.rd(host::kError);
    b.drain();
    char name[48];
    std::snprintf(name, sizeof name, "access 0x%03x size %d", c.addr, c.size);
    b.expect_error(x, name);
    if (x->rdata != 0) b.fail("%s: ERROR read returned data", name);
    b.expect_read(err, host::kErrBadAccess, name);
    if (b.peek(host::kSeqNext) != seq) b.fail("%s: had an effect", name);
  }
}

void test_push(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.busy_while_inflight = false;
  b.stage_valid(0);
  auto p = b.wr(host::kDescPush, 0);
  b.drain();
  b.expect_ok(p, "valid push");
  if (b.peek(host::kQueueStatus) != 1) b.fail("queue count after push");

  // Each invalid field refuses the push
  struct Bad {
    uint32_t off, value;
  } bad[] = {{host::kDTiming, 2},        {host::kDTiming, 3},     {host::kDFrame, 1},
             {host::kDFrame, 0x10001},   {host::kDFrame, 0x10004}, {host::kDPhy, 0x010003},
             {host::kDPhy, 0x011200},    {host::kDPhy, 0x000000}, {host::kDPreamble, 15},
             {host::kDPreamble, 1025},   {host::kDPreamble, 0},   {host::kDSts, 1},
             {host::kDSts, 2},           {host::kDSts, 0x30},     {host::kDScrambler, 0}};
  for (auto& c : bad) {
    b.stage_valid(1);
    b.wr(c.off, c.value);
    b.wr(host::kError, 0x7F);
    auto x = b.wr(host::kDescPush, 0);
    auto e = b.rd(host::kError);
    auto q = b.rd(host::kQueueStatus);
    b.drain();
    char name[48];
    std::snprintf(name, sizeof name, "invalid 0x%03x = 0x%x", c.off, c.value);
    b.expect_error(x, name);
    b.expect_read(e, host::kErrPushInvalid, name);
    b.expect_read(q, 1, name);
  }

  // Edge values that are valid
  struct Good {
    uint32_t off, value;
  } good[] = {{host::kDFrame, 0},       {host::kDFrame, 0x10000}, {host::kDFrame, 2},
              {host::kDFrame, 0x10005}, {host::kDPreamble, 16},   {host::kDPreamble, 1024}};
  for (auto& c : good) {
    b.stage_valid(1);
    b.wr(c.off, c.value);
    auto x = b.wr(host::kDescPush, 0);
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
  b.wr(host::kDescPush, 0);
  b.stage_valid(1);
  b.drain();
  b.idle(4);
}

void test_queue_full(Bench& b) {
  b.fc = FcPolicy{};
  b.stage_valid(0);
  for (int i = 0; i < 4; i++) b.wr(host::kDescPush, 0);
  auto full = b.wr(host::kDescPush, 0);
  auto e = b.rd(host::kError);
  b.drain();
  b.expect_error(full, "push to a full queue");
  b.expect_read(e, host::kErrPushFull, "PUSH_FULL");

  // A push meeting an arm sees the count before it
  b.wr(host::kError, 0x7F);
  auto meet = b.wr(host::kDescPush, 0);
  meet->on_first = [](In& in) { in.desc_pop = true; };
  auto q = b.rd(host::kQueueStatus);
  b.drain();
  b.expect_error(meet, "push in the arm cycle of a full queue");
  b.expect_read(q, 3, "queue after the arm");
  auto again = b.wr(host::kDescPush, 0);
  b.drain();
  b.expect_ok(again, "push after the arm");
}

void test_time_load(Bench& b) {
  b.fc = FcPolicy{};
  b.fc.busy_while_inflight = false;
  long before = b.time_loads;
  b.wr(host::kTimeLoadLo, 0x12345678);
  b.wr(host::kTimeLoadHi, 0xAB);
  auto x = b.wr(host::kTimeLoad, 0);
  b.drain();
  b.expect_ok(x, "idle TIME_LOAD");
  if (b.time_loads != before + 1) b.fail("idle TIME_LOAD not taken");

  // Busy through frame control
  b.every_cycle = [](In& in) { in.tx_busy = true; };
  b.wr(host::kError, 0x7F);
  b.wr(host::kTimeLoad, 0);
  auto e = b.rd(host::kError);
  b.drain();
  b.every_cycle = nullptr;
  b.expect_read(e, host::kErrTimeLoadBusy, "TIME_LOAD while busy");
  if (b.time_loads != before + 1) b.fail("busy TIME_LOAD taken");

  // Busy through a push just before it
  b.stage_valid(0);
  b.wr(host::kError, 0x7F);
  b.wr(host::kDescPush, 0);
  b.wr(host::kTimeLoad, 0);
  auto e2 = b.rd(host::kError);
  b.drain();
  b.expect_read(e2, host::kErrTimeLoadBusy, "TIME_LOAD after a push");
  if (b.time_loads != before + 1) b.fail("TIME_LOAD after a push taken");
}

void test_seq(Bench& b) {
  b.fc = FcPolicy{};
  b.wr(host::kSeqNext, 0xFE);
  b.stage_valid(1);
  for (int i = 0; i < 3; i++) b.wr(host::kDescPush, 0);
  b.drain();
  b.fc.pop_percent = 100;
  b.idle(6);
  b.fc.pop_percent = 0;
  if (b.peek(host::kSeqNext) != 0x01) b.fail("SEQ_NEXT after three arms");

  // A write in an arm cycle wins
  b.wr(host::kDescPush, 0);
  b.drain();
  auto w = b.wr(host::kSeqNext, 0x40);
  w->on_first = [](In& in) { in.desc_pop = true; };
  auto r = b.rd(host::kSeqNext);
  b.drain();
  b.expect_read(r, 0x40, "SEQ_NEXT written in the arm cycle");
}

void test_irq(Bench& b) {
  b.fc = FcPolicy{};
  b.wr(host::kIrqEnable, 0x4);
  b.every_cycle = [](In& in) { in.underrun = false; };
  b.drain();
  b.every_cycle = nullptr;
  auto u = b.rd(host::kId);
  u->on_first = [](In& in) { in.underrun = true; };
  b.drain();
  b.idle(2);
  if (!b.dut()->o_irq) b.fail("o_irq low with ERROR pending and enabled");
  if (b.peek(host::kError) != host::kErrUnderrun) b.fail("UNDERRUN not set");

  // Clear meeting a new set keeps the bit
  auto c1 = b.wr(host::kError, host::kErrUnderrun);
  c1->on_first = [](In& in) { in.underrun = true; };
  auto c2 = b.wr(host::kIrqStatus, host::kIrqError);
  c2->on_first = [](In& in) { in.underrun = true; };
  auto e = b.rd(host::kError);
  auto s = b.rd(host::kIrqStatus);
  b.drain();
  b.expect_read(e, host::kErrUnderrun, "ERROR cleared while set");
  b.expect_read(s, host::kIrqError, "IRQ_STATUS cleared while set");

  // Plain clear drops the interrupt
  b.wr(host::kError, 0x7F);
  b.wr(host::kIrqStatus, 0x7);
  b.drain();
  b.idle(2);
  if (b.dut()->o_irq) b.fail("o_irq high after clear");
  b.wr(host::kIrqEnable, 0x0);
  b.drain();
}

void test_records(Bench& b) {
  b.fc = FcPolicy{};
  b.wr(host::kIrqEnable, 0x7);
  b.stage_valid(0);
  for (int i = 0; i < 4; i++) b.wr(host::kDescPush, 0);
  b.drain();
  b.fc.pop_percent = 100;
  b.idle(6);
  b.fc.pop_percent = 0;
  b.fc.rec_percent = 100;
  b.idle(10);
  auto st = b.rd(host::kStatus);
  b.drain();
  if (((st->rdata >> 4) & 0xF) != 4) b.fail("record count 4 expected, STATUS 0x%08x", st->rdata);
  if (st->rdata & (1u << 11)) b.fail("buffer 0 still owned after its records");

  // Pop meeting a record write
  b.stage_valid(1);
  b.wr(host::kDescPush, 0);
  b.drain();
  b.fc.rec_percent = 0;
  b.fc.pop_percent = 100;
  b.idle(3);
  b.fc.pop_percent = 0;
  auto pop = b.wr(host::kRecPop, 0);
  pop->on_first = [](In& in) { in.rec_valid = true; };
  b.fc.rec_percent = 0;
  b.drain();
  b.fc.rec_percent = 100;
  b.idle(4);
  b.fc.rec_percent = 0;

  // Overflow drops the record but releases the buffer
  b.stage_valid(1);
  for (int round = 0; round < 3; round++) {
    for (int i = 0; i < 4; i++) b.wr(host::kDescPush, 0);
    b.drain();
    b.fc.pop_percent = 100;
    b.idle(6);
    b.fc.pop_percent = 0;
    b.fc.rec_percent = 100;
    b.idle(12);
    b.fc.rec_percent = 0;
  }
  auto e = b.rd(host::kError);
  auto s2 = b.rd(host::kStatus);
  b.drain();
  if (!(e->rdata & host::kErrRecordOvf)) b.fail("RECORD_OVF not set");
  if (((s2->rdata >> 4) & 0xF) != 8) b.fail("record FIFO not full");
  if (s2->rdata & (3u << 11)) b.fail("buffers owned after dropped records");

  // Pop of a full FIFO makes room for a record in the same cycle
  b.wr(host::kError, 0x7F);
  b.wr(host::kDescPush, 0);
  b.drain();
  b.fc.pop_percent = 100;
  b.idle(3);
  b.fc.pop_percent = 0;
  auto full_pop = b.wr(host::kRecPop, 0);
  full_pop->on_first = [](In& in) { in.rec_valid = true; };
  auto e3 = b.rd(host::kError);
  auto s3 = b.rd(host::kStatus);
  b.drain();
  b.expect_read(e3, 0, "record written beside a pop of a full FIFO");
  if (((s3->rdata >> 4) & 0xF) != 8) b.fail("record FIFO count after pop and write");
  for (int i = 0; i < 9; i++) b.wr(host::kRecPop, 0);
  b.drain();
}

void test_flush(Bench& b) {
  b.fc = FcPolicy{};
  b.wr(host::kRecPop, 0);
  for (int i = 0; i < 8; i++) b.wr(host::kRecPop, 0);
  for (int i = 0; i < 3; i++) {
    b.stage_valid(i & 1);
    b.wr(host::kDescPush, 0);
  }
  auto f = b.wr(host::kCtrl, 2);
  b.drain();
  b.expect_ok(f, "FLUSH");
  b.idle(6);
  for (int i = 0; i < 3; i++) {
    auto r = b.rd(host::kRecStatus);
    auto lo = b.rd(host::kRecTsLo);
    b.wr(host::kRecPop, 0);
    b.drain();
    uint32_t want = 1u | (3u << 1) | (uint32_t(i & 1) << 4);
    b.expect_read(r, want, "FLUSHED record");
    b.expect_read(lo, 0, "FLUSHED timestamp");
  }
  if (b.peek(host::kStatus) & ((3u << 11) | 0xE)) b.fail("queue or buffers left after a flush");

  // Flush meeting an arm keeps the armed descriptor
  for (int i = 0; i < 4; i++) {
    b.stage_valid(i & 1);
    b.wr(host::kDescPush, 0);
  }
  auto f2 = b.wr(host::kCtrl, 2);
  f2->on_after = [](In& in) { in.desc_pop = true; };
  b.drain();
  b.idle(8);
  b.fc.rec_percent = 100;
  b.idle(20);
  b.fc.rec_percent = 0;
  for (int i = 0; i < 8; i++) b.wr(host::kRecPop, 0);
  b.drain();

  // Abort with flush: frame control records first
  for (int i = 0; i < 3; i++) {
    b.stage_valid(i & 1);
    b.wr(host::kDescPush, 0);
  }
  b.drain();
  b.fc.pop_percent = 100;
  b.idle(2);
  b.fc.pop_percent = 0;
  auto f3 = b.wr(host::kCtrl, 3);
  f3->on_after = [](In& in) { in.rec_valid = true; };
  b.drain();
  b.fc.rec_percent = 100;
  b.idle(20);
  b.fc.rec_percent = 0;
  for (int i = 0; i < 8; i++) b.wr(host::kRecPop, 0);
  b.drain();
}

void test_buffers(Bench& b) {
  b.fc = FcPolicy{};
  b.fill_buffers();

  // Back-to-back bursts on one buffer
  for (int n = 0; n < 4; n++) {
    int buf = n & 1;
    uint32_t base = host::kTxBuf0 + 0x400 * buf + 4 * b.rand_int(200);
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
  uint32_t addr = host::kTxBuf1 + 0x40;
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
  auto push = b.wr(host::kDescPush, 0);
  auto right_after = b.rd(host::kTxBuf0);
  auto ow = b.wr(host::kTxBuf0 + 8, 0xDEADBEEF);
  auto on = b.access(host::kTxBuf0 + 9, true, 0, 0);
  auto other_buf = b.rd(host::kTxBuf1 + 0x40);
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
  auto free_again = b.rd(host::kTxBuf0 + 8);
  b.drain();
  b.expect_ok(free_again, "buffer free after its record");
}

void test_reset_edges(Bench& b) {
  b.fc = FcPolicy{};
  // Transfer presented while another slave stalls the bus in reset, taken in the last reset cycle
  b.wr(host::kSeqNext, 0x11);
  b.drain();
  b.reset(6);
  auto o1 = b.other(4);
  auto x = b.wr(host::kSeqNext, 0x5A);
  auto y = b.rd(host::kSeqNext);
  b.drain();
  b.expect_ok(x, "write held through reset");
  b.expect_read(y, 0x5A, "read in the first cycle after reset");
  if (x->ap_cycle != b.reset_end - 1) b.fail("write not taken in the last reset cycle");
  if (y->ap_cycle != b.reset_end) b.fail("read not taken in the first cycle after reset");
  if (!o1->done) b.fail("other slave transfer lost");

  // Taken early in reset and held for several reset cycles
  b.reset(8);
  b.idle(1);
  auto z = b.wr(host::kIrqEnable, 0x5);
  auto zr = b.rd(host::kIrqEnable);
  b.drain();
  b.expect_ok(z, "write held from early in reset");
  b.expect_read(zr, 0x5, "held write performed on the reset state");
  if (z->waits < 6) b.fail("write in reset was not held, %d waits", z->waits);

  // A buffer read and a narrow write held through reset
  b.reset(5);
  auto br = b.rd(host::kTxBuf1 + 0x40);
  auto bw = b.access(host::kTxBuf1 + 0x41, true, 0x0000EE00, 0);
  auto br2 = b.rd(host::kTxBuf1 + 0x40);
  b.drain();
  b.expect_ok(br, "buffer read held through reset");
  b.expect_ok(bw, "byte write after reset");
  if (((br2->rdata >> 8) & 0xFF) != 0xEE) b.fail("byte write after reset lost");

  // A push presented in the first cycle after reset
  b.stage_valid(1);
  b.drain();
  b.reset(4);
  b.idle(4);
  b.stage_valid(0);
  auto p = b.wr(host::kDescPush, 0);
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
  for (int round = 0; round < 6; round++) {
    for (int i = 0; i < 4; i++) {
      b.stage_valid(b.rand_int(2));
      b.wr(host::kDescPush, 0);
      b.wr(host::kTxBuf0 + 0x400 * b.rand_int(2) + 4 * b.rand_int(256), b.rand32());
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
  b.random_idle = true;
  static const uint32_t kRegs[] = {
      host::kId,       host::kStatus,      host::kIrqStatus, host::kIrqEnable, host::kError,
      host::kSystimeLo, host::kSystimeHi,  host::kTimeLoad,  host::kSeqNext,   host::kDFrame,
      host::kDPhy,     host::kDPreamble,   host::kDescPush,  host::kDescPush,  host::kDescPush,
      host::kQueueStatus, host::kRecStatus, host::kRecTsLo,  host::kRecTsHi,   host::kRecPop,
      host::kRecPop,   host::kCtrl,        host::kDScrambler, host::kDTiming,  host::kDSts};
  const int n = sizeof kRegs / sizeof kRegs[0];
  b.stage_valid(0);
  b.drain();
  for (int i = 0; i < 12000; i++) {
    int kind = b.rand_int(100);
    if (kind < 45) {
      uint32_t off = kRegs[b.rand_int(n)];
      bool write = b.chance(50);
      uint32_t v = b.rand32();
      if (off == host::kDFrame) v = (v & 0x11000) | (b.chance(90) ? 5 + b.rand_int(1000) : b.rand_int(5));
      if (off == host::kDPreamble) v = b.chance(90) ? 16 + b.rand_int(1009) : v;
      if (off == host::kDPhy) v = (v & 0xFF0000) | (b.rand_int(19) << 8) | (v & 0x13);
      if (off == host::kDScrambler && b.chance(90)) v |= 1;
      if (off == host::kDTiming || off == host::kDSts) v = b.chance(80) ? 0 : v;
      if (off == host::kCtrl) v = b.chance(70) ? 0 : v & 3;
      b.access(off, write, v);
    } else if (kind < 85) {
      int size = b.chance(70) ? 2 : b.rand_int(3);
      uint32_t addr = host::kTxBuf0 + 0x400 * b.rand_int(2) + 4 * b.rand_int(16);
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
               {"descriptor push", test_push},
               {"queue full", test_queue_full},
               {"time load", test_time_load},
               {"sequence number", test_seq},
               {"interrupts", test_irq},
               {"records", test_records},
               {"flush", test_flush},
               {"tx buffers", test_buffers},
               {"reset edges", test_reset_edges},
               {"reset in mid-traffic", test_reset_midtraffic},
               {"random traffic", test_random}};

  int passed = 0, failed = 0;
  b.reset_now(3);
  b.fill_buffers();
  for (auto& t : tests) {
    long before = b.failures;
    b.fc = FcPolicy{};
    b.reset_now(2 + b.rand_int(3));
    b.audit_buffers(t.name);
    t.run(b);
    b.drain();
    b.idle(4);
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
               {"interrupt high", s.irq_high}};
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
