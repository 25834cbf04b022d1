// Top-level bus cases

#include <cstdio>
#include <string>
#include <vector>

#include "../common/bus_cases.h"
#include "tests.h"

namespace {

bus_cases::Block<Bench> transmitter() {
  bus_cases::Block<Bench> block;
  block.target_name = "D_TAG";
  block.target = reg::kDTag;
  block.target_mask = 0xFFFF;
  block.second_name = "D_TIME_LO";
  block.second = reg::kDTimeLo;
  block.buffer_name = "TX";
  block.word0 = reg::kTxBuf0 + 0x40;
  block.word1 = reg::kTxBuf1 + 0x40;
  block.error = reg::kError;
  block.error_bad_access = reg::kErrBadAccess;
  block.error_all = reg::kErrAll;
  block.irq_status = reg::kIrqStatus;
  block.irq_enable = reg::kIrqEnable;
  block.irq_error = reg::kIrqError;
  block.irq_all = reg::kIrqAll;
  block.id = reg::kId;
  block.id_value = reg::kIdValue;
  block.first_cycle_in_note = true;
  block.irq = [](const Bench& b) { return b.irq_out(); };
  block.note = [](Bench&, const char* what) {
    std::printf("  %s\n", what);
    std::fflush(stdout);
  };

  // Keep the bench's copy of the TX buffers up to date with every word written
  block.buffer_written = [](Bench& b, uint32_t addr, uint32_t data) {
    int buffer = addr >= reg::kTxBuf1 ? 1 : 0;
    tb::mirror_write(b, buffer, addr & 0x3FF, data, 0xF);
  };
  block.reset_during = [](Bench& b, uint64_t start, int cycles, uint64_t first, std::vector<Beat>& beats) {
    b.reset_during(start, cycles, first, beats);
  };
  return block;
}

const bus_cases::Block<Bench> kTransmitter = transmitter();

}  // namespace

std::vector<Test> bus_tests(const std::string& /*build*/) {
  return {
      {"ahb_error_cancel", [](Bench& b) { bus_cases::error_cancel(b, kTransmitter, true); }, ""},
      {"ahb_other_error_cancel", [](Bench& b) { bus_cases::error_cancel(b, kTransmitter, false); }, ""},
  };
}
