// Receiver top-level bus cases

#include <cstdio>
#include <vector>

#include "rx_cases.h"

namespace rxtb {

namespace {

constexpr uint32_t kUnmapped = 0x08C;
constexpr uint32_t kLeadRegister = AL_RX_W_LEAD_OFFSET;
constexpr uint32_t kPollRegister = AL_RX_W_POLL_VALUE_OFFSET;
constexpr uint32_t kLeadMask = 0xFFF;
constexpr uint32_t kWord0 = AL_RX_BUF_OFFSET(0) + 0x40;
constexpr uint32_t kWord1 = AL_RX_BUF_OFFSET(1) + 0x40;
constexpr int kResetCycles = 6;
constexpr uint32_t kErrorAll = 0x3F;
constexpr uint32_t kIrqAll = AL_RX_IRQ_DONE | AL_RX_IRQ_ERROR;

// The transfer that ends in ERROR: a bad access of this block, or a write of another slave with
// HSEL low here, addressed at W_LEAD so that a block that takes it would show it
Beat ahead_of(bool own, int other_waits = 0) {
  if (own) return write_beat(kUnmapped, 0xDEADBEEF);
  Beat beat = write_beat(kLeadRegister, 0xFFFF);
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
  b.note("%s", what);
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
  if (b.irq() != (set && irq_enabled)) b.fail("%s: o_irq %d, expected %d", what, b.irq(), set && irq_enabled);
  uint32_t error = b.expect_read(AL_RX_ERROR_OFFSET, false, "ERROR");
  if (error != (set ? AL_RX_ERROR_BAD_ACCESS : 0u))
    b.fail("%s: ERROR 0x%03x, expected 0x%03x", what, error, set ? AL_RX_ERROR_BAD_ACCESS : 0u);
  uint32_t status = b.expect_read(AL_RX_IRQ_STATUS_OFFSET, false, "IRQ_STATUS");
  if (status != (set ? AL_RX_IRQ_ERROR : 0u))
    b.fail("%s: IRQ_STATUS 0x%x, expected 0x%x", what, status, set ? AL_RX_IRQ_ERROR : 0u);

  // Clear both and check that they read 0
  b.expect_write(AL_RX_ERROR_OFFSET, kErrorAll, false, "ERROR clear");
  b.expect_write(AL_RX_IRQ_STATUS_OFFSET, kIrqAll, false, "IRQ_STATUS clear");
  expect_value(b, AL_RX_ERROR_OFFSET, 0, what);
  expect_value(b, AL_RX_IRQ_STATUS_OFFSET, 0, what);
  if (b.irq()) b.fail("%s: o_irq high after IRQ_STATUS was cleared", what);
}

// Registers and buffer words the cases touch, written to known values
struct Known {
  uint32_t lead = 0;
  uint32_t poll_value = 0;
  uint32_t word0 = 0;
  uint32_t word1 = 0;
};

void expect_known(Bench& b, const Known& known, const char* what) {
  expect_value(b, kLeadRegister, known.lead, what);
  expect_value(b, kPollRegister, known.poll_value, what);
  expect_value(b, kWord0, known.word0, what);
  expect_value(b, kWord1, known.word1, what);
}

// Reset over cycles start to start + cycles - 1, with the first address phase of beats in first
void reset_during(Bench& b, uint64_t start, int cycles, uint64_t first, std::vector<Beat>& beats) {
  uint64_t end = start + static_cast<uint64_t>(cycles);
  b.plan_reset(start, static_cast<uint64_t>(cycles));
  b.idle(first - b.cycle());
  b.transfer(beats);
  if (b.cycle() <= end) b.idle(end + 1 - b.cycle());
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
  expect_value(b, kLeadRegister, 0, "W_LEAD after reset");
  known.lead = 0x1357 & kLeadMask;
  known.poll_value = 0x89ABCDEF;
  known.word0 = 0x01020304;
  known.word1 = 0xA0B0C0D0;
  b.expect_write(kLeadRegister, 0x1357, false, "W_LEAD");
  b.expect_write(kPollRegister, known.poll_value, false, "W_POLL_VALUE");
  b.expect_write(kWord0, known.word0, false, "buffer word");
  b.expect_write(kWord1, known.word1, false, "buffer word");
  b.expect_write(AL_RX_IRQ_ENABLE_OFFSET, AL_RX_IRQ_ERROR, false, "IRQ_ENABLE");
  expect_error_state(b, false, true, "before the cases");

  // Write, plain IDLE, presented again
  run_cancel(b, ahead_of(own), cancelled(write_beat(kLeadRegister, 0xFFFF2468), ahb::kCancelRetry), {},
             label("W_LEAD write cancelled with IDLE and presented again"));
  known.lead = 0xFFFF2468 & kLeadMask;
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Write, IDLE moved to another register as a word write, presented again
  run_cancel(b, ahead_of(own), moved(write_beat(kLeadRegister, 0x0000ACE1), ahb::kCancelRetry, kPollRegister, true, 2),
             {}, label("W_LEAD write cancelled with an IDLE write to W_POLL_VALUE and presented again"));
  known.lead = 0x0000ACE1 & kLeadMask;
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Write, IDLE moved to an unmapped byte read, presented again
  run_cancel(b, ahead_of(own), moved(write_beat(kLeadRegister, 0x00003C3C), ahb::kCancelRetry, 0x7F1, false, 0), {},
             label("W_LEAD write cancelled with an IDLE byte read of an unmapped address and presented again"));
  known.lead = 0x00003C3C & kLeadMask;
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Write, dropped, with a read of the same register in the next address phase
  auto beats = run_cancel(b, ahead_of(own), cancelled(write_beat(kLeadRegister, 0x00005A5A), ahb::kCancelDrop),
                          {read_beat(kLeadRegister)},
                          label("W_LEAD write cancelled and dropped, W_LEAD read behind it"));
  if (beats[2].rdata != known.lead)
    b.fail("%s: W_LEAD read behind the dropped write returns 0x%08x, expected 0x%08x", what, beats[2].rdata,
           known.lead);
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Write, IDLE moved, dropped
  run_cancel(b, ahead_of(own), moved(write_beat(kLeadRegister, 0x00007777), ahb::kCancelDrop, kPollRegister, true, 2),
             {}, label("W_LEAD write cancelled with an IDLE write to W_POLL_VALUE and dropped"));
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Read, IDLE moved to a write of the same register, presented again
  beats = run_cancel(b, ahead_of(own), moved(read_beat(kLeadRegister), ahb::kCancelRetry, kLeadRegister, true, 2), {},
                     label("W_LEAD read cancelled with an IDLE write to W_LEAD and presented again"));
  if (beats[1].rdata != known.lead)
    b.fail("%s: W_LEAD read presented again returns 0x%08x, expected 0x%08x", what, beats[1].rdata, known.lead);
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // Read, dropped, with a read of ID behind it
  beats = run_cancel(b, ahead_of(own), cancelled(read_beat(kLeadRegister), ahb::kCancelDrop),
                     {read_beat(AL_RX_ID_OFFSET)},
                     label("W_LEAD read cancelled and dropped, ID read behind it"));
  if (beats[2].rdata != AL_RX_ID_VALUE)
    b.fail("%s: ID read behind the dropped read returns 0x%08x, expected 0x%08x", what, beats[2].rdata, AL_RX_ID_VALUE);
  expect_error_state(b, own, true, what);

  // RX buffer word write, plain IDLE, presented again
  run_cancel(b, ahead_of(own), cancelled(write_beat(kWord0, 0x11223344), ahb::kCancelRetry), {},
             label("RX buffer 0 word write cancelled with IDLE and presented again"));
  known.word0 = 0x11223344;
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // RX buffer word write, IDLE moved to a halfword write of buffer 1, presented again
  run_cancel(b, ahead_of(own), moved(write_beat(kWord0, 0x55667788), ahb::kCancelRetry, kWord1 + 2, true, 1), {},
             label("RX buffer 0 word write cancelled with an IDLE halfword write to buffer 1 and presented again"));
  known.word0 = 0x55667788;
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // RX buffer word write, dropped, with a read of the word behind it
  beats = run_cancel(b, ahead_of(own), cancelled(write_beat(kWord0, 0x99AABBCC), ahb::kCancelDrop), {read_beat(kWord0)},
                     label("RX buffer 0 word write cancelled and dropped, the word read behind it"));
  if (beats[2].rdata != known.word0)
    b.fail("%s: word read behind the dropped write returns 0x%08x, expected 0x%08x", what, beats[2].rdata, known.word0);
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // RX buffer word read, plain IDLE, presented again
  beats = run_cancel(b, ahead_of(own), cancelled(read_beat(kWord1), ahb::kCancelRetry), {},
                     label("RX buffer 1 word read cancelled with IDLE and presented again"));
  if (beats[1].rdata != known.word1)
    b.fail("%s: word read presented again returns 0x%08x, expected 0x%08x", what, beats[1].rdata, known.word1);
  expect_error_state(b, own, true, what);

  // Other kinds of ERROR ahead: a read of an unmapped register, or another slave's wait states first
  Beat ahead = ahead_of(own, 2);
  if (own) ahead = read_beat(0x7FC);
  run_cancel(b, ahead, cancelled(write_beat(kLeadRegister, 0x00000F0F), ahb::kCancelRetry), {read_beat(kLeadRegister)},
             label(own ? "ERROR to an unmapped read, W_LEAD write cancelled and presented again"
                       : "ERROR after two wait states, W_LEAD write cancelled and presented again"));
  known.lead = 0x00000F0F & kLeadMask;
  expect_known(b, known, what);
  expect_error_state(b, own, true, what);

  // ERROR in the first two cycles after reset, its transfer's address phase in the last reset cycle
  label("ERROR in the first cycles after reset, W_LEAD write cancelled and presented again");
  b.note("%s", what);
  beats = {ahead_of(own), cancelled(write_beat(kLeadRegister, 0x0000BEAD), ahb::kCancelRetry),
           read_beat(kLeadRegister)};
  b.reset_with_transfers(kResetCycles, beats);
  if (!beats[0].error || beats[0].data_cycle != b.reset_end() + 1)
    b.fail("%s: transfer ahead ended %s in cycle %llu, expected ERROR ending in %llu", what,
           beats[0].error ? "ERROR" : "OKAY", static_cast<unsigned long long>(beats[0].data_cycle),
           static_cast<unsigned long long>(b.reset_end() + 1));
  if (!beats[1].cancelled || beats[1].cancel_cycle != b.reset_end() + 1 || beats[1].addr_cycle != b.reset_end() + 2 ||
      beats[1].error)
    b.fail("%s: W_LEAD write cancelled %d in cycle %llu, presented in %llu with %s, expected %llu and %llu, OKAY",
           what, beats[1].cancelled, static_cast<unsigned long long>(beats[1].cancel_cycle),
           static_cast<unsigned long long>(beats[1].addr_cycle), beats[1].error ? "ERROR" : "OKAY",
           static_cast<unsigned long long>(b.reset_end() + 1), static_cast<unsigned long long>(b.reset_end() + 2));
  known.lead = 0x0000BEAD & kLeadMask;
  if (beats[2].rdata != known.lead)
    b.fail("%s: W_LEAD reads 0x%08x, expected 0x%08x", what, beats[2].rdata, known.lead);
  known.poll_value = 0;
  expect_known(b, known, what);
  expect_error_state(b, own, false, what);

  // Reset from the cycle after the cancel, so that the transfer presented again waits through it
  // and its address phase is taken in the first cycle after reset
  b.expect_write(kPollRegister, 0x13579BDF, false, "W_POLL_VALUE");
  known.poll_value = 0x13579BDF;
  label("reset in the cycle after the cancel, W_LEAD write presented again through it");
  b.note("%s", what);
  beats = {ahead_of(own), cancelled(write_beat(kLeadRegister, 0x0000D00D), ahb::kCancelRetry),
           read_beat(kLeadRegister)};
  uint64_t first = b.cycle() + 3;
  reset_during(b, first + 3, kResetCycles, first, beats);
  if (!beats[0].error || beats[0].data_cycle != first + 2)
    b.fail("%s: transfer ahead ended %s in cycle %llu, expected ERROR ending in %llu", what,
           beats[0].error ? "ERROR" : "OKAY", static_cast<unsigned long long>(beats[0].data_cycle),
           static_cast<unsigned long long>(first + 2));
  if (!beats[1].cancelled || beats[1].cancel_cycle != first + 2 || beats[1].addr_cycle != b.reset_end() ||
      beats[1].error)
    b.fail("%s: W_LEAD write cancelled %d in cycle %llu, presented in %llu with %s, expected %llu and %llu, OKAY",
           what, beats[1].cancelled, static_cast<unsigned long long>(beats[1].cancel_cycle),
           static_cast<unsigned long long>(beats[1].addr_cycle), beats[1].error ? "ERROR" : "OKAY",
           static_cast<unsigned long long>(first + 2), static_cast<unsigned long long>(b.reset_end()));
  known.lead = 0x0000D00D & kLeadMask;
  if (beats[2].rdata != known.lead)
    b.fail("%s: W_LEAD reads 0x%08x, expected 0x%08x", what, beats[2].rdata, known.lead);
  known.poll_value = 0;
  expect_known(b, known, what);
  expect_error_state(b, false, false, what);

  // Reset from the second ERROR cycle. The block's own ERROR transfer is then held through the
  // reset and performed again after it, while another slave's ends in that cycle.
  label("reset from the second ERROR cycle, W_LEAD write presented again after it");
  b.note("%s", what);
  beats = {ahead_of(own), cancelled(write_beat(kLeadRegister, 0x0000CAFE), ahb::kCancelRetry),
           read_beat(kLeadRegister)};
  first = b.cycle() + 3;
  reset_during(b, first + 2, kResetCycles, first, beats);
  uint64_t error_end = own ? b.reset_end() + 1 : first + 2;
  uint64_t next_address = own ? b.reset_end() + 2 : b.reset_end();
  if (!beats[0].error || beats[0].data_cycle != error_end)
    b.fail("%s: transfer ahead ended %s in cycle %llu, expected ERROR ending in %llu", what,
           beats[0].error ? "ERROR" : "OKAY", static_cast<unsigned long long>(beats[0].data_cycle),
           static_cast<unsigned long long>(error_end));
  if (!beats[1].cancelled || beats[1].cancel_cycle != error_end || beats[1].addr_cycle != next_address ||
      beats[1].error)
    b.fail("%s: W_LEAD write cancelled %d in cycle %llu, presented in %llu with %s, expected %llu and %llu, OKAY",
           what, beats[1].cancelled, static_cast<unsigned long long>(beats[1].cancel_cycle),
           static_cast<unsigned long long>(beats[1].addr_cycle), beats[1].error ? "ERROR" : "OKAY",
           static_cast<unsigned long long>(error_end), static_cast<unsigned long long>(next_address));
  known.lead = 0x0000CAFE & kLeadMask;
  if (beats[2].rdata != known.lead)
    b.fail("%s: W_LEAD reads 0x%08x, expected 0x%08x", what, beats[2].rdata, known.lead);
  expect_known(b, known, what);
  expect_error_state(b, own, false, what);
}

}  // namespace

void add_bus_cases(std::vector<Case>& list) {
  list.push_back({"ahb_error_cancel", [](Bench& b) { error_cancel(b, true); }, "", 0});
  list.push_back({"ahb_other_error_cancel", [](Bench& b) { error_cancel(b, false); }, "", 0});
}

}  // namespace rxtb
