#include <cstdlib>
#include <cstring>
#include <string>

#include "harness.h"
#include "test_main.h"
#include "tests.h"

// +links=n runs a test on the first n links
static std::string links_option(const char* arg, TestArgs& args) {
  if (std::strncmp(arg, "+links=", 7)) return "";
  args.links = std::atoi(arg + 7);
  return args.links < 0 || args.links > kMaxLinks ? "links out of range" : "";
}

int main(int argc, char** argv) {
  return run_test_main<TestArgs>(argc, argv, test_registry(), links_option);
}
