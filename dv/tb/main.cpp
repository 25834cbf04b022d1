// Top-level test driver

#include <algorithm>
#include <chrono>
#include <memory>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <stdexcept>
#include <string>
#include <vector>

#include "../common/case_run.h"
#include "Val_uwb_tx.h"
#include "bench.h"
#include "tests.h"
#include "verilated.h"

using runner::seconds_since;

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::string coef_path;
  std::string build = ".";
  std::vector<std::string> wanted;
  bool random = false;
  bool list = false;
  uint64_t seed = 1;
  int frames = 0;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&]() { return runner::option_value(argc, argv, i); };
    if (arg == "--coef") coef_path = value();
    else if (arg == "--build") build = value();
    else if (arg == "--test") wanted.push_back(value());
    else if (arg == "--random") random = true;
    else if (arg == "--list") list = true;
    else if (arg == "--seed") seed = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--frames") frames = std::atoi(value().c_str());
    else if (arg[0] == '+') continue;
    else {
      std::fprintf(stderr, "unknown argument %s\n", arg.c_str());
      return 2;
    }
  }
  if (list) {
    for (const auto& t : all_tests(build)) std::printf("%s\n", t.name.c_str());
    return 0;
  }
  if (coef_path.empty() || !al::load_coef_table(coef_path.c_str())) {
    std::printf("cannot load the coefficient table '%s'\n0 passed, 1 failed\n", coef_path.c_str());
    return 1;
  }

  // Random schedules, counted per frame
  if (random) {
    auto start = std::chrono::steady_clock::now();
    std::string name = "random-" + std::to_string(seed);
    std::printf("%s: %d frames\n", name.c_str(), frames);
    std::fflush(stdout);
    RandomResult result;
    try {
      Bench bench(context.get(), seed, name);
      bench.set_quiet_fail(true);
      result = random_schedules(bench, frames);
      if (bench.failed() && result.failed_frames == 0) result.failed_frames = 1;
      std::printf("%s: %llu cycles in %.1f s\n", name.c_str(), static_cast<unsigned long long>(bench.total_cycles()),
                  seconds_since(start));
    } catch (const std::exception& error) {
      std::printf("%s: stopped: %s\n", name.c_str(), error.what());
      result.failed_frames = std::max(1, frames - result.frames + result.failed_frames);
      result.frames = frames;
    }
    int passed = result.frames - result.failed_frames;
    int failed = result.failed_frames + (result.frames < frames ? frames - result.frames : 0);
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
  }

  // Directed tests, each on a fresh instance
  return runner::run_directed(
      all_tests(build), wanted, [](const Test& t) { return t.review.empty() ? "" : ", covers " + t.review; },
      [&](const Test& t, uint64_t& cycles) {
        Bench bench(context.get(), runner::name_seed(t.name), t.name);
        bench.set_watchdog(20000000);
        t.run(bench);
        cycles = bench.total_cycles();
        return !bench.failed();
      });
}
