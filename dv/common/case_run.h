// Directed case runner

#pragma once

#include <algorithm>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <string>
#include <vector>

namespace runner {

// Seed a case from its name
inline uint64_t name_seed(const std::string& name) {
  uint64_t h = 1469598103934665603ull;
  for (char c : name) h = (h ^ static_cast<uint8_t>(c)) * 1099511628211ull;
  return h;
}

inline double seconds_since(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

// Take the value of the option at argv[i] and step past it. A missing value ends the run.
inline std::string option_value(int argc, char** argv, int& i) {
  if (i + 1 >= argc) {
    std::fprintf(stderr, "missing value for %s\n", argv[i]);
    std::exit(2);
  }
  return argv[++i];
}

// Run the wanted cases, or all of them when none is named, and return the exit status.
// run(c, cycles) builds a bench of its own for the case and returns whether it passed; an
// exception fails the case. heading(c) is printed after the case name.
template <class Case, class Heading, class Run>
int run_directed(const std::vector<Case>& list, const std::vector<std::string>& wanted, Heading heading, Run run) {
  int passed = 0;
  int failed = 0;
  auto start = std::chrono::steady_clock::now();
  for (const Case& c : list) {
    if (!wanted.empty() && std::find(wanted.begin(), wanted.end(), c.name) == wanted.end()) continue;
    auto case_start = std::chrono::steady_clock::now();
    std::printf("test %s%s\n", c.name.c_str(), std::string(heading(c)).c_str());
    std::fflush(stdout);
    bool ok = false;
    uint64_t cycles = 0;
    try {
      ok = run(c, cycles);
    } catch (const std::exception& error) {
      std::printf("  stopped: %s\n", error.what());
    }
    std::printf("%s %s (%llu cycles, %.1f s)\n", ok ? "PASS" : "FAIL", c.name.c_str(),
                static_cast<unsigned long long>(cycles), seconds_since(case_start));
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

}  // namespace runner
