#pragma once

#include <stdexcept>
#include <string>

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

// A test throws this only as its last step, once every other check has passed, so that the
// runner can tell a missed target of the specification from any other failure.
struct TargetMissed : std::runtime_error {
  explicit TargetMissed(const std::string& what) : std::runtime_error(what) {}
};

[[noreturn]] void fail(const std::string& reason);
[[noreturn]] void miss_target(const std::string& reason);

// file and line of the first RTL $stop or failed assertion
extern std::string rtl_stop_location;
