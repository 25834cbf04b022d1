// Test-mode top-level cases

#include "tests.h"

std::vector<Test> mode_tests(const std::string& build) {
  (void)build;
  return {};
}
