// Cycle model of the host port

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace host {

// Register offsets
constexpr uint32_t kId = 0x000;
constexpr uint32_t kVersion = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kError = 0x018;
constexpr uint32_t kSystimeLo = 0x020;
constexpr uint32_t kSystimeHi = 0x024;
constexpr uint32_t kTimeLoadLo = 0x028;
constexpr uint32_t kTimeLoadHi = 0x02C;
constexpr uint32_t kTimeLoad = 0x030;
constexpr uint32_t kSeqNext = 0x034;
constexpr uint32_t kDTiming = 0x100;
constexpr uint32_t kDTimeLo = 0x104;
constexpr uint32_t kDTimeHi = 0x108;
constexpr uint32_t kDSlotOffset = 0x10C;
constexpr uint32_t kDFrame = 0x110;
constexpr uint32_t kDPhy = 0x114;
constexpr uint32_t kDPreamble = 0x118;
constexpr uint32_t kDSts = 0x11C;
constexpr uint32_t kDStsKey0 = 0x120;
constexpr uint32_t kDStsIv0 = 0x130;
constexpr uint32_t kDShape = 0x140;
constexpr uint32_t kDAntd = 0x144;
constexpr uint32_t kDTag = 0x148;
constexpr uint32_t kDScrambler = 0x14C;
constexpr uint32_t kDTxEn = 0x150;
constexpr uint32_t kDPaEn = 0x154;
constexpr uint32_t kDLoEn = 0x158;
constexpr uint32_t kDescPush = 0x160;
constexpr uint32_t kQueueStatus = 0x164;
constexpr uint32_t kRecStatus = 0x180;
constexpr uint32_t kRecTsLo = 0x184;
constexpr uint32_t kRecTsHi = 0x188;
constexpr uint32_t kRecPop = 0x18C;
constexpr uint32_t kTxBuf0 = 0x800;
constexpr uint32_t kTxBuf1 = 0xC00;

// ERROR bits
constexpr uint32_t kErrPushInvalid = 1u << 0;
constexpr uint32_t kErrPushFull = 1u << 1;
constexpr uint32_t kErrTimeLoadBusy = 1u << 2;
constexpr uint32_t kErrBufOwned = 1u << 3;
constexpr uint32_t kErrBadAccess = 1u << 4;
constexpr uint32_t kErrRecordOvf = 1u << 5;
constexpr uint32_t kErrUnderrun = 1u << 6;

// IRQ_STATUS bits
constexpr uint32_t kIrqDone = 1u << 0;
constexpr uint32_t kIrqLate = 1u << 1;
constexpr uint32_t kIrqError = 1u << 2;

constexpr int kQueueDepth = 4;
constexpr int kRecordDepth = 8;
constexpr int kRecFlushed = 3;
constexpr int kRecLate = 1;
constexpr uint64_t kTimeMask = (uint64_t{1} << 40) - 1;

// Writable bits of each read-write register, 0 for others
inline uint32_t rw_mask(uint32_t off) {
  switch (off) {
    case kIrqEnable: return 0x7;
    case kTimeLoadLo: return 0xFFFFFFF0u;
    case kTimeLoadHi: return 0xFF;
    case kSeqNext: return 0xFF;
    case kDTiming: return 0x3;
    case kDTimeLo: return 0xFFFFFFFFu;
    case kDTimeHi: return 0xFF;
    case kDSlotOffset: return 0xFFFFFFFFu;
    case kDFrame: return 0x113FF;
    case kDPhy: return 0xFF1F13;
    case kDPreamble: return 0x7FF;
    case kDSts: return 0x33;
    case kDShape: return 0x3F01;
    case kDAntd: return 0xFFFF;
    case kDTag: return 0xFFFF;
    case kDScrambler: return 0x7FFF;
    case kDTxEn:
    case kDPaEn:
    case kDLoEn: return 0x0FFF0FFF;
    default:
      if (off >= kDStsKey0 && off <= 0x138) return 0xFFFFFFFFu;
      return 0;
  }
}

inline bool is_staging(uint32_t off) { return off >= kDTiming && off <= kDLoEn && rw_mask(off) != 0; }

inline bool mapped(uint32_t off) {
  switch (off) {
    case kId: case kVersion: case kCtrl: case kStatus: case kIrqStatus: case kIrqEnable:
    case kError: case kSystimeLo: case kSystimeHi: case kTimeLoad: case kDescPush:
    case kQueueStatus: case kRecStatus: case kRecTsLo: case kRecTsHi: case kRecPop:
      return true;
    default: return rw_mask(off) != 0;
  }
}

// A descriptor as the staging words hold it
struct Staging {
  std::array<uint32_t, 0x60 / 4> word{};  // 0x100 to 0x15C
  uint32_t& at(uint32_t off) { return word[(off - kDTiming) / 4]; }
  uint32_t get(uint32_t off) const { return word[(off - kDTiming) / 4]; }
  int buffer() const { return (get(kDFrame) >> 12) & 1; }

  bool valid() const {
    uint32_t timing = get(kDTiming) & 3;
    uint32_t psdu = get(kDFrame) & 0x3FF;
    bool autohdr = (get(kDFrame) >> 16) & 1;
    uint32_t phy = get(kDPhy);
    uint32_t r = get(kDPreamble) & 0x7FF;
    if (timing >= 2) return false;
    if (psdu == 1 || (autohdr && psdu >= 1 && psdu <= 4)) return false;
    if ((phy & 3) == 3 || ((phy >> 8) & 0x1F) > 17 || ((phy >> 16) & 0xFF) == 0) return false;
    if (r < 16 || r > 1024) return false;
    if ((get(kDSts) & 3) != 0 || ((get(kDSts) >> 4) & 3) == 3) return false;
    if ((get(kDScrambler) & 0x7FFF) == 0) return false;
    return true;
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
    put(get(kDTiming) & 3, 2);
    put(get(kDTimeHi) & 0xFF, 8);
    put(get(kDTimeLo), 32);
    put(get(kDSlotOffset), 32);
    put((get(kDFrame) >> 12) & 1, 1);
    put(get(kDFrame) & 0x3FF, 10);
    put((get(kDFrame) >> 16) & 1, 1);
    put(get(kDTag) & 0xFFFF, 16);
    put(get(kDPhy) & 3, 2);
    put((get(kDPhy) >> 4) & 1, 1);
    put(get(kDPreamble) & 0x7FF, 11);
    put((get(kDPhy) >> 8) & 0x1F, 5);
    put((get(kDPhy) >> 16) & 0xFF, 8);
    put(get(kDSts) & 3, 2);
    put((get(kDSts) >> 4) & 3, 2);
    put_words(kDStsKey0, 4);
    put_words(kDStsIv0, 3);
    put(get(kDShape) & 1, 1);
    put((get(kDShape) >> 8) & 0x3F, 6);
    put(get(kDAntd) & 0xFFFF, 16);
    put(get(kDScrambler) & 0x7FFF, 15);
    for (uint32_t off : {kDLoEn, kDPaEn, kDTxEn}) {
      put(get(off) & 0xFFF, 12);
      put((get(off) >> 16) & 0xFFF, 12);
    }
    return bits;
  }
};

struct Record {
  int status = 0;
  int buffer = 0;
  int seq = 0;
  uint64_t ts = 0;
  uint64_t pack() const {
    return (uint64_t(status & 7) << 49) | (uint64_t(buffer & 1) << 48) | (uint64_t(seq & 0xFF) << 40) |
           (ts & kTimeMask);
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
  bool rec_valid = false;
  Record rec;
  bool underrun = false;
  int afe_en = 0;
  bool rd_en = false;
  int rd_sel = 0;
  int rd_addr = 0;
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
};

// Events the bench counts to show that a rule was exercised
struct Seen {
  long bad_access = 0, buf_owned = 0, push_full = 0, push_invalid = 0, push_ok = 0;
  long push_full_at_pop = 0, time_load_taken = 0, time_load_busy = 0, seq_write_at_pop = 0;
  long w1c_meets_set = 0, pop_meets_write = 0, pop_meets_write_full = 0, overflow = 0, flush_records = 0, flush_at_pop = 0;
  long read_waits = 0, narrow_writes = 0, word_writes_then_read = 0, reset_held = 0, irq_high = 0;
  long abort_pulses = 0, flush_with_abort = 0;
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

  Out cycle(const In& in) {
    Out o;
    const bool busy = !queue_.empty() || in.tx_busy;

    // Outputs held in flops
    o.irq = (irq_status_ & irq_enable_) != 0;
    o.abort = abort_q_;
    o.desc_valid = !queue_.empty();
    o.desc = queue_.empty() ? std::vector<bool>(467, false) : queue_.front().pack();
    o.seq = seq_;
    if (builder_q_) {
      o.buf_rd_data = mem[builder_sel_][builder_addr_];
      o.buf_rd_known = known[builder_sel_][builder_addr_];
    }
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
          err_set |= kErrBadAccess;
          start_error(o);
          seen.bad_access++;
        } else if (is_buf && (dp_.owned_ap || refs_[sel] != 0)) {
          err_set |= kErrBufOwned;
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
        } else if (dp_.write) {
          if (off == kDescPush) {
            if (queue_.size() == kQueueDepth) {
              err_set |= kErrPushFull;
              start_error(o);
              seen.push_full++;
              if (in.desc_pop) seen.push_full_at_pop++;
            } else if (!staging_.valid()) {
              err_set |= kErrPushInvalid;
              start_error(o);
              seen.push_invalid++;
            } else {
              push = true;
              seen.push_ok++;
            }
          } else if (off == kTimeLoad) {
            if (busy) {
              err_set |= kErrTimeLoadBusy;
              seen.time_load_busy++;
            } else {
              o.time_load = true;
              o.time_load_value = (uint64_t(time_load_hi_) << 32) | time_load_lo_;
              seen.time_load_taken++;
            }
          } else if (off == kCtrl) {
            ctrl_abort = in.hwdata & 1;
            ctrl_flush = (in.hwdata >> 1) & 1;
          } else if (off == kRecPop) {
            rec_pop = true;
          } else if (off == kSeqNext) {
            seq_written = true;
            seq_value = in.hwdata & 0xFF;
            if (in.desc_pop) seen.seq_write_at_pop++;
          } else {
            reg_writes.push_back({off, in.hwdata});
          }
        } else {
          o.hrdata = read_reg(off, in, busy);
          if (off == kSystimeLo) systime_read = true;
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

    // Record source
    const bool pend_was_empty = pend_.empty();
    const bool flush_write = !pend_.empty() && !(abort_first_ && in.rec_valid);
    o.rec_ready = pend_.empty() || abort_first_;
    const bool fc_write = in.rec_valid && o.rec_ready;
    bool rec_write = flush_write || fc_write;
    Record rec = in.rec;
    if (flush_write) {
      rec = Record{};
      rec.status = kRecFlushed;
      rec.buffer = pend_.front();
      seen.flush_records++;
    }
    const bool pop_effective = rec_pop && !recs_.empty();
    if (rec_pop && rec_write) seen.pop_meets_write++;
    if (rec_pop && rec_write && recs_.size() == kRecordDepth) seen.pop_meets_write_full++;
    bool stored = false;
    if (rec_write) {
      if (recs_.size() < kRecordDepth || pop_effective) {
        stored = true;
      } else {
        err_set |= kErrRecordOvf;
        seen.overflow++;
      }
    }
    if (stored) irq_set |= kIrqDone;
    if (stored && rec.status == kRecLate) irq_set |= kIrqLate;
    if (in.underrun) err_set |= kErrUnderrun;
    if (err_set) irq_set |= kIrqError;

    // Status registers, set wins
    for (auto& w : reg_writes) {
      if (w.first == kIrqStatus && (irq_status_ & w.second & 7 & irq_set)) seen.w1c_meets_set++;
      if (w.first == kError && (error_ & w.second & 0x7F & err_set)) seen.w1c_meets_set++;
    }
    uint32_t irq_status_next = irq_status_, error_next = error_;
    for (auto& w : reg_writes) {
      if (w.first == kIrqStatus) irq_status_next &= ~w.second;
      if (w.first == kError) error_next &= ~w.second;
    }
    irq_status_next = (irq_status_next | irq_set) & 7;
    error_next = (error_next | err_set) & 0x7F;

    // Record FIFO
    if (pop_effective) recs_.pop_front();
    if (stored) recs_.push_back(rec);

    // References
    if (push) refs_[staging_.buffer()]++;
    if (rec_write) refs_[rec.buffer]--;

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
    if (in.desc_pop) seq_ = (seq_ + 1) & 0xFF;
    if (seq_written) seq_ = seq_value;

    // Plain registers
    for (auto& w : reg_writes) {
      if (is_staging(w.first)) staging_.at(w.first) = w.second & rw_mask(w.first);
      if (w.first == kIrqEnable) irq_enable_ = w.second & 7;
      if (w.first == kTimeLoadLo) time_load_lo_ = w.second & 0xFFFFFFF0u;
      if (w.first == kTimeLoadHi) time_load_hi_ = w.second & 0xFF;
    }
    irq_status_ = irq_status_next;
    error_ = error_next;
    if (systime_read) systime_hi_ = (in.time >> 32) & 0xFF;
    if (ctrl_abort) seen.abort_pulses++;
    abort_q_ = ctrl_abort;
    flush_q_ = ctrl_flush;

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
  }

  uint32_t read_reg(uint32_t off, const In& in, bool busy) const {
    switch (off) {
      case kId: return 0x414C5558;
      case kVersion: return 0x00010000;
      case kStatus:
        return (busy ? 1u : 0u) | (uint32_t(queue_.size()) << 1) | (uint32_t(recs_.size()) << 4) |
               (uint32_t(in.afe_en & 7) << 8) | (refs_[0] ? 1u << 11 : 0) | (refs_[1] ? 1u << 12 : 0);
      case kIrqStatus: return irq_status_;
      case kIrqEnable: return irq_enable_;
      case kError: return error_;
      case kSystimeLo: return uint32_t(in.time);
      case kSystimeHi: return systime_hi_;
      case kTimeLoadLo: return time_load_lo_;
      case kTimeLoadHi: return time_load_hi_;
      case kSeqNext: return uint32_t(seq_);
      case kQueueStatus: return uint32_t(queue_.size());
      case kRecStatus:
        if (recs_.empty()) return 0;
        return 1u | (uint32_t(recs_.front().status) << 1) | (uint32_t(recs_.front().buffer) << 4) |
               (uint32_t(recs_.front().seq) << 8);
      case kRecTsLo: return recs_.empty() ? 0 : uint32_t(recs_.front().ts);
      case kRecTsHi: return recs_.empty() ? 0 : uint32_t((recs_.front().ts >> 32) & 0xFF);
      default:
        if (is_staging(off)) return staging_.get(off);
        return 0;
    }
  }
};

}  // namespace host
