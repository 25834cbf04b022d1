// Receiver top-level bus cases

#include <vector>

#include "../common/bus_cases.h"
#include "rx_cases.h"

namespace rxtb {

namespace {

// Reset over cycles start to start + cycles - 1, with the first address phase of beats in first
void reset_during(Bench& b, uint64_t start, int cycles, uint64_t first, std::vector<Beat>& beats) {
  uint64_t end = start + static_cast<uint64_t>(cycles);
  b.plan_reset(start, static_cast<uint64_t>(cycles));
  b.idle(first - b.cycle());
  b.transfer(beats);
  if (b.cycle() <= end) b.idle(end + 1 - b.cycle());
}

bus_cases::Block<Bench> receiver() {
  bus_cases::Block<Bench> block;
  block.target_name = "W_LEAD";
  block.target = AL_RX_W_LEAD_OFFSET;
  block.target_mask = 0xFFF;
  block.second_name = "W_POLL_VALUE";
  block.second = AL_RX_W_POLL_VALUE_OFFSET;
  block.buffer_name = "RX";
  block.word0 = AL_RX_BUF_OFFSET(0) + 0x40;
  block.word1 = AL_RX_BUF_OFFSET(1) + 0x40;
  block.error = AL_RX_ERROR_OFFSET;
  block.error_bad_access = AL_RX_ERROR_BAD_ACCESS;
  block.error_all = AL_RX_ERROR_START_BUSY | AL_RX_ERROR_NO_BUFFER | AL_RX_ERROR_CONFIG_INVALID | AL_RX_ERROR_BUF_OWNED |
                    AL_RX_ERROR_BAD_ACCESS | AL_RX_ERROR_RECORD_OVF;
  block.irq_status = AL_RX_IRQ_STATUS_OFFSET;
  block.irq_enable = AL_RX_IRQ_ENABLE_OFFSET;
  block.irq_error = AL_RX_IRQ_ERROR;
  block.irq_all = AL_RX_IRQ_DONE | AL_RX_IRQ_ERROR;
  block.id = AL_RX_ID_OFFSET;
  block.id_value = AL_RX_ID_VALUE;
  block.irq = [](const Bench& b) { return b.irq(); };
  block.note = [](Bench& b, const char* what) { b.note("%s", what); };
  block.reset_during = reset_during;
  return block;
}

const bus_cases::Block<Bench> kReceiver = receiver();

}  // namespace

void add_bus_cases(std::vector<Case>& list) {
  list.push_back({"ahb_error_cancel", [](Bench& b) { bus_cases::error_cancel(b, kReceiver, true); }, "", 0});
  list.push_back({"ahb_other_error_cancel", [](Bench& b) { bus_cases::error_cancel(b, kReceiver, false); }, "", 0});
}

}  // namespace rxtb
