#include <verilated.h>

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "harness.h"
#include "tests.h"

double sc_time_stamp() { return 0; }

// an RTL $stop or failed assertion is turned into a test failure at the next clock edge, so the
// harness still prints its one result line.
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
    if (!std::strncmp(arg, "+links=", 7)) args.links = std::atoi(arg + 7);
  }

  const auto& tests = test_registry();
  auto found = tests.find(name);
  if (found == tests.end()) {
    std::printf("FAIL %s %llu: no such test\n", name.c_str(),
                static_cast<unsigned long long>(args.seed));
    return 2;
  }
  if (args.links < 0 || args.links > kMaxLinks) {
    std::printf("FAIL %s %llu: links out of range\n", name.c_str(),
                static_cast<unsigned long long>(args.seed));
    return 2;
  }

  try {
    std::string summary = found->second(args);
    if (!summary.empty()) std::fprintf(stderr, "%s: %s\n", name.c_str(), summary.c_str());
    std::printf("PASS %s %llu\n", name.c_str(), static_cast<unsigned long long>(args.seed));
    return 0;
  } catch (const TestFailure& failure) {
    std::printf("FAIL %s %llu: %s\n", name.c_str(), static_cast<unsigned long long>(args.seed),
                failure.what());
    return 1;
  } catch (const std::exception& error) {
    std::printf("FAIL %s %llu: %s\n", name.c_str(), static_cast<unsigned long long>(args.seed),
                error.what());
    return 1;
  }
}
