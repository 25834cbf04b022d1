// Poll event monitor of the receiver bench

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "al_uwb_rx_regs.h"

namespace rxtb {

struct Window;
struct Record;
class Bench;

// Event port and bus of one cycle, sampled before the clock edge
struct PollPins {
  bool reset = false;    // i_rst_n low
  bool defined = true;   // outputs defined, so not the first reset cycle before its edge
  bool valid = false;
  bool match = false;
  uint64_t time = 0;
  uint32_t cfo = 0;      // 12 bits as driven
  bool hsel = false;
  uint32_t haddr = 0;
  uint32_t htrans = 0;
  bool hwrite = false;
  uint32_t hsize = 0;
  uint32_t hwdata = 0;
  bool hready = false;
  bool hresp = false;
  uint32_t hrdata = 0;
};

struct PollEvent {
  uint64_t cycle = 0;
  bool match = false;
  uint64_t time = 0;
  uint32_t cfo = 0;       // 12 bits
  uint64_t start = 0;     // data phase of the window's start
  bool enabled = false;   // W_POLL.ENABLE as the start latched it
  bool stored = false;    // the record found room in the FIFO
};

// One cycle of a Verilated receiver top
template <class Top>
PollPins poll_pins(const Top& top, bool defined) {
  PollPins p;
  p.reset = top.i_rst_n == 0;
  p.defined = defined;
  p.valid = top.o_poll_valid != 0;
  p.match = top.o_poll_match != 0;
  p.time = top.o_poll_time;
  p.cfo = top.o_poll_cfo;
  p.hsel = top.i_hsel != 0;
  p.haddr = top.i_haddr;
  p.htrans = top.i_htrans;
  p.hwrite = top.i_hwrite != 0;
  p.hsize = top.i_hsize;
  p.hwdata = top.i_hwdata;
  p.hready = top.i_hready != 0;
  p.hresp = top.o_hresp != 0;
  p.hrdata = top.o_hrdata;
  return p;
}

inline int cfo_value(uint32_t bits) { return bits >= 2048 ? static_cast<int>(bits) - 4096 : static_cast<int>(bits); }

// Event checks from the bus alone, so that they hold in every case. The watch follows the taken
// starts, the record FIFO and W_POLL, and compares every record register read with the event
// that wrote the head record.
class PollWatch {
 public:
  void set_report(std::function<void(const std::string&)> report) { report_ = std::move(report); }
  void step(uint64_t cycle, const PollPins& pins);

  const std::vector<PollEvent>& events() const { return events_; }
  std::vector<PollEvent> between(uint64_t after, uint64_t upto) const;  // events with after < cycle <= upto
  uint64_t starts() const { return starts_; }
  uint64_t checked_reads() const { return checked_reads_; }
  uint32_t filter() const { return filter_; }

 private:
  struct DataPhase {
    bool active = false;
    uint32_t addr = 0;
    bool write = false;
    uint32_t size = 0;
  };

  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void check_read(uint64_t cycle, uint32_t addr, uint32_t value);

  std::function<void(const std::string&)> report_;
  DataPhase data_;
  bool open_ = false;
  uint64_t open_start_ = 0;
  bool open_enabled_ = false;
  uint32_t filter_ = 0;
  std::deque<PollEvent> fifo_;
  uint64_t changed_ = 0;
  uint64_t starts_ = 0;
  uint64_t checked_reads_ = 0;
  std::vector<PollEvent> events_;
};

// Window checks, called by the host driver for every window it ends
void check_poll_window(Bench& b, const Window& w);
void check_poll_record(Bench& b, const Window& w, const Record& r);

}  // namespace rxtb
