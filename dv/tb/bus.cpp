// Top-level bus cases

#include <cstdio>
#include <string>
#include <vector>

#include "tests.h"

namespace {

constexpr uint32_t kUnmapped = 0x08C;
constexpr uint32_t kTagMask = 0xFFFF;
constexpr uint32_t kWord0 = reg::kTxBuf0 + 0x40;
constexpr uint32_t kWord1 = reg::kTxBuf1 + 0x40;
constexpr int kResetCycles = 6;

// The transfer that ends in ERROR: a bad access of this block, or a write of another slave with
// HSEL low here, addressed at D_TAG so that a block that takes it would show it
Beat ahead_of(bool own, int other_waits = 0) {
  if (own) return write_beat(kUnmapped, 0xDEADBEEF);
  Beat beat = write_beat(reg::kDTag, 0xFFFF);
  beat.sel = false;
  beat.other_error = true;
  beat.other_waits = other_waits;
  return beat;
}

Beat cancelled(Beat beat, uint8_t cancel) {
  beat.cancel = cancel;
  return beat;
}

Beat moved(Beat beat, uint8_t cancel, uint32_t addr, bool write, uint8_t size) {
  beat.cancel = cancel;
  beat.cancel_moved = true;
  beat.cancel_addr = addr;
  beat.cancel_write = write;
  beat.cancel_size = size;
  return beat;
}

void expect_value(Bench& b, uint32_t addr, uint32_t want, const char* what) {
  uint32_t got = b.expect_read(addr, false, what);
  if (got != want) b.fail("%s: 0x%03x reads 0x%08x, expected 0x%08x", what, addr, got, want);
}

// Run the transfer ahead, the cancelled one behind it and the rest, and check the cycles of the
// ERROR, the cancel and the next address phase
std::vector<Beat> run_cancel(Bench& b, const Beat& ahead, const Beat& waiting, const std::vector<Beat>& after,
                             const char* what) {
  std::printf("  %s, first address phase in cycle %llu\n", what, static_cast<unsigned long long>(b.cycle()));
  std::fflush(stdout);
  std::vector<Beat> beats = {ahead, waiting};
  beats.insert(beats.end(), after.begin(), after.end());
  b.transfer(beats);

  const Beat& first = beats[0];
  const Beat& second = beats[1];
  int low = 1 + (ahead.sel ? 0 : ahead.other_waits);
  if (!first.error || first.waits != low)
    b.fail("%s: transfer ahead ended %s after %d low cycles, expected ERROR after %d", what,
           first.error ? "ERROR" : "OKAY", first.waits, low);
  if (!second.cancelled) {
    b.fail("%s: transfer behind the ERROR was not cancelled", what);
    return beats;
  }
  if (second.cancel_cycle != first.data_cycle)
    b.fail("%s: IDLE in cycle %llu, expected the second ERROR cycle %llu", what,
           static_cast<unsigned long long>(second.cancel_cycle), static_cast<unsigned long long>(first.data_cycle));
  uint64_t next_address = waiting.cancel == ahb::kCancelRetry ? second.addr_cycle
                          : beats.size() > 2                 ? beats[2].addr_cycle
                                                             : second.cancel_cycle + 1;
  if (next_address != second.cancel_cycle + 1)
    b.fail("%s: next address phase in cycle %llu, expected %llu", what, static_cast<unsigned long long>(next_address),
           static_cast<unsigned long long>(second.cancel_cycle + 1));
  if (waiting.cancel == ahb::kCancelRetry && second.error) b.fail("%s: transfer presented again got ERROR", what);
  for (size_t k = 2; k < beats.size(); k++)
    if (beats[k].error) b.fail("%s: transfer %zu after the cancel got ERROR", what, k);
  return beats;
}

// ERROR holds BAD_ACCESS alone after this block's own ERROR and stays clear after another
// slave's, and IRQ_STATUS.ERROR with o_irq follows it; then both are cleared
void expect_error_state(Bench& b, bool set, bool irq_enabled, const char* what) {
  if (b.irq_out() != (set && irq_enabled)) b.fail("%s: o_irq %d, expected %d", what, b.irq_out(), set && irq_enabled);
  uint32_t error = b.expect_read(reg::kError, false, "ERROR");
  if (error != (set ? reg::kErrBadAccess : 0u))
    b.fail("%s: ERROR 0x%03x, expected 0x%03x", what, error, set ? reg::kErrBadAccess : 0u);
  uint32_t status = b.expect_read(reg::kIrqStatus, false, "IRQ_STATUS");
  if (status != (set ? reg::kIrqError : 0u))
    b.fail("%s: IRQ_STATUS 0x%x, expected 0x%x", what, status, set ? reg::kIrqError : 0u);

  // Clear both and check that they read 0
  b.expect_write(reg::kError, reg::kErrAll, false, "ERROR clear");
  b.expect_write(reg::kIrqStatus, reg::kIrqAll, false, "IRQ_STATUS clear");
  expect_value(b, reg::kError, 0, what);
  expect_value(b, reg::kIrqStatus, 0, what);
  if (b.irq_out()) b.fail("%s: o_irq high after IRQ_STATUS was cleared", what);
}

// Registers and buffer words the cases touch, written to known values
struct Known {
  uint32_t tag = 0;
  uint32_t time_lo = 0;
  uint32_t word0 = 0;
  uint32_t word1 = 0;
};

void write_word(Bench& b, uint32_t addr, uint32_t data) {
  b.expect_write(addr, data, false, "buffer word");
  int buffer = addr >= reg::kTxBuf1 ? 1 : 0;
  tb::mirror_write(b, buffer, addr & 0x3FF, data, 0xF);
}

void expect_known(Bench& b, const Known& known, const char* what) {
  expect_value(b, reg::kDTag, known.tag, what);
  expect_value(b, reg::kDTimeLo, known.time_lo, what);
  expect_value(b, kWord0, known.word0, what);
  expect_value(b, kWord1, known.word1, what);
}

// Cancels in the second cycle of an ERROR, from this block or another slave
void error_cancel(Bench& b, bool own) {
  const char* form = own ? "own ERROR" : "other slave's ERROR";
  char what[160];
  auto label = [&](const char* step) {
    std::snprintf(what, sizeof what, "%s, %s", form, step);
    return what;
  };

  // Known values, and o_irq enabled for ERROR
  Known known;
  expect_value(b, reg::kDTag, 0, "D_TAG after reset");
  known.tag = 0x1357;
  known.time_lo = 0x89ABCDEF;
  known.word0 = 0x01020304;
  known.word1 = 0xA0B0C0D0;
  b.expect_write(reg::kDTag, known.tag, false, "D_TAG");
  b.expect_write(reg::kDTimeLo, known.time_lo, false, "D_TIME_LO");
  write_word(b, kWord0, known.word0);
  write_word(b, kWord1, known.word1);
  b.expect_write(reg::kIrqEnable, reg::kIrqError, false, "IRQ_ENABLE");
  expect_error_state(b, false, true, "before the cases");

  // Write, plain IDLE, presented again
  run_cancel(b, ahead_of(own), cancelled(write_beat(reg::kDTag, 0xFFFF2468), ahb::kCancelRetry), {},
             label("D_TAG write cancelled with IDLE and presented again"));
  known.tag = 0xFFFF2468 & kTagMask;
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Write, IDLE moved to another register as a word write, presented again
  run_cancel(b, ahead_of(own), moved(write_beat(reg::kDTag, 0x0000ACE1), ahb::kCancelRetry, reg::kDTimeLo, true, 2),
             {}, label("D_TAG write cancelled with an IDLE write to D_TIME_LO and presented again"));
  known.tag = 0x0000ACE1 & kTagMask;
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Write, IDLE moved to an unmapped byte read, presented again
  run_cancel(b, ahead_of(own), moved(write_beat(reg::kDTag, 0x00003C3C), ahb::kCancelRetry, 0x7F1, false, 0), {},
             label("D_TAG write cancelled with an IDLE byte read of an unmapped address and presented again"));
  known.tag = 0x00003C3C & kTagMask;
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Write, dropped, with a read of the same register in the next address phase
  auto beats = run_cancel(b, ahead_of(own), cancelled(write_beat(reg::kDTag, 0x00005A5A), ahb::kCancelDrop),
                          {read_beat(reg::kDTag)}, label("D_TAG write cancelled and dropped, D_TAG read behind it"));
  if (beats[2].rdata != known.tag)
    b.fail("%s: D_TAG read behind the dropped write returns 0x%08x, expected 0x%08x", what, beats[2].rdata, known.tag);
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Write, IDLE moved, dropped
  run_cancel(b, ahead_of(own), moved(write_beat(reg::kDTag, 0x00007777), ahb::kCancelDrop, reg::kDTimeLo, true, 2), {},
             label("D_TAG write cancelled with an IDLE write to D_TIME_LO and dropped"));
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Read, IDLE moved to a write of the same register, presented again
  beats = run_cancel(b, ahead_of(own), moved(read_beat(reg::kDTag), ahb::kCancelRetry, reg::kDTag, true, 2), {},
                     label("D_TAG read cancelled with an IDLE write to D_TAG and presented again"));
  if (beats[1].rdata != known.tag)
    b.fail("%s: D_TAG read presented again returns 0x%08x, expected 0x%08x", what, beats[1].rdata, known.tag);
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Read, dropped, with a read of ID behind it
  beats = run_cancel(b, ahead_of(own), cancelled(read_beat(reg::kDTag), ahb::kCancelDrop), {read_beat(reg::kId)},
                     label("D_TAG read cancelled and dropped, ID read behind it"));
  if (beats[2].rdata != reg::kIdValue)
    b.fail("%s: ID read behind the dropped read returns 0x%08x, expected 0x%08x", what, beats[2].rdata, reg::kIdValue);
  expect_error_state(b, own, true, what);

  // TX buffer word write, plain IDLE, presented again
  run_cancel(b, ahead_of(own), cancelled(write_beat(kWord0, 0x11223344), ahb::kCancelRetry), {},
             label("TX buffer 0 word write cancelled with IDLE and presented again"));
  known.word0 = 0x11223344;
  tb::mirror_write(b, 0, kWord0 & 0x3FF, known.word0, 0xF);
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // TX buffer word write, IDLE moved to a halfword write of buffer 1, presented again
  run_cancel(b, ahead_of(own), moved(write_beat(kWord0, 0x55667788), ahb::kCancelRetry, kWord1 + 2, true, 1), {},
             label("TX buffer 0 word write cancelled with an IDLE halfword write to buffer 1 and presented again"));
  known.word0 = 0x55667788;
  tb::mirror_write(b, 0, kWord0 & 0x3FF, known.word0, 0xF);
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // TX buffer word write, dropped, with a read of the word behind it
  beats = run_cancel(b, ahead_of(own), cancelled(write_beat(kWord0, 0x99AABBCC), ahb::kCancelDrop), {read_beat(kWord0)},
                     label("TX buffer 0 word write cancelled and dropped, the word read behind it"));
  if (beats[2].rdata != known.word0)
    b.fail("%s: word read behind the dropped write returns 0x%08x, expected 0x%08x", what, beats[2].rdata, known.word0);
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // TX buffer word read, plain IDLE, presented again
  beats = run_cancel(b, ahead_of(own), cancelled(read_beat(kWord1), ahb::kCancelRetry), {},
                     label("TX buffer 1 word read cancelled with IDLE and presented again"));
  if (beats[1].rdata != known.word1)
    b.fail("%s: word read presented again returns 0x%08x, expected 0x%08x", what, beats[1].rdata, known.word1);
  expect_error_state(b, own, true, what);

  // Other kinds of ERROR ahead: a read of an unmapped register, or another slave's wait states first
  Beat ahead = ahead_of(own, 2);
  if (own) ahead = read_beat(0x7FC);
  run_cancel(b, ahead, cancelled(write_beat(reg::kDTag, 0x00000F0F), ahb::kCancelRetry), {read_beat(reg::kDTag)},
             label(own ? "ERROR to an unmapped read, D_TAG write cancelled and presented again"
                       : "ERROR after two wait states, D_TAG write cancelled and presented again"));
  known.tag = 0x00000F0F & kTagMask;
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // ERROR in the first two cycles after reset, its transfer's address phase in the last reset cycle
  label("ERROR in the first cycles after reset, D_TAG write cancelled and presented again");
  std::printf("  %s\n", what);
  beats = {ahead_of(own), cancelled(write_beat(reg::kDTag, 0x0000BEAD), ahb::kCancelRetry), read_beat(reg::kDTag)};
  b.reset_with_transfers(kResetCycles, beats);
  if (!beats[0].error || beats[0].data_cycle != b.reset_end() + 1)
    b.fail("%s: transfer ahead ended %s in cycle %llu, expected ERROR ending in %llu", what,
           beats[0].error ? "ERROR" : "OKAY", static_cast<unsigned long long>(beats[0].data_cycle),
           static_cast<unsigned long long>(b.reset_end() + 1));
  if (!beats[1].cancelled || beats[1].cancel_cycle != b.reset_end() + 1 || beats[1].addr_cycle != b.reset_end() + 2 ||
      beats[1].error)
    b.fail("%s: D_TAG write cancelled %d in cycle %llu, presented in %llu with %s, expected %llu and %llu, OKAY",
           what, beats[1].cancelled, static_cast<unsigned long long>(beats[1].cancel_cycle),
           static_cast<unsigned long long>(beats[1].addr_cycle), beats[1].error ? "ERROR" : "OKAY",
           static_cast<unsigned long long>(b.reset_end() + 1), static_cast<unsigned long long>(b.reset_end() + 2));
  known.tag = 0x0000BEAD & kTagMask;
  if (beats[2].rdata != known.tag) b.fail("%s: D_TAG reads 0x%08x, expected 0x%08x", what, beats[2].rdata, known.tag);
  known.time_lo = 0;
  expect_known(b, known, what);
  expect_error_state(b, own, false, what);

  // Reset from the cycle after the cancel, so that the transfer presented again waits through it
  // and its address phase is taken in the first cycle after reset
  b.expect_write(reg::kDTimeLo, 0x13579BDF, false, "D_TIME_LO");
  known.time_lo = 0x13579BDF;
  label("reset in the cycle after the cancel, D_TAG write presented again through it");
  std::printf("  %s\n", what);
  beats = {ahead_of(own), cancelled(write_beat(reg::kDTag, 0x0000D00D), ahb::kCancelRetry), read_beat(reg::kDTag)};
  uint64_t first = b.cycle() + 3;
  b.reset_during(first + 3, kResetCycles, first, beats);
  if (!beats[0].error || beats[0].data_cycle != first + 2)
    b.fail("%s: transfer ahead ended %s in cycle %llu, expected ERROR ending in %llu", what,
           beats[0].error ? "ERROR" : "OKAY", static_cast<unsigned long long>(beats[0].data_cycle),
           static_cast<unsigned long long>(first + 2));
  if (!beats[1].cancelled || beats[1].cancel_cycle != first + 2 || beats[1].addr_cycle != b.reset_end() ||
      beats[1].error)
    b.fail("%s: D_TAG write cancelled %d in cycle %llu, presented in %llu with %s, expected %llu and %llu, OKAY",
           what, beats[1].cancelled, static_cast<unsigned long long>(beats[1].cancel_cycle),
           static_cast<unsigned long long>(beats[1].addr_cycle), beats[1].error ? "ERROR" : "OKAY",
           static_cast<unsigned long long>(first + 2), static_cast<unsigned long long>(b.reset_end()));
  known.tag = 0x0000D00D & kTagMask;
  if (beats[2].rdata != known.tag) b.fail("%s: D_TAG reads 0x%08x, expected 0x%08x", what, beats[2].rdata, known.tag);
  known.time_lo = 0;
  expect_known(b, known, what);
  expect_error_state(b, false, false, what);

  // Reset from the second ERROR cycle. The block's own ERROR transfer is then held through the
  // reset and performed again after it, while another slave's ends in that cycle.
  label("reset from the second ERROR cycle, D_TAG write presented again after it");
  std::printf("  %s\n", what);
  beats = {ahead_of(own), cancelled(write_beat(reg::kDTag, 0x0000CAFE), ahb::kCancelRetry), read_beat(reg::kDTag)};
  first = b.cycle() + 3;
  b.reset_during(first + 2, kResetCycles, first, beats);
  uint64_t error_end = own ? b.reset_end() + 1 : first + 2;
  uint64_t next_address = own ? b.reset_end() + 2 : b.reset_end();
  if (!beats[0].error || beats[0].data_cycle != error_end)
    b.fail("%s: transfer ahead ended %s in cycle %llu, expected ERROR ending in %llu", what,
           beats[0].error ? "ERROR" : "OKAY", static_cast<unsigned long long>(beats[0].data_cycle),
           static_cast<unsigned long long>(error_end));
  if (!beats[1].cancelled || beats[1].cancel_cycle != error_end || beats[1].addr_cycle != next_address ||
      beats[1].error)
    b.fail("%s: D_TAG write cancelled %d in cycle %llu, presented in %llu with %s, expected %llu and %llu, OKAY",
           what, beats[1].cancelled, static_cast<unsigned long long>(beats[1].cancel_cycle),
           static_cast<unsigned long long>(beats[1].addr_cycle), beats[1].error ? "ERROR" : "OKAY",
           static_cast<unsigned long long>(error_end), static_cast<unsigned long long>(next_address));
  known.tag = 0x0000CAFE & kTagMask;
  if (beats[2].rdata != known.tag)
    b.fail("%s: D_TAG reads 0x%08x, expected 0x%08x", what, beats[2].rdata, known.tag);
  expect_known(b, known, what);
  expect_error_state(b, own, false, what);
}

}  // namespace

std::vector<Test> bus_tests(const std::string& /*build*/) {
  return {
      {"ahb_error_cancel", [](Bench& b) { error_cancel(b, true); }, ""},
      {"ahb_other_error_cancel", [](Bench& b) { error_cancel(b, false); }, ""},
  };
}
