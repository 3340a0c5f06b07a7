#include <verilated.h>

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "harness.h"
#include "tests.h"

double sc_time_stamp() { return 0; }

std::map<std::string, TestBody>& test_registry() {
  static std::map<std::string, TestBody> tests;
  return tests;
}

// an RTL $stop or failed assertion becomes a test failure at the next clock edge, so the
// testbench still prints its one result line
void vl_stop(const char* filename, int linenum, const char* hier) {
  (void)hier;
  Verilated::threadContextp()->gotError(true);
  Verilated::threadContextp()->gotFinish(true);
  if (rtl_stop_location.empty())
    rtl_stop_location = std::string(filename) + ":" + std::to_string(linenum);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);

  std::string name;
  TestArgs args;
  for (int i = 1; i < argc; i++) {
    const char* arg = argv[i];
    if (!std::strncmp(arg, "+test=", 6)) name = arg + 6;
    if (!std::strncmp(arg, "+seed=", 6)) args.seed = std::strtoull(arg + 6, nullptr, 0);
  }

  const auto& tests = test_registry();
  auto found = tests.find(name);
  auto seed = static_cast<unsigned long long>(args.seed);
  if (found == tests.end()) {
    std::printf("FAIL %s %llu: no such test\n", name.c_str(), seed);
    return 2;
  }

  try {
    std::string summary = found->second(args);
    if (!summary.empty()) std::fprintf(stderr, "%s: %s\n", name.c_str(), summary.c_str());
    std::printf("PASS %s %llu\n", name.c_str(), seed);
    return 0;
  } catch (const std::exception& error) {
    std::printf("FAIL %s %llu: %s\n", name.c_str(), seed, error.what());
    return 1;
  }
}
