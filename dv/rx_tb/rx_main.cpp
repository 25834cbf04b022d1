// Receiver top-level test driver

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "../common/case_run.h"
#include "Val_uwb_rx.h"
#include "rx_cases.h"
#include "verilated.h"

using runner::name_seed;

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::vector<std::string> wanted;
  bool list = false;
  bool link = false;
  uint64_t watchdog = 8000000;
  rxtb::LinkOptions options;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&]() { return runner::option_value(argc, argv, i); };
    if (arg == "--test") wanted.push_back(value());
    else if (arg == "--list") list = true;
    else if (arg == "--link") link = true;
    else if (arg == "--beacons") options.beacons = std::atoi(value().c_str());
    else if (arg == "--two-path") options.two_path = std::atoi(value().c_str());
    else if (arg == "--noise") options.noise_windows = std::atoi(value().c_str());
    else if (arg == "--edge") options.edge = std::atoi(value().c_str());
    else if (arg == "--long") options.long_beacons = std::atoi(value().c_str());
    else if (arg == "--curve") {
      // Eb/N0 points, separated by commas
      std::string points = value();
      for (size_t at = 0; at < points.size();) {
        size_t end = points.find(',', at);
        if (end == std::string::npos) end = points.size();
        if (end > at) options.curve.push_back(std::atof(points.substr(at, end - at).c_str()));
        at = end + 1;
      }
    }
    else if (arg == "--shard") options.shard = std::atoi(value().c_str());
    else if (arg == "--shards") options.shards = std::max(1, std::atoi(value().c_str()));
    else if (arg == "--acq") options.acq = static_cast<uint32_t>(std::strtoul(value().c_str(), nullptr, 0));
    else if (arg == "--cir") options.cir = static_cast<uint32_t>(std::strtoul(value().c_str(), nullptr, 0));
    else if (arg == "--mode") options.mode = std::atoi(value().c_str());
    else if (arg == "--ebn0") options.ebn0_db = std::atof(value().c_str());
    else if (arg == "--ppm") {
      options.ppm = std::atof(value().c_str());
      options.ppm_fixed = true;
    }
    else if (arg == "--watchdog") watchdog = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg[0] == '+') continue;
    else {
      std::fprintf(stderr, "unknown argument %s\n", arg.c_str());
      return 2;
    }
  }
  std::vector<rxtb::Case> cases = rxtb::directed_cases();
  rxtb::add_poll_cases(cases);
  if (list) {
    for (const auto& c : cases) std::printf("%s\n", c.name.c_str());
    return 0;
  }

  // Link figures, one shard of the beacons in this process
  if (link) {
    std::string name = "link-" + std::to_string(options.shard);
    int failures = 1;
    try {
      rxtb::Bench bench(context.get(), name_seed(name), name, int64_t{0x3A5} << 30);
      bench.set_watchdog(watchdog);
      failures = rxtb::run_link(bench, options);
    } catch (const std::exception& error) {
      std::printf("  stopped: %s\n", error.what());
    }
    std::printf("%s %s\n", failures ? "FAIL" : "PASS", name.c_str());
    return failures ? 1 : 0;
  }

  // Directed cases, each on a fresh instance
  return runner::run_directed(
      cases, wanted, [](const rxtb::Case& c) { return c.covers.empty() ? "" : ", covers review " + c.covers; },
      [&](const rxtb::Case& c, uint64_t& cycles) {
        int64_t base = c.time_base != 0 ? c.time_base : static_cast<int64_t>(name_seed(c.name) >> 25);
        rxtb::Bench bench(context.get(), name_seed(c.name), c.name, base);
        bench.set_watchdog(watchdog);
        c.run(bench);
        cycles = bench.cycle();
        return !bench.failed();
      });
}
