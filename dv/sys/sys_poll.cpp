// Tag system cases of the poll response

#include "sys_poll.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <memory>

#include "al_model.h"
#include "channel.h"
#include "rx_sources.h"
#include "sys_firmware.h"

namespace sys {

namespace {

constexpr int64_t kLeadTime = 1500 * kUnitsPerCycle;
constexpr int64_t kOpenToFirst = 4 * kSymbolUnits;
constexpr uint32_t kRxLead = 64;
constexpr uint32_t kRxTimeout = static_cast<uint32_t>(kOpenToFirst + 90 * kSymbolUnits);
constexpr uint64_t kRecordMargin = AL_RX_RECORD_LATENCY_MAX + 4000;
constexpr double kTofTolerance = 32.0;
constexpr uint64_t kExchangeWatchdog = 900000;

// First-path fraction of 0.375, above the sidelobes of pulse shape 0 as the ADC samples it
constexpr uint32_t kCirPoll = (0x60u << AL_RX_W_CIR_FP_SHIFT) | (AL_RX_W_CIR_RESET & AL_RX_W_CIR_SYMBOLS_MASK);

// Poll and response payloads after the automatic header: a type byte, then the tag ID in the
// poll and the 12-byte block in the response
constexpr uint16_t kAnchorId = 0xA001;
constexpr uint16_t kTagId = 0x0042;
constexpr uint8_t kPollType = 0x50;
constexpr uint8_t kResponseType = 0x51;
constexpr int kPollBytes = 20;
constexpr int kFilterByte = 3;
constexpr uint32_t kFilterMask = 0x00FFFFFF;
constexpr int kBlockByte = 4;
constexpr int kResponseBytes = 3 + 1 + AL_RESPONSE_BLOCK_BYTES + 2;

// Terms of the least reply delay: the transmitter's latencies, and how early a clean timestamp can be
constexpr int kDecideLatency = 4;
constexpr int kPollArmLatency = 1;
constexpr uint64_t kEarlyUnits = 16;

// The tag's side of one exchange: clock offset, flight and the two paths at the tag, in true units
struct Link {
  double ppm = 0.0;
  double tof = 0.0;
  double rx_path = 0.0;
  double tx_path = 0.0;
  double carrier_phase = 0.0;
  bool noise = false;
  double ebn0_db = 8.0;
  uint64_t seed = 1;
};

struct Exchange {
  al::Desc poll;
  al::Desc response;
  Link link;
  uint16_t poll_tag = kTagId;
  bool least = false;  // the reply delay is the specification's bound
  uint64_t extra = 0;  // units above the bound otherwise
  int reset = 0;       // kResetArmed or kResetInFrame
  int64_t wrap_at = 0; // load the time so that it wraps this many units after T_p, 0 for no load
};

// Resets of both blocks after the poll's event: while the response waits for its start, and in
// the middle of the response frame
constexpr int kResetArmed = 1;
constexpr int kResetInFrame = 2;
constexpr int kResetCycles = 5;

// Results over a case
struct Tally {
  int polls = 0;
  int received = 0;
  int answered = 0;
  int cancelled = 0;
  int reset = 0;
  double tof_error_max = 0.0;
  double latency_max = 0.0;
};

int64_t unwrap_near(const SysBench& b, uint64_t t) { return b.now() + time_diff(t, wrap(b.now())); }

uint64_t cycle_at_time(const SysBench& b, double time) {
  return b.cycle_of_sample(static_cast<int64_t>(std::ceil(time)) >> 4) + 1;
}

uint64_t read_le(const std::vector<uint8_t>& bytes, size_t at, int count) {
  uint64_t value = 0;
  for (int k = 0; k < count; k++) value |= static_cast<uint64_t>(bytes[at + static_cast<size_t>(k)]) << (8 * k);
  return value;
}

al::Desc poll_desc(int sym_len, int burst, int code, uint8_t sfd, uint16_t seed, int shape) {
  al::Desc d;
  d.timing = al::kAtTime;
  d.sym_len = sym_len;
  d.burst_mode = burst;
  d.preamble_len = 128;
  d.code_index = code;
  d.sfd = sfd;
  d.scr_seed = seed;
  d.shape = shape;
  d.psdu_len = kPollBytes;
  d.auto_hdr = true;
  d.tag_id = kAnchorId;
  return d;
}

al::Desc response_desc(int sym_len, int burst, int preamble, int code, uint8_t sfd, uint16_t seed, int shape,
                       int gain) {
  al::Desc d;
  d.timing = al::kResponse;
  d.buffer = 0;
  d.psdu_len = kResponseBytes;
  d.auto_hdr = true;
  d.tag_id = kTagId;
  d.sym_len = sym_len;
  d.burst_mode = burst;
  d.preamble_len = preamble;
  d.code_index = code;
  d.sfd = sfd;
  d.scr_seed = seed;
  d.shape = shape;
  d.gain = gain;
  d.resp_enable = true;
  d.resp_offset = kBlockByte;
  d.lead = {200, 100, 400};
  d.lag = {20, 10, 30};
  return d;
}

std::vector<uint8_t> poll_payload(uint16_t tag, uint8_t number) {
  std::vector<uint8_t> bytes = {kPollType, static_cast<uint8_t>(tag), static_cast<uint8_t>(tag >> 8), number};
  while (bytes.size() < static_cast<size_t>(kPollBytes - 5)) bytes.push_back(static_cast<uint8_t>(0x30 + bytes.size()));
  return bytes;
}

// Placeholder bytes where the block goes, so that a missing substitution shows
std::vector<uint8_t> response_payload() {
  std::vector<uint8_t> bytes = {kResponseType};
  bytes.resize(1 + AL_RESPONSE_BLOCK_BYTES, 0xEE);
  return bytes;
}

// Least reply delay of the transmitter's interface specification, every term
uint64_t least_reply_delay(const al::Desc& poll, const al::Desc& response, uint16_t w_antd) {
  std::array<size_t, 4> chips = al::section_chips(poll);
  uint64_t airtime = 64 * static_cast<uint64_t>(chips[2] + chips[3]);
  uint64_t stretched = airtime + (airtime + 24999) / 25000;
  uint64_t lead = static_cast<uint64_t>(al::kLeadFixed + al::lead_need(response, al::AfeState{}));
  uint64_t cycles = AL_RX_RECORD_LATENCY_MAX + AL_RX_END_LATENCY + kPollArmLatency + kDecideLatency + lead;
  return stretched + w_antd + kEarlyUnits + static_cast<uint64_t>(kUnitsPerCycle) * cycles +
         static_cast<uint64_t>(response.preamble_len + 8) * kSymbolUnits + response.antd;
}

// Response on the lane bus against the model, after the samples and pulses of earlier exchanges.
// Returns the frame's last sample.
int64_t check_response(SysBench& b, const al::Desc& d, const std::vector<uint8_t>& payload, uint8_t seq,
                       const al::Poll& poll, int64_t floor_sample, uint64_t since_cycle) {
  std::vector<uint8_t> txbuf = payload;
  txbuf.resize(AL_TXBUF_BYTES, 0);
  std::vector<int8_t> chips = al::frame_chips(d, txbuf.data(), seq, &poll);
  if (chips.empty()) {
    b.fail("model refused the response descriptor");
    return floor_sample;
  }
  int64_t rmarker = unwrap_near(b, al::response_rmarker_time(d, poll.time));
  int64_t t_first = rmarker - static_cast<int64_t>(al::frame_span_units(d));
  int64_t first_sample = t_first >> 4;
  std::vector<int8_t> expect = al::shape_frame(chips, static_cast<int>(t_first & 15), d.shape, d.gain);
  int64_t end_sample = first_sample + static_cast<int64_t>(expect.size());

  // Enables from c0 - lead through c31 + lag
  uint64_t c0 = b.cycle_of_sample(first_sample);
  uint64_t c31 = b.cycle_of_sample(first_sample + 4 * static_cast<int64_t>(chips.size() - 1) + 31);
  int max_lag = *std::max_element(d.lag.begin(), d.lag.end());
  b.run_until(c31 + static_cast<uint64_t>(max_lag) + 2);
  const Pin pins[3] = {kTxEn, kPaEn, kLoEn};
  const char* names[3] = {"tx_en", "pa_en", "lo_en"};
  for (int e = 0; e < 3; e++) {
    std::vector<Edge> edges;
    for (const Edge& edge : b.edges(pins[e])) {
      if (edge.cycle > since_cycle) edges.push_back(edge);
    }
    uint64_t rise = c0 - d.lead[static_cast<size_t>(e)];
    uint64_t fall = c31 + d.lag[static_cast<size_t>(e)] + 1;
    bool right = edges.size() == 2 && edges[0].level && edges[0].cycle == rise && !edges[1].level &&
                 edges[1].cycle == fall;
    if (!right)
      b.fail("%s: %zu edges, first at cycle %" PRIu64 ", expected a rise at %" PRIu64 " and a fall at %" PRIu64,
             names[e], edges.size(), edges.empty() ? 0 : edges[0].cycle, rise, fall);
  }

  // Samples inside the frame, then anything outside it
  int wrong = 0;
  size_t nonzero = 0;
  const std::map<int64_t, int8_t>& seen = b.lane_samples();
  for (size_t k = 0; k < expect.size(); k++) {
    int64_t sample = first_sample + static_cast<int64_t>(k);
    auto it = seen.find(sample);
    int got = it == seen.end() ? 0 : it->second;
    if (expect[k] != 0) nonzero++;
    if (got != expect[k] && wrong++ < 8)
      b.fail("response sample %zu (absolute %" PRId64 ") is %d, model %d", k, sample, got, expect[k]);
  }
  for (auto it = seen.upper_bound(floor_sample); it != seen.end(); ++it) {
    if ((it->first < first_sample || it->first >= end_sample) && wrong++ < 8)
      b.fail("lane sample %" PRId64 " is %d outside the response [%" PRId64 ", %" PRId64 ")", it->first, it->second,
             first_sample, end_sample);
  }

  // One RMARKER pulse
  std::vector<int64_t> pulses;
  for (int64_t sample : b.rmarkers()) {
    if (sample > floor_sample) pulses.push_back(sample);
  }
  if (pulses.size() != 1 || pulses[0] != (rmarker >> 4))
    b.fail("%zu RMARKER pulses, first at sample %" PRId64 ", expected one at %" PRId64, pulses.size(),
           pulses.empty() ? -1 : pulses[0], rmarker >> 4);
  b.note("response: %zu samples (%zu nonzero) against the model, RMARKER on the lane bus at 0x%010" PRIx64
         ", phase %d, %d wrong",
         expect.size(), nonzero, wrap(rmarker), static_cast<int>(t_first & 15), wrong);
  return std::max(end_sample, floor_sample);
}

// Nothing on the lane bus or the enables since an exchange began
void check_silent(SysBench& b, int64_t floor_sample, uint64_t since_cycle) {
  auto it = b.lane_samples().upper_bound(floor_sample);
  if (it != b.lane_samples().end()) b.fail("lane sample %" PRId64 " is %d after a cancel", it->first, it->second);
  for (int64_t sample : b.rmarkers()) {
    if (sample > floor_sample) b.fail("RMARKER pulse at sample %" PRId64 " after a cancel", sample);
  }
  for (Pin pin : {kTxEn, kPaEn, kLoEn}) {
    for (const Edge& edge : b.edges(pin)) {
      if (edge.cycle > since_cycle) b.fail("AFE enable moved in cycle %" PRIu64 " after a cancel", edge.cycle);
    }
  }
}

// Reset with a transmitter read held over its end and the next accesses from the first cycle after
// it, then nothing on the lane bus or the enables where the response would have been
void reset_response(SysBench& b, const al::Desc& response, uint64_t t_p, const char* what) {
  struct Access {
    const char* name;
    uint32_t addr;
  };
  const Access accesses[] = {
      {"TX STATUS", kTxBase + AL_STATUS_OFFSET},         {"RX W_POLL", kRxBase + AL_RX_W_POLL_OFFSET},
      {"TX D_RESPONSE", kTxBase + AL_D_RESPONSE_OFFSET}, {"RX W_POLL_VALUE", kRxBase + AL_RX_W_POLL_VALUE_OFFSET},
      {"TX QUEUE_STATUS", kTxBase + AL_QUEUE_STATUS_OFFSET}, {"TX REC_STATUS", kTxBase + AL_REC_STATUS_OFFSET},
      {"RX REC_STATUS", kRxBase + AL_RX_REC_STATUS_OFFSET},  {"TX STATUS", kTxBase + AL_STATUS_OFFSET},
  };
  std::vector<Beat> beats;
  for (const Access& access : accesses) beats.push_back(read_beat(access.addr));
  uint64_t c_reset = b.cycle();
  bool tx_en = b.pin(kTxEn);
  int64_t end = unwrap_near(b, al::response_rmarker_time(response, t_p)) +
                static_cast<int64_t>(al::airtime_units(response) - al::frame_span_units(response));
  uint64_t end_cycle = b.cycle_of_sample(end >> 4);
  b.reset_with_transfers(kResetCycles, beats);
  uint64_t c_first = c_reset + kResetCycles;
  if (b.reset_end() != c_first || beats[1].addr_cycle != c_first)
    b.fail("%s: reset ended before cycle %" PRIu64 " with the second access in %" PRIu64 ", expected %" PRIu64, what,
           b.reset_end(), beats[1].addr_cycle, c_first);
  for (size_t k = 0; k < beats.size(); k++) {
    if (beats[k].error || beats[k].rdata != 0)
      b.fail("%s: %s read in cycle %" PRIu64 " gave %s 0x%08x, expected OKAY 0", what, accesses[k].name,
             beats[k].data_cycle, beats[k].error ? "ERROR" : "OKAY", beats[k].rdata);
  }

  // Wait past the response's end on the old time, which the new count reaches sooner
  b.run_until(c_first + (end_cycle > c_reset ? end_cycle - c_reset : 0) + 2000);
  const char* names[kPins] = {"tx_en", "pa_en", "lo_en", "o_rx_en", "tx irq", "rx irq"};
  for (int p = 0; p < kPins; p++) {
    if (!b.edges(static_cast<Pin>(p)).empty())
      b.fail("%s: %s moved in cycle %" PRIu64 " after reset", what, names[p], b.edges(static_cast<Pin>(p))[0].cycle);
  }
  if (!b.lane_samples().empty() || !b.rmarkers().empty() || !b.poll_events().empty())
    b.fail("%s: %zu lane samples, %zu RMARKER pulses and %zu poll events after reset", what, b.lane_samples().size(),
           b.rmarkers().size(), b.poll_events().size());
  b.note("%s: reset in cycle %" PRIu64 " with tx_en %s, %zu accesses from the last reset cycle on, quiet for %" PRIu64
         " cycles",
         what, c_reset, tx_en ? "high" : "low", beats.size(), b.cycle() - c_first);
}

// One poll and its response
void exchange(SysBench& b, Firmware& fw, Timeline& timeline, const Exchange& x, uint8_t& seq, int64_t& floor_sample,
              Tally& tally) {
  b.set_watchdog(kExchangeWatchdog);
  tally.polls++;
  uint16_t w_antd = static_cast<uint16_t>(std::lround(x.link.rx_path));
  al::Desc response = x.response;
  response.antd = static_cast<uint16_t>(std::lround(x.link.tx_path));
  uint64_t bound = least_reply_delay(x.poll, response, w_antd);
  response.sched_time = x.least ? bound : bound + x.extra;
  uint64_t reply = response.sched_time;

  // Time load that puts the next 40-bit wrap a chosen distance after the poll's arrival. The bench
  // keeps counting on from the loaded value plus whole wraps, so that its lane samples stay in order.
  if (x.wrap_at != 0) {
    int64_t next_wrap = (b.now() / kWrap + 1) * kWrap;
    int64_t ahead = kLeadTime + kOpenToFirst + static_cast<int64_t>(al::frame_span_units(x.poll)) +
                    static_cast<int64_t>(x.link.tof + x.link.rx_path) + 40 * kUnitsPerCycle;
    int64_t value = next_wrap - x.wrap_at - ahead;
    value -= value % kWordUnits;
    uint64_t data_cycle = 0;
    if (!fw.load_systime(wrap(value), &data_cycle)) return;
    b.follow_time_load(data_cycle, static_cast<uint64_t>(value));
    b.note("poll %d: system time loaded with 0x%010" PRIx64 " for a wrap %" PRId64 " units after the poll's arrival",
           tally.polls, wrap(value), x.wrap_at);
  }

  // Response and filter ahead of the window
  std::vector<uint8_t> payload = response_payload();
  uint64_t push_cycle = 0;
  if (!fw.tx_buffer(response.buffer, payload) || !fw.tx_push(response, &push_cycle)) return;
  if (!(fw.tx_status() & AL_STATUS_RESPONSE)) b.fail("STATUS.RESPONSE not set after the response push");
  if (!fw.rx_filter(true, kFilterByte, kPollType | static_cast<uint32_t>(kTagId) << 8, kFilterMask)) return;

  // Anchor's poll through the channel, which holds the flight and the tag's receive path
  int64_t t_open = b.now() + kLeadTime;
  rxtb::Air air;
  air.tau = x.link.tof + x.link.rx_path;
  air.clock_ppm = x.link.ppm;
  air.carrier_ppm = x.link.ppm / (1.0 + x.link.ppm * 1e-6);
  air.carrier_phase = x.link.carrier_phase;
  air.noise = x.link.noise;
  air.ebn0_db = x.link.ebn0_db;
  air.seed = x.link.seed;
  uint8_t number = static_cast<uint8_t>(tally.polls);
  auto poll = rxtb::make_beacon(x.poll, poll_payload(x.poll_tag, number), number, t_open + kOpenToFirst,
                                b.word_grid(t_open - 2 * kSymbolUnits), air);
  timeline.add(b.word_grid(t_open - 2 * kSymbolUnits), poll);
  const al_channel::Truth& truth = poll->truth();
  RxWindow window = window_for(x.poll);
  window.antd = w_antd;
  window.cir = kCirPoll;
  window.lead = kRxLead;
  window.timeout = kRxTimeout;
  window.t_open = wrap(t_open);
  b.note("poll %d: %s, %s, code %d, for tag 0x%04x, clock %+.1f ppm, flight %.2f, receive path %.2f, transmit path "
         "%.2f, %s; reply delay %" PRIu64 " (bound %" PRIu64 ")",
         tally.polls, x.poll.sym_len == al::kSym512 ? "512 chips" : "128 chips",
         x.poll.burst_mode ? "124.8 MHz" : "62.4 MHz", x.poll.code_index, x.poll_tag, x.link.ppm, x.link.tof,
         x.link.rx_path, x.link.tx_path, x.link.noise ? "AWGN" : "clean", reply, bound);
  uint64_t c_d = 0;
  if (!fw.rx_open(window, true, &c_d)) return;

  // Receiver's record and its event
  uint64_t limit = cycle_at_time(b, poll->to_bench_rx(truth.signal_end_rx)) + kRecordMargin;
  if (!fw.wait_irq(kRxIrq, limit)) {
    b.fail("poll %d: no receiver interrupt by cycle %" PRIu64, tally.polls, limit);
    return;
  }
  RxRecord record = fw.rx_record();
  std::vector<uint8_t> psdu;
  if (record.status == static_cast<int>(AL_RX_OK)) psdu = fw.rx_psdu(record.buffer, record.length);
  fw.rx_done();
  std::vector<PollEvent> events;
  for (const PollEvent& e : b.poll_events()) {
    if (e.cycle > c_d) events.push_back(e);
  }
  if (events.size() != 1) {
    b.fail("poll %d: %zu events since the start in cycle %" PRIu64 ", expected 1", tally.polls, events.size(), c_d);
    return;
  }
  const PollEvent event = events[0];
  if (event.match != record.poll || event.time != record.ts || event.cfo != record.cfo)
    b.fail("poll %d: event (match %d, time 0x%010" PRIx64 ", CFO %d) differs from the record (POLL %d, 0x%010" PRIx64
           ", CFO %d)",
           tally.polls, event.match, event.time, event.cfo, record.poll, record.ts, record.cfo);

  // Expected match from what the anchor sent
  bool received = record.status == static_cast<int>(AL_RX_OK) && psdu == truth.psdu;
  if (record.status == static_cast<int>(AL_RX_OK) && psdu != truth.psdu)
    b.fail("poll %d: OK record with a PSDU that differs from the one sent", tally.polls);
  bool for_tag = x.poll_tag == kTagId;
  bool expect_match = received && for_tag;
  if (record.poll != expect_match)
    b.fail("poll %d: record status %d with POLL %d, expected POLL %d", tally.polls, record.status, record.poll,
           expect_match);
  double arrival = poll->to_bench_rx(truth.arrival_rx) - static_cast<double>(w_antd);
  double ts_error = static_cast<double>(time_diff(record.ts, wrap(static_cast<int64_t>(std::floor(arrival))))) -
                    (arrival - std::floor(arrival));
  if (received) tally.received++;

  // Event against the receiver's bound from the ADC word of the poll's last chip
  double last_chip = poll->to_bench_rx(truth.last_chip_rx);
  double latency = static_cast<double>(b.time_of(event.cycle)) - last_chip;
  double latency_bound = static_cast<double>(kUnitsPerCycle) * (AL_RX_RECORD_LATENCY_MAX + 1);
  if (received) tally.latency_max = std::max(tally.latency_max, latency);
  if (received && latency > latency_bound)
    b.fail("poll %d: event %.0f units after the last chip reached the ADC, more than %.0f", tally.polls, latency,
           latency_bound);
  b.note("poll %d: record status %d, POLL %d, event in cycle %" PRIu64 ", T_p 0x%010" PRIx64
         " (%.2f units from the arrival less W_ANTD), CFO %d",
         tally.polls, record.status, record.poll, event.cycle, record.ts, ts_error, record.cfo);
  if (received && !x.link.noise && std::fabs(ts_error) > kTofTolerance)
    b.fail("poll %d: timestamp %.2f units from the arrival, more than one ADC sample", tally.polls, ts_error);

  // Reset while the triggered response waits for its start or is on the lane bus
  if (x.reset != 0 && event.match) {
    if (x.reset == kResetArmed) {
      b.run_until(event.cycle + 100);
      if (!(fw.tx_status() & AL_STATUS_RESPONSE) || b.pin(kTxEn))
        b.fail("poll %d: the response is not waiting for its start before reset", tally.polls);
      reset_response(b, response, event.time, "reset with the response armed");
    } else {
      int64_t rmarker = unwrap_near(b, al::response_rmarker_time(response, event.time));
      b.run_until(b.cycle_of_sample((rmarker - static_cast<int64_t>(al::frame_span_units(response)) / 2) >> 4));
      if (!b.pin(kTxEn) || b.lane_samples().upper_bound(floor_sample) == b.lane_samples().end())
        b.fail("poll %d: the response is not on the lane bus before reset", tally.polls);
      reset_response(b, response, event.time, "reset in the response's preamble");
    }
    tally.reset++;
    return;
  }

  // Transmitter's record
  uint64_t tx_limit = event.cycle + (reply + al::airtime_units(response)) / kUnitsPerCycle + kRecordMargin;
  if (!fw.wait_irq(kTxIrq, tx_limit)) {
    b.fail("poll %d: no transmitter interrupt by cycle %" PRIu64, tally.polls, tx_limit);
    return;
  }
  TxRecord tx = fw.tx_record();
  fw.tx_done();
  uint8_t this_seq = seq++;
  if (!event.match) {
    if (!tx.valid || tx.status != al::kNoPoll || tx.ts != 0 || tx.seq != this_seq)
      b.fail("poll %d: record valid %d, status %d, sequence %d, timestamp 0x%010" PRIx64
             ", expected NO_POLL, %d, 0",
             tally.polls, tx.valid, tx.status, tx.seq, tx.ts, this_seq);
    b.idle(200);
    check_silent(b, floor_sample, push_cycle);
    tally.cancelled++;
    if (fw.tx_status() & AL_STATUS_RESPONSE) b.fail("STATUS.RESPONSE still set after the NO_POLL record");
    return;
  }
  uint64_t t_r = wrap(static_cast<int64_t>(event.time + reply));
  if (!tx.valid || tx.status != al::kSent || tx.ts != t_r || tx.seq != this_seq)
    b.fail("poll %d: record valid %d, status %d, sequence %d, timestamp 0x%010" PRIx64 ", expected SENT, %d, 0x%010" PRIx64,
           tally.polls, tx.valid, tx.status, tx.seq, tx.ts, this_seq, t_r);
  if (x.wrap_at != 0) {
    int64_t boundary = (unwrap_near(b, event.time) / kWrap + 1) * kWrap;
    int64_t rmarker = unwrap_near(b, al::response_rmarker_time(response, event.time));
    int64_t first = rmarker - static_cast<int64_t>(al::frame_span_units(response));
    b.note("poll %d: the time wraps %" PRId64 " units after T_p, %" PRId64 " units after the response's T_first",
           tally.polls, boundary - unwrap_near(b, event.time), boundary - first);
    if (unwrap_near(b, t_r) < boundary) b.fail("poll %d: the time wrap does not fall before T_r", tally.polls);
  }
  al::Poll trigger;
  trigger.time = event.time;
  trigger.cfo = event.cfo;
  int failures = b.failures();
  int64_t end = check_response(b, response, payload, this_seq, trigger, floor_sample, push_cycle);

  // Margin left by the reply delay at the decision of an idle transmitter
  uint64_t c_dec = event.cycle + kPollArmLatency + kDecideLatency;
  int64_t t_first = unwrap_near(b, al::response_t_first(response, event.time));
  int64_t need = static_cast<int64_t>(al::kLeadFixed + al::lead_need(response, al::AfeState{})) * kUnitsPerCycle;
  int64_t margin = t_first - b.time_of(c_dec) - need;
  b.note("poll %d: T_first %" PRId64 " units after the decision cycle %" PRIu64 ", %" PRId64
         " units (%.1f us) more than the late rule needs",
         tally.polls, t_first - b.time_of(c_dec), c_dec, margin, static_cast<double>(margin) / 31948.8);
  if (b.failures() == failures) tally.answered++;
  floor_sample = end;
  if (fw.tx_status() & AL_STATUS_RESPONSE) b.fail("STATUS.RESPONSE still set after the response's record");

  // Time of flight as the anchor takes it: its own poll and response times, the two inserted
  // timestamps, and the tag's clock offset from the inserted carrier estimate
  std::vector<uint8_t> txbuf = payload;
  txbuf.resize(AL_TXBUF_BYTES, 0);
  std::vector<uint8_t> sent = al::psdu_bytes(response, txbuf.data(), this_seq, &trigger);
  uint64_t t_p_sent = read_le(sent, kBlockByte + AL_RESPONSE_TP_BYTE, 5);
  uint64_t t_r_sent = read_le(sent, kBlockByte + AL_RESPONSE_TR_BYTE, 5);
  int cfo_sent = static_cast<int16_t>(read_le(sent, kBlockByte + AL_RESPONSE_CFO_BYTE, 2));
  double ratio = 1.0 + (cfo_sent / 4096.0) / (al_channel::kCarrierCyclesPerUnit * kSymbolUnits);
  double offset = static_cast<double>(poll->offset());
  double t_poll = static_cast<double>(truth.t_r) + offset;
  double lane = static_cast<double>(unwrap_near(b, al::response_rmarker_time(response, event.time)));
  double t_back = poll->channel().to_true(lane - offset) + offset + x.link.tx_path + x.link.tof;
  double round = t_back - t_poll;
  double turnaround = static_cast<double>(time_diff(t_r_sent, t_p_sent)) * ratio;
  double tof = (round - turnaround) / 2.0;
  double tof_error = tof - x.link.tof;
  b.note("poll %d: round trip %.2f, turnaround %.2f (%" PRId64 " tag units, clock ratio from the estimate %.9f, "
         "true %.9f), time of flight %.2f against the channel's %.2f, error %.2f",
         tally.polls, round, turnaround, time_diff(t_r_sent, t_p_sent), ratio, 1.0 + x.link.ppm * 1e-6, tof,
         x.link.tof, tof_error);
  tally.tof_error_max = std::max(tally.tof_error_max, std::fabs(tof_error));
  if (!x.link.noise) {
    if (std::fabs(tof_error) > kTofTolerance)
      b.fail("poll %d: time of flight %.2f units from the channel's, more than one ADC sample", tally.polls,
             tof_error);
  }
}

void run_exchanges(SysBench& b, const std::vector<Exchange>& list, int least_received = -1) {
  Firmware fw(b);
  std::shared_ptr<Timeline> timeline;
  uint8_t seq = 0;
  int64_t floor_sample = -1;
  Tally tally;
  for (size_t k = 0; k < list.size(); k++) {
    // Start from the reset state, the first time and after a reset
    if (k == 0 || list[k - 1].reset != 0) {
      if (!fw.init()) return;
      timeline = std::make_shared<Timeline>();
      b.set_source(timeline);
      seq = 0;
      floor_sample = -1;
    }
    exchange(b, fw, *timeline, list[k], seq, floor_sample, tally);
    if (b.failed() && !list[k].link.noise) break;
  }
  b.note("%d polls, %d received, %d answered exact, %d cancelled, %d ended by reset, time of flight error at most "
         "%.2f units, event at most %.0f cycles after the last chip reached the ADC",
         tally.polls, tally.received, tally.answered, tally.cancelled, tally.reset, tally.tof_error_max,
         tally.latency_max / kUnitsPerCycle);
  if (tally.answered + tally.cancelled + tally.reset != tally.polls)
    b.fail("%d of %d polls neither answered exact, cancelled nor ended by reset",
           tally.polls - tally.answered - tally.cancelled - tally.reset, tally.polls);
  if (least_received >= 0 && tally.received < least_received)
    b.fail("%d polls received, fewer than %d", tally.received, least_received);
}

Exchange exchange_at(SysBench& b, double ppm, const al::Desc& poll, const al::Desc& response) {
  Exchange x;
  x.poll = poll;
  x.response = response;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  x.link.ppm = ppm;
  x.link.tof = 100.0 + 3000.0 * unit(b.rng());
  x.link.rx_path = 9000.0 + 4000.0 * unit(b.rng());
  x.link.tx_path = 12000.0 + 8000.0 * unit(b.rng());
  x.link.carrier_phase = 6.283 * unit(b.rng());
  x.link.seed = b.rng()();
  x.extra = b.rng()() % 40000;
  return x;
}

// Cases

void offsets(SysBench& b) {
  std::vector<Exchange> list = {
      exchange_at(b, -17.5, poll_desc(al::kSym128, al::kPrf62, 5, 0x3C, 0x1234, 0),
            response_desc(al::kSym32, al::kPrf124, 32, 3, 0x5A, 0x2B1D, 1, 40)),
      exchange_at(b, 0.0, poll_desc(al::kSym128, al::kPrf124, 9, 0xA7, 0x4D21, 1),
            response_desc(al::kSym128, al::kPrf62, 64, 11, 0xC3, 0x7001, 0, 63)),
      exchange_at(b, 23.0, poll_desc(al::kSym512, al::kPrf62, 14, 0x66, 0x0F0F, 0),
            response_desc(al::kSym32, al::kPrf62, 16, 7, 0x81, 0x0101, 1, 50)),
  };
  run_exchanges(b, list);
}

void plus_40(SysBench& b) {
  std::vector<Exchange> list = {exchange_at(b, 40.0, poll_desc(al::kSym128, al::kPrf62, 2, 0x99, 0x2468, 1),
                                      response_desc(al::kSym128, al::kPrf124, 64, 15, 0x0F, 0x3030, 0, 63))};
  run_exchanges(b, list);
}

void minus_40(SysBench& b) {
  std::vector<Exchange> list = {exchange_at(b, -40.0, poll_desc(al::kSym128, al::kPrf124, 16, 0x42, 0x1357, 0),
                                      response_desc(al::kSym32, al::kPrf124, 32, 4, 0x6C, 0x2B2B, 1, 55))};
  run_exchanges(b, list);
}

// The specification's bound with the tag's paths and leads, and its own example with both at 0
void least_delay(SysBench& b) {
  Exchange tight = exchange_at(b, -40.0, poll_desc(al::kSym128, al::kPrf62, 6, 0xC3, 0x0ACE, 0),
                         response_desc(al::kSym128, al::kPrf62, 64, 8, 0x24, 0x7ACE, 1, 60));
  tight.least = true;
  Exchange example = exchange_at(b, 40.0, poll_desc(al::kSym128, al::kPrf62, 10, 0x11, 0x0BAD, 1),
                           response_desc(al::kSym128, al::kPrf62, 64, 12, 0x71, 0x0777, 0, 63));
  example.least = true;
  example.link.rx_path = 0.0;
  example.link.tx_path = 0.0;
  example.response.lead = {0, 0, 0};
  constexpr uint64_t kExampleBound = 6837230;
  uint64_t bound = least_reply_delay(example.poll, example.response, 0);
  if (bound != kExampleBound)
    b.fail("bench: least reply delay of the specification's example computed as %" PRIu64 ", the specification "
           "gives %" PRIu64,
           bound, kExampleBound);
  run_exchanges(b, {tight, example});
}

// A poll for another tag is a cancel
void other_tag(SysBench& b) {
  Exchange other = exchange_at(b, 12.0, poll_desc(al::kSym128, al::kPrf62, 1, 0x5A, 0x0555, 0),
                         response_desc(al::kSym32, al::kPrf124, 16, 2, 0x3C, 0x1111, 0, 63));
  other.poll_tag = kTagId + 1;
  Exchange next = exchange_at(b, 12.0, poll_desc(al::kSym128, al::kPrf62, 1, 0x5A, 0x0555, 0),
                        response_desc(al::kSym32, al::kPrf124, 16, 2, 0x3C, 0x1111, 0, 63));
  run_exchanges(b, {other, next});
}

// The 40-bit wrap in the reply delay, then in the response's preamble
void across_wrap(SysBench& b) {
  Exchange delay = exchange_at(b, 15.0, poll_desc(al::kSym128, al::kPrf62, 17, 0xE1, 0x5151, 0),
                               response_desc(al::kSym128, al::kPrf124, 64, 0, 0x18, 0x0F0F, 1, 63));
  delay.wrap_at = 3000000;
  Exchange preamble = exchange_at(b, -22.0, poll_desc(al::kSym512, al::kPrf124, 4, 0x9C, 0x6006, 1),
                                  response_desc(al::kSym32, al::kPrf62, 64, 13, 0x43, 0x3C3C, 0, 45));
  uint64_t bound = least_reply_delay(preamble.poll, preamble.response, 0);
  preamble.wrap_at = static_cast<int64_t>(bound) - 30 * kSymbolUnits;
  run_exchanges(b, {delay, preamble});
}

// Reset of both blocks with a triggered response armed, then in its preamble, then a clean exchange
void reset_in_response(SysBench& b) {
  al::Desc poll = poll_desc(al::kSym128, al::kPrf124, 13, 0x27, 0x3A3A, 1);
  al::Desc response = response_desc(al::kSym128, al::kPrf62, 64, 9, 0xB4, 0x4242, 0, 63);
  Exchange armed = exchange_at(b, -8.0, poll, response);
  armed.reset = kResetArmed;
  Exchange in_frame = exchange_at(b, 31.0, poll, response);
  in_frame.reset = kResetInFrame;
  Exchange after = exchange_at(b, 5.0, poll, response);
  run_exchanges(b, {armed, in_frame, after});
}

// Polls at Eb/N0 8 dB at the tag: every poll received is answered exact, and every other one cancelled
void awgn_8db(SysBench& b, int sym_len, int count, bool both_bursts) {
  std::vector<Exchange> list;
  std::uniform_real_distribution<double> ppm(-40.0, 40.0);
  for (int k = 0; k < count; k++) {
    int burst = both_bursts ? k % 2 : al::kPrf124;
    Exchange x = exchange_at(b, ppm(b.rng()),
                             poll_desc(sym_len, burst, 3 + k, static_cast<uint8_t>(0x35 + 16 * k),
                                       static_cast<uint16_t>(0x1001 + 0x111 * k), k % 2),
                             response_desc(al::kSym32, al::kPrf124, 32, 7, 0x5A, 0x2B1D, 1, 40));
    x.link.noise = true;
    x.link.ebn0_db = 8.0;
    x.extra += 4000;
    list.push_back(x);
  }
  run_exchanges(b, list, 1);
}

}  // namespace

std::vector<PollCase> poll_cases() {
  return {{"poll_response_offsets", offsets},
          {"poll_response_plus_40", plus_40},
          {"poll_response_minus_40", minus_40},
          {"poll_response_least_delay", least_delay},
          {"poll_response_other_tag", other_tag},
          {"poll_response_reset", reset_in_response},
          {"poll_response_across_wrap", across_wrap},
          {"poll_response_8db", [](SysBench& b) { awgn_8db(b, al::kSym128, 6, true); }},
          {"poll_response_8db_512_124", [](SysBench& b) { awgn_8db(b, al::kSym512, 3, false); }}};
}

}  // namespace sys
