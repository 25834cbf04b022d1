// Cancel-after-ERROR bus cases

#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "../ahb/ahb_bfm.h"

namespace bus_cases {

using ahb::Beat;
using ahb::read_beat;
using ahb::write_beat;

constexpr uint32_t kUnmapped = 0x08C;
constexpr uint32_t kUnmappedByte = 0x7F1;
constexpr uint32_t kUnmappedRead = 0x7FC;
constexpr int kResetCycles = 6;

// Registers, buffer words and bench hooks of one block
template <class Bench>
struct Block {
  // Register the cancelled transfers aim at, and the one a moved IDLE writes
  const char* target_name = "";
  uint32_t target = 0;
  uint32_t target_mask = 0;
  const char* second_name = "";
  uint32_t second = 0;

  // Same word of buffers 0 and 1
  const char* buffer_name = "";
  uint32_t word0 = 0;
  uint32_t word1 = 0;

  // ERROR, interrupt and ID registers
  uint32_t error = 0;
  uint32_t error_bad_access = 0;
  uint32_t error_all = 0;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  uint32_t irq_error = 0;
  uint32_t irq_all = 0;
  uint32_t id = 0;
  uint32_t id_value = 0;

  // Bench hooks. Where first_cycle_in_note is set, the line of each cancel names the cycle of
  // its first address phase. buffer_written may be null.
  bool first_cycle_in_note = false;
  bool (*irq)(const Bench&) = nullptr;
  void (*note)(Bench&, const char*) = nullptr;
  void (*buffer_written)(Bench&, uint32_t addr, uint32_t data) = nullptr;
  void (*reset_during)(Bench&, uint64_t start, int cycles, uint64_t first, std::vector<Beat>& beats) = nullptr;
};

// The transfer that ends in ERROR: a bad access of this block, or a write of another slave with
// HSEL low here, addressed at the target register so that a block that takes it would show it
template <class Bench>
Beat ahead_of(const Block<Bench>& block, bool own, int other_waits = 0) {
  if (own) return write_beat(kUnmapped, 0xDEADBEEF);
  Beat beat = write_beat(block.target, 0xFFFF);
  beat.sel = false;
  beat.other_error = true;
  beat.other_waits = other_waits;
  return beat;
}

inline Beat cancelled(Beat beat, uint8_t cancel) {
  beat.cancel = cancel;
  return beat;
}

inline Beat moved(Beat beat, uint8_t cancel, uint32_t addr, bool write, uint8_t size) {
  beat.cancel = cancel;
  beat.cancel_moved = true;
  beat.cancel_addr = addr;
  beat.cancel_write = write;
  beat.cancel_size = size;
  return beat;
}

template <class Bench>
void expect_value(Bench& b, uint32_t addr, uint32_t want, const char* what) {
  uint32_t got = b.expect_read(addr, false, what);
  if (got != want) b.fail("%s: 0x%03x reads 0x%08x, expected 0x%08x", what, addr, got, want);
}

// Run the transfer ahead, the cancelled one behind it and the rest, and check the cycles of the
// ERROR, the cancel and the next address phase
template <class Bench>
std::vector<Beat> run_cancel(Bench& b, const Block<Bench>& block, const Beat& ahead, const Beat& waiting,
                             const std::vector<Beat>& after, const char* what) {
  if (block.first_cycle_in_note) {
    char line[224];
    std::snprintf(line, sizeof line, "%s, first address phase in cycle %llu", what,
                  static_cast<unsigned long long>(b.cycle()));
    block.note(b, line);
  } else {
    block.note(b, what);
  }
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

// Registers and buffer words the cases touch, written to known values
struct Known {
  uint32_t target = 0;
  uint32_t second = 0;
  uint32_t word0 = 0;
  uint32_t word1 = 0;
};

// Check the transfer ahead, the cancelled write and the read behind it of a step with a reset
// around it, and take the written value as known
template <class Bench>
void expect_reset_cancel(Bench& b, const Block<Bench>& block, const std::vector<Beat>& beats, uint64_t error_end,
                         uint64_t next_address, uint32_t written, Known& known, const char* what) {
  if (!beats[0].error || beats[0].data_cycle != error_end)
    b.fail("%s: transfer ahead ended %s in cycle %llu, expected ERROR ending in %llu", what,
           beats[0].error ? "ERROR" : "OKAY", static_cast<unsigned long long>(beats[0].data_cycle),
           static_cast<unsigned long long>(error_end));
  if (!beats[1].cancelled || beats[1].cancel_cycle != error_end || beats[1].addr_cycle != next_address ||
      beats[1].error)
    b.fail("%s: %s write cancelled %d in cycle %llu, presented in %llu with %s, expected %llu and %llu, OKAY", what,
           block.target_name, beats[1].cancelled, static_cast<unsigned long long>(beats[1].cancel_cycle),
           static_cast<unsigned long long>(beats[1].addr_cycle), beats[1].error ? "ERROR" : "OKAY",
           static_cast<unsigned long long>(error_end), static_cast<unsigned long long>(next_address));
  known.target = written & block.target_mask;
  if (beats[2].rdata != known.target)
    b.fail("%s: %s reads 0x%08x, expected 0x%08x", what, block.target_name, beats[2].rdata, known.target);
}

// ERROR holds BAD_ACCESS alone after this block's own ERROR and stays clear after another
// slave's, and IRQ_STATUS.ERROR with o_irq follows it; then both are cleared
template <class Bench>
void expect_error_state(Bench& b, const Block<Bench>& block, bool set, bool irq_enabled, const char* what) {
  bool irq = block.irq(b);
  if (irq != (set && irq_enabled)) b.fail("%s: o_irq %d, expected %d", what, irq, set && irq_enabled);
  uint32_t error = b.expect_read(block.error, false, "ERROR");
  if (error != (set ? block.error_bad_access : 0u))
    b.fail("%s: ERROR 0x%03x, expected 0x%03x", what, error, set ? block.error_bad_access : 0u);
  uint32_t status = b.expect_read(block.irq_status, false, "IRQ_STATUS");
  if (status != (set ? block.irq_error : 0u))
    b.fail("%s: IRQ_STATUS 0x%x, expected 0x%x", what, status, set ? block.irq_error : 0u);

  // Clear both and check that they read 0
  b.expect_write(block.error, block.error_all, false, "ERROR clear");
  b.expect_write(block.irq_status, block.irq_all, false, "IRQ_STATUS clear");
  expect_value(b, block.error, 0, what);
  expect_value(b, block.irq_status, 0, what);
  if (block.irq(b)) b.fail("%s: o_irq high after IRQ_STATUS was cleared", what);
}

template <class Bench>
void buffer_written(Bench& b, const Block<Bench>& block, uint32_t addr, uint32_t data) {
  if (block.buffer_written) block.buffer_written(b, addr, data);
}

template <class Bench>
void write_word(Bench& b, const Block<Bench>& block, uint32_t addr, uint32_t data) {
  b.expect_write(addr, data, false, "buffer word");
  buffer_written(b, block, addr, data);
}

template <class Bench>
void expect_known(Bench& b, const Block<Bench>& block, const Known& known, const char* what) {
  expect_value(b, block.target, known.target, what);
  expect_value(b, block.second, known.second, what);
  expect_value(b, block.word0, known.word0, what);
  expect_value(b, block.word1, known.word1, what);
}

// Cancels in the second cycle of an ERROR, from this block or another slave
template <class Bench>
void error_cancel(Bench& b, const Block<Bench>& block, bool own) {
  const char* form = own ? "own ERROR" : "other slave's ERROR";
  const std::string target = block.target_name;
  const std::string second = block.second_name;
  const std::string buffer = block.buffer_name;
  const uint32_t mask = block.target_mask;
  char what[160];
  auto label = [&](const std::string& step) {
    std::snprintf(what, sizeof what, "%s, %s", form, step.c_str());
    return what;
  };
  auto ahead = [&](int other_waits = 0) { return ahead_of(block, own, other_waits); };

  // Known values, and o_irq enabled for ERROR
  Known known;
  expect_value(b, block.target, 0, (target + " after reset").c_str());
  known.target = 0x1357 & mask;
  known.second = 0x89ABCDEF;
  known.word0 = 0x01020304;
  known.word1 = 0xA0B0C0D0;
  b.expect_write(block.target, 0x1357, false, block.target_name);
  b.expect_write(block.second, known.second, false, block.second_name);
  write_word(b, block, block.word0, known.word0);
  write_word(b, block, block.word1, known.word1);
  b.expect_write(block.irq_enable, block.irq_error, false, "IRQ_ENABLE");
  expect_error_state(b, block, false, true, "before the cases");

  // Write, plain IDLE, presented again
  run_cancel(b, block, ahead(), cancelled(write_beat(block.target, 0xFFFF2468), ahb::kCancelRetry), {},
             label(target + " write cancelled with IDLE and presented again"));
  known.target = 0xFFFF2468 & mask;
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, true, what);

  // Write, IDLE moved to another register as a word write, presented again
  run_cancel(b, block, ahead(), moved(write_beat(block.target, 0x0000ACE1), ahb::kCancelRetry, block.second, true, 2),
             {}, label(target + " write cancelled with an IDLE write to " + second + " and presented again"));
  known.target = 0x0000ACE1 & mask;
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, true, what);

  // Write, IDLE moved to an unmapped byte read, presented again
  run_cancel(b, block, ahead(),
             moved(write_beat(block.target, 0x00003C3C), ahb::kCancelRetry, kUnmappedByte, false, 0), {},
             label(target + " write cancelled with an IDLE byte read of an unmapped address and presented again"));
  known.target = 0x00003C3C & mask;
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, true, what);

  // Write, dropped, with a read of the same register in the next address phase
  auto beats = run_cancel(b, block, ahead(), cancelled(write_beat(block.target, 0x00005A5A), ahb::kCancelDrop),
                          {read_beat(block.target)},
                          label(target + " write cancelled and dropped, " + target + " read behind it"));
  if (beats[2].rdata != known.target)
    b.fail("%s: %s read behind the dropped write returns 0x%08x, expected 0x%08x", what, block.target_name,
           beats[2].rdata, known.target);
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, true, what);

  // Write, IDLE moved, dropped
  run_cancel(b, block, ahead(), moved(write_beat(block.target, 0x00007777), ahb::kCancelDrop, block.second, true, 2),
             {}, label(target + " write cancelled with an IDLE write to " + second + " and dropped"));
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, true, what);

  // Read, IDLE moved to a write of the same register, presented again
  beats = run_cancel(b, block, ahead(), moved(read_beat(block.target), ahb::kCancelRetry, block.target, true, 2), {},
                     label(target + " read cancelled with an IDLE write to " + target + " and presented again"));
  if (beats[1].rdata != known.target)
    b.fail("%s: %s read presented again returns 0x%08x, expected 0x%08x", what, block.target_name, beats[1].rdata,
           known.target);
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, true, what);

  // Read, dropped, with a read of ID behind it
  beats = run_cancel(b, block, ahead(), cancelled(read_beat(block.target), ahb::kCancelDrop), {read_beat(block.id)},
                     label(target + " read cancelled and dropped, ID read behind it"));
  if (beats[2].rdata != block.id_value)
    b.fail("%s: ID read behind the dropped read returns 0x%08x, expected 0x%08x", what, beats[2].rdata,
           block.id_value);
  expect_error_state(b, block, own, true, what);

  // Buffer word write, plain IDLE, presented again
  run_cancel(b, block, ahead(), cancelled(write_beat(block.word0, 0x11223344), ahb::kCancelRetry), {},
             label(buffer + " buffer 0 word write cancelled with IDLE and presented again"));
  known.word0 = 0x11223344;
  buffer_written(b, block, block.word0, known.word0);
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, true, what);

  // Buffer word write, IDLE moved to a halfword write of buffer 1, presented again
  run_cancel(b, block, ahead(), moved(write_beat(block.word0, 0x55667788), ahb::kCancelRetry, block.word1 + 2, true, 1),
             {},
             label(buffer + " buffer 0 word write cancelled with an IDLE halfword write to buffer 1"
                            " and presented again"));
  known.word0 = 0x55667788;
  buffer_written(b, block, block.word0, known.word0);
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, true, what);

  // Buffer word write, dropped, with a read of the word behind it
  beats = run_cancel(b, block, ahead(), cancelled(write_beat(block.word0, 0x99AABBCC), ahb::kCancelDrop),
                     {read_beat(block.word0)},
                     label(buffer + " buffer 0 word write cancelled and dropped, the word read behind it"));
  if (beats[2].rdata != known.word0)
    b.fail("%s: word read behind the dropped write returns 0x%08x, expected 0x%08x", what, beats[2].rdata, known.word0);
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, true, what);

  // Buffer word read, plain IDLE, presented again
  beats = run_cancel(b, block, ahead(), cancelled(read_beat(block.word1), ahb::kCancelRetry), {},
                     label(buffer + " buffer 1 word read cancelled with IDLE and presented again"));
  if (beats[1].rdata != known.word1)
    b.fail("%s: word read presented again returns 0x%08x, expected 0x%08x", what, beats[1].rdata, known.word1);
  expect_error_state(b, block, own, true, what);

  // Other kinds of ERROR ahead: a read of an unmapped register, or another slave's wait states first
  Beat other = own ? read_beat(kUnmappedRead) : ahead(2);
  run_cancel(b, block, other, cancelled(write_beat(block.target, 0x00000F0F), ahb::kCancelRetry),
             {read_beat(block.target)},
             label(own ? "ERROR to an unmapped read, " + target + " write cancelled and presented again"
                       : "ERROR after two wait states, " + target + " write cancelled and presented again"));
  known.target = 0x00000F0F & mask;
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, true, what);

  // ERROR in the first two cycles after reset, its transfer's address phase in the last reset cycle
  label("ERROR in the first cycles after reset, " + target + " write cancelled and presented again");
  block.note(b, what);
  beats = {ahead(), cancelled(write_beat(block.target, 0x0000BEAD), ahb::kCancelRetry), read_beat(block.target)};
  b.reset_with_transfers(kResetCycles, beats);
  expect_reset_cancel(b, block, beats, b.reset_end() + 1, b.reset_end() + 2, 0x0000BEAD, known, what);
  known.second = 0;
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, false, what);

  // Reset from the cycle after the cancel, so that the transfer presented again waits through it
  // and its address phase is taken in the first cycle after reset
  b.expect_write(block.second, 0x13579BDF, false, block.second_name);
  known.second = 0x13579BDF;
  label("reset in the cycle after the cancel, " + target + " write presented again through it");
  block.note(b, what);
  beats = {ahead(), cancelled(write_beat(block.target, 0x0000D00D), ahb::kCancelRetry), read_beat(block.target)};
  uint64_t first = b.cycle() + 3;
  block.reset_during(b, first + 3, kResetCycles, first, beats);
  expect_reset_cancel(b, block, beats, first + 2, b.reset_end(), 0x0000D00D, known, what);
  known.second = 0;
  expect_known(b, block, known, what);
  expect_error_state(b, block, false, false, what);

  // Reset from the second ERROR cycle. The block's own ERROR transfer is then held through the
  // reset and performed again after it, while another slave's ends in that cycle.
  label("reset from the second ERROR cycle, " + target + " write presented again after it");
  block.note(b, what);
  beats = {ahead(), cancelled(write_beat(block.target, 0x0000CAFE), ahb::kCancelRetry), read_beat(block.target)};
  first = b.cycle() + 3;
  block.reset_during(b, first + 2, kResetCycles, first, beats);
  uint64_t error_end = own ? b.reset_end() + 1 : first + 2;
  uint64_t next_address = own ? b.reset_end() + 2 : b.reset_end();
  expect_reset_cancel(b, block, beats, error_end, next_address, 0x0000CAFE, known, what);
  expect_known(b, block, known, what);
  expect_error_state(b, block, own, false, what);
}

}  // namespace bus_cases
