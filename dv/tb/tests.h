// Top-level test lists

#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"

struct Test {
  std::string name;
  std::function<void(Bench&)> run;
  std::string review;
};

struct RandomResult {
  int frames = 0;
  int failed_frames = 0;
};

std::vector<Test> directed_tests(const std::string& build);
std::vector<Test> mode_tests(const std::string& build);

// Directed and test-mode cases in one list
inline std::vector<Test> all_tests(const std::string& build) {
  std::vector<Test> tests = directed_tests(build);
  for (auto& t : mode_tests(build)) tests.push_back(std::move(t));
  return tests;
}
RandomResult random_schedules(Bench& bench, int frames);
