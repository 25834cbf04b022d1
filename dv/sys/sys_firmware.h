// Tag firmware for the system bench

#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "al_model.h"
#include "al_uwb_rx_regs.h"
#include "al_uwb_tx_regs.h"
#include "sys_bench.h"

namespace sys {

// Slot assignment that an anchor's beacon carries after the automatic header: a type byte, the
// tag ID, then the slot offset from the beacon's RMARKER, the slot period and the beacon interval,
// each in time units and little-endian
struct Assignment {
  uint16_t tag = 0;
  uint32_t slot_offset = 0;
  uint32_t slot_period = 0;
  uint32_t beacon_interval = 0;
};
constexpr uint8_t kAssignmentType = 0xA5;
constexpr size_t kHeaderBytes = 3;
constexpr size_t kAssignmentBytes = 15;
constexpr size_t kFcsBytes = 2;

std::vector<uint8_t> encode_assignment(const Assignment& a);
bool decode_assignment(const std::vector<uint8_t>& psdu, Assignment& a);

// Receive window, as the W_ registers take it
struct RxWindow {
  uint32_t phy = 0;
  uint16_t scrambler = 1;
  uint16_t antd = 0;
  uint32_t acq = AL_RX_W_ACQ_RESET;
  uint32_t cir = AL_RX_W_CIR_RESET;
  uint32_t lead = 0;
  uint32_t timeout = 0;
  uint64_t t_open = 0;
};
RxWindow window_for(const al::Desc& beacon);

struct RxRecord {
  bool valid = false;
  int status = 0;
  int buffer = 0;
  bool held = false;
  int length = 0;
  uint64_t ts = 0;
  int first_path = 0;
  int peak = 0;
  int cfo = 0;
  int corrections = 0;
  bool poll = false;
};

struct TxRecord {
  bool valid = false;
  int status = 0;
  int buffer = 0;
  int seq = 0;
  uint64_t ts = 0;
};

// Driver of both blocks, written from their specifications. Every call reports a refused access.
class Firmware {
 public:
  explicit Firmware(SysBench& bus) : bus_(bus) {}

  bool init();
  uint64_t systime(uint64_t* data_cycle = nullptr);
  bool load_systime(uint64_t value, uint64_t* data_cycle);

  // Sleep until an interrupt line is high, calling poll every so many cycles
  bool wait_irq(Pin irq, uint64_t limit, const std::function<void()>& poll = {}, uint64_t every = 64);

  // Receiver
  bool rx_open(const RxWindow& w, bool at_time, uint64_t* data_cycle);
  uint32_t rx_status(uint64_t* data_cycle = nullptr);
  RxRecord rx_record();
  std::vector<uint8_t> rx_psdu(int buffer, int length);
  bool rx_done();
  bool rx_filter(bool enable, int offset, uint32_t value, uint32_t mask);

  // Transmitter
  bool tx_slot_on(uint64_t start, uint32_t period, int32_t corr);
  bool tx_buffer(int buffer, const std::vector<uint8_t>& bytes);
  bool tx_push(const al::Desc& d, uint64_t* data_cycle = nullptr);
  uint32_t tx_status();
  TxRecord tx_record();
  bool tx_done();

 private:
  uint32_t tx_read(uint32_t offset);
  uint32_t rx_read(uint32_t offset);
  bool tx_write(uint32_t offset, uint32_t value);
  bool rx_write(uint32_t offset, uint32_t value);

  SysBench& bus_;
  bool response_staged_ = false;
};

}  // namespace sys
