// Tag system cases of the poll response

#pragma once

#include <functional>
#include <string>
#include <vector>

#include "sys_bench.h"

namespace sys {

struct PollCase {
  std::string name;
  std::function<void(SysBench&)> run;
};

std::vector<PollCase> poll_cases();

}  // namespace sys
