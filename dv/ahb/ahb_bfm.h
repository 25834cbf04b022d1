// AHB-Lite bus-functional model

#pragma once

#include <cstdint>
#include <functional>
#include <random>
#include <vector>

namespace ahb {

enum Trans : uint8_t { kIdle = 0, kBusy = 1, kNonSeq = 2, kSeq = 3 };

// What the master does with a beat in address phase when the data phase ahead of it ends in ERROR
enum Cancel : uint8_t { kKeep = 0, kCancelRetry = 1, kCancelDrop = 2 };

constexpr uint32_t kAddrMask = 0xFFF;
constexpr uint32_t kBufferBase = 0x800;

struct Beat {
  uint8_t trans = kNonSeq;
  uint32_t addr = 0;
  bool write = false;
  uint8_t size = 2;
  uint32_t wdata = 0;
  bool sel = true;
  int other_waits = 0;  // wait states another slave inserts in this beat's data phase when sel is low
  bool other_error = false;  // another slave ends this beat's data phase with ERROR when sel is low
  // Cancel in the second ERROR cycle ahead: HTRANS IDLE, with the address and control below if moved
  uint8_t cancel = kKeep;
  bool cancel_moved = false;
  uint32_t cancel_addr = 0;
  bool cancel_write = false;
  uint8_t cancel_size = 2;
  // Results
  uint32_t rdata = 0;
  bool error = false;
  int waits = 0;
  uint64_t addr_cycle = 0;
  uint64_t data_cycle = 0;  // last cycle of the data phase, the second of an ERROR's two cycles
  bool cancelled = false;
  uint64_t cancel_cycle = 0;  // the IDLE address phase; a dropped beat has no data phase
};

// Build single beats of a transfer
inline Beat read_beat(uint32_t addr, uint8_t size = 2) {
  Beat beat;
  beat.addr = addr;
  beat.size = size;
  return beat;
}

inline Beat write_beat(uint32_t addr, uint32_t data, uint8_t size = 2) {
  Beat beat;
  beat.addr = addr;
  beat.write = true;
  beat.size = size;
  beat.wdata = data;
  return beat;
}

// Master of one bus, a base of the bench that supplies tick(), cycle(), rng(), fail() and top_.
// The bus ends in one slave port, or in a decoder whose o_hreadyout is the ready of the slave
// that owns the data phase. Each bench instantiates it in its own source file, beside the
// Verilated header that the test sources do not include.
template <class Bench, class Top>
class Master {
 public:
  void idle(uint64_t cycles);
  void reset_with_transfers(int cycles, std::vector<Beat>& beats);
  void transfer(std::vector<Beat>& beats);
  void stream(const std::function<bool(Beat&)>& next, const std::function<void(const Beat&, size_t)>& done);
  bool write(uint32_t addr, uint32_t data, uint8_t size = 2);
  uint32_t read(uint32_t addr, bool* error = nullptr, uint8_t size = 2);
  void expect_write(uint32_t addr, uint32_t data, bool error, const char* what);
  uint32_t expect_read(uint32_t addr, bool error, const char* what);
  const Beat& last_beat() const { return last_beat_; }

  // Wait states of other slaves, seen on i_hready while this one does not own the data phase
  void set_other_waits(double probability) { other_wait_ = probability; }

  // IDLE or BUSY beats ahead of some writes, and SEQ in place of NONSEQ
  void set_random_idle(bool on) { random_idle_ = on; }

  // Address bits driven on i_haddr, wider than a slave's offset where a decoder picks the slave
  void set_address_mask(uint32_t mask) { address_mask_ = mask; }

  // Wait states that writes to one register may take
  void set_write_waits(uint32_t addr, int waits) {
    waited_addr_ = addr & kAddrMask;
    write_waits_ = waits;
  }

  // Reset for some cycles from a given cycle, driven by the idle cycles and transfers that span it
  void plan_reset(uint64_t start, uint64_t cycles) {
    reset_from_ = start;
    reset_to_ = start + cycles;
  }

 protected:
  void sample_bus();
  void check_protocol();

 private:
  Bench& bench() { return static_cast<Bench&>(*this); }
  Top& port() { return *bench().top_; }
  void check_waits(const Beat& b);
  void drive_planned_reset();

  double other_wait_ = 0.0;
  bool random_idle_ = false;
  uint32_t address_mask_ = kAddrMask;
  uint32_t waited_addr_ = ~0u;
  int write_waits_ = 0;
  bool dp_ours_ = false;    // the data phase in progress belongs to this slave
  bool dp_active_ = false;  // a NONSEQ or SEQ data phase is in progress
  bool error_first_ = false;
  bool hready_ = true;
  int release_after_accepts_ = -1;
  int other_hold_ = 0;
  bool other_error_ = false;
  uint64_t reset_from_ = 0;
  uint64_t reset_to_ = 0;
  uint32_t sampled_rdata_ = 0;
  bool sampled_resp_ = false;
  Beat last_beat_;
};

template <class Bench, class Top>
void Master<Bench, Top>::idle(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) {
    port().i_hsel = 0;
    port().i_htrans = kIdle;
    drive_planned_reset();
    bench().tick();
    if (hready_) {
      dp_ours_ = false;
      dp_active_ = false;
      other_error_ = false;
    }
  }
}

// The first address phase of beats falls in the last reset cycle, and reset ends once it is taken
template <class Bench, class Top>
void Master<Bench, Top>::reset_with_transfers(int cycles, std::vector<Beat>& beats) {
  port().i_rst_n = 0;
  idle(static_cast<uint64_t>(cycles > 1 ? cycles - 1 : 0));
  release_after_accepts_ = 1;
  transfer(beats);
  if (release_after_accepts_ != -1) bench().fail("address phase in the last reset cycle was not taken");
  release_after_accepts_ = -1;
  port().i_rst_n = 1;
}

template <class Bench, class Top>
void Master<Bench, Top>::transfer(std::vector<Beat>& beats) {
  size_t next = 0;
  stream(
      [&](Beat& beat) {
        if (next >= beats.size()) return false;
        beat = beats[next++];
        return true;
      },
      [&](const Beat& beat, size_t index) { beats[index] = beat; });
}

// Address phases come from next until it returns false; done gets each beat after its data phase,
// and a dropped beat right after the ERROR that cancelled it
template <class Bench, class Top>
void Master<Bench, Top>::stream(const std::function<bool(Beat&)>& next,
                                const std::function<void(const Beat&, size_t)>& done) {
  Beat addr_beat;
  Beat data_beat;
  bool have_addr = next(addr_beat);
  bool have_data = false;
  size_t addr_index = 0;
  size_t data_index = 0;
  bool data_in_reset = false;
  bool error_second = false;
  while (have_addr || have_data) {
    bool cancel = error_second && have_addr && addr_beat.cancel != kKeep && !addr_beat.cancelled;
    if (have_addr) {
      port().i_hsel = addr_beat.sel;
      port().i_haddr = addr_beat.addr & address_mask_;
      port().i_htrans = addr_beat.trans;
      port().i_hwrite = addr_beat.write;
      port().i_hsize = addr_beat.size;
      port().i_hburst = (addr_beat.trans == kSeq || addr_beat.trans == kBusy) ? 1 : 0;
      port().i_hprot = 3;
    } else {
      port().i_hsel = 0;
      port().i_htrans = kIdle;
    }

    // Cancel the waiting transfer in the second ERROR cycle, the one cycle in which
    // AHB-Lite lets the master change HTRANS, and with IDLE also the address and control
    if (cancel) {
      port().i_htrans = kIdle;
      port().i_hburst = 0;
      if (addr_beat.cancel_moved) {
        port().i_haddr = addr_beat.cancel_addr & address_mask_;
        port().i_hwrite = addr_beat.cancel_write;
        port().i_hsize = addr_beat.cancel_size;
      }
    }

    if (have_data && data_beat.write) {
      port().i_hwdata = data_beat.wdata;
    } else {
      port().i_hwdata = static_cast<uint32_t>(bench().rng()());
    }

    drive_planned_reset();
    if (port().i_rst_n == 0 && have_data) data_in_reset = true;
    bench().tick();
    if (have_data && !hready_) data_beat.waits++;
    error_second = have_data && !hready_ && sampled_resp_;
    if (!hready_) continue;

    // Leave reset once the planned address phase has been taken
    if (release_after_accepts_ > 0 && have_addr && !cancel && --release_after_accepts_ == 0) {
      port().i_rst_n = 1;
      release_after_accepts_ = -1;
    }

    if (have_data) {
      data_beat.rdata = sampled_rdata_;
      data_beat.error = sampled_resp_;
      data_beat.data_cycle = bench().cycle() - 1;
      last_beat_ = data_beat;
      if (data_beat.sel && !data_in_reset) check_waits(data_beat);
      data_in_reset = false;
      done(data_beat, data_index);
    }

    // The IDLE took the address phase, and its own zero-wait data phase follows
    if (cancel) {
      addr_beat.cancelled = true;
      addr_beat.cancel_cycle = bench().cycle() - 1;
      have_data = false;
      dp_ours_ = addr_beat.sel;
      dp_active_ = false;
      other_error_ = false;
      other_hold_ = 0;
      if (addr_beat.cancel == kCancelDrop) {
        done(addr_beat, addr_index);
        addr_index++;
        addr_beat = Beat();
        have_addr = next(addr_beat);
      }
      continue;
    }

    have_data = have_addr;
    data_index = addr_index;
    if (have_addr) {
      addr_beat.addr_cycle = bench().cycle() - 1;
      data_beat = addr_beat;
      dp_ours_ = addr_beat.sel;
      dp_active_ = addr_beat.trans == kNonSeq || addr_beat.trans == kSeq;
      other_error_ = !dp_ours_ && dp_active_ && addr_beat.other_error;
      other_hold_ = !dp_ours_ && dp_active_ ? addr_beat.other_waits + (other_error_ ? 1 : 0) : 0;
      addr_index++;
      addr_beat = Beat();
      have_addr = next(addr_beat);
    } else {
      dp_ours_ = false;
      dp_active_ = false;
      other_error_ = false;
    }
  }
}

template <class Bench, class Top>
bool Master<Bench, Top>::write(uint32_t addr, uint32_t data, uint8_t size) {
  std::vector<Beat> beats;
  if (random_idle_ && bench().rng()() % 4 == 0) {
    Beat idle_beat;
    idle_beat.trans = bench().rng()() % 2 ? kIdle : kBusy;
    beats.push_back(idle_beat);
  }
  Beat beat = write_beat(addr, data, size);
  if (random_idle_ && bench().rng()() % 2) beat.trans = kSeq;
  beats.push_back(beat);
  transfer(beats);
  return !beats.back().error;
}

template <class Bench, class Top>
uint32_t Master<Bench, Top>::read(uint32_t addr, bool* error, uint8_t size) {
  std::vector<Beat> beats = {read_beat(addr, size)};
  transfer(beats);
  if (error) *error = beats[0].error;
  return beats[0].rdata;
}

template <class Bench, class Top>
void Master<Bench, Top>::expect_write(uint32_t addr, uint32_t data, bool error, const char* what) {
  bool ok = write(addr, data);
  if (ok == error)
    bench().fail("%s: write 0x%03x expected %s, got %s", what, addr, error ? "ERROR" : "OKAY", ok ? "OKAY" : "ERROR");
}

template <class Bench, class Top>
uint32_t Master<Bench, Top>::expect_read(uint32_t addr, bool error, const char* what) {
  bool got_error = false;
  uint32_t value = read(addr, &got_error);
  if (got_error != error)
    bench().fail("%s: read 0x%03x expected %s, got %s", what, addr, error ? "ERROR" : "OKAY",
                 got_error ? "ERROR" : "OKAY");
  return value;
}

// Settle i_hready with the clock low and sample the response; the ready this slave
// sees is its own only while it owns the data phase
template <class Bench, class Top>
void Master<Bench, Top>::sample_bus() {
  bool other_ready = other_wait_ <= 0.0 || std::uniform_real_distribution<double>(0, 1)(bench().rng()) >= other_wait_;
  bool other_resp = false;
  if (dp_ours_) {
    port().eval();
    hready_ = port().o_hreadyout != 0;
  } else if (other_hold_ > 0) {
    other_hold_--;
    hready_ = false;
    other_resp = other_error_ && other_hold_ == 0;
  } else {
    hready_ = other_error_ || other_ready;
    other_resp = other_error_;
  }
  port().i_hready = hready_;
  port().eval();
  sampled_rdata_ = port().o_hrdata;
  sampled_resp_ = other_error_ && !dp_ours_ ? other_resp : port().o_hresp != 0;

  // Forget an ERROR cut by reset, because the held transfer is answered again from its start
  if (port().i_rst_n == 0) error_first_ = false;
}

template <class Bench, class Top>
void Master<Bench, Top>::check_protocol() {
  if (!dp_ours_) {
    error_first_ = false;
    return;
  }
  bool ready = port().o_hreadyout != 0;
  bool resp = port().o_hresp != 0;
  if (error_first_) {
    if (!(ready && resp)) bench().fail("ERROR response: second cycle has hreadyout=%d hresp=%d", ready, resp);
    error_first_ = false;
    return;
  }
  if (resp && ready) bench().fail("ERROR response without its first cycle");
  if (resp && !ready) error_first_ = true;
  if (!dp_active_ && (!ready || resp)) bench().fail("IDLE or BUSY transfer not answered with zero-wait OKAY");
}

// Hold reset low over the planned cycles, then release it and drop the plan
template <class Bench, class Top>
void Master<Bench, Top>::drive_planned_reset() {
  if (reset_to_ <= reset_from_) return;
  uint64_t now = bench().cycle();
  port().i_rst_n = now >= reset_from_ && now < reset_to_ ? 0 : 1;
  if (now >= reset_to_) reset_to_ = reset_from_ = 0;
}

// Wait states allowed by the port
template <class Bench, class Top>
void Master<Bench, Top>::check_waits(const Beat& b) {
  bool active = b.trans == kNonSeq || b.trans == kSeq;
  uint32_t offset = b.addr & kAddrMask;
  bool buffer = offset >= kBufferBase;
  int allowed = b.write && offset == waited_addr_ ? write_waits_ : 0;
  if (!active && (b.waits != 0 || b.error)) bench().fail("IDLE or BUSY beat got waits or ERROR");
  if (active && b.error && b.waits != 1 + allowed)
    bench().fail("ERROR response to 0x%03x took %d low cycles, expected %d", b.addr, b.waits, 1 + allowed);
  if (active && !b.error && !buffer && b.waits != allowed)
    bench().fail("register access 0x%03x took %d wait states, expected %d", b.addr, b.waits, allowed);
  if (active && !b.error && buffer && b.write && b.size < 2 && b.waits != 1)
    bench().fail("sub-word buffer write took %d wait states, not 1", b.waits);
  if (active && !b.error && buffer && b.waits > 1) bench().fail("buffer access took %d wait states", b.waits);
}

}  // namespace ahb
