// Poll event monitor of the receiver bench

#include "rx_pollwatch.h"

#include <cinttypes>
#include <cstdarg>
#include <cstdio>

#include "al_uwb_rx_regs.h"
#include "rx_bench.h"
#include "rx_host.h"

namespace rxtb {

namespace {

constexpr uint32_t kTransNonSeq = 2;
constexpr uint32_t kWordSize = 2;
constexpr uint32_t kCfoBits = 0xFFF;

}  // namespace

void PollWatch::fail(const char* format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  if (report_) report_(text);
}

std::vector<PollEvent> PollWatch::between(uint64_t after, uint64_t upto) const {
  std::vector<PollEvent> found;
  for (const PollEvent& e : events_) {
    if (e.cycle > after && e.cycle <= upto) found.push_back(e);
  }
  return found;
}

void PollWatch::step(uint64_t cycle, const PollPins& p) {
  // Outputs read 0 outside an event and in reset
  if (p.defined && !p.valid && (p.match || p.time != 0 || p.cfo != 0))
    fail("o_poll_valid low with o_poll_match %d, o_poll_time 0x%010" PRIx64 ", o_poll_cfo 0x%03x", p.match, p.time,
         p.cfo);
  if (p.defined && p.reset && p.valid) fail("o_poll_valid high in reset");

  // Data phase that ends in this cycle
  bool done = data_.active && p.hready;
  bool okay = done && !p.hresp;
  uint32_t offset = data_.addr & 0xFFF;
  bool word_write = okay && data_.write && data_.size == kWordSize;

  // Event of the open window, ahead of a start in the same cycle
  bool event = p.defined && p.valid && !p.reset;
  PollEvent e;
  if (event) {
    e.cycle = cycle;
    e.match = p.match;
    e.time = p.time;
    e.cfo = p.cfo & kCfoBits;
    if (!open_) {
      fail("o_poll_valid with no window open, the last taken start in cycle %" PRIu64, open_start_);
    } else {
      e.start = open_start_;
      e.enabled = open_enabled_;
      open_ = false;
    }
    if (e.match && !e.enabled) fail("o_poll_match set for a window whose start found W_POLL.ENABLE clear");
  }

  // Record FIFO: a pop in the cycle of a record frees the entry that the record takes
  if (word_write && offset == AL_RX_REC_POP_OFFSET && !fifo_.empty()) {
    fifo_.pop_front();
    changed_ = cycle;
  }
  if (event) {
    e.stored = fifo_.size() < AL_RX_RECORD_DEPTH;
    if (e.stored) fifo_.push_back(e);
    changed_ = cycle;
    events_.push_back(e);
  }

  // Filter register and taken starts
  if (word_write && offset == AL_RX_W_POLL_OFFSET) filter_ = p.hwdata & (AL_RX_W_POLL_ENABLE | AL_RX_W_POLL_OFFSET_MASK);
  if (word_write && offset == AL_RX_CTRL_OFFSET && (p.hwdata & AL_RX_CTRL_START)) {
    if (open_) fail("start taken while the window started in cycle %" PRIu64 " has had no poll event", open_start_);
    open_ = true;
    open_start_ = cycle;
    open_enabled_ = (filter_ & AL_RX_W_POLL_ENABLE) != 0;
    starts_++;
  }

  // Record registers against the head record, away from the cycles in which the FIFO changes
  if (okay && !data_.write && cycle > changed_ + 1) check_read(cycle, offset, p.hrdata);

  // Reset ends a window without a record and clears the records and the filter
  if (p.reset) {
    open_ = false;
    fifo_.clear();
    filter_ = 0;
    changed_ = cycle;
  }

  // Address phase taken in this cycle
  if (p.hready) {
    data_.active = p.hsel && p.htrans >= kTransNonSeq;
    data_.addr = p.haddr;
    data_.write = p.hwrite;
    data_.size = p.hsize;
  }
}

void PollWatch::check_read(uint64_t cycle, uint32_t addr, uint32_t value) {
  bool empty = fifo_.empty();
  const PollEvent head = empty ? PollEvent() : fifo_.front();
  bool wrong = false;
  uint32_t expect = 0;
  uint32_t seen = 0;
  switch (addr) {
    case AL_RX_REC_STATUS_OFFSET:
      seen = value & (AL_RX_REC_POLL | AL_RX_REC_VALID);
      expect = (head.match ? AL_RX_REC_POLL : 0u) | (empty ? 0u : AL_RX_REC_VALID);
      break;
    case AL_RX_REC_TS_LO_OFFSET:
      seen = value;
      expect = static_cast<uint32_t>(head.time);
      break;
    case AL_RX_REC_TS_HI_OFFSET:
      seen = value & AL_RX_REC_TS_HI_MASK;
      expect = static_cast<uint32_t>(head.time >> 32);
      break;
    case AL_RX_REC_CFO_OFFSET:
      seen = value & AL_RX_REC_CFO_MASK;
      expect = head.cfo;
      break;
    default:
      return;
  }
  checked_reads_++;
  wrong = seen != expect;
  if (wrong)
    fail("record register 0x%03x reads 0x%08x in cycle %" PRIu64 ", the poll event of cycle %" PRIu64
         " gives 0x%08x",
         addr, seen, cycle, head.cycle, expect);
}

// Window checks

void check_poll_window(Bench& b, const Window& w) {
  if (!w.taken || !w.ended) return;
  std::vector<PollEvent> found = b.poll_watch().between(w.c_d, w.c_e + 1);
  if (found.size() != 1) {
    b.fail("window started in cycle %" PRIu64 " and ended by cycle %" PRIu64 " has %zu poll events, expected 1",
           w.c_d, w.c_e, found.size());
    return;
  }
  if (w.c_e_exact && found[0].cycle != w.c_e + 1)
    b.fail("poll event in cycle %" PRIu64 ", expected the record's cycle %" PRIu64, found[0].cycle, w.c_e + 1);
}

void check_poll_record(Bench& b, const Window& w, const Record& r) {
  std::vector<PollEvent> found = b.poll_watch().between(w.c_d, w.c_e + 1);
  if (found.size() != 1) return;
  const PollEvent& e = found[0];
  bool poll = (r.words[0] & AL_RX_REC_POLL) != 0;
  uint32_t cfo = r.words[4] & AL_RX_REC_CFO_MASK;
  if (e.match != poll || e.time != r.ts || e.cfo != cfo)
    b.fail("poll event of cycle %" PRIu64 " (match %d, time 0x%010" PRIx64 ", CFO %d) differs from its record "
           "(POLL %d, timestamp 0x%010" PRIx64 ", CFO %d)",
           e.cycle, e.match, e.time, cfo_value(e.cfo), poll, r.ts, cfo_value(cfo));
}

}  // namespace rxtb
