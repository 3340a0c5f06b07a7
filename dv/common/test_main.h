#pragma once

#include <verilated.h>

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <functional>
#include <map>
#include <string>

#include "testbench.h"

// Runs the test named by +test= with the seed of +seed= and prints its one PASS, MISS or FAIL
// line. MISS (exit code 3) is a missed target with every other check passed. A block's own
// plusargs go to option, which returns an error for a value it refuses.
template <typename Args, typename Body>
int run_test_main(int argc, char** argv, const std::map<std::string, Body>& tests,
                  const std::function<std::string(const char*, Args&)>& option = nullptr) {
  Verilated::commandArgs(argc, argv);

  std::string name;
  Args args;
  std::string refused;
  for (int i = 1; i < argc; i++) {
    const char* arg = argv[i];
    if (!std::strncmp(arg, "+test=", 6)) {
      name = arg + 6;
    } else if (!std::strncmp(arg, "+seed=", 6)) {
      args.seed = std::strtoull(arg + 6, nullptr, 0);
    } else if (option && refused.empty()) {
      refused = option(arg, args);
    }
  }

  auto seed = static_cast<unsigned long long>(args.seed);
  auto found = tests.find(name);
  if (found == tests.end()) refused = "no such test";
  if (!refused.empty()) {
    std::printf("FAIL %s %llu: %s\n", name.c_str(), seed, refused.c_str());
    return 2;
  }

  try {
    std::string summary = found->second(args);
    if (!summary.empty()) std::fprintf(stderr, "%s: %s\n", name.c_str(), summary.c_str());
    std::printf("PASS %s %llu\n", name.c_str(), seed);
    return 0;
  } catch (const TargetMissed& miss) {
    std::printf("MISS %s %llu: %s\n", name.c_str(), seed, miss.what());
    return 3;
  } catch (const std::exception& error) {
    std::printf("FAIL %s %llu: %s\n", name.c_str(), seed, error.what());
    return 1;
  }
}
