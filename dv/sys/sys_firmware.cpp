// Tag firmware for the system bench

#include "sys_firmware.h"

namespace sys {

namespace {

void put32(std::vector<uint8_t>& bytes, uint32_t value) {
  for (int k = 0; k < 4; k++) bytes.push_back(static_cast<uint8_t>(value >> (8 * k)));
}

uint32_t get32(const std::vector<uint8_t>& bytes, size_t at) {
  uint32_t value = 0;
  for (size_t k = 0; k < 4; k++) value |= static_cast<uint32_t>(bytes[at + k]) << (8 * k);
  return value;
}

}  // namespace

// Assignment payload

std::vector<uint8_t> encode_assignment(const Assignment& a) {
  std::vector<uint8_t> bytes;
  bytes.push_back(kAssignmentType);
  bytes.push_back(static_cast<uint8_t>(a.tag));
  bytes.push_back(static_cast<uint8_t>(a.tag >> 8));
  put32(bytes, a.slot_offset);
  put32(bytes, a.slot_period);
  put32(bytes, a.beacon_interval);
  return bytes;
}

bool decode_assignment(const std::vector<uint8_t>& psdu, Assignment& a) {
  if (psdu.size() != kHeaderBytes + kAssignmentBytes + kFcsBytes) return false;
  size_t at = kHeaderBytes;
  if (psdu[at] != kAssignmentType) return false;
  a.tag = static_cast<uint16_t>(psdu[at + 1] | (psdu[at + 2] << 8));
  a.slot_offset = get32(psdu, at + 3);
  a.slot_period = get32(psdu, at + 7);
  a.beacon_interval = get32(psdu, at + 11);
  return true;
}

RxWindow window_for(const al::Desc& beacon) {
  RxWindow w;
  w.phy = (beacon.sym_len == al::kSym512 ? AL_RX_SYMLEN_512 : AL_RX_SYMLEN_128) |
          (beacon.burst_mode ? AL_RX_W_PHY_BURST : 0u) |
          (static_cast<uint32_t>(beacon.code_index) << AL_RX_W_PHY_CODE_SHIFT) |
          (static_cast<uint32_t>(beacon.sfd) << AL_RX_W_PHY_SFD_SHIFT);
  w.scrambler = beacon.scr_seed;
  return w;
}

// Register access

uint32_t Firmware::tx_read(uint32_t offset) {
  bool error = false;
  uint32_t value = bus_.read(kTxBase + offset, &error);
  if (error) bus_.fail("firmware: transmitter read 0x%03x got ERROR", offset);
  return value;
}

uint32_t Firmware::rx_read(uint32_t offset) {
  bool error = false;
  uint32_t value = bus_.read(kRxBase + offset, &error);
  if (error) bus_.fail("firmware: receiver read 0x%03x got ERROR", offset);
  return value;
}

bool Firmware::tx_write(uint32_t offset, uint32_t value) {
  bool ok = bus_.write(kTxBase + offset, value);
  if (!ok) bus_.fail("firmware: transmitter write 0x%03x <- 0x%08x got ERROR", offset, value);
  return ok;
}

bool Firmware::rx_write(uint32_t offset, uint32_t value) {
  bool ok = bus_.write(kRxBase + offset, value);
  if (!ok) bus_.fail("firmware: receiver write 0x%03x <- 0x%08x got ERROR", offset, value);
  return ok;
}

// Start-up and time

bool Firmware::init() {
  uint32_t tx_id = tx_read(AL_ID_OFFSET);
  uint32_t rx_id = rx_read(AL_RX_ID_OFFSET);
  if (tx_id != AL_ID_VALUE || rx_id != AL_RX_ID_VALUE) {
    bus_.fail("firmware: block IDs read 0x%08x and 0x%08x", tx_id, rx_id);
    return false;
  }
  return tx_write(AL_IRQ_ENABLE_OFFSET, AL_IRQ_DONE) && rx_write(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_DONE);
}

uint64_t Firmware::systime(uint64_t* data_cycle) {
  uint32_t lo = tx_read(AL_SYSTIME_LO_OFFSET);
  if (data_cycle) *data_cycle = bus_.last_beat().data_cycle;
  uint32_t hi = tx_read(AL_SYSTIME_HI_OFFSET) & AL_SYSTIME_HI_MASK;
  return (static_cast<uint64_t>(hi) << 32) | lo;
}

bool Firmware::load_systime(uint64_t value, uint64_t* data_cycle) {
  bool ok = tx_write(AL_TIME_LOAD_LO_OFFSET, static_cast<uint32_t>(value) & AL_TIME_LOAD_LO_MASK) &&
            tx_write(AL_TIME_LOAD_HI_OFFSET, static_cast<uint32_t>(value >> 32) & AL_TIME_LOAD_HI_MASK) &&
            tx_write(AL_TIME_LOAD_OFFSET, 1);
  *data_cycle = bus_.last_beat().data_cycle;
  return ok;
}

bool Firmware::wait_irq(Pin irq, uint64_t limit, const std::function<void()>& poll, uint64_t every) {
  uint64_t next_poll = bus_.cycle() + every;
  while (!bus_.pin(irq)) {
    if (bus_.cycle() >= limit) return false;
    if (poll && bus_.cycle() >= next_poll) {
      poll();
      next_poll = bus_.cycle() + every;
    } else {
      bus_.idle(1);
    }
  }
  return true;
}

// Receiver

bool Firmware::rx_open(const RxWindow& w, bool at_time, uint64_t* data_cycle) {
  const uint32_t values[][2] = {
      {AL_RX_W_OPEN_LO_OFFSET, static_cast<uint32_t>(w.t_open)},
      {AL_RX_W_OPEN_HI_OFFSET, static_cast<uint32_t>(w.t_open >> 32) & AL_RX_W_OPEN_HI_MASK},
      {AL_RX_W_TIMEOUT_OFFSET, w.timeout},
      {AL_RX_W_PHY_OFFSET, w.phy},
      {AL_RX_W_SCRAMBLER_OFFSET, w.scrambler},
      {AL_RX_W_ANTD_OFFSET, w.antd},
      {AL_RX_W_ACQ_OFFSET, w.acq},
      {AL_RX_W_CIR_OFFSET, w.cir},
      {AL_RX_W_LEAD_OFFSET, w.lead & AL_RX_W_LEAD_MASK},
      {AL_RX_CTRL_OFFSET, AL_RX_CTRL_START | (at_time ? AL_RX_CTRL_AT_TIME : 0u)},
  };
  std::vector<Beat> beats;
  for (const auto& value : values) beats.push_back(write_beat(kRxBase + value[0], value[1]));
  bus_.transfer(beats);
  for (const Beat& beat : beats) {
    if (beat.error) {
      bus_.fail("firmware: window write 0x%03x got ERROR, receiver ERROR reads 0x%02x", beat.addr & 0xFFF,
                rx_read(AL_RX_ERROR_OFFSET));
      return false;
    }
  }
  *data_cycle = beats.back().data_cycle;
  return true;
}

uint32_t Firmware::rx_status(uint64_t* data_cycle) {
  uint32_t status = rx_read(AL_RX_STATUS_OFFSET);
  if (data_cycle) *data_cycle = bus_.last_beat().data_cycle;
  return status;
}

RxRecord Firmware::rx_record() {
  std::vector<Beat> beats(5);
  const uint32_t offsets[5] = {AL_RX_REC_STATUS_OFFSET, AL_RX_REC_TS_LO_OFFSET, AL_RX_REC_TS_HI_OFFSET,
                               AL_RX_REC_PATH_OFFSET, AL_RX_REC_CFO_OFFSET};
  for (size_t k = 0; k < 5; k++) beats[k].addr = kRxBase + offsets[k];
  bus_.transfer(beats);
  for (const Beat& beat : beats) {
    if (beat.error) bus_.fail("firmware: record read 0x%03x got ERROR", beat.addr & 0xFFF);
  }
  RxRecord r;
  uint32_t status = beats[0].rdata;
  r.valid = (status & AL_RX_REC_VALID) != 0;
  r.status = static_cast<int>((status & AL_RX_REC_STATUS_MASK) >> AL_RX_REC_STATUS_SHIFT);
  r.buffer = static_cast<int>((status & AL_RX_REC_BUFFER_MASK) >> AL_RX_REC_BUFFER_SHIFT);
  r.held = (status & AL_RX_REC_HELD) != 0;
  r.length = static_cast<int>((status & AL_RX_REC_LEN_MASK) >> AL_RX_REC_LEN_SHIFT);
  r.ts = beats[1].rdata | (static_cast<uint64_t>(beats[2].rdata & AL_RX_REC_TS_HI_MASK) << 32);
  r.first_path = static_cast<int>((beats[3].rdata & AL_RX_REC_FP_INDEX_MASK) >> AL_RX_REC_FP_INDEX_SHIFT);
  r.peak = static_cast<int>((beats[3].rdata & AL_RX_REC_PEAK_MASK) >> AL_RX_REC_PEAK_SHIFT);
  int cfo = static_cast<int>((beats[4].rdata & AL_RX_REC_CFO_MASK) >> AL_RX_REC_CFO_SHIFT);
  r.cfo = cfo >= 2048 ? cfo - 4096 : cfo;
  r.corrections = static_cast<int>((beats[4].rdata & AL_RX_REC_CORRECTIONS_MASK) >> AL_RX_REC_CORRECTIONS_SHIFT);
  r.poll = (status & AL_RX_REC_POLL) != 0;
  return r;
}

std::vector<uint8_t> Firmware::rx_psdu(int buffer, int length) {
  std::vector<Beat> beats(static_cast<size_t>((length + 3) / 4));
  for (size_t k = 0; k < beats.size(); k++) {
    beats[k].addr = kRxBase + AL_RX_BUF_OFFSET(static_cast<uint32_t>(buffer)) + 4 * static_cast<uint32_t>(k);
  }
  bus_.transfer(beats);
  std::vector<uint8_t> bytes;
  for (const Beat& beat : beats) {
    if (beat.error) bus_.fail("firmware: RX buffer read 0x%03x got ERROR", beat.addr & 0xFFF);
    for (int lane = 0; lane < 4 && static_cast<int>(bytes.size()) < length; lane++) {
      bytes.push_back(static_cast<uint8_t>(beat.rdata >> (8 * lane)));
    }
  }
  return bytes;
}

bool Firmware::rx_done() {
  return rx_write(AL_RX_REC_POP_OFFSET, 1) && rx_write(AL_RX_IRQ_STATUS_OFFSET, AL_RX_IRQ_DONE);
}

bool Firmware::rx_filter(bool enable, int offset, uint32_t value, uint32_t mask) {
  uint32_t word = (enable ? AL_RX_W_POLL_ENABLE : 0u) |
                  ((static_cast<uint32_t>(offset) << AL_RX_W_POLL_OFFSET_SHIFT) & AL_RX_W_POLL_OFFSET_MASK);
  return rx_write(AL_RX_W_POLL_OFFSET, word) && rx_write(AL_RX_W_POLL_VALUE_OFFSET, value) &&
         rx_write(AL_RX_W_POLL_MASK_OFFSET, mask);
}

// Transmitter

bool Firmware::tx_slot_on(uint64_t start, uint32_t period, int32_t corr) {
  return tx_write(AL_SLOT_START_LO_OFFSET, static_cast<uint32_t>(start)) &&
         tx_write(AL_SLOT_START_HI_OFFSET, static_cast<uint32_t>(start >> 32) & AL_SLOT_START_HI_MASK) &&
         tx_write(AL_SLOT_PERIOD_OFFSET, period) && tx_write(AL_SLOT_CORR_OFFSET, static_cast<uint32_t>(corr)) &&
         tx_write(AL_SLOT_CTRL_OFFSET, AL_SLOT_CTRL_ENABLE);
}

bool Firmware::tx_buffer(int buffer, const std::vector<uint8_t>& bytes) {
  std::vector<Beat> beats((bytes.size() + 3) / 4);
  for (size_t k = 0; k < beats.size(); k++) {
    uint32_t word = 0;
    for (size_t lane = 0; lane < 4 && 4 * k + lane < bytes.size(); lane++) {
      word |= static_cast<uint32_t>(bytes[4 * k + lane]) << (8 * lane);
    }
    beats[k].addr = kTxBase + AL_TXBUF_OFFSET(static_cast<uint32_t>(buffer)) + 4 * static_cast<uint32_t>(k);
    beats[k].write = true;
    beats[k].wdata = word;
  }
  bus_.transfer(beats);
  for (const Beat& beat : beats) {
    if (beat.error) {
      bus_.fail("firmware: TX buffer write 0x%03x got ERROR", beat.addr & 0xFFF);
      return false;
    }
  }
  return true;
}

bool Firmware::tx_push(const al::Desc& d, uint64_t* data_cycle) {
  auto enable = [](const al::Desc& desc, int e) {
    return (static_cast<uint32_t>(desc.lead[static_cast<size_t>(e)]) & AL_D_EN_LEAD_MASK) |
           ((static_cast<uint32_t>(desc.lag[static_cast<size_t>(e)]) << AL_D_EN_LAG_SHIFT) & AL_D_EN_LAG_MASK);
  };
  const uint32_t values[][2] = {
      {AL_D_TIMING_OFFSET, static_cast<uint32_t>(d.timing)},
      {AL_D_TIME_LO_OFFSET, static_cast<uint32_t>(d.sched_time)},
      {AL_D_TIME_HI_OFFSET, static_cast<uint32_t>(d.sched_time >> 32) & AL_D_TIME_HI_MASK},
      {AL_D_SLOT_OFFSET_OFFSET, d.slot_offset},
      {AL_D_FRAME_OFFSET, static_cast<uint32_t>(d.psdu_len) |
                              (static_cast<uint32_t>(d.buffer) << AL_D_FRAME_BUFFER_SHIFT) |
                              (d.auto_hdr ? AL_D_FRAME_AUTOHDR : 0u)},
      {AL_D_PHY_OFFSET, static_cast<uint32_t>(d.sym_len) | (d.burst_mode ? AL_D_PHY_BURST : 0u) |
                            (static_cast<uint32_t>(d.code_index) << AL_D_PHY_CODE_SHIFT) |
                            (static_cast<uint32_t>(d.sfd) << AL_D_PHY_SFD_SHIFT)},
      {AL_D_PREAMBLE_OFFSET, static_cast<uint32_t>(d.preamble_len)},
      {AL_D_STS_OFFSET, AL_STS_OFF},
      {AL_D_SHAPE_OFFSET, (d.shape ? AL_D_SHAPE_SHAPE : 0u) | (static_cast<uint32_t>(d.gain) << AL_D_SHAPE_GAIN_SHIFT)},
      {AL_D_ANTD_OFFSET, d.antd},
      {AL_D_TAG_OFFSET, d.tag_id},
      {AL_D_SCRAMBLER_OFFSET, d.scr_seed},
      {AL_D_TX_EN_OFFSET, enable(d, 0)},
      {AL_D_PA_EN_OFFSET, enable(d, 1)},
      {AL_D_LO_EN_OFFSET, enable(d, 2)},
      {AL_DESC_PUSH_OFFSET, 1},
  };
  std::vector<Beat> beats;
  for (const auto& value : values) beats.push_back(write_beat(kTxBase + value[0], value[1]));

  // Stage D_RESPONSE for a response, and clear it again for the next descriptor
  bool response = d.timing == al::kResponse;
  if (response || response_staged_) {
    uint32_t block = d.resp_enable ? AL_D_RESPONSE_ENABLE |
                                         ((static_cast<uint32_t>(d.resp_offset) << AL_D_RESPONSE_OFFSET_SHIFT) &
                                          AL_D_RESPONSE_OFFSET_MASK)
                                   : 0u;
    beats.insert(beats.end() - 1, write_beat(kTxBase + AL_D_RESPONSE_OFFSET, block));
    response_staged_ = block != 0;
  }
  bus_.transfer(beats);
  for (const Beat& beat : beats) {
    if (beat.error) {
      bus_.fail("firmware: descriptor write 0x%03x got ERROR, transmitter ERROR reads 0x%03x", beat.addr & 0xFFF,
                tx_read(AL_ERROR_OFFSET));
      return false;
    }
  }
  if (data_cycle) *data_cycle = beats.back().data_cycle;
  return true;
}

uint32_t Firmware::tx_status() { return tx_read(AL_STATUS_OFFSET); }

TxRecord Firmware::tx_record() {
  std::vector<Beat> beats(3);
  beats[0].addr = kTxBase + AL_REC_STATUS_OFFSET;
  beats[1].addr = kTxBase + AL_REC_TS_LO_OFFSET;
  beats[2].addr = kTxBase + AL_REC_TS_HI_OFFSET;
  bus_.transfer(beats);
  for (const Beat& beat : beats) {
    if (beat.error) bus_.fail("firmware: record read 0x%03x got ERROR", beat.addr & 0xFFF);
  }
  TxRecord r;
  uint32_t status = beats[0].rdata;
  r.valid = (status & AL_REC_VALID) != 0;
  r.status = static_cast<int>((status & AL_REC_STATUS_MASK) >> AL_REC_STATUS_SHIFT);
  r.buffer = static_cast<int>((status & AL_REC_BUFFER_MASK) >> AL_REC_BUFFER_SHIFT);
  r.seq = static_cast<int>((status & AL_REC_SEQ_MASK) >> AL_REC_SEQ_SHIFT);
  r.ts = beats[1].rdata | (static_cast<uint64_t>(beats[2].rdata & AL_REC_TS_HI_MASK) << 32);
  return r;
}

bool Firmware::tx_done() {
  return tx_write(AL_REC_POP_OFFSET, 1) && tx_write(AL_IRQ_STATUS_OFFSET, AL_IRQ_DONE);
}

}  // namespace sys
