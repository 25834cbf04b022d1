// Receiver top-level cases of the host side: starts, buffers, reset and registers

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>

#include "rx_cases.h"

namespace rxtb {

namespace {

std::shared_ptr<ChannelSource> quiet_noise(Bench& b, uint64_t seed) {
  Air air;
  air.send_frame = false;
  air.noise = true;
  air.ebn0_db = 8.0;
  air.seed = seed;
  return source_at(b, beacon(128, 0, 128, 20, 0, 1, 1), 1, place(b, 0), air);
}

Expect expect_status(int status, bool pop = true) {
  Expect e;
  e.status = status;
  e.pop = pop;
  return e;
}

// A PHR-only beacon received into a buffer that stays held
void receive_held(Host& h, int code) {
  Bench& b = h.bench();
  Beacon x;
  x.desc = beacon(128, 1, 128, 0, code, 0x05, seed_of(b));
  x.air.tau = 64.0 * fraction(b);
  x.open_to_first = -40 * kSym;
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, 1, p, x.air);
  b.set_source(source);
  Window w = h.start(window_at(x.desc, p, x.open_to_first));
  h.watch(w, end_limit(b, *source));
  Expect e;
  e.beacon = source;
  e.pop = false;
  h.finish(w, e);
}

// Starts that are refused, in their order of precedence
void start_refused(Bench& b) {
  Host h(b);
  h.init();
  b.set_source(quiet_noise(b, 3));

  // Invalid configurations on an idle receiver
  WindowConfig good;
  good.timeout = 4 * kSym;
  std::vector<std::pair<WindowConfig, const char*>> invalid;
  auto add = [&](const char* what, auto change) {
    WindowConfig c = good;
    change(c);
    invalid.push_back({c, what});
  };
  add("code 18", [](WindowConfig& c) { c.code = 18; });
  add("code 31", [](WindowConfig& c) { c.code = 31; });
  add("SYMLEN 2", [](WindowConfig& c) { c.symlen = 2; });
  add("SYMLEN 3", [](WindowConfig& c) { c.symlen = 3; });
  add("SFD 0", [](WindowConfig& c) { c.sfd = 0; });
  add("scrambler 0", [](WindowConfig& c) { c.scrambler = 0; });
  add("N 0", [](WindowConfig& c) { c.acq &= ~AL_RX_W_ACQ_SYMBOLS_MASK; });
  add("N_v 0", [](WindowConfig& c) { c.acq &= ~AL_RX_W_ACQ_VERIFY_MASK; });
  add("E 0", [](WindowConfig& c) { c.cir &= ~AL_RX_W_CIR_SYMBOLS_MASK; });
  for (const auto& [c, what] : invalid) h.start_refused(c, AL_RX_ERROR_CONFIG_INVALID, what);
  if (b.rx_en_high_cycles() != 0) b.fail("o_rx_en rose for a refused start");

  // A pending window refuses a start, also an invalid one, and a start in the next cycle
  WindowConfig far = good;
  far.at_time = true;
  far.t_open = b.now() + 30000 * kUnitsPerCycle;
  std::vector<Beat> after = {write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START)};
  Window w = h.start(far, &after);
  if (!after[0].error) b.fail("start in the cycle after a taken start was not refused");
  if (h.read_error(true) != AL_RX_ERROR_START_BUSY) b.fail("start after a start: ERROR is not START_BUSY alone");
  h.start_refused(good, AL_RX_ERROR_START_BUSY, "start while pending");
  h.start_refused(invalid[0].first, AL_RX_ERROR_START_BUSY, "invalid start while pending");

  // The refused writes left the window alone: a stop ends it
  h.inject(write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_STOP));
  h.watch(w, b.cycle() + 2000);
  Expect aborted = expect_status(AL_RX_ABORTED);
  aborted.rise = false;
  h.finish(w, aborted);

  // An open window refuses a start, and a refused write with STOP does not stop it
  w = h.start(good);
  h.set_hook([&](Window& now) {
    if (now.phase_now == kPhaseSearch && b.cycle() == now.c_search + 100) {
      h.inject(write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START | AL_RX_CTRL_STOP), [&](const Beat& done) {
        if (!done.error) b.fail("START with STOP during SEARCH was not refused");
      });
    }
  });
  h.watch(w, w.c_t + 2000);
  h.set_hook({});
  h.finish(w, expect_status(AL_RX_TIMEOUT));
  if (h.read_error(true) != AL_RX_ERROR_START_BUSY) b.fail("start while open: ERROR is not START_BUSY alone");

  // A stop that finds no window is ignored, and START with STOP on an idle receiver starts
  b.expect_write(AL_RX_CTRL_OFFSET, AL_RX_CTRL_STOP, false, "stop while idle");
  b.idle(20);
  if (b.expect_read(AL_RX_REC_COUNT_OFFSET, false, "REC_COUNT") != 0) b.fail("stop while idle wrote a record");
  WindowConfig both = good;
  both.extra_ctrl = AL_RX_CTRL_STOP;
  w = h.start(both);
  h.watch(w, w.c_t + 2000);
  h.finish(w, expect_status(AL_RX_TIMEOUT));

  // Both buffers held: NO_BUFFER before CONFIG_INVALID
  receive_held(h, 4);
  receive_held(h, 9);
  h.start_refused(good, AL_RX_ERROR_NO_BUFFER, "start with both buffers held");
  h.start_refused(invalid[2].first, AL_RX_ERROR_NO_BUFFER, "invalid start with both buffers held");

  // Popping the head record frees its buffer for the next window
  Record head = h.read_record();
  if (head.buffer != 0 || head.status != AL_RX_OK) b.fail("head record: %s of buffer %d", status_name(head.status), head.buffer);
  h.pop();
  w = h.start(good);
  if (w.buffer != 0) b.fail("model expected buffer %d after the pop", w.buffer);
  h.watch(w, w.c_t + 2000);
  h.finish(w, expect_status(AL_RX_TIMEOUT, false));
  for (int k = 0; k < 2; k++) h.pop();
}

// Buffer ownership and the hold until the record is popped
void buffer_ownership(Bench& b) {
  Host h(b);
  h.init();

  // Beacon into buffer 0, with host accesses while the window owns it
  Beacon x;
  x.desc = beacon(128, 0, 128, 24, 15, 0x3A, 0x0321);
  x.air.tau = 44.0;
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, 31, p, x.air);
  b.set_source(source);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  std::vector<Beat> after = {read_beat(AL_RX_BUF_OFFSET(0)), read_beat(AL_RX_BUF_OFFSET(1) + 8)};
  Window w = h.start(c, &after);
  if (!after[0].error || after[0].rdata != 0) b.fail("buffer 0 read with its address phase in c_d was served");
  if (after[1].error) b.fail("buffer 1 read during the window got ERROR");
  int owned_errors = 0;
  bool accessed = false;
  h.set_hook([&](Window& now) {
    if (!accessed && now.phase_now == kPhaseData) {
      accessed = true;
      auto check = [&](const Beat& done) {
        if (done.error) owned_errors++;
        if (done.rdata != 0) b.fail("access to an owned buffer read 0x%08x", done.rdata);
      };
      h.inject(read_beat(AL_RX_BUF_OFFSET(0) + 4), check);
      h.inject(write_beat(AL_RX_BUF_OFFSET(0) + 0x3FC, 0xDEADBEEF), check);
      h.inject(read_beat(AL_RX_BUF_OFFSET(0) + 2, 1), check);
    }
  });
  h.watch(w, end_limit(b, *source));
  h.set_hook({});
  if (owned_errors != 3) b.fail("%d of 3 accesses to the owned buffer got ERROR", owned_errors);
  uint32_t error = h.read_error(true);
  if (error != AL_RX_ERROR_BUF_OWNED) b.fail("ERROR reads 0x%02x after owned-buffer accesses", error);

  // Read the PSDU before the pop
  Expect e;
  e.beacon = source;
  e.pop = false;
  h.finish(w, e);

  // Start a window before the pop: it takes buffer 1, and buffer 0 stays readable
  b.set_source(quiet_noise(b, 9));
  WindowConfig t;
  t.timeout = 3 * kSym;
  Window second = h.start(t);
  if (second.buffer != 1) b.fail("model expected buffer %d for the second window", second.buffer);
  std::vector<std::pair<uint64_t, bool>> edge_reads;
  h.set_hook([&](Window& now) {
    uint64_t c_now = b.cycle();
    if (c_now == now.c_search + 10) {
      h.inject(read_beat(AL_RX_BUF_OFFSET(1) + 12), [&](const Beat& done) {
        if (!done.error) b.fail("read of buffer 1 during its window was served");
      });
      h.inject(read_beat(AL_RX_BUF_OFFSET(0) + 0), [&](const Beat& done) {
        if (done.error) b.fail("read of the held buffer 0 got ERROR");
      });
    }

    // Reads of buffer 1 with their address phases around the end
    if (c_now + 3 >= now.c_t && c_now <= now.c_t + 3) {
      h.inject(read_beat(AL_RX_BUF_OFFSET(1) + 16), [&](const Beat& done) {
        edge_reads.push_back({done.addr_cycle, done.error});
      });
    }
  });
  h.watch(second, second.c_t + 2000);
  h.set_hook({});
  for (const auto& [address_phase, got_error] : edge_reads) {
    // The window ends in c_t - 1, so ownership ends in c_t
    bool owned = address_phase <= second.c_t;
    if (got_error != owned)
      b.fail("buffer 1 read with address phase %" PRIu64 " (window end %" PRIu64 ") got %s", address_phase,
             second.c_t - 1, got_error ? "ERROR" : "OKAY");
  }
  h.read_error(true);
  h.finish(second, expect_status(AL_RX_TIMEOUT, false));

  // The head is the beacon's record; after its pop buffer 0 is free again
  Record head = h.read_record();
  if (head.status != AL_RX_OK || head.buffer != 0) b.fail("head record %s of buffer %d", status_name(head.status), head.buffer);
  h.pop();
  h.expect_psdu(0, source->truth().psdu, "PSDU after the pop");
  Record timeout_record = h.read_record();
  if (timeout_record.status != AL_RX_TIMEOUT || timeout_record.buffer != 1)
    b.fail("second record %s of buffer %d", status_name(timeout_record.status), timeout_record.buffer);
  h.pop();

  // A window started after the pop takes buffer 0
  Window third = h.start(t);
  if (third.buffer != 0) b.fail("model expected buffer %d after the pop", third.buffer);
  h.watch(third, third.c_t + 2000);
  h.finish(third, expect_status(AL_RX_TIMEOUT));

  // A start whose data phase is the cycle the record is written takes the other buffer
  Window fourth = h.start(t);
  WindowConfig next = t;
  next.timeout = 4 * kSym;
  next.configure = false;
  uint64_t start_cycle = 0;
  h.set_hook([&](Window& now) {
    if (b.cycle() == now.c_t - 1) {
      h.inject(write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START), [&](const Beat& done) {
        if (done.error) b.fail("start in the record cycle refused");
        start_cycle = done.data_cycle;
      });
    }
  });
  h.configure(next);
  h.watch(fourth, fourth.c_t + 2000);
  h.set_hook({});
  if (start_cycle != fourth.c_t) b.fail("start data phase %" PRIu64 ", planned %" PRIu64, start_cycle, fourth.c_t);
  Window fifth = h.adopt(next, start_cycle, 1);
  Expect te = expect_status(AL_RX_TIMEOUT, false);
  h.finish(fourth, te);
  h.watch(fifth, fifth.c_t + 2000);
  h.finish(fifth, te);
  Record r4 = h.read_record();
  h.pop();
  Record r5 = h.read_record();
  h.pop();
  if (r4.buffer != 0 || r5.buffer != 1) b.fail("records name buffers %d and %d, expected 0 and 1", r4.buffer, r5.buffer);
}

// A blink while a window waits for T_open leaves it pending
void blink_pending(Bench& b) {
  Host h(b);
  h.init();
  Beacon x;
  x.desc = beacon(512, 0, 128, 20, 17, 0x0C, 0x6006);
  x.air.tau = 12.5;
  Placement p = place(b, x.open_to_first);
  p.t_open += 36000 * kUnitsPerCycle;
  p.t_first += 36000 * kUnitsPerCycle;
  auto source = source_at(b, x.desc, 41, p, x.air);
  b.set_source(source);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  c.lead = 400;
  Window w = h.start(c);

  // A blink well ahead and one that ends in c_r - 2
  b.schedule_tx_en(w.c_r - 30000, true);
  b.schedule_tx_en(w.c_r - 10000, false);
  b.schedule_tx_en(w.c_r - 300, true);
  b.schedule_tx_en(w.c_r - 1, false);
  h.watch(w, end_limit(b, *source));
  Expect e;
  e.beacon = source;
  h.finish(w, e);
}

// Reset in mid-frame with accesses in the last reset cycle and the first after it
void reset_mid_frame(Bench& b) {
  Host h(b);
  h.init();

  // One record stored, then a beacon cut by reset in its PHR
  b.set_source(quiet_noise(b, 4));
  WindowConfig t;
  t.timeout = 2 * kSym;
  Window first = h.start(t);
  h.watch(first, first.c_t + 2000);
  h.finish(first, expect_status(AL_RX_TIMEOUT, false));

  Beacon x;
  x.desc = beacon(512, 1, 128, 30, 1, 0x77, 0x1111);
  x.air.tau = 3.25;
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, 51, p, x.air);
  b.set_source(source);
  Window w = h.start(window_at(x.desc, p, x.open_to_first));
  h.watch(w, end_limit(b, *source), [](const Window& now) { return now.phase_now == kPhaseData; });
  b.idle(3000);
  b.note("reset in DATA");
  std::vector<Beat> beats = {read_beat(AL_RX_STATUS_OFFSET), read_beat(AL_RX_REC_COUNT_OFFSET),
                             write_beat(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE), read_beat(AL_RX_IRQ_ENABLE_OFFSET)};
  b.reset_with_transfers(6, beats);
  h.reset_model();
  h.forget(w.buffer, static_cast<size_t>(x.desc.psdu_len));
  if (beats[1].addr_cycle != b.reset_end())
    b.fail("REC_COUNT read's address phase in cycle %" PRIu64 ", reset ended with cycle %" PRIu64, beats[1].addr_cycle,
           b.reset_end());
  if (beats[0].error || beats[0].rdata != 0) b.fail("STATUS after reset reads 0x%08x", beats[0].rdata);
  if (beats[1].error || beats[1].rdata != 0) b.fail("REC_COUNT after reset reads 0x%08x", beats[1].rdata);
  if (beats[2].error || beats[3].rdata != AL_RX_IRQ_DONE) b.fail("IRQ_ENABLE write in the first cycle after reset lost");
  if (b.rx_en()) b.fail("o_rx_en high after reset");
  if (b.irq()) b.fail("o_irq high after reset");
  b.idle(200);
  if (b.expect_read(AL_RX_STATUS_OFFSET, false, "STATUS") != 0) b.fail("receiver not idle after reset");
  h.check_buffer(0, "buffer 0 after reset");
  h.check_buffer(1, "buffer 1 after reset");

  // Reset in SEARCH with a STATUS read held over the last reset cycle and a start in the first
  // cycle after it, which the W_ registers at their reset values make CONFIG_INVALID; then a
  // good reception
  b.set_source(quiet_noise(b, 6));
  WindowConfig s;
  s.timeout = 40 * kSym;
  w = h.start(s);
  h.watch(w, w.c_t, [](const Window& now) { return now.phase_now == kPhaseSearch; });
  b.idle(100);
  b.note("reset in SEARCH");
  std::vector<Beat> restart = {read_beat(AL_RX_STATUS_OFFSET), write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START),
                               read_beat(AL_RX_STATUS_OFFSET)};
  b.reset_with_transfers(4, restart);
  h.reset_model();
  if (restart[0].error || restart[0].rdata != 0)
    b.fail("STATUS read held over reset returns 0x%08x%s", restart[0].rdata, restart[0].error ? " (ERROR)" : "");
  if (restart[1].addr_cycle != b.reset_end())
    b.fail("start's address phase in cycle %" PRIu64 ", reset ended with cycle %" PRIu64, restart[1].addr_cycle,
           b.reset_end());
  if (!restart[1].error) b.fail("start in the first cycle after reset taken with the W_ registers at reset");
  if (restart[2].rdata != 0) b.fail("STATUS reads 0x%08x after the start in the first cycle after reset", restart[2].rdata);
  uint32_t error = h.read_error(true);
  if (error != AL_RX_ERROR_CONFIG_INVALID)
    b.fail("ERROR reads 0x%02x after the start in the first cycle after reset, expected 0x%02x", error,
           AL_RX_ERROR_CONFIG_INVALID);
  h.init();
  Beacon y;
  y.desc = beacon(128, 1, 128, 18, 2, 0x2F, 0x5151);
  y.air.tau = 60.0;
  receive(h, y);
}

// Writes to the W_ registers during a window reach only the next window
void config_latched(Bench& b) {
  Host h(b);
  h.init();
  Beacon x;
  x.desc = beacon(128, 1, 128, 16, 7, 0x1E, 0x0F0E);
  x.air.tau = 21.0;
  x.antd = 300;
  Placement p = place(b, x.open_to_first);
  auto source = source_at(b, x.desc, 61, p, x.air);
  b.set_source(source);
  WindowConfig c = window_at(x.desc, p, x.open_to_first);
  c.antd = x.antd;
  Window w = h.start(c);

  // New values for the next window, written while this one searches
  WindowConfig next = c;
  next.code = (c.code + 5) % 18;
  next.antd = 1000;
  next.lead = 12;
  next.timeout = 6 * kSym;
  next.at_time = false;
  next.configure = false;
  bool written = false;
  h.set_hook([&](Window& now) {
    if (!written && now.phase_now == kPhaseSearch) {
      written = true;
      h.inject(write_beat(AL_RX_W_PHY_OFFSET,
                          static_cast<uint32_t>(next.symlen) | (static_cast<uint32_t>(next.burst) << 4) |
                              (static_cast<uint32_t>(next.code) << AL_RX_W_PHY_CODE_SHIFT) |
                              (static_cast<uint32_t>(next.sfd) << AL_RX_W_PHY_SFD_SHIFT)));
      h.inject(write_beat(AL_RX_W_ANTD_OFFSET, next.antd));
      h.inject(write_beat(AL_RX_W_LEAD_OFFSET, static_cast<uint32_t>(next.lead)));
      h.inject(write_beat(AL_RX_W_TIMEOUT_OFFSET, next.timeout));
    }
  });
  h.watch(w, end_limit(b, *source));
  h.set_hook({});
  Expect e;
  e.beacon = source;
  h.finish(w, e);

  // The next window runs on the new code and times out on the new timing
  Window second = h.start(next);
  h.watch(second, second.c_t + 2000);
  h.finish(second, expect_status(AL_RX_TIMEOUT));
}

// Reset values, identification and bad accesses
void registers(Bench& b) {
  Host h(b);
  struct Reset {
    uint32_t addr;
    uint32_t value;
  };
  const Reset values[] = {
      {AL_RX_ID_OFFSET, AL_RX_ID_VALUE},      {AL_RX_VERSION_OFFSET, AL_RX_VERSION_VALUE},
      {AL_RX_CTRL_OFFSET, 0},                 {AL_RX_STATUS_OFFSET, 0},
      {AL_RX_IRQ_STATUS_OFFSET, 0},           {AL_RX_IRQ_ENABLE_OFFSET, 0},
      {AL_RX_ERROR_OFFSET, 0},                {AL_RX_W_OPEN_LO_OFFSET, 0},
      {AL_RX_W_OPEN_HI_OFFSET, 0},            {AL_RX_W_TIMEOUT_OFFSET, 0},
      {AL_RX_W_PHY_OFFSET, AL_RX_W_PHY_RESET}, {AL_RX_W_SCRAMBLER_OFFSET, 0},
      {AL_RX_W_ANTD_OFFSET, 0},               {AL_RX_W_ACQ_OFFSET, AL_RX_W_ACQ_RESET},
      {AL_RX_W_CIR_OFFSET, AL_RX_W_CIR_RESET}, {AL_RX_W_LEAD_OFFSET, 0},
      {AL_RX_REC_STATUS_OFFSET, 0},           {AL_RX_REC_COUNT_OFFSET, 0},
  };
  for (const Reset& r : values) {
    uint32_t value = b.expect_read(r.addr, false, "reset value");
    if (value != r.value) b.fail("register 0x%03x reads 0x%08x after reset, expected 0x%08x", r.addr, value, r.value);
  }

  // Bad accesses set BAD_ACCESS alone
  struct Bad {
    Beat beat;
    const char* what;
  };
  const Bad bad[] = {
      {read_beat(0x01C), "unmapped register read"},
      {write_beat(0x7FC, 1), "unmapped register write"},
      {write_beat(AL_RX_W_LEAD_OFFSET, 5, 1), "halfword register write"},
      {read_beat(AL_RX_W_LEAD_OFFSET + 1), "unaligned read"},
      {read_beat(AL_RX_BUF_OFFSET(0), 3), "doubleword buffer read"},
      {write_beat(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START, 0), "byte write of START"},
  };
  for (const Bad& x : bad) {
    std::vector<Beat> beats = {x.beat};
    b.transfer(beats);
    if (!beats[0].error) b.fail("%s: OKAY, expected ERROR", x.what);
    uint32_t error = h.read_error(true);
    if (error != AL_RX_ERROR_BAD_ACCESS) b.fail("%s: ERROR 0x%02x, expected BAD_ACCESS alone", x.what, error);
  }
  if (b.expect_read(AL_RX_W_LEAD_OFFSET, false, "W_LEAD") != 0) b.fail("refused halfword write changed W_LEAD");
  if (b.expect_read(AL_RX_STATUS_OFFSET, false, "STATUS") != 0) b.fail("byte write of START opened a window");

  // Reserved bits read 0, and W1C leaves a bit set when it is not written
  b.expect_write(AL_RX_W_OPEN_HI_OFFSET, 0xFFFFFFFF, false, "W_OPEN_HI");
  b.expect_write(AL_RX_W_SCRAMBLER_OFFSET, 0xFFFFFFFF, false, "W_SCRAMBLER");
  b.expect_write(AL_RX_W_LEAD_OFFSET, 0xFFFFFFFF, false, "W_LEAD");
  if (b.expect_read(AL_RX_W_OPEN_HI_OFFSET, false, "W_OPEN_HI") != AL_RX_W_OPEN_HI_MASK) b.fail("W_OPEN_HI mask");
  if (b.expect_read(AL_RX_W_SCRAMBLER_OFFSET, false, "W_SCRAMBLER") != AL_RX_W_SCRAMBLER_MASK)
    b.fail("W_SCRAMBLER mask");
  if (b.expect_read(AL_RX_W_LEAD_OFFSET, false, "W_LEAD") != AL_RX_W_LEAD_MASK) b.fail("W_LEAD mask");
  b.expect_write(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_ERROR, false, "IRQ_ENABLE");
  std::vector<Beat> one = {read_beat(0x01C)};
  b.transfer(one);
  b.idle(2);
  if (!b.irq()) b.fail("o_irq low with ERROR enabled and set");
  b.expect_write(AL_RX_ERROR_OFFSET, AL_RX_ERROR_START_BUSY, false, "W1C of another bit");
  if (b.expect_read(AL_RX_ERROR_OFFSET, false, "ERROR") != AL_RX_ERROR_BAD_ACCESS) b.fail("W1C cleared an unwritten bit");
  h.read_error(true);
  b.idle(2);
  if (b.irq()) b.fail("o_irq high after ERROR and IRQ_STATUS were cleared");
}

}  // namespace

void add_host_cases(std::vector<Case>& list) {
  auto add = [&](const std::string& name, std::function<void(Bench&)> run, const std::string& covers) {
    list.push_back({name, std::move(run), covers, 0});
  };
  add("registers", registers, "");
  add("start_refused", start_refused, "");
  add("buffer_ownership", buffer_ownership, "row 16");
  add("blink_pending", blink_pending, "row 17");
  add("reset_mid_frame", reset_mid_frame, "");
  add("config_latched", config_latched, "");
}

}  // namespace rxtb
