#include <map>
#include <string>

#include "harness.h"
#include "test_main.h"
#include "tests.h"

std::map<std::string, TestBody>& test_registry() {
  static std::map<std::string, TestBody> tests;
  return tests;
}

int main(int argc, char** argv) { return run_test_main<TestArgs>(argc, argv, test_registry()); }
