#pragma once

#include <stdexcept>
#include <string>

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

[[noreturn]] void fail(const std::string& reason);

// file and line of the first RTL $stop or failed assertion
extern std::string rtl_stop_location;
