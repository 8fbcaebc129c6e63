#include <cstdio>
#include <cstring>
#include <exception>

#include "check.h"

namespace ctg::unit {

namespace {
int failures_in_case = 0;
}

std::vector<TestCase>& registry() {
  static std::vector<TestCase> cases;
  return cases;
}

void record_failure(const std::string& text, const char* file, int line) {
  if (failures_in_case < 10) std::printf("  %s:%d: %s\n", file, line, text.c_str());
  ++failures_in_case;
}

}  // namespace ctg::unit

int main(int argc, char** argv) {
  using namespace ctg::unit;
  int passed = 0;
  int failed = 0;
  for (const TestCase& test : registry()) {
    if (argc > 1 && std::strstr(test.name.c_str(), argv[1]) == nullptr) continue;
    failures_in_case = 0;
    try {
      test.body();
    } catch (const std::exception& error) {
      record_failure(std::string("exception: ") + error.what(), __FILE__, __LINE__);
    }
    if (failures_in_case == 0) {
      ++passed;
      std::printf("PASS %s\n", test.name.c_str());
    } else {
      ++failed;
      std::printf("FAIL %s\n", test.name.c_str());
    }
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return (failed == 0 && passed > 0) ? 0 : 1;
}
