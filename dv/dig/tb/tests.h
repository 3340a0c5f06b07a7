#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>

struct TestArgs {
  uint64_t seed = 1;
};

// returns a one-line summary, or throws TestFailure
using TestBody = std::function<std::string(const TestArgs&)>;

std::map<std::string, TestBody>& test_registry();

// a file of tests registers them from a static object:
//   static TestRegistration reg("name", body);
struct TestRegistration {
  TestRegistration(const char* name, TestBody body) { test_registry()[name] = std::move(body); }
};
