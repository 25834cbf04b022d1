// Receiver host, window control and front testbench

#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Val_rx_host_tb.h"
#include "al_uwb_rx_regs.h"
#include "rx_bench.h"
#include "verilated.h"

using namespace rx;

// Check the firmware header's identification, latencies and status codes
static_assert(AL_RX_ID_VALUE == 0x414C5552u && AL_RX_VERSION_VALUE == 0x00010004u, "header");
static_assert(AL_RX_START_LATENCY == kStartLatency && AL_RX_END_LATENCY == kEndLatency, "header");
static_assert(AL_RX_OK == kOk && AL_RX_TIMEOUT == kTimeout && AL_RX_SFD_TIMEOUT == kSfdTimeout, "header");
static_assert(AL_RX_PHR_ERROR == kPhrError && AL_RX_CRC_ERROR == kCrcError && AL_RX_BLOCKED == kBlocked, "header");
static_assert(AL_RX_ABORTED == kAborted && AL_RX_PHASE_DECODE == kDecode && AL_RX_PHASE_PENDING == kPending, "header");
static_assert(AL_RX_STATUS_OWNED(1) == 0x20 && AL_RX_STATUS_HELD(0) == 0x40 && AL_RX_STATUS_RX_EN == 0x08, "header");
static_assert(AL_RX_RECORD_DEPTH == kDepth && AL_RX_TIME_OFFSET_UNITS == 80, "header");
static_assert(AL_RX_W_POLL_OFFSET == 0x124u && AL_RX_W_POLL_VALUE_OFFSET == 0x128u && AL_RX_W_POLL_MASK_OFFSET == 0x12Cu,
              "header");
static_assert(AL_RX_W_POLL_ENABLE == 1u && AL_RX_W_POLL_OFFSET_MASK == 0x03FF0000u && AL_RX_REC_POLL == 0x40u, "header");

namespace {

constexpr uint64_t kWatchdog = 4000000;

struct Tally {
  int passed = 0;
  int failed = 0;
};

// A valid configuration with random fields
Config random_config(Bench& b) {
  Config c;
  c.symlen = static_cast<uint32_t>(b.rand_int(2));
  c.burst = b.rand_int(2) != 0;
  c.code = static_cast<uint32_t>(b.rand_int(18));
  c.sfd = static_cast<uint32_t>(1 + b.rand_int(255));
  c.scrambler = static_cast<uint32_t>(1 + b.rand_int(0x7FFF));
  c.antd = b.rand32() & 0xFFFF;
  c.threshold = b.rand32() & 0xFF;
  c.acq_symbols = static_cast<uint32_t>(1 + b.rand_int(63));
  c.verify_symbols = static_cast<uint32_t>(1 + b.rand_int(63));
  c.cir_symbols = static_cast<uint32_t>(1 + b.rand_int(63));
  c.fp = b.rand32() & 0xFF;
  c.noise = b.rand32() & 0xFF;
  c.lead = static_cast<uint32_t>(b.rand_int(64));
  c.timeout = 2000000;
  c.poll_enable = b.rand_int(2) != 0;
  c.poll_offset = static_cast<uint32_t>(b.rand_int(1024));
  c.poll_value = b.rand32();
  c.poll_mask = b.rand32();
  return c;
}

// Configure, then start in a planned cycle with T_open that many units after the system time of that cycle
Window open_window(Bench& b, Config cfg, bool at, int64_t ahead_units) {
  uint64_t planned = b.cycle() + 40;
  cfg.open = (b.sys_time(planned) + static_cast<uint64_t>(ahead_units)) & kTimeMask;
  b.configure(cfg);
  b.run_until(planned - 1);
  Window w = b.start(cfg, at);
  if (w.c_d != planned) b.fail("start landed in cycle %" PRIu64 ", planned %" PRIu64, w.c_d, planned);
  return w;
}

// Results a window's units would report once the SFD is found
void fill_sfd(Bench& b, Plan& p) {
  p.arrival = (uint64_t{b.rand32()} << 8 ^ b.rand32()) & kTimeMask;
  p.fp_index = b.rand32() & 0x7F;
  p.peak = b.rand32() & 0xFFFF;
  p.cfo = static_cast<int32_t>(b.rand32() & 0xFFF) - 0x800;
}

// A whole frame: lock, SFD, PHR, the payload words, last chip and the decoders' end
Plan frame_plan(Bench& b, const Window& w, int64_t from, bool crc_ok, int words) {
  Plan p;
  p.lock = std::max<int64_t>(from, w.c_open) + 20;
  p.detect = 0;
  p.sfd = p.lock + 40;
  fill_sfd(b, p);
  p.phr = p.sfd + 30;
  p.psdu_len = static_cast<uint32_t>(b.rand_int(1024));
  for (int k = 0; k < words; k++) {
    p.writes.push_back({p.phr + 10 + 3 * k, {k, b.rand32()}});
  }
  p.air_end = p.phr + 20 + 3 * words;
  p.done = p.air_end + 30 + b.rand_int(100);
  p.crc_ok = crc_ok;
  p.corrections = b.rand32() & 0xFF;
  p.poll = b.rand_int(2) != 0;
  return p;
}

// Read a buffer's first words and compare them with what was written
void check_buffer(Bench& b, int buffer, int words, const char* what) {
  for (int k = 0; k < words; k++) {
    bool error = false;
    uint32_t value =
        b.read((buffer ? AL_RX_BUF_OFFSET(1) : AL_RX_BUF_OFFSET(0)) + 4 * static_cast<uint32_t>(k), &error);
    uint32_t want = b.mirror()[static_cast<size_t>(buffer)][static_cast<size_t>(k)];
    if (error || value != want) {
      b.fail("%s: buffer %d word %d reads 0x%08x%s, expected 0x%08x", what, buffer, k, value, error ? " (ERROR)" : "",
             want);
      return;
    }
  }
}

void drain(Bench& b, const char* what) {
  while (!b.model().fifo.empty()) b.pop(what);
  b.check_head(what);
}

// Registers, reset values, access rules and the buffers

void test_registers(Bench& b) {
  struct Reset {
    uint32_t addr;
    uint32_t value;
  };
  const Reset resets[] = {{AL_RX_ID_OFFSET, AL_RX_ID_VALUE},
                          {AL_RX_VERSION_OFFSET, AL_RX_VERSION_VALUE},
                          {AL_RX_CTRL_OFFSET, 0},
                          {AL_RX_STATUS_OFFSET, 0},
                          {AL_RX_IRQ_STATUS_OFFSET, 0},
                          {AL_RX_IRQ_ENABLE_OFFSET, 0},
                          {AL_RX_ERROR_OFFSET, 0},
                          {AL_RX_W_OPEN_LO_OFFSET, 0},
                          {AL_RX_W_OPEN_HI_OFFSET, 0},
                          {AL_RX_W_TIMEOUT_OFFSET, 0},
                          {AL_RX_W_PHY_OFFSET, AL_RX_W_PHY_RESET},
                          {AL_RX_W_SCRAMBLER_OFFSET, 0},
                          {AL_RX_W_ANTD_OFFSET, 0},
                          {AL_RX_W_ACQ_OFFSET, AL_RX_W_ACQ_RESET},
                          {AL_RX_W_CIR_OFFSET, AL_RX_W_CIR_RESET},
                          {AL_RX_W_LEAD_OFFSET, 0},
                          {AL_RX_W_POLL_OFFSET, 0},
                          {AL_RX_W_POLL_VALUE_OFFSET, 0},
                          {AL_RX_W_POLL_MASK_OFFSET, 0},
                          {AL_RX_REC_STATUS_OFFSET, 0},
                          {AL_RX_REC_TS_LO_OFFSET, 0},
                          {AL_RX_REC_TS_HI_OFFSET, 0},
                          {AL_RX_REC_PATH_OFFSET, 0},
                          {AL_RX_REC_CFO_OFFSET, 0},
                          {AL_RX_REC_POP_OFFSET, 0},
                          {AL_RX_REC_COUNT_OFFSET, 0}};
  for (const auto& r : resets) {
    uint32_t v = b.expect_read(r.addr, false, "reset value");
    if (v != r.value) b.fail("register 0x%03x reads 0x%08x after reset, expected 0x%08x", r.addr, v, r.value);
  }

  // Read-write fields
  struct Field {
    uint32_t addr;
    uint32_t mask;
  };
  const Field fields[] = {{AL_RX_W_OPEN_LO_OFFSET, 0xFFFFFFFF}, {AL_RX_W_OPEN_HI_OFFSET, 0xFF},
                          {AL_RX_W_TIMEOUT_OFFSET, 0xFFFFFFFF}, {AL_RX_W_PHY_OFFSET, 0x00FF1F13},
                          {AL_RX_W_SCRAMBLER_OFFSET, 0x7FFF},   {AL_RX_W_ANTD_OFFSET, 0xFFFF},
                          {AL_RX_W_ACQ_OFFSET, 0x003F3FFF},     {AL_RX_W_CIR_OFFSET, 0xFFFF3F},
                          {AL_RX_W_LEAD_OFFSET, 0xFFF},         {AL_RX_IRQ_ENABLE_OFFSET, 0x3},
                          {AL_RX_W_POLL_OFFSET, 0x03FF0001},    {AL_RX_W_POLL_VALUE_OFFSET, 0xFFFFFFFF},
                          {AL_RX_W_POLL_MASK_OFFSET, 0xFFFFFFFF}};
  for (int round = 0; round < 6; round++) {
    for (const auto& f : fields) {
      uint32_t value = round == 0 ? 0xFFFFFFFF : (round == 1 ? 0 : b.rand32());
      b.expect_write(f.addr, value, false, "register write");
      uint32_t got = b.expect_read(f.addr, false, "register read");
      if (got != (value & f.mask))
        b.fail("register 0x%03x reads 0x%08x after writing 0x%08x, expected 0x%08x", f.addr, got, value,
               value & f.mask);
    }
  }
  b.write(AL_RX_IRQ_ENABLE_OFFSET, 0);

  // Writes to read-only registers are ignored
  const uint32_t read_only[] = {AL_RX_ID_OFFSET,         AL_RX_VERSION_OFFSET,   AL_RX_STATUS_OFFSET,
                                AL_RX_REC_STATUS_OFFSET, AL_RX_REC_TS_LO_OFFSET, AL_RX_REC_TS_HI_OFFSET,
                                AL_RX_REC_PATH_OFFSET,   AL_RX_REC_CFO_OFFSET,   AL_RX_REC_COUNT_OFFSET};
  for (uint32_t addr : read_only) {
    uint32_t before = b.read(addr);
    b.expect_write(addr, b.rand32(), false, "read-only write");
    if (b.read(addr) != before) b.fail("write changed read-only register 0x%03x", addr);
  }

  // Bad accesses: unmapped, narrow register writes, misaligned, too wide
  struct Bad {
    uint32_t addr;
    bool write;
    uint8_t size;
  };
  const Bad bad[] = {{0x01C, false, 2},
                     {0x01C, true, 2},
                     {0x0FC, false, 2},
                     {0x130, true, 2},
                     {0x19C, false, 2},
                     {0x7FC, true, 2},
                     {0x400, false, 2},
                     {AL_RX_W_LEAD_OFFSET, true, 0},
                     {AL_RX_W_LEAD_OFFSET, true, 1},
                     {AL_RX_W_OPEN_LO_OFFSET + 2, false, 2},
                     {AL_RX_BUF_OFFSET(0) + 1, false, 1},
                     {AL_RX_BUF_OFFSET(1) + 2, true, 2},
                     {AL_RX_BUF_OFFSET(0), false, 3},
                     {AL_RX_ID_OFFSET, false, 3}};
  b.write(AL_RX_W_LEAD_OFFSET, 0x5A5);
  for (const auto& a : bad) {
    b.write(AL_RX_ERROR_OFFSET, kErrAll);
    b.write(AL_RX_IRQ_STATUS_OFFSET, 3);
    std::vector<Beat> beats(1);
    beats[0].addr = a.addr;
    beats[0].write = a.write;
    beats[0].size = a.size;
    beats[0].wdata = b.rand32();
    b.transfer(beats);
    uint32_t error = b.read(AL_RX_ERROR_OFFSET);
    uint32_t irq = b.read(AL_RX_IRQ_STATUS_OFFSET);
    if (!beats[0].error || error != AL_RX_ERROR_BAD_ACCESS || irq != AL_RX_IRQ_ERROR)
      b.fail("bad access 0x%03x write %d size %d: %s, ERROR 0x%02x, IRQ_STATUS 0x%x", a.addr, a.write, a.size,
             beats[0].error ? "ERROR" : "OKAY", error, irq);
  }
  if (b.read(AL_RX_W_LEAD_OFFSET) != 0x5A5) b.fail("a refused narrow write reached W_LEAD");

  // Narrow register reads return the whole word
  for (uint8_t size = 0; size < 2; size++) {
    bool error = false;
    uint32_t v = b.read(AL_RX_ID_OFFSET + (size == 0 ? 3 : 2), &error, size);
    if (error || v != AL_RX_ID_VALUE) b.fail("narrow read of ID returned 0x%08x", v);
  }

  // W1C and the interrupt level
  b.write(AL_RX_ERROR_OFFSET, kErrAll);
  b.write(AL_RX_IRQ_STATUS_OFFSET, 3);
  b.read(0x020);
  b.write(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_ERROR);
  b.idle(2);
  if (!b.top().o_irq) b.fail("o_irq low with IRQ_STATUS.ERROR enabled");
  b.write(AL_RX_ERROR_OFFSET, 0);
  if (b.read(AL_RX_ERROR_OFFSET) != AL_RX_ERROR_BAD_ACCESS) b.fail("writing 0 to ERROR changed it");
  b.write(AL_RX_ERROR_OFFSET, AL_RX_ERROR_BAD_ACCESS);
  if (b.read(AL_RX_ERROR_OFFSET) != 0) b.fail("W1C of ERROR.BAD_ACCESS did not clear it");
  if (!b.top().o_irq) b.fail("o_irq fell with IRQ_STATUS.ERROR still set");
  b.write(AL_RX_IRQ_STATUS_OFFSET, AL_RX_IRQ_ERROR);
  b.idle(2);
  if (b.top().o_irq) b.fail("o_irq high after IRQ_STATUS was cleared");
  b.write(AL_RX_IRQ_ENABLE_OFFSET, 0);

  // Buffers: words, narrow writes and narrow reads, with random idle and other-slave waits
  b.set_random_idle(true);
  b.set_other_waits(0.3);
  for (int k = 0; k < 400; k++) {
    int buffer = b.rand_int(2);
    uint32_t word = static_cast<uint32_t>(b.rand_int(256));
    uint32_t base = (buffer ? AL_RX_BUF_OFFSET(1) : AL_RX_BUF_OFFSET(0)) + 4 * word;
    uint32_t& m = b.mirror()[static_cast<size_t>(buffer)][word];
    int kind = b.rand_int(5);
    uint32_t value = b.rand32();
    if (kind == 0) {
      b.expect_write(base, value, false, "buffer word write");
      m = value;
    } else if (kind == 1) {
      uint32_t lane = static_cast<uint32_t>(b.rand_int(4));
      if (!b.write(base + lane, value, 0)) b.fail("buffer byte write got ERROR");
      uint32_t mask = 0xFFu << (8 * lane);
      m = (m & ~mask) | (value & mask);
    } else if (kind == 2) {
      uint32_t half = static_cast<uint32_t>(b.rand_int(2));
      if (!b.write(base + 2 * half, value, 1)) b.fail("buffer halfword write got ERROR");
      uint32_t mask = 0xFFFFu << (16 * half);
      m = (m & ~mask) | (value & mask);
    } else {
      bool error = false;
      uint8_t size = static_cast<uint8_t>(b.rand_int(3));
      uint32_t offset = size == 2 ? 0 : (size == 1 ? 2 * static_cast<uint32_t>(b.rand_int(2))
                                                   : static_cast<uint32_t>(b.rand_int(4)));
      uint32_t v = b.read(base + offset, &error, size);
      if (error || v != m) b.fail("buffer %d word %u reads 0x%08x, expected 0x%08x", buffer, word, v, m);
    }
  }
  b.set_random_idle(false);
  b.set_other_waits(0.0);
  for (int buffer = 0; buffer < 2; buffer++) check_buffer(b, buffer, 256, "buffer audit");
  b.write(AL_RX_ERROR_OFFSET, kErrAll);
  if (b.read(AL_RX_ERROR_OFFSET) != 0) b.fail("ERROR not clear after the register checks");
}

// Immediate windows: o_rx_en exactly RX_START_LATENCY after the start, T_open its lead later

void test_start_immediate(Bench& b) {
  const uint32_t leads[] = {0, 1, 2, 7, 300, 4095};
  for (uint32_t lead : leads) {
    Config cfg = random_config(b);
    cfg.lead = lead;
    cfg.timeout = static_cast<uint32_t>(b.rand_int(30000));
    b.set_adc_parity(b.rand_int(2));
    b.configure(cfg);

    // Start and read STATUS in the next cycle, the start still on its way
    std::vector<Beat> beats(2);
    beats[0].addr = AL_RX_CTRL_OFFSET;
    beats[0].write = true;
    beats[0].wdata = AL_RX_CTRL_START;
    beats[1].addr = AL_RX_STATUS_OFFSET;
    b.transfer(beats);
    Window w;
    w.cfg = cfg;
    w.at = false;
    w.c_d = beats[0].data_cycle;
    w.buffer = b.model().free_buffer();
    b.model().take(w.buffer);
    b.predict_start(w);
    if (beats[0].error) b.fail("immediate start got ERROR");
    uint32_t want_status = kPending | (w.buffer == 0 ? 0x10u : 0x20u);
    if (beats[1].rdata != want_status) b.fail("STATUS 0x%02x right after the start, expected 0x%02x", beats[1].rdata, want_status);
    if (w.c_rise != static_cast<int64_t>(w.c_d) + kStartLatency) b.fail("bench predicts a late rise");
    Plan p;
    Outcome o = b.finish(w, p, "immediate window");
    if (o.status != kTimeout) b.fail("immediate window predicted %s", status_name(o.status));
    b.pop("immediate window");
  }
  b.check_head("immediate windows");
  b.outputs_left("immediate windows");
}

// Windows at a time: the lead, late starts, all start lanes and the 40-bit wrap

void test_start_at_time(Bench& b) {
  for (int k = 0; k < 60; k++) {
    if (k == 30) {
      b.set_time_at(b.cycle() + 60, kTimeMask - 4000 * 80);
      b.note("system time now wraps within the next windows");
    }
    Config cfg = random_config(b);
    cfg.lead = static_cast<uint32_t>(k % 3 == 0 ? b.rand_int(8) : b.rand_int(400));
    cfg.timeout = static_cast<uint32_t>(b.rand_int(6000));
    b.set_adc_parity(b.rand_int(2));
    int64_t boundary = static_cast<int64_t>(80 * (cfg.lead + kStartLatency));
    int64_t ahead;
    switch (k % 4) {
      case 0:
        ahead = boundary + b.rand_int(161) - 80;
        break;
      case 1:
        ahead = -b.rand_int(100000);
        break;
      default:
        ahead = boundary + b.rand_int(200000);
        break;
    }
    Window w = open_window(b, cfg, true, ahead);
    Plan p;
    Outcome o = b.finish(w, p, "window at time");
    if (o.status != kTimeout) b.fail("window at time predicted %s", status_name(o.status));
    b.pop("window at time");
  }
  b.check_head("windows at time");
  b.outputs_left("windows at time");
  for (int l = 0; l < kLanes; l++) {
    if (b.start_lanes_seen()[static_cast<size_t>(l)] == 0) b.fail("no window started on lane %d", l);
  }
  if (b.parities_seen()[0] == 0 || b.parities_seen()[1] == 0) b.fail("ADC word parity not varied");
}

// Refused starts and stops that do nothing

void test_refusals(Bench& b) {
  Config good = random_config(b);

  // Each invalid field
  struct Bad {
    const char* what;
    std::function<void(Config&)> change;
  };
  const Bad invalid[] = {
      {"code 18", [](Config& c) { c.code = 18; }},       {"code 31", [](Config& c) { c.code = 31; }},
      {"symbol length 32", [](Config& c) { c.symlen = 2; }}, {"symbol length code 3", [](Config& c) { c.symlen = 3; }},
      {"SFD 0", [](Config& c) { c.sfd = 0; }},           {"scrambler 0", [](Config& c) { c.scrambler = 0; }},
      {"N 0", [](Config& c) { c.acq_symbols = 0; }},     {"N_v 0", [](Config& c) { c.verify_symbols = 0; }},
      {"E 0", [](Config& c) { c.cir_symbols = 0; }}};
  for (const auto& bad : invalid) {
    Config c = good;
    bad.change(c);
    b.configure(c);
    b.start_refused(AL_RX_ERROR_CONFIG_INVALID, bad.what);
  }
  b.idle(20);
  if (b.read(AL_RX_STATUS_OFFSET) != 0 || b.top().o_rx_en) b.fail("a refused start opened a window");

  // A start while pending, and while the previous start is on its way
  b.configure(good);
  std::vector<Beat> beats(2);
  beats[0].addr = AL_RX_CTRL_OFFSET;
  beats[0].write = true;
  beats[0].wdata = AL_RX_CTRL_START | AL_RX_CTRL_AT_TIME;
  beats[1] = beats[0];
  Config far = good;
  far.open = (b.sys_time(b.cycle() + 60) + 80 * 100000) & kTimeMask;
  b.configure(far);
  b.transfer(beats);
  if (beats[0].error || !beats[1].error) b.fail("back-to-back starts: %d %d, expected OKAY then ERROR", beats[0].error, beats[1].error);
  if (b.read(AL_RX_ERROR_OFFSET) != AL_RX_ERROR_START_BUSY) b.fail("back-to-back start did not set START_BUSY");
  Window w;
  w.cfg = far;
  w.at = true;
  w.c_d = beats[0].data_cycle;
  w.buffer = b.model().free_buffer();
  b.model().take(w.buffer);
  b.predict_start(w);
  b.idle(10);
  b.start_refused(AL_RX_ERROR_START_BUSY, "start while pending");

  // Busy is reported before an invalid configuration
  Config bad = far;
  bad.sfd = 0;
  b.configure(bad);
  b.start_refused(AL_RX_ERROR_START_BUSY, "invalid start while pending");
  b.configure(far);

  // START with STOP refused: the stop is void too
  b.write(AL_RX_ERROR_OFFSET, kErrAll);
  if (b.write(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START | AL_RX_CTRL_STOP))
    b.fail("START and STOP on a pending window got OKAY");
  b.idle(5);
  if ((b.read(AL_RX_STATUS_OFFSET) & 7) != kPending) b.fail("refused START and STOP stopped the window");
  b.write(AL_RX_ERROR_OFFSET, kErrAll);

  Plan p;
  p.stop = static_cast<int64_t>(b.cycle()) + 10;
  b.stop_at(p.stop);
  b.finish(w, p, "pending window stopped");
  b.pop("pending window stopped");

  // A start in every phase of a window
  Config c = good;
  c.lead = 200;
  c.timeout = 2000000;
  Window x = open_window(b, c, false, 0);
  Plan q = frame_plan(b, x, x.c_open + 100, true, 4);
  b.play(x, q);
  b.run_until(static_cast<uint64_t>(x.c_rise + 20));
  b.start_refused(AL_RX_ERROR_START_BUSY, "start in LEAD");
  b.run_until(static_cast<uint64_t>(x.c_open + 50));
  b.start_refused(AL_RX_ERROR_START_BUSY, "start in SEARCH");
  b.run_until(static_cast<uint64_t>(q.lock + 5));
  b.start_refused(AL_RX_ERROR_START_BUSY, "start in SFD");
  b.run_until(static_cast<uint64_t>(q.sfd + 5));
  b.start_refused(AL_RX_ERROR_START_BUSY, "start in DATA");
  b.run_until(static_cast<uint64_t>(q.air_end + 5));
  b.start_refused(AL_RX_ERROR_START_BUSY, "start in DECODE");
  b.finish(x, q, "window with refused starts");
  check_buffer(b, x.buffer, 4, "window with refused starts");
  b.check_head("window with refused starts");

  // No buffer: both held
  Window y = open_window(b, c, false, 0);
  Plan r = frame_plan(b, y, y.c_open, false, 2);
  b.play(y, r);
  b.finish(y, r, "second held window");
  b.check_head("both buffers held");
  b.start_refused(AL_RX_ERROR_NO_BUFFER, "start with both buffers held");
  b.configure(bad);
  b.start_refused(AL_RX_ERROR_NO_BUFFER, "invalid start with both buffers held");
  b.configure(c);
  b.pop("first held record");
  Window z = open_window(b, c, false, 0);
  if (z.buffer != x.buffer) b.fail("the popped buffer was not taken");
  Plan s;
  s.stop = z.c_rise + 3;
  b.stop_at(s.stop);
  b.finish(z, s, "window on the freed buffer");
  drain(b, "refusals");

  // START with STOP on an idle receiver starts a window and ignores the stop
  {
    Config t = good;
    t.timeout = 500;
    b.configure(t);
    Window n;
    n.cfg = t;
    n.buffer = b.model().free_buffer();
    if (!b.write(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START | AL_RX_CTRL_STOP))
      b.fail("START and STOP on an idle receiver got ERROR");
    n.c_d = b.last_beat().data_cycle;
    b.model().take(n.buffer);
    b.predict_start(n);
    Plan none;
    Outcome o = b.finish(n, none, "START with STOP while idle");
    if (o.status != kTimeout) b.fail("START with STOP while idle predicted %s", status_name(o.status));
    drain(b, "START with STOP while idle");
  }

  // A stop while idle changes nothing
  b.write(AL_RX_ERROR_OFFSET, kErrAll);
  b.write(AL_RX_IRQ_STATUS_OFFSET, 3);
  if (!b.write(AL_RX_CTRL_OFFSET, AL_RX_CTRL_STOP)) b.fail("stop while idle got ERROR");
  b.idle(10);
  if (b.read(AL_RX_REC_COUNT_OFFSET) != 0 || b.read(AL_RX_IRQ_STATUS_OFFSET) != 0 || b.read(AL_RX_ERROR_OFFSET) != 0)
    b.fail("stop while idle left a trace");
  b.outputs_left("refusals");
}

// The transmitter's priority

void test_blocked(Bench& b) {
  // A blink while pending keeps the window pending
  {
    Config c = random_config(b);
    c.lead = 50;
    c.timeout = 4000;
    Window w = open_window(b, c, true, 80 * 3000);
    Plan p;
    p.tx = {{static_cast<int64_t>(w.c_d) + 100, static_cast<int64_t>(w.c_d) + 400},
            {w.c_rise - 2, w.c_rise - 1}};
    b.play(w, p);
    Outcome o = b.finish(w, p, "blink while pending");
    if (o.status != kTimeout) b.fail("blink while pending predicted %s", status_name(o.status));
    b.check_head("blink while pending");
    b.pop("blink while pending");
  }

  // tx_en high in the decision cycle, over it, and rising at the rise
  struct Edge {
    const char* what;
    int64_t from;
    int64_t to;
  };
  const Edge edges[] = {{"tx_en over the decision cycle", -60, 0},
                        {"tx_en in the decision cycle alone", -1, 0},
                        {"tx_en rising at the rise", 0, 10},
                        {"tx_en rising one cycle after the rise", 1, 30}};
  for (const auto& e : edges) {
    Config c = random_config(b);
    c.lead = 100;
    Window w = open_window(b, c, true, 80 * 1000);
    Plan p;
    p.tx = {{w.c_rise + e.from, w.c_rise + e.to}};
    b.play(w, p);
    Outcome o = b.finish(w, p, e.what);
    if (o.status != kBlocked) b.fail("%s predicted %s", e.what, status_name(o.status));
    b.check_head(e.what);
    b.pop(e.what);
  }

  // tx_en in each receiving phase, and ignored after the last chip
  const char* phases[] = {"LEAD", "SEARCH", "SFD", "DATA before PHR", "DATA after PHR", "DECODE"};
  for (int k = 0; k < 6; k++) {
    Config c = random_config(b);
    c.lead = 300;
    c.timeout = 2000000;
    Window w = open_window(b, c, false, 0);
    Plan p = frame_plan(b, w, w.c_open + 50, true, 3);
    int64_t hit;
    switch (k) {
      case 0: hit = w.c_rise + 100; break;
      case 1: hit = w.c_open + 30; break;
      case 2: hit = p.lock + 10; break;
      case 3: hit = p.sfd + 10; break;
      case 4: hit = p.phr + 12; break;
      default: hit = p.air_end + 1; break;
    }
    p.tx = {{hit, hit + 2000}};
    b.play(w, p);
    std::string what = std::string("tx_en in ") + phases[k];
    Outcome o = b.finish(w, p, what.c_str());
    if ((k < 5 && o.status != kBlocked) || (k == 5 && o.status != kOk))
      b.fail("%s predicted %s", what.c_str(), status_name(o.status));
    b.check_head(what.c_str());
    b.pop(what.c_str());
  }

  // tx_en in the cycle of another event
  const char* meets[] = {"air end", "PHR error", "done in DATA", "timeout", "stop", "lock", "SFD"};
  for (int k = 0; k < 7; k++) {
    Config c = random_config(b);
    c.lead = 20;
    c.timeout = k == 3 ? 6000 : 2000000;
    Window w = open_window(b, c, false, 0);
    Plan p = frame_plan(b, w, w.c_open + 40, true, 2);
    int64_t hit = 0;
    switch (k) {
      case 0: hit = p.air_end; break;
      case 1: p.phr_ok = false; hit = p.phr; break;
      case 2: p.air_end = -1; p.done = p.phr + 40; hit = p.done; break;
      case 3: p = Plan(); hit = w.c_timeout - 1; break;
      case 4: p.stop = p.sfd + 20; hit = p.stop; break;
      case 5: hit = p.lock; break;
      default: hit = p.sfd; break;
    }
    p.tx = {{hit, hit + 1}};
    b.play(w, p);
    if (p.stop >= 0) b.stop_at(p.stop);
    std::string what = std::string("tx_en with ") + meets[k];
    Outcome o = b.finish(w, p, what.c_str());
    const int want[] = {kOk, kPhrError, kOk, kTimeout, kAborted, kBlocked, kBlocked};
    if (o.status != want[k]) b.fail("%s predicted %s", what.c_str(), status_name(o.status));
    b.check_head(what.c_str());
    b.pop(what.c_str());
  }
  b.outputs_left("blocked");
}

// A transmitter request between the PHR's last chip and the PHR's decision

void test_phr_hold(Bench& b) {
  struct Case {
    const char* what;
    int64_t decide;   // PHR decision after the PHR's last chip
    bool payload;     // a payload follows
    bool phr_ok;
    int64_t tx_from;  // i_tx_en rises this many cycles after the PHR's last chip
    int64_t tx_to;
    int64_t stop;     // stop applied this many cycles after the PHR's last chip, or none
    int want;
    int64_t end;  // cycle that ends the window, after the PHR's last chip, or none to check
  };
  constexpr int64_t kNone = INT64_MIN;
  const Case cases[] = {
      {"held request, then a payload", 60, true, true, 5, 3000, kNone, kBlocked, 60},
      {"held request, then no payload", 60, false, true, 5, 3000, kNone, kOk, kNone},
      {"request with the PHR's last chip, then a payload", 60, true, true, 0, 3000, kNone, kBlocked, 60},
      {"request with the PHR's last chip, then no payload", 60, false, true, 0, 3000, kNone, kOk, kNone},
      {"short request in the gap, then a payload", 60, true, true, 10, 12, kNone, kBlocked, 60},
      {"short request in the gap, then no payload", 60, false, true, 10, 12, kNone, kOk, kNone},
      {"request in the decision cycle, then a payload", 60, true, true, 60, 3000, kNone, kBlocked, 60},
      {"request in the decision cycle, then no payload", 60, false, true, 60, 3000, kNone, kOk, kNone},
      {"request a cycle before the PHR's last chip", 60, false, true, -1, 3000, kNone, kBlocked, -1},
      {"request after a payload was announced", 60, true, true, 61, 3000, kNone, kBlocked, 61},
      {"stop while a request is held", 60, true, true, 5, 3000, 30, kAborted, 30},
      {"PHR error after a held request", 60, true, false, 5, 3000, kNone, kPhrError, 60},
      {"PHR decided before its last chip, then a request", -30, false, true, -10, 3000, kNone, kOk, kNone},
      {"payload decided before the PHR's last chip, request in the gap", -30, true, true, 5, 3000, kNone, kBlocked,
       5}};
  for (const auto& cs : cases) {
    Config c = random_config(b);
    c.lead = 40;
    Window w = open_window(b, c, false, 0);
    Plan p;
    p.lock = w.c_open + 60;
    p.sfd = p.lock + 50;
    fill_sfd(b, p);
    p.phr_end = p.sfd + 300;
    p.phr = p.phr_end + cs.decide;
    p.phr_ok = cs.phr_ok;
    p.psdu_len = cs.payload ? 20 : 0;
    p.corrections = b.rand32() & 0xFF;
    if (cs.payload) {
      for (int k = 0; k < 5; k++) p.writes.push_back({p.phr + 20 + 3 * k, {k, b.rand32()}});
      p.air_end = p.phr + 400;
      p.done = p.air_end + 60;
    } else {
      // The demodulator's own end follows a late PHR, and the decoders end two cycles after it
      p.air_end = std::max(p.phr_end, p.phr + 3);
      p.done = p.phr + 2;
    }
    if (cs.stop != kNone) p.stop = p.phr_end + cs.stop;
    p.tx = {{p.phr_end + cs.tx_from, p.phr_end + cs.tx_to}};
    b.play(w, p);
    if (p.stop >= 0) b.stop_at(p.stop);
    Outcome o = b.finish(w, p, cs.what);
    if (o.status != cs.want) b.fail("%s predicted %s", cs.what, status_name(o.status));
    if (cs.end != kNone && o.c_end != p.phr_end + cs.end)
      b.fail("%s predicted to end %" PRId64 " cycles after the PHR's last chip", cs.what, o.c_end - p.phr_end);
    if (cs.want == kOk && !cs.payload && o.c_fall != p.phr + 1)
      b.fail("%s: o_rx_en predicted to fall %" PRId64 " cycles after the PHR", cs.what, o.c_fall - p.phr);
    b.note("%s: %s, o_rx_en high until %" PRId64 " cycles after the PHR's last chip", cs.what, status_name(o.status),
           o.c_fall - p.phr_end);
    b.check_head(cs.what);
    b.pop(cs.what);
  }
  b.outputs_left("PHR hold");
}

// The SFD limit counted from the end of the detecting integration

void test_sfd_limit(Bench& b) {
  struct Case {
    const char* what;
    uint32_t lane;  // lane of the limit sample in its word
    int kind;  // 0 no SFD, 1 SFD in the limit cycle, 2 and 3 a 1,024-symbol preamble
  };
  // A limit sample on lane 4 of a word checks that the word before it does not end the search. A
  // 1,024-symbol preamble may start at the first or the last symbol of the detecting integration.
  const Case cases[] = {{"no SFD within 1,040 symbols of the integration's end", 4, 0},
                        {"SFD in the cycle of the limit", 1, 1},
                        {"1,024-symbol preamble from the integration's first symbol", 2, 2},
                        {"1,024-symbol preamble from the integration's last symbol", 3, 3}};
  for (const auto& cs : cases) {
    // The lock comes up to 136 symbols (55,300 cycles) into the window, so the timeout must not end it first
    Config c = random_config(b);
    c.lead = 10;
    c.timeout = 80 * 100000;
    Window w = open_window(b, c, false, 0);
    b.find_first_word(w, w.c_rise, w.c_rise + 100000);

    // Pick d so that sample 1016 (d + N + 1040) falls on the case's lane, 1016 being 1 mod 5
    Plan p;
    p.detect = (cs.lane + 5 * 64 - c.acq_symbols - kSfdLimit % 5) % 5 + 5;
    int64_t end = static_cast<int64_t>(p.detect) + c.acq_symbols;
    p.lock = b.word_out_cycle(w, kSymbolSamples * (end + c.verify_symbols + 1) / kLanes);
    int64_t limit = kSymbolSamples * (end + kSfdLimit);
    int64_t limit_word = (limit - 4 + kLanes - 1) / kLanes;
    int64_t limit_cycle = b.word_out_cycle(w, limit_word);
    b.note("%s: d %u, N %u, limit at window sample %" PRId64, cs.what, p.detect, c.acq_symbols, limit);
    if (cs.kind == 1) {
      p.sfd = limit_cycle;
    } else if (cs.kind >= 2) {
      // The preamble starts at symbol F, its SFD ends with symbol F + 1031 and is known a symbol later
      int64_t first = cs.kind == 2 ? static_cast<int64_t>(p.detect) : end - 1;
      int64_t known = kSymbolSamples * (first + 1033);
      p.sfd = b.word_out_cycle(w, known / 5);
    }
    if (p.sfd >= 0) {
      fill_sfd(b, p);
      p.phr = p.sfd + 100;
      p.psdu_len = 20;
      p.air_end = p.phr + 200;
      p.done = p.air_end + 500;
      p.corrections = 3;
    }
    b.set_watchdog(600000);
    b.play(w, p);
    Outcome o = b.finish(w, p, cs.what);
    int want = cs.kind == 0 ? kSfdTimeout : kOk;
    if (o.status != want) b.fail("%s predicted %s", cs.what, status_name(o.status));
    if (cs.kind == 0 && o.c_end != limit_cycle) b.fail("SFD limit predicted in cycle %" PRId64, o.c_end);
    b.note("%s: %s in cycle %" PRId64 ", %" PRId64 " cycles after lock", cs.what, status_name(o.status), o.c_end,
           o.c_end - p.lock);
    b.check_head(cs.what);
    b.pop(cs.what);
  }

  // The preamble lost before the SFD
  Config c = random_config(b);
  Window w = open_window(b, c, false, 0);
  Plan p;
  p.lock = w.c_open + 500;
  p.lost = p.lock + 3000;
  b.play(w, p);
  b.finish(w, p, "preamble lost");
  b.check_head("preamble lost");
  b.pop("preamble lost");
  b.outputs_left("SFD limit");
}

// Every status with its record fields, records in order

void test_statuses(Bench& b) {
  for (int round = 0; round < 3; round++) {
    // Four records that keep no buffer, then all popped in order
    const int kinds[] = {kTimeout, kSfdTimeout, kPhrError, kBlocked, kAborted};
    std::vector<int> order(kinds, kinds + 5);
    for (size_t k = 0; k < order.size(); k++) std::swap(order[k], order[static_cast<size_t>(b.rand_int(5))]);
    for (int n = 0; n < 4; n++) {
      int kind = order[static_cast<size_t>(n)];
      Config c = random_config(b);
      c.timeout = kind == kTimeout ? static_cast<uint32_t>(b.rand_int(30000)) : 2000000;
      Window w = open_window(b, c, b.rand_int(2) != 0, 80 * b.rand_int(800));
      Plan p = frame_plan(b, w, w.c_open + b.rand_int(300), true, 2);
      p.writes.clear();
      if (kind == kTimeout) {
        p = Plan();
      } else if (kind == kSfdTimeout) {
        p.sfd = -1;
        p.phr = -1;
        p.air_end = -1;
        p.done = -1;
        p.lost = p.lock + 1 + b.rand_int(500);
      } else if (kind == kPhrError) {
        p.phr_ok = false;
      } else if (kind == kBlocked) {
        int64_t hit = p.phr + 1 + b.rand_int(20);
        p.tx = {{hit, hit + 5}};
      } else {
        p.stop = p.phr + 1 + b.rand_int(30);
      }
      b.play(w, p);
      if (p.stop >= 0) b.stop_at(p.stop);
      Outcome o = b.finish(w, p, status_name(kind));
      if (o.status != kind) b.fail("bench meant %s, predicted %s", status_name(kind), status_name(o.status));
      b.check_head("records queued");
    }
    drain(b, "records in order");

    // Frames that keep their bytes
    for (int crc = 0; crc < 2; crc++) {
      Config c = random_config(b);
      c.antd = b.rand32() & 0xFFFF;
      Window w = open_window(b, c, false, 0);
      int words = 1 + b.rand_int(40);
      Plan p = frame_plan(b, w, w.c_open + b.rand_int(300), crc == 0, words);
      if (round == 2) p.arrival = b.rand32() & 0x7FFF;
      b.play(w, p);
      Outcome o = b.finish(w, p, crc == 0 ? "OK" : "CRC_ERROR");
      if (o.status != (crc == 0 ? kOk : kCrcError)) b.fail("frame predicted %s", status_name(o.status));
      check_buffer(b, w.buffer, words, "received bytes before the pop");
      b.check_head("frame record");
    }
    drain(b, "frames");
  }
  b.outputs_left("statuses");
}

// Buffer ownership and the hold until the pop

void test_ownership(Bench& b) {
  b.write(AL_RX_ERROR_OFFSET, kErrAll);

  // Reads around the start: before it OKAY, after it ERROR
  Config c = random_config(b);
  c.timeout = 2000000;
  b.configure(c);
  std::vector<Beat> beats(3);
  beats[0].addr = AL_RX_BUF_OFFSET(0) + 8;
  beats[1].addr = AL_RX_CTRL_OFFSET;
  beats[1].write = true;
  beats[1].wdata = AL_RX_CTRL_START;
  beats[2].addr = AL_RX_BUF_OFFSET(0) + 12;
  b.transfer(beats);
  Window w;
  w.cfg = c;
  w.c_d = beats[1].data_cycle;
  w.buffer = b.model().free_buffer();
  b.model().take(w.buffer);
  b.predict_start(w);
  if (w.buffer != 0) b.fail("first window did not take buffer 0");
  if (beats[0].error || beats[0].rdata != b.mirror()[0][2]) b.fail("read before the start: error %d", beats[0].error);
  if (!beats[2].error || beats[2].rdata != 0) b.fail("read after the start got %s", beats[2].error ? "ERROR with data" : "OKAY");
  if (b.read(AL_RX_ERROR_OFFSET) != AL_RX_ERROR_BUF_OWNED) b.fail("owned-buffer read did not set BUF_OWNED");
  b.write(AL_RX_ERROR_OFFSET, kErrAll);

  // A window filling buffer 0, with host accesses refused and buffer 1 open
  int words = 24;
  Plan p = frame_plan(b, w, w.c_open + 50, true, words);
  b.play(w, p);
  b.run_until(static_cast<uint64_t>(p.phr + 30));
  bool error = false;
  b.read(AL_RX_BUF_OFFSET(0) + 4, &error);
  if (!error) b.fail("read of an owned buffer got OKAY");
  uint32_t saved = b.mirror()[0][1];
  if (b.write(AL_RX_BUF_OFFSET(0) + 4, ~saved)) b.fail("write to an owned buffer got OKAY");
  if (b.write(AL_RX_BUF_OFFSET(0) + 4, ~saved, 0)) b.fail("byte write to an owned buffer got OKAY");
  if (b.read(AL_RX_ERROR_OFFSET) != AL_RX_ERROR_BUF_OWNED) b.fail("owned-buffer access did not set BUF_OWNED");
  b.write(AL_RX_ERROR_OFFSET, kErrAll);
  check_buffer(b, 1, 8, "free buffer while the other is owned");
  b.finish(w, p, "first held window");
  check_buffer(b, 0, words, "held buffer before the pop");
  b.check_head("first held window");

  // A second window before the pop takes buffer 1, and buffer 0 stays readable
  Window v = open_window(b, c, false, 0);
  if (v.buffer != 1) b.fail("second window did not take buffer 1");
  if (b.top().o_buffer != 1) b.fail("o_buffer %d for the second window", b.top().o_buffer);
  Plan q = frame_plan(b, v, v.c_open + 50, true, 6);
  b.play(v, q);
  b.run_until(static_cast<uint64_t>(q.phr + 40));
  check_buffer(b, 0, words, "held buffer during the next window");
  b.finish(v, q, "second held window");
  b.start_refused(AL_RX_ERROR_NO_BUFFER, "both buffers held");
  b.pop("first held window");
  check_buffer(b, 1, 6, "second held buffer after the first pop");
  Window u = open_window(b, c, false, 0);
  if (u.buffer != 0) b.fail("window after the pop did not take buffer 0");
  Plan r;
  r.stop = u.c_rise + 10;
  b.stop_at(r.stop);
  b.finish(u, r, "window after the pop");
  drain(b, "ownership");

  // Accesses in the cycles ownership ends: address phase in the ending cycle, in the record write, after it
  for (int offset = 0; offset < 3; offset++) {
    b.write(AL_RX_ERROR_OFFSET, kErrAll);
    Window x = open_window(b, c, false, 0);
    Plan s = frame_plan(b, x, x.c_open + 20, true, 2);
    b.play(x, s);
    b.run_until(static_cast<uint64_t>(s.done + offset));
    uint32_t base = x.buffer ? AL_RX_BUF_OFFSET(1) : AL_RX_BUF_OFFSET(0);
    std::vector<Beat> reads(2);
    reads[0].addr = base;
    reads[1].addr = base + 4;
    b.transfer(reads);
    bool want_error = offset < 2;
    if (reads[0].error != want_error)
      b.fail("read with address phase %d cycles after the ending cycle got %s", offset,
             reads[0].error ? "ERROR" : "OKAY");
    if (reads[1].error) b.fail("read after the record write got ERROR");
    b.finish(x, s, "ownership end");
    b.pop("ownership end");
  }

  // Popping a record that holds nothing leaves the hold of a later record on the same buffer
  {
    Config t = c;
    t.timeout = 0;
    Window a = open_window(b, t, false, 0);
    Plan none;
    b.finish(a, none, "record without a hold");
    Window f = open_window(b, c, false, 0);
    if (f.buffer != a.buffer) b.fail("frame did not reuse the released buffer");
    Plan q = frame_plan(b, f, f.c_open, true, 3);
    b.play(f, q);
    b.finish(f, q, "held frame behind it");
    b.pop("record without a hold");
    b.check_head("held frame after the first pop");
    Window g = open_window(b, t, false, 0);
    if (g.buffer == f.buffer) b.fail("bench gave a held buffer to a window");
    b.finish(g, none, "window beside the held frame");
    if (b.top().o_buffer != g.buffer) b.fail("window took buffer %d, expected %d", b.top().o_buffer, g.buffer);
    drain(b, "holds behind a pop");
  }
  b.outputs_left("ownership");
}

// Record FIFO overflow, pops and W1C in the write cycle

void test_overflow(Bench& b) {
  Config c = random_config(b);
  c.timeout = 0;
  c.lead = 0;
  b.write(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE | AL_RX_IRQ_ERROR);
  b.clear_errors();

  auto timeout_window = [&](const char* what) {
    Window w = open_window(b, c, false, 0);
    Plan p;
    return std::make_pair(w, b.finish(w, p, what));
  };

  for (int k = 0; k < kDepth; k++) timeout_window("filling the FIFO");
  b.check_head("full FIFO");
  b.write(AL_RX_IRQ_STATUS_OFFSET, 3);
  b.idle(3);
  auto dropped = timeout_window("record dropped");
  int64_t c_e = dropped.second.c_end;
  if (b.read(AL_RX_ERROR_OFFSET) != AL_RX_ERROR_RECORD_OVF) b.fail("dropped record did not set RECORD_OVF");
  if (b.read(AL_RX_IRQ_STATUS_OFFSET) != AL_RX_IRQ_ERROR)
    b.fail("dropped record: IRQ_STATUS 0x%x", b.read(AL_RX_IRQ_STATUS_OFFSET));
  if (b.irq_at(c_e + 1) || !b.irq_at(c_e + 2)) b.fail("interrupt of the dropped record not in cycle c_e + 2");
  b.check_head("after the drop");
  b.clear_errors();

  // A frame dropped on a full FIFO releases its buffer
  {
    Config f = random_config(b);
    Window w = open_window(b, f, false, 0);
    Plan p = frame_plan(b, w, w.c_open, true, 4);
    p.poll = true;
    b.play(w, p);
    b.finish(w, p, "frame dropped");
    b.check_head("frame dropped");
    if (b.read(AL_RX_ERROR_OFFSET) != AL_RX_ERROR_RECORD_OVF) b.fail("dropped frame did not set RECORD_OVF");
    b.clear_errors();
  }

  // A pop in the record write cycle makes room
  {
    Window w = open_window(b, c, false, 0);
    Plan p;
    Outcome o = b.predict(w, p);
    b.run_until(static_cast<uint64_t>(o.c_end));
    b.write(AL_RX_REC_POP_OFFSET, 0);
    if (b.last_beat().data_cycle != static_cast<uint64_t>(o.c_end + 1)) b.fail("pop not in the record write cycle");
    b.model().pop();
    b.finish(w, p, "pop in the write cycle on a full FIFO");
    if (b.read(AL_RX_ERROR_OFFSET) != 0) b.fail("pop in the write cycle still overflowed");
    b.check_head("pop in the write cycle on a full FIFO");
  }
  drain(b, "overflow");

  // A pop of an empty FIFO in the write cycle is ignored
  {
    b.clear_errors();
    Window w = open_window(b, c, false, 0);
    Plan p;
    Outcome o = b.predict(w, p);
    b.run_until(static_cast<uint64_t>(o.c_end));
    b.write(AL_RX_REC_POP_OFFSET, 0);
    if (b.last_beat().data_cycle != static_cast<uint64_t>(o.c_end + 1)) b.fail("empty pop not in the write cycle");
    b.finish(w, p, "pop of an empty FIFO");
    b.check_head("record written beside an empty pop");
    b.pop("record kept");
  }

  // DONE stays set under a W1C in the cycle it is set again
  {
    b.clear_errors();
    Window w = open_window(b, c, false, 0);
    Plan p;
    Outcome o = b.predict(w, p);
    b.run_until(static_cast<uint64_t>(o.c_end));
    b.write(AL_RX_IRQ_STATUS_OFFSET, AL_RX_IRQ_DONE);
    if (b.last_beat().data_cycle != static_cast<uint64_t>(o.c_end + 1)) b.fail("W1C not in the write cycle");
    b.finish(w, p, "W1C of DONE in the write cycle");
    if (b.read(AL_RX_IRQ_STATUS_OFFSET) != AL_RX_IRQ_DONE) b.fail("W1C in the cycle DONE was set cleared it");
    b.pop("W1C of DONE in the write cycle");
  }

  // RECORD_OVF stays set under a W1C in the cycle of the overflow
  {
    for (int k = 0; k < kDepth; k++) timeout_window("filling the FIFO again");
    b.clear_errors();
    Window w = open_window(b, c, false, 0);
    Plan p;
    Outcome o = b.predict(w, p);
    b.run_until(static_cast<uint64_t>(o.c_end));
    b.write(AL_RX_ERROR_OFFSET, AL_RX_ERROR_RECORD_OVF);
    b.finish(w, p, "W1C in the overflow cycle");
    if (b.read(AL_RX_ERROR_OFFSET) != AL_RX_ERROR_RECORD_OVF) b.fail("W1C in the overflow cycle cleared RECORD_OVF");
    drain(b, "overflow");
  }

  // Records readable RX_END_LATENCY cycles after the ending cycle
  {
    b.clear_errors();
    Window w = open_window(b, c, false, 0);
    Plan p;
    Outcome o = b.predict(w, p);
    b.run_until(static_cast<uint64_t>(o.c_end));
    std::vector<Beat> beats(2);
    beats[0].addr = AL_RX_REC_COUNT_OFFSET;
    beats[1].addr = AL_RX_REC_COUNT_OFFSET;
    b.transfer(beats);
    if (beats[0].rdata != 0 || beats[1].rdata != 1)
      b.fail("REC_COUNT %u then %u around the record write, expected 0 then 1", beats[0].rdata, beats[1].rdata);
    b.finish(w, p, "record latency");
    if (b.irq_at(o.c_end + 1) || !b.irq_at(o.c_end + 2)) b.fail("DONE interrupt not in cycle c_e + 2");
    drain(b, "record latency");
  }
  b.write(AL_RX_IRQ_ENABLE_OFFSET, 0);
  b.clear_errors();
  b.outputs_left("overflow");
}

// RX_STOP in every phase

void test_stop(Bench& b) {
  const char* names[] = {"PENDING", "decision cycle", "LEAD", "SEARCH", "SFD", "DATA", "DECODE"};
  for (int k = 0; k < 7; k++) {
    Config c = random_config(b);
    c.lead = 200;
    c.timeout = 2000000;
    Window w = open_window(b, c, true, 80 * 600);
    Plan p = frame_plan(b, w, w.c_open + 40, true, 3);
    switch (k) {
      case 0: p.stop = static_cast<int64_t>(w.c_d) + 3; break;
      case 1: p.stop = w.c_rise - 1; break;
      case 2: p.stop = w.c_rise + 50; break;
      case 3: p.stop = w.c_open + 20; break;
      case 4: p.stop = p.lock + 10; break;
      case 5: p.stop = p.phr + 1; break;
      default: p.stop = p.air_end + 10; break;
    }
    b.play(w, p);
    b.stop_at(p.stop);
    std::string what = std::string("stop in ") + names[k];
    Outcome o = b.finish(w, p, what.c_str());
    if (o.status != kAborted || o.c_end != p.stop) b.fail("%s predicted %s", what.c_str(), status_name(o.status));
    b.check_head(what.c_str());
    b.pop(what.c_str());
  }

  // A stop in the cycle the window ends by itself, and one cycle later
  for (int late = 0; late < 2; late++) {
    Config c = random_config(b);
    c.timeout = 2000000;
    Window w = open_window(b, c, false, 0);
    Plan p = frame_plan(b, w, w.c_open, late == 0, 2);
    b.play(w, p);
    b.stop_at(p.done + late);
    Plan predicted = p;
    predicted.stop = p.done + late;
    const char* what = late ? "stop after the end" : "stop in the ending cycle";
    Outcome o = b.finish(w, predicted, what);
    if (o.status != (late == 0 ? kOk : kCrcError)) b.fail("%s predicted %s", what, status_name(o.status));
    b.idle(5);
    b.check_head(what);
    b.pop(what);
  }
  b.outputs_left("stop");
}

// Reset in mid-window with accesses around its end

void test_reset(Bench& b) {
  for (int k = 0; k < 5; k++) {
    Config c = random_config(b);
    c.timeout = 2000000;
    c.lead = 30;
    c.poll_enable = true;
    c.poll_value |= 1;
    c.poll_mask |= 1;
    Window w = open_window(b, c, k == 0, 80 * 2000);
    Plan p = frame_plan(b, w, w.c_open + 30, true, 5);
    p.poll = true;
    b.play(w, p);

    // Reset while pending, sampling, in the data phase, in the cycle the decoders end, and in the record write,
    // which shows its event and loses the record
    const int64_t resets_at[] = {static_cast<int64_t>(w.c_d) + 50, w.c_open + 10, p.phr + 12, p.done, p.done + 1};
    int64_t when = resets_at[k];
    Outcome ending = b.predict(w, p);
    b.run_until(static_cast<uint64_t>(when));

    // The last reset cycle carries an address phase, the first cycle after it the next one
    std::vector<Beat> around(3);
    around[0].addr = k == 1 ? AL_RX_STATUS_OFFSET : AL_RX_W_LEAD_OFFSET;
    around[0].write = k != 1;
    around[0].wdata = 0x123;
    const uint32_t first_reads[] = {AL_RX_W_ACQ_OFFSET, AL_RX_W_POLL_OFFSET, AL_RX_W_POLL_VALUE_OFFSET,
                                    AL_RX_W_POLL_MASK_OFFSET, AL_RX_W_POLL_OFFSET};
    const uint32_t first_values[] = {AL_RX_W_ACQ_RESET, 0, 0, 0, 0};
    around[1].addr = first_reads[k];
    around[2].addr = AL_RX_W_LEAD_OFFSET;
    int64_t reset_start = static_cast<int64_t>(b.cycle());
    b.reset_with_transfers(4, around);
    int64_t reset_end = reset_start + 4;
    if (static_cast<int64_t>(around[0].addr_cycle) != reset_end - 1)
      b.fail("address phase in cycle %" PRIu64 ", the last reset cycle is %" PRId64, around[0].addr_cycle, reset_end - 1);
    if (static_cast<int64_t>(around[1].addr_cycle) != reset_end)
      b.fail("first read's address phase in cycle %" PRIu64 ", reset ended with cycle %" PRId64, around[1].addr_cycle,
             reset_end);
    if (around[0].error || around[1].error || around[2].error) b.fail("access around reset got ERROR");
    if (k == 1 && around[0].rdata != 0) b.fail("STATUS read presented in reset returned 0x%x", around[0].rdata);
    if (around[1].rdata != first_values[k])
      b.fail("register 0x%03x reads 0x%x in the first cycle after reset, expected 0x%x", first_reads[k], around[1].rdata,
             first_values[k]);
    uint32_t want_lead = k == 1 ? 0 : 0x123;
    if (around[2].rdata != want_lead) b.fail("W_LEAD reads 0x%x after reset, expected 0x%x", around[2].rdata, want_lead);
    b.expect_rx_en(reset_start + 1, static_cast<int64_t>(b.cycle()), false, "reset in a window");
    b.idle(20);
    if (b.read(AL_RX_STATUS_OFFSET) != 0 || b.read(AL_RX_REC_COUNT_OFFSET) != 0 || b.read(AL_RX_ERROR_OFFSET) != 0)
      b.fail("state left after reset");
    b.drop_outputs_before(b.cycle());
    if (k >= 2) check_buffer(b, w.buffer, 5, "buffer contents across reset");
    if (k == 4) {
      if (ending.c_end + 1 != when) b.fail("bench placed the reset in cycle %" PRId64 ", not c_e + 1", when);
      b.check_event(ending, "reset in the record write");
    }
    b.write(AL_RX_W_LEAD_OFFSET, 0);

    // A refused start, then a whole window with its interrupt
    b.start_refused(AL_RX_ERROR_CONFIG_INVALID, "start on the reset configuration");
    b.write(AL_RX_IRQ_STATUS_OFFSET, AL_RX_IRQ_ERROR);
    b.write(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE);
    Window x = open_window(b, random_config(b), false, 0);
    Plan q = frame_plan(b, x, x.c_open, true, 2);
    b.play(x, q);
    Outcome o = b.finish(x, q, "window after reset");
    if (b.irq_at(o.c_end + 1) || !b.irq_at(o.c_end + 2)) b.fail("DONE interrupt of the window after reset not in c_e + 2");
    b.check_head("window after reset");
    b.pop("window after reset");
    b.write(AL_RX_IRQ_STATUS_OFFSET, AL_RX_IRQ_DONE);
    b.write(AL_RX_IRQ_ENABLE_OFFSET, 0);
  }
  b.outputs_left("reset");
}

// RX_START in the cycle a record is written

void test_start_meets_record(Bench& b) {
  Config c = random_config(b);
  c.timeout = 0;
  c.lead = 0;
  for (int other_held = 0; other_held < 2; other_held++) {
    if (other_held) {
      Config f = random_config(b);
      Window h = open_window(b, f, false, 0);
      if (h.buffer != 0) b.fail("holding window not on buffer 0");
      Plan q = frame_plan(b, h, h.c_open, true, 1);
      b.play(h, q);
      b.finish(h, q, "holding window");
    }
    Window w = open_window(b, c, false, 0);
    Plan p;
    Outcome o = b.predict(w, p);
    b.run_until(static_cast<uint64_t>(o.c_end));
    bool ok = b.write(AL_RX_CTRL_OFFSET, AL_RX_CTRL_START);
    uint64_t c_d = b.last_beat().addr_cycle + 1;
    if (c_d != static_cast<uint64_t>(o.c_end + 1)) b.fail("start not in the record write cycle");
    b.finish(w, p, "window ending under a start");

    // The ending window's buffer is still owned, so the start takes the other or none
    if (other_held) {
      if (ok || b.read(AL_RX_ERROR_OFFSET) != AL_RX_ERROR_NO_BUFFER)
        b.fail("start in the write cycle with the other buffer held");
      b.write(AL_RX_ERROR_OFFSET, kErrAll);
    } else {
      if (!ok) b.fail("start in the record write cycle refused");
      Window n;
      n.cfg = c;
      n.c_d = c_d;
      n.buffer = 1 - w.buffer;
      b.model().take(n.buffer);
      b.predict_start(n);
      if (b.top().o_buffer != n.buffer) b.fail("start in the write cycle took buffer %d", b.top().o_buffer);
      Plan q;
      b.finish(n, q, "window started in the write cycle");
    }
    drain(b, "start meets record");
  }
  b.outputs_left("start meets record");
}

// Configuration taken at the start

void test_config_latch(Bench& b) {
  Config c = random_config(b);
  c.lead = 100;
  c.timeout = 3000;
  Window w = open_window(b, c, true, 80 * 1500);
  auto check_cfg = [&](const Config& want, const char* when) {
    Val_rx_host_tb& t = b.top();
    bool same = t.o_cfg_code_index == want.code && t.o_cfg_sfd_pol == want.sfd && t.o_cfg_scr_seed == want.scrambler &&
                t.o_cfg_sym_len == want.symlen && t.o_cfg_burst_mode == want.burst && t.o_cfg_antd == want.antd &&
                t.o_cfg_acq_threshold == want.threshold && t.o_cfg_acq_symbols == want.acq_symbols &&
                t.o_cfg_verify_symbols == want.verify_symbols && t.o_cfg_cir_symbols == want.cir_symbols &&
                t.o_cfg_fp_threshold == want.fp && t.o_cfg_noise_multiple == want.noise &&
                t.o_cfg_rx_lead == want.lead && t.o_cfg_poll_enable == want.poll_enable &&
                t.o_cfg_poll_offset == want.poll_offset && t.o_cfg_poll_value == want.poll_value &&
                t.o_cfg_poll_mask == want.poll_mask;
    if (!same) b.fail("configuration seen by the units differs from the one taken (%s)", when);
  };
  b.idle(3);
  check_cfg(c, "pending");
  Config other = random_config(b);
  other.poll_enable = !c.poll_enable;
  other.poll_value = ~c.poll_value;
  other.open = b.rand32();
  other.lead = 7;
  other.timeout = 99;
  b.configure(other);
  check_cfg(c, "after writes while pending");
  b.run_until(static_cast<uint64_t>(w.c_open + 20));
  b.configure(other);
  check_cfg(c, "after writes while sampling");
  Plan p;
  b.finish(w, p, "window under configuration writes");
  b.pop("window under configuration writes");
  Window v = b.start(other, false);
  b.idle(2);
  check_cfg(other, "next window");
  Plan q;
  b.finish(v, q, "next window");
  b.pop("next window");
  b.outputs_left("configuration");
}

// Events of the units meeting each other, the stop or the timeout in one cycle

void test_event_meets(Bench& b) {
  struct Meet {
    const char* what;
    int want;
  };
  const Meet meets[] = {{"lock in the timeout's ending cycle", kOk},
                        {"lock one cycle after it", kTimeout},
                        {"stop with the preamble lost", kSfdTimeout},
                        {"SFD with the preamble lost", kOk},
                        {"stop with the last chip", kAborted},
                        {"stop with a PHR error", kPhrError},
                        {"stop with lock", kAborted}};
  for (int k = 0; k < 7; k++) {
    Config c = random_config(b);
    c.lead = 10;
    c.timeout = k < 2 ? static_cast<uint32_t>(80 * (50 + b.rand_int(50)) + b.rand_int(80)) : 2000000;
    Window w = open_window(b, c, false, 0);
    Plan p = frame_plan(b, w, w.c_open, true, 2);
    switch (k) {
      case 0:
      case 1: {
        int64_t delta = w.c_timeout - 1 + k - p.lock;
        p.lock += delta;
        p.sfd += delta;
        p.phr += delta;
        p.air_end += delta;
        p.done += delta;
        for (auto& write_at : p.writes) write_at.first += delta;
        break;
      }
      case 2:
        p.sfd = -1;
        p.lost = p.lock + 20;
        p.stop = p.lost;
        break;
      case 3: p.lost = p.sfd; break;
      case 4: p.stop = p.air_end; break;
      case 5:
        p.phr_ok = false;
        p.stop = p.phr;
        break;
      default: p.stop = p.lock; break;
    }
    b.play(w, p);
    if (p.stop >= 0) b.stop_at(p.stop);
    Outcome o = b.finish(w, p, meets[k].what);
    if (o.status != meets[k].want) b.fail("%s predicted %s", meets[k].what, status_name(o.status));
    b.check_head(meets[k].what);
    b.pop(meets[k].what);
  }
  b.outputs_left("event meets");
}

// POLL bit and event port for every status, on a full FIFO and beside a pop

void test_poll_event(Bench& b) {
  size_t events_before = b.events_seen();
  int windows = 0;

  // The deframer's match survives only in an OK record, and the event carries every record
  const int kinds[] = {kOk, kCrcError, kTimeout, kSfdTimeout, kPhrError, kBlocked, kAborted};
  for (int round = 0; round < 3; round++) {
    for (int kind : kinds) {
      Config c = random_config(b);
      c.poll_enable = true;
      c.timeout = kind == kTimeout ? static_cast<uint32_t>(b.rand_int(30000)) : 2000000;
      Window w = open_window(b, c, b.rand_int(2) != 0, 80 * b.rand_int(400));
      Plan p = frame_plan(b, w, w.c_open + b.rand_int(300), kind != kCrcError, 2);
      p.poll = round != 1;
      if (kind == kTimeout) {
        p = Plan();
      } else if (kind == kSfdTimeout) {
        p.sfd = -1;
        p.phr = -1;
        p.air_end = -1;
        p.done = -1;
        p.lost = p.lock + 1 + b.rand_int(500);
      } else if (kind == kPhrError) {
        p.phr_ok = false;
      } else if (kind == kBlocked) {
        int64_t hit = p.phr + 1 + b.rand_int(20);
        p.tx = {{hit, hit + 5}};
      } else if (kind == kAborted) {
        p.stop = round == 2 ? p.sfd : p.phr + 1 + b.rand_int(30);
      }
      b.play(w, p);
      if (p.stop >= 0) b.stop_at(p.stop);
      std::string what = std::string("event of ") + status_name(kind);
      Outcome o = b.finish(w, p, what.c_str());
      windows++;
      if (o.status != kind) b.fail("bench meant %s, predicted %s", status_name(kind), status_name(o.status));
      b.check_head(what.c_str());
      b.pop(what.c_str());
    }
  }

  // A matched frame dropped on a full FIFO still gives its event
  Config t = random_config(b);
  t.timeout = 0;
  t.lead = 0;
  for (int k = 0; k < kDepth; k++) {
    Window w = open_window(b, t, false, 0);
    Plan none;
    b.finish(w, none, "filling the FIFO");
    windows++;
  }
  b.clear_errors();
  {
    Config c = random_config(b);
    c.poll_enable = true;
    Window w = open_window(b, c, false, 0);
    Plan p = frame_plan(b, w, w.c_open, true, 3);
    p.poll = true;
    b.play(w, p);
    b.finish(w, p, "matched frame dropped");
    windows++;
    if (b.read(AL_RX_ERROR_OFFSET) != AL_RX_ERROR_RECORD_OVF) b.fail("dropped matched frame did not set RECORD_OVF");
    b.check_head("matched frame dropped");
    b.clear_errors();
  }

  // A pop in the record write cycle of a matched frame
  {
    Config c = random_config(b);
    c.poll_enable = true;
    Window w = open_window(b, c, false, 0);
    Plan p = frame_plan(b, w, w.c_open, true, 3);
    p.poll = true;
    Outcome o = b.predict(w, p);
    b.play(w, p);
    b.run_until(static_cast<uint64_t>(o.c_end));
    b.write(AL_RX_REC_POP_OFFSET, 0);
    if (b.last_beat().data_cycle != static_cast<uint64_t>(o.c_end + 1)) b.fail("pop not in the record write cycle");
    b.model().pop();
    b.finish(w, p, "pop beside a matched frame's event");
    windows++;
    if (b.read(AL_RX_ERROR_OFFSET) != 0) b.fail("pop in the write cycle still overflowed");
    b.check_head("pop beside a matched frame's event");
  }
  drain(b, "poll events");

  size_t events = b.events_seen() - events_before;
  if (events != static_cast<size_t>(windows)) b.fail("%zu events for %d windows", events, windows);
  b.note("%zu events for %d windows", events, windows);
  b.outputs_left("poll events");
}

struct Case {
  const char* name;
  void (*run)(Bench&);
};

}  // namespace

int main(int argc, char** argv) {
  const Case cases[] = {{"registers, reset values and access rules", test_registers},
                        {"immediate start, o_rx_en lead and timeout", test_start_immediate},
                        {"start at a time, late starts, start lanes, wrap", test_start_at_time},
                        {"refused starts", test_refusals},
                        {"transmitter priority and BLOCKED", test_blocked},
                        {"transmitter request held for the PHR", test_phr_hold},
                        {"SFD limit of 1,040 symbols", test_sfd_limit},
                        {"statuses and record fields", test_statuses},
                        {"buffer ownership and hold until pop", test_ownership},
                        {"record FIFO overflow, pops and W1C", test_overflow},
                        {"RX_STOP in every phase", test_stop},
                        {"events meeting in one cycle", test_event_meets},
                        {"reset in mid-window", test_reset},
                        {"RX_START in the record write cycle", test_start_meets_record},
                        {"configuration taken at start", test_config_latch},
                        {"POLL bit and event port", test_poll_event}};

  // An optional --only TEXT runs the cases whose names contain it
  std::string only;
  for (int i = 1; i + 1 < argc; i++) {
    if (std::string(argv[i]) == "--only") only = argv[i + 1];
  }

  Tally tally;
  auto begin = std::chrono::steady_clock::now();
  uint64_t seed = 1;
  for (const auto& cs : cases) {
    seed++;
    if (!only.empty() && std::string(cs.name).find(only) == std::string::npos) continue;
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->errorLimit(1000000);
    std::printf("test: %s\n", cs.name);
    std::fflush(stdout);
    int failures = 0;
    uint64_t cycles = 0;
    {
      Bench b(context.get(), 0x5EED0000 + 977 * seed);
      b.set_time_origin(uint64_t{b.rand32()} << 8);
      b.set_watchdog(kWatchdog);
      try {
        cs.run(b);
      } catch (const std::exception& e) {
        b.fail("stopped: %s", e.what());
      }
      failures = b.failures();
      cycles = b.cycle();
    }
    int assertions = static_cast<int>(context->errorCount());
    bool ok = failures == 0 && assertions == 0;
    std::printf("%s: %s (%" PRIu64 " cycles, %d bench failures, %d assertion failures)\n", ok ? "PASS" : "FAIL", cs.name,
                cycles, failures, assertions);
    std::fflush(stdout);
    ok ? tally.passed++ : tally.failed++;
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("run time %.1f s\n", seconds);
  std::printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
