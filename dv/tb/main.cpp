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

#include "Val_uwb_tx.h"
#include "bench.h"
#include "tests.h"
#include "verilated.h"

namespace {

uint64_t name_seed(const std::string& name) {
  uint64_t h = 1469598103934665603ull;
  for (char c : name) h = (h ^ static_cast<uint8_t>(c)) * 1099511628211ull;
  return h;
}

double seconds_since(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

}  // namespace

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
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        std::fprintf(stderr, "missing value for %s\n", arg.c_str());
        std::exit(2);
      }
      return argv[++i];
    };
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

  int passed = 0;
  int failed = 0;
  auto start = std::chrono::steady_clock::now();

  // Random schedules, counted per frame
  if (random) {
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
    passed = result.frames - result.failed_frames;
    failed = result.failed_frames + (result.frames < frames ? frames - result.frames : 0);
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
  }

  // Directed tests, each on a fresh instance
  std::vector<Test> tests = all_tests(build);
  for (const auto& t : tests) {
    if (!wanted.empty() && std::find(wanted.begin(), wanted.end(), t.name) == wanted.end()) continue;
    auto t0 = std::chrono::steady_clock::now();
    std::printf("test %s%s%s\n", t.name.c_str(), t.review.empty() ? "" : ", covers ", t.review.c_str());
    std::fflush(stdout);
    bool ok = false;
    uint64_t cycles = 0;
    try {
      Bench bench(context.get(), name_seed(t.name), t.name);
      bench.set_watchdog(20000000);
      t.run(bench);
      ok = !bench.failed();
      cycles = bench.total_cycles();
    } catch (const std::exception& error) {
      std::printf("  stopped: %s\n", error.what());
    }
    std::printf("%s %s (%llu cycles, %.1f s)\n", ok ? "PASS" : "FAIL", t.name.c_str(),
                static_cast<unsigned long long>(cycles), seconds_since(t0));
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  if (passed + failed == 0) {
    std::printf("no test matched\n0 passed, 1 failed\n");
    return 1;
  }
  std::printf("directed tests took %.1f s\n", seconds_since(start));
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
