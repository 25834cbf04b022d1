// Cycle model of the host port

#pragma once

#include <algorithm>
#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

#include "../common/tx_regs.h"

namespace host {

// Bench constants beside the register map
constexpr int kRepeatPushWait = 4;
constexpr size_t kDescBits = 478;
constexpr uint64_t kTimeMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kHalfRange = uint64_t{1} << 39;
constexpr uint64_t kEnableLead = 64 * 80;
constexpr uint32_t kPeriodMin = 65536;

// Bits a write stores, for registers that are plain storage
inline uint32_t store_mask(uint32_t off) {
  if (off == txreg::kSlotCtrl || off == txreg::kTestCtrl) return 0;
  const txreg::Register* r = txreg::find_register(off);
  if (!r || r->access == txreg::Access::kReadOnly || r->access == txreg::Access::kClearOnWrite) return 0;
  return r->mask;
}

// Bits that read back what was written; the STS key is write-only
inline uint32_t rw_mask(uint32_t off) {
  const txreg::Register* r = txreg::find_register(off);
  return r && r->access == txreg::Access::kReadWrite ? store_mask(off) : 0;
}

inline bool is_staging(uint32_t off) { return txreg::is_staging(off) && store_mask(off) != 0; }
inline bool is_slot_reg(uint32_t off) { return off >= txreg::kSlotStartLo && off <= txreg::kSlotJitterSeed; }

inline bool mapped(uint32_t off) { return txreg::find_register(off) != nullptr; }

// A descriptor as the staging words hold it
struct Staging {
  std::array<uint32_t, txreg::kStagingCount> word{};
  uint32_t& at(uint32_t off) { return word[(off - txreg::kDTiming) / 4]; }
  uint32_t get(uint32_t off) const { return word[(off - txreg::kDTiming) / 4]; }
  int buffer() const { return (get(txreg::kDFrame) >> 12) & 1; }
  int timing() const { return get(txreg::kDTiming) & 3; }

  bool valid(bool slot_on, bool repeat_mode) const {
    uint32_t psdu = get(txreg::kDFrame) & 0x3FF;
    bool autohdr = (get(txreg::kDFrame) >> 16) & 1;
    uint32_t phy = get(txreg::kDPhy);
    uint32_t r = get(txreg::kDPreamble) & 0x7FF;
    if ((timing() == 2 && !slot_on) || (timing() == 3 && repeat_mode)) return false;
    if (psdu == 1 || (autohdr && psdu >= 1 && psdu <= 4)) return false;
    if ((phy & 3) == 3 || ((phy >> 8) & 0x1F) > 17 || ((phy >> 16) & 0xFF) == 0) return false;
    if (r < 16 || r > 1024) return false;
    if ((get(txreg::kDSts) & 3) == 3 || ((get(txreg::kDSts) >> 4) & 3) == 3) return false;
    if ((get(txreg::kDScrambler) & 0x7FFF) == 0) return false;

    // Response block after the header and before the FCS, in response mode only
    const uint32_t response = get(txreg::kDResponse);
    if (response & AL_D_RESPONSE_ENABLE) {
      const uint32_t offset = (response & AL_D_RESPONSE_OFFSET_MASK) >> AL_D_RESPONSE_OFFSET_SHIFT;
      if (timing() != 3 || offset + 14 > psdu || (autohdr && offset < 3)) return false;
    }
    return true;
  }

  // Airtime in time units, counted section by section with plain division
  uint64_t airtime() const {
    const uint64_t p = get(txreg::kDFrame) & 0x3FF;
    const uint64_t r = get(txreg::kDPreamble) & 0x7FF;
    const int symlen = get(txreg::kDPhy) & 3;
    const uint64_t l = symlen == 0 ? 512 : symlen == 1 ? 128 : 32;
    const uint64_t l_phr = std::min<uint64_t>(4 * l, 512);
    const int sts_mode = get(txreg::kDSts) & 3;
    const int seg_code = (get(txreg::kDSts) >> 4) & 3;
    const uint64_t n = seg_code == 0 ? 1 : seg_code == 1 ? 2 : 4;
    const uint64_t sts = sts_mode ? 32768 * n + 512 * (n + 1) : 0;
    const uint64_t data_symbols = (8 * p + 5) / 6;
    const uint64_t blocks = (data_symbols + 54) / 55;
    const uint64_t coded = data_symbols + 8 * blocks;
    const uint64_t payload = p ? (6 * coded + 6) * l : 0;
    return 64 * (508 * (r + 8) + sts + 78 * l_phr + payload);
  }

  // Bits of desc_t, most significant field first
  std::vector<bool> pack() const {
    std::vector<bool> bits;
    auto put = [&bits](uint64_t v, int w) {
      for (int i = w - 1; i >= 0; --i) bits.push_back((v >> i) & 1);
    };
    auto put_words = [&](uint32_t first, int n) {
      for (int i = n - 1; i >= 0; --i) put(get(first + 4 * i), 32);
    };
    put(get(txreg::kDTiming) & 3, 2);
    put(get(txreg::kDTimeHi) & 0xFF, 8);
    put(get(txreg::kDTimeLo), 32);
    put(get(txreg::kDSlotOffset), 32);
    put((get(txreg::kDFrame) >> 12) & 1, 1);
    put(get(txreg::kDFrame) & 0x3FF, 10);
    put((get(txreg::kDFrame) >> 16) & 1, 1);
    put(get(txreg::kDTag) & 0xFFFF, 16);
    put(get(txreg::kDPhy) & 3, 2);
    put((get(txreg::kDPhy) >> 4) & 1, 1);
    put(get(txreg::kDPreamble) & 0x7FF, 11);
    put((get(txreg::kDPhy) >> 8) & 0x1F, 5);
    put((get(txreg::kDPhy) >> 16) & 0xFF, 8);
    put(get(txreg::kDSts) & 3, 2);
    put((get(txreg::kDSts) >> 4) & 3, 2);
    put_words(txreg::kDStsKey0, 4);
    put_words(txreg::kDStsIv0, 3);
    put(get(txreg::kDShape) & 1, 1);
    put((get(txreg::kDShape) >> 8) & 0x3F, 6);
    put(get(txreg::kDAntd) & 0xFFFF, 16);
    put(get(txreg::kDScrambler) & 0x7FFF, 15);
    for (uint32_t off : {txreg::kDLoEn, txreg::kDPaEn, txreg::kDTxEn}) {
      put(get(off) & 0xFFF, 12);
      put((get(off) >> 16) & 0xFFF, 12);
    }
    put(get(txreg::kDResponse) & AL_D_RESPONSE_ENABLE, 1);
    put((get(txreg::kDResponse) & AL_D_RESPONSE_OFFSET_MASK) >> AL_D_RESPONSE_OFFSET_SHIFT, 10);
    return bits;
  }
};

struct Record {
  bool keep = false;
  int status = 0;
  int buffer = 0;
  int seq = 0;
  uint64_t ts = 0;
  uint64_t pack() const {
    return (uint64_t(keep) << 52) | (uint64_t(status & 7) << 49) | (uint64_t(buffer & 1) << 48) |
           (uint64_t(seq & 0xFF) << 40) | (ts & kTimeMask);
  }
};

// Slot timer configuration as the enabling write sends it
struct SlotCfg {
  uint64_t start = 0;
  uint32_t period = 0;
  uint32_t corr = 0;
  bool jitter = false;
  int width = 0;
  uint32_t seed = 0;
  bool operator==(const SlotCfg& o) const {
    return start == o.start && period == o.period && corr == o.corr && jitter == o.jitter &&
           width == o.width && seed == o.seed;
  }
};

// Inputs of one cycle
struct In {
  bool rst_n = true;
  bool hsel = false;
  uint32_t haddr = 0;
  int htrans = 0;
  bool hwrite = false;
  int hsize = 2;
  uint32_t hwdata = 0;
  bool hready = true;
  uint64_t time = 0;
  bool tx_busy = false;
  bool desc_pop = false;
  bool seq_take = false;
  bool rec_valid = false;
  Record rec;
  bool underrun = false;
  int afe_en = 0;
  bool rd_en = false;
  int rd_sel = 0;
  int rd_addr = 0;
  uint64_t slot_next = 0;
  uint32_t slot_count = 0;
  bool slot_pending = false;
  bool test_active = false;
  bool repeat_active = false;
  bool response_active = false;  // a response queued or armed, from the bench
  bool release = false;
  int release_buffer = 0;
};

// Outputs of one cycle; the masks say which data bits are known
struct Out {
  bool hreadyout = false;
  bool hresp = false;
  uint32_t hrdata = 0;
  uint32_t hrdata_known = 0xFFFFFFFFu;
  bool irq = false;
  bool time_load = false;
  uint64_t time_load_value = 0;
  bool abort = false;
  bool desc_valid = false;
  std::vector<bool> desc;
  int seq = 0;
  bool rec_ready = false;
  uint32_t buf_rd_data = 0;
  uint32_t buf_rd_known = 0xFFFFFFFFu;
  bool slot_enable = false;
  bool slot_disable = false;
  SlotCfg slot_cfg;
  int test_mode = 0;
  uint32_t test_cw = 0;
  uint32_t pn_seed = 0;
  bool pn_shape = false;
  uint32_t pn_gain = 0;
  uint32_t repeat_interval = 0;
};

// Events the bench counts to show that a rule was exercised
struct Seen {
  long bad_access = 0, buf_owned = 0, push_full = 0, push_invalid = 0, push_ok = 0, response_busy = 0;
  long push_full_at_pop = 0, time_load_taken = 0, time_load_busy = 0, seq_write_at_pop = 0;
  long w1c_meets_set = 0, pop_meets_write = 0, pop_meets_write_full = 0, overflow = 0, flush_records = 0, flush_at_pop = 0;
  long read_waits = 0, narrow_writes = 0, word_writes_then_read = 0, reset_held = 0, irq_high = 0;
  long abort_pulses = 0, flush_with_abort = 0;
  long slot_enables = 0, slot_disables = 0, slot_refused = 0, slot_time_load = 0, slot_next_copies = 0;
  long mode_enters = 0, mode_refused = 0, mode_same = 0, repeat_waits = 0, airtime_refused = 0;
  long repeat_abort = 0, keep_records = 0, releases = 0, release_meets_record = 0, slot_push = 0;
  long busy_by_active = 0;
};

class Model {
 public:
  Seen seen;

  Model() { reset_state(); }

  // Memory starts unknown
  std::array<std::array<uint32_t, 256>, 2> mem{};
  std::array<std::array<uint32_t, 256>, 2> known{};

  const std::deque<Record>& records() const { return recs_; }
  int refs(int b) const { return refs_[b]; }
  size_t queue_size() const { return queue_.size(); }
  const Staging& queue_front() const { return queue_.front(); }
  int mode() const { return mode_; }
  const Staging& staging() const { return staging_; }
  bool slot_on() const { return slot_on_; }
  bool slot_queued() const {
    for (auto& e : queue_)
      if (e.timing() == 2) return true;
    return false;
  }

  Out cycle(const In& in) {
    Out o;
    const bool active = mode_ != txreg::kModeOff || in.test_active || in.repeat_active;
    const bool busy = !queue_.empty() || in.tx_busy || active;

    // Outputs held in flops
    o.irq = (irq_status_ & irq_enable_) != 0;
    o.abort = abort_q_;
    o.desc_valid = !queue_.empty();
    o.desc = queue_.empty() ? std::vector<bool>(kDescBits, false) : queue_.front().pack();
    o.seq = seq_;
    if (builder_q_) {
      o.buf_rd_data = mem[builder_sel_][builder_addr_];
      o.buf_rd_known = known[builder_sel_][builder_addr_];
    }
    o.test_mode = mode_;
    o.test_cw = taken_cw_;
    o.pn_seed = taken_pn_ & 0x7FFF;
    o.pn_shape = (taken_pn_ >> 16) & 1;
    o.pn_gain = (taken_pn_ >> 24) & 0x3F;
    o.repeat_interval = taken_interval_;
    if (o.irq) seen.irq_high++;

    if (!in.rst_n) {
      o.hreadyout = false;
      o.hresp = false;
      o.hrdata = 0;
      // Capture of the address phase goes on in reset
      if (in.hready) {
        dp_ = Dp{};
        dp_.valid = in.hsel && in.htrans >= 2;
        dp_.addr = in.haddr;
        dp_.write = in.hwrite;
        dp_.size = in.hsize;
        if (dp_.valid) seen.reset_held++;
      }
      dp_.stage = kStageFirst;
      dp_.owned_ap = false;
      dp_.early_read = false;
      dp_.waits = 0;
      reset_state();
      return o;
    }

    uint32_t err_set = 0;
    uint32_t irq_set = 0;
    bool push = false;
    bool ram_write = false;
    int ram_write_sel = 0;
    bool rec_pop = false;
    bool ctrl_abort = false, ctrl_flush = false;
    bool seq_written = false;
    uint32_t seq_value = 0;
    std::vector<std::pair<uint32_t, uint32_t>> reg_writes;
    bool systime_read = false;
    bool slot_next_read = false;
    bool slot_on_next = slot_on_;
    bool slot_ctrl_store = false;
    uint32_t slot_ctrl_value = 0;
    int mode_next = mode_;
    bool enter = false;

    // Data phase
    o.hreadyout = true;
    if (dp_.valid) {
      const bool is_buf = dp_.addr & 0x800;
      const int sel = (dp_.addr >> 10) & 1;
      const uint32_t word = (dp_.addr >> 2) & 0xFF;
      const uint32_t off = dp_.addr & 0x7FC;
      if (dp_.stage == kStageFirst) {
        const int sz = dp_.size;
        const bool misaligned = (sz == 1 && (dp_.addr & 1)) || (sz >= 2 && (dp_.addr & 3));
        const bool bad = sz > 2 || misaligned || (!is_buf && (!mapped(off) || (dp_.write && sz != 2)));
        if (bad) {
          err_set |= txreg::kErrBadAccess;
          start_error(o);
          seen.bad_access++;
        } else if (is_buf && (dp_.owned_ap || refs_[sel] != 0)) {
          err_set |= txreg::kErrBufOwned;
          start_error(o);
          seen.buf_owned++;
        } else if (is_buf && dp_.write && sz == 2) {
          mem[sel][word] = in.hwdata;
          known[sel][word] = 0xFFFFFFFFu;
          ram_write = true;
          ram_write_sel = sel;
        } else if (is_buf && dp_.write) {
          o.hreadyout = false;
          dp_.stage = kStageRmw;
          seen.narrow_writes++;
        } else if (is_buf) {
          if (dp_.early_read) {
            o.hrdata = mem[sel][word];
            o.hrdata_known = known[sel][word];
          } else {
            o.hreadyout = false;
            dp_.stage = kStageRead;
            seen.read_waits++;
          }
        } else if (dp_.write && off == txreg::kDescPush && repeat_first_ && dp_.waits < kRepeatPushWait) {
          o.hreadyout = false;
          dp_.waits++;
          seen.repeat_waits++;
        } else if (dp_.write) {
          if (off == txreg::kDescPush) {
            const bool short_interval = repeat_first_ && taken_interval_ < staging_.airtime();
            const bool repeat_mode = mode_ == txreg::kModeRepeat;
            if (queue_.size() == txreg::kQueueDepth) {
              err_set |= txreg::kErrPushFull;
              start_error(o);
              seen.push_full++;
              if (in.desc_pop) seen.push_full_at_pop++;
            } else if (!staging_.valid(slot_on_, repeat_mode) || short_interval) {
              err_set |= txreg::kErrPushInvalid;
              start_error(o);
              seen.push_invalid++;
              if (short_interval && staging_.valid(slot_on_, repeat_mode)) seen.airtime_refused++;
            } else if (staging_.timing() == 3 && in.response_active) {
              err_set |= txreg::kErrResponseBusy;
              start_error(o);
              seen.response_busy++;
            } else {
              push = true;
              seen.push_ok++;
              if (staging_.timing() == 2) seen.slot_push++;
            }
          } else if (off == txreg::kTimeLoad) {
            if (busy || slot_on_) {
              err_set |= txreg::kErrTimeLoadBusy;
              seen.time_load_busy++;
              if (slot_on_ && !busy) seen.slot_time_load++;
            } else {
              o.time_load = true;
              o.time_load_value = (uint64_t(time_load_hi_) << 32) | time_load_lo_;
              seen.time_load_taken++;
            }
          } else if (off == txreg::kCtrl) {
            ctrl_abort = in.hwdata & 1;
            ctrl_flush = (in.hwdata >> 1) & 1;
            if (ctrl_abort && mode_ == txreg::kModeRepeat) {
              mode_next = txreg::kModeOff;
              seen.repeat_abort++;
            }
          } else if (off == txreg::kRecPop) {
            rec_pop = true;
          } else if (off == txreg::kSeqNext) {
            seq_written = true;
            seq_value = in.hwdata & 0xFF;
            if (in.seq_take) seen.seq_write_at_pop++;
          } else if (off == txreg::kSlotCtrl) {
            const bool enable = in.hwdata & 1;
            const bool jitter = (in.hwdata >> 1) & 1;
            const int width = (in.hwdata >> 8) & 0x1F;
            bool refused;
            if (!slot_on_) {
              const uint64_t lead = (slot_.start - in.time) & kTimeMask;
              const bool ok = slot_.period >= kPeriodMin && lead >= kEnableLead && lead < kHalfRange &&
                              (!jitter || (slot_.seed != 0 && width <= 16));
              refused = enable && !ok;
              if (enable && ok) {
                o.slot_enable = true;
                slot_on_next = true;
                seen.slot_enables++;
              }
            } else if (enable) {
              refused = jitter != slot_.jitter || width != slot_.width;
            } else {
              refused = queue_has_slot_frame() || in.slot_pending;
              if (!refused) {
                o.slot_disable = true;
                slot_on_next = false;
                seen.slot_disables++;
              }
            }
            o.slot_cfg = slot_;
            o.slot_cfg.jitter = jitter;
            o.slot_cfg.width = width;
            if (refused) {
              err_set |= txreg::kErrSlotRefused;
              start_error(o);
              seen.slot_refused++;
            } else {
              slot_ctrl_store = true;
              slot_ctrl_value = in.hwdata;
            }
          } else if (is_slot_reg(off) && slot_on_) {
            err_set |= txreg::kErrSlotRefused;
            start_error(o);
            seen.slot_refused++;
          } else if (off == txreg::kTestCtrl) {
            const int m = in.hwdata & 3;
            if (m == txreg::kModeOff) {
              mode_next = txreg::kModeOff;
            } else if (m == mode_) {
              seen.mode_same++;
            } else if (mode_ != txreg::kModeOff || busy || (m == txreg::kModePn && (test_pn_ & 0x7FFF) == 0)) {
              err_set |= txreg::kErrModeRefused;
              start_error(o);
              seen.mode_refused++;
            } else {
              mode_next = m;
              enter = true;
              seen.mode_enters++;
            }
          } else {
            reg_writes.push_back({off, in.hwdata});
          }
        } else {
          o.hrdata = read_reg(off, in, busy, active);
          if (off == txreg::kSystimeLo) systime_read = true;
          if (off == txreg::kSlotNextLo) slot_next_read = true;
        }
      } else if (dp_.stage == kStageError) {
        o.hresp = true;
        dp_.stage = kStageFirst;
      } else if (dp_.stage == kStageRmw) {
        uint32_t lanes = dp_.size == 0 ? 0xFFu << (8 * (dp_.addr & 3)) : 0xFFFFu << (8 * (dp_.addr & 2));
        mem[sel][word] = (mem[sel][word] & ~lanes) | (in.hwdata & lanes);
        known[sel][word] |= lanes;
        ram_write = true;
        ram_write_sel = sel;
        dp_.stage = kStageFirst;
      } else {
        o.hrdata = mem[sel][word];
        o.hrdata_known = known[sel][word];
        dp_.stage = kStageFirst;
      }
    }
    if (busy && active && queue_.empty() && !in.tx_busy) seen.busy_by_active++;

    // Record source
    const bool pend_was_empty = pend_.empty();
    const bool flush_write = !pend_.empty() && !(abort_first_ && in.rec_valid);
    o.rec_ready = pend_.empty() || abort_first_;
    const bool fc_write = in.rec_valid && o.rec_ready;
    bool rec_write = flush_write || fc_write;
    Record rec = in.rec;
    if (flush_write) {
      rec = Record{};
      rec.status = txreg::kRecFlushed;
      rec.buffer = pend_.front();
      seen.flush_records++;
    }
    const bool pop_effective = rec_pop && !recs_.empty();
    if (rec_pop && rec_write) seen.pop_meets_write++;
    if (rec_pop && rec_write && recs_.size() == txreg::kRecordDepth) seen.pop_meets_write_full++;
    bool stored = false;
    if (rec_write) {
      if (recs_.size() < txreg::kRecordDepth || pop_effective) {
        stored = true;
      } else {
        err_set |= txreg::kErrRecordOvf;
        seen.overflow++;
      }
    }
    if (stored) irq_set |= txreg::kIrqDone;
    if (stored && rec.status == txreg::kRecLate) irq_set |= txreg::kIrqLate;
    if (in.underrun) err_set |= txreg::kErrUnderrun;
    if (err_set) irq_set |= txreg::kIrqError;

    // Status registers, set wins
    for (auto& w : reg_writes) {
      if (w.first == txreg::kIrqStatus && (irq_status_ & w.second & 7 & irq_set)) seen.w1c_meets_set++;
      if (w.first == txreg::kError && (error_ & w.second & txreg::kErrAll & err_set)) seen.w1c_meets_set++;
    }
    uint32_t irq_status_next = irq_status_, error_next = error_;
    for (auto& w : reg_writes) {
      if (w.first == txreg::kIrqStatus) irq_status_next &= ~w.second;
      if (w.first == txreg::kError) error_next &= ~w.second;
    }
    irq_status_next = (irq_status_next | irq_set) & 7;
    error_next = (error_next | err_set) & txreg::kErrAll;

    // Record FIFO
    if (pop_effective) recs_.pop_front();
    if (stored) recs_.push_back(rec);

    // References, a record with keep holds its own
    if (push) refs_[staging_.buffer()]++;
    if (rec_write && rec.keep) seen.keep_records++;
    if (rec_write && !rec.keep) refs_[rec.buffer]--;
    if (in.release) {
      refs_[in.release_buffer]--;
      seen.releases++;
      if (rec_write && !rec.keep && rec.buffer == in.release_buffer) seen.release_meets_record++;
    }

    // Queue, flush applied in this cycle
    std::deque<Staging> kept = queue_;
    if (in.desc_pop && !kept.empty()) kept.pop_front();
    if (flush_write) pend_.pop_front();
    if (flush_q_) {
      if (in.desc_pop && !kept.empty()) seen.flush_at_pop++;
      for (auto& e : kept) pend_.push_back(e.buffer());
      kept.clear();
      if (abort_q_) seen.flush_with_abort++;
    }
    if (push) kept.push_back(staging_);
    const bool abort_first_next = (flush_q_ && abort_q_) || (abort_first_ && in.rec_valid && !pend_was_empty);
    queue_ = kept;
    abort_first_ = abort_first_next;

    // Sequence number, a host write wins
    if (in.seq_take) seq_ = (seq_ + 1) & 0xFF;
    if (seq_written) seq_ = seq_value;

    // Plain registers
    for (auto& w : reg_writes) {
      const uint32_t v = w.second & store_mask(w.first);
      if (is_staging(w.first)) staging_.at(w.first) = v;
      if (w.first == txreg::kIrqEnable) irq_enable_ = v;
      if (w.first == txreg::kTimeLoadLo) time_load_lo_ = v;
      if (w.first == txreg::kTimeLoadHi) time_load_hi_ = v;
      if (w.first == txreg::kSlotStartLo) slot_.start = (slot_.start & ~uint64_t{0xFFFFFFFFu}) | v;
      if (w.first == txreg::kSlotStartHi) slot_.start = (slot_.start & 0xFFFFFFFFu) | (uint64_t(v) << 32);
      if (w.first == txreg::kSlotPeriod) slot_.period = v;
      if (w.first == txreg::kSlotCorr) slot_.corr = v;
      if (w.first == txreg::kSlotJitterSeed) slot_.seed = v;
      if (w.first == txreg::kTestCw) test_cw_ = v;
      if (w.first == txreg::kTestPn) test_pn_ = v;
      if (w.first == txreg::kTestRepeat) test_interval_ = v;
    }
    irq_status_ = irq_status_next;
    error_ = error_next;
    if (systime_read) systime_hi_ = (in.time >> 32) & 0xFF;
    if (ctrl_abort) seen.abort_pulses++;
    abort_q_ = ctrl_abort;
    flush_q_ = ctrl_flush;

    // Slot timer state, the copy of SLOT_NEXT_HI cleared while off
    if (slot_ctrl_store) {
      slot_.jitter = (slot_ctrl_value >> 1) & 1;
      slot_.width = (slot_ctrl_value >> 8) & 0x1F;
    }
    if (slot_next_read && slot_on_) {
      slot_next_hi_ = (uint32_t(in.slot_count & 0xFFFFFF) << 8) | uint32_t((in.slot_next >> 32) & 0xFF);
      seen.slot_next_copies++;
    }
    slot_on_ = slot_on_next;
    if (!slot_on_) slot_next_hi_ = 0;

    // Test mode, with the registers taken at entry
    if (enter) {
      taken_cw_ = test_cw_;
      taken_pn_ = test_pn_;
      taken_interval_ = test_interval_;
    }
    if (enter && mode_next == txreg::kModeRepeat) {
      repeat_first_ = true;
    } else if (push || mode_next != txreg::kModeRepeat) {
      repeat_first_ = false;
    }
    mode_ = mode_next;

    // Frame builder read
    builder_q_ = in.rd_en;
    builder_sel_ = in.rd_sel;
    builder_addr_ = in.rd_addr;

    // Address phase
    if (in.hready) {
      dp_ = Dp{};
      dp_.valid = in.hsel && in.htrans >= 2;
      dp_.addr = in.haddr;
      dp_.write = in.hwrite;
      dp_.size = in.hsize;
      const bool is_buf = in.haddr & 0x800;
      const int sel = (in.haddr >> 10) & 1;
      dp_.owned_ap = dp_.valid && is_buf && refs_before_[sel] != 0;
      // A read meets a write on its buffer in this cycle and waits
      const bool meets_write = ram_write && ram_write_sel == sel;
      dp_.early_read = dp_.valid && is_buf && !in.hwrite && !dp_.owned_ap && !meets_write;
      if (dp_.valid && is_buf && !in.hwrite && meets_write) seen.word_writes_then_read++;
    }
    refs_before_ = refs_;
    return o;
  }

 private:
  enum Stage { kStageFirst, kStageError, kStageRmw, kStageRead };
  struct Dp {
    bool valid = false;
    uint32_t addr = 0;
    bool write = false;
    int size = 0;
    bool owned_ap = false;
    bool early_read = false;
    int waits = 0;
    Stage stage = kStageFirst;
  };

  Dp dp_;
  Staging staging_;
  std::deque<Staging> queue_;
  std::deque<int> pend_;
  std::deque<Record> recs_;
  std::array<int, 2> refs_{};
  std::array<int, 2> refs_before_{};
  bool abort_first_ = false;
  uint32_t irq_status_ = 0, irq_enable_ = 0, error_ = 0, systime_hi_ = 0;
  uint32_t time_load_lo_ = 0, time_load_hi_ = 0;
  int seq_ = 0;
  bool abort_q_ = false, flush_q_ = false;
  bool builder_q_ = false;
  int builder_sel_ = 0, builder_addr_ = 0;
  SlotCfg slot_;
  bool slot_on_ = false;
  uint32_t slot_next_hi_ = 0;
  int mode_ = txreg::kModeOff;
  uint32_t test_cw_ = 0, test_pn_ = 0, test_interval_ = 0;
  uint32_t taken_cw_ = 0, taken_pn_ = 0, taken_interval_ = 0;
  bool repeat_first_ = false;

  bool queue_has_slot_frame() const {
    for (auto& e : queue_)
      if (e.timing() == 2) return true;
    return false;
  }

  void start_error(Out& o) {
    o.hreadyout = false;
    o.hresp = true;
    dp_.stage = kStageError;
  }

  void reset_state() {
    staging_ = Staging{};
    queue_.clear();
    pend_.clear();
    recs_.clear();
    refs_ = {0, 0};
    refs_before_ = {0, 0};
    abort_first_ = false;
    irq_status_ = irq_enable_ = error_ = systime_hi_ = 0;
    time_load_lo_ = time_load_hi_ = 0;
    seq_ = 0;
    abort_q_ = flush_q_ = false;
    builder_q_ = false;
    slot_ = SlotCfg{};
    slot_on_ = false;
    slot_next_hi_ = 0;
    mode_ = txreg::kModeOff;
    test_cw_ = test_pn_ = test_interval_ = 0;
    taken_cw_ = taken_pn_ = taken_interval_ = 0;
    repeat_first_ = false;
  }

  uint32_t read_reg(uint32_t off, const In& in, bool busy, bool active) const {
    switch (off) {
      case txreg::kId: return 0x414C5558;
      case txreg::kVersion: return txreg::kVersionValue;
      case txreg::kStatus:
        return (busy ? txreg::kStatusBusy : 0) | (uint32_t(queue_.size()) << 1) | (uint32_t(recs_.size()) << 4) |
               (uint32_t(in.afe_en & 7) << 8) | (refs_[0] ? 1u << 11 : 0) | (refs_[1] ? 1u << 12 : 0) |
               (slot_on_ ? txreg::kStatusSlotOn : 0) | (active ? txreg::kStatusTestActive : 0) |
               (in.response_active ? txreg::kStatusResponse : 0);
      case txreg::kIrqStatus: return irq_status_;
      case txreg::kIrqEnable: return irq_enable_;
      case txreg::kError: return error_;
      case txreg::kSystimeLo: return uint32_t(in.time);
      case txreg::kSystimeHi: return systime_hi_;
      case txreg::kTimeLoadLo: return time_load_lo_;
      case txreg::kTimeLoadHi: return time_load_hi_;
      case txreg::kSeqNext: return uint32_t(seq_);
      case txreg::kSlotCtrl: return (slot_on_ ? 1u : 0u) | (slot_.jitter ? 2u : 0u) | (uint32_t(slot_.width) << 8);
      case txreg::kSlotStartLo: return uint32_t(slot_.start);
      case txreg::kSlotStartHi: return uint32_t(slot_.start >> 32) & 0xFF;
      case txreg::kSlotPeriod: return slot_.period;
      case txreg::kSlotCorr: return slot_.corr;
      case txreg::kSlotJitterSeed: return slot_.seed;
      case txreg::kSlotNextLo: return slot_on_ ? uint32_t(in.slot_next) : 0;
      case txreg::kSlotNextHi: return slot_next_hi_;
      case txreg::kTestCtrl: return uint32_t(mode_) | (active ? txreg::kTestActive : 0);
      case txreg::kTestCw: return test_cw_;
      case txreg::kTestPn: return test_pn_;
      case txreg::kTestRepeat: return test_interval_;
      case txreg::kQueueStatus: return uint32_t(queue_.size());
      case txreg::kRecStatus:
        if (recs_.empty()) return 0;
        return 1u | (uint32_t(recs_.front().status) << 1) | (uint32_t(recs_.front().buffer) << 4) |
               (uint32_t(recs_.front().seq) << 8);
      case txreg::kRecTsLo: return recs_.empty() ? 0 : uint32_t(recs_.front().ts);
      case txreg::kRecTsHi: return recs_.empty() ? 0 : uint32_t((recs_.front().ts >> 32) & 0xFF);
      default:
        if (is_staging(off)) return staging_.get(off) & rw_mask(off);
        return 0;
    }
  }
};

}  // namespace host
