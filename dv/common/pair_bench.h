// Clock, counts and pair port of the unit benches

#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <limits>
#include <memory>
#include <string>

#include "verilated.h"

namespace pair_bench {

// Pack a soft pair for i_pair, with the section's last pair marked in bit 8
template <class Pair>
uint32_t pack_pair(const Pair& p, bool last) {
  return (last ? 0x100u : 0u) | ((static_cast<unsigned>(p.g1) & 0xFu) << 4) | (static_cast<unsigned>(p.g0) & 0xFu);
}

// Model, pass and fail counts and the clock of a bench whose DUT has i_clk
template <class Dut>
struct Core {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Dut> dut;
  uint64_t cycle = 0;
  int passed = 0;
  int failed = 0;
  int reports = 0;
  const uint64_t watchdog_cycles;
  const int fail_reports;

  Core(int argc, char** argv, uint64_t watchdog, int report_limit = std::numeric_limits<int>::max())
      : ctx(new VerilatedContext), watchdog_cycles(watchdog), fail_reports(report_limit) {
    ctx->commandArgs(argc, argv);
    dut.reset(new Dut{ctx.get()});
  }

  void fail(const std::string& what) {
    failed++;
    if (reports++ < fail_reports) {
      std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
    }
  }

  void check(bool ok, const std::string& what) {
    if (ok) {
      passed++;
    } else {
      fail(what);
    }
  }

  void finish() {
    dut->final();
    std::printf("%d passed, %d failed\n", passed, failed);
    std::exit(failed == 0 && passed > 0 ? 0 : 1);
  }

  // Drive, settle, and return before the rising edge
  void settle() {
    dut->i_clk = 0;
    dut->eval();
  }

  void edge() {
    dut->i_clk = 1;
    dut->eval();
    cycle++;
    if (cycle > watchdog_cycles) {
      fail("watchdog");
      finish();
    }
  }
};

}  // namespace pair_bench
