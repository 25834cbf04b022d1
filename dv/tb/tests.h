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
RandomResult random_schedules(Bench& bench, int frames);
