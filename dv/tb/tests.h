#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>

struct TestArgs {
  uint64_t seed = 1;
  int links = 0;
};

// returns a one-line summary, or throws TestFailure
using TestBody = std::function<std::string(const TestArgs&)>;

const std::map<std::string, TestBody>& test_registry();
