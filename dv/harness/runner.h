#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "sim.h"

namespace ctg::harness {

struct TestContext {
  std::string name;
  uint64_t seed = 1;
  std::string out_dir;  // files a test leaves for inspection
  Report& report();
  void check(bool condition, const std::string& text);
  void note(const std::string& text);
};

using TestBody = void (*)(TestContext&);

struct TestCase {
  std::string name;
  TestBody body;
};

std::vector<TestCase>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, TestBody body);
};

Report& global_report();

}  // namespace ctg::harness

#define CTG_TEST(name)                                                                   \
  static void ctg_test_##name(::ctg::harness::TestContext& ctx);                         \
  static ::ctg::harness::TestRegistrar ctg_registrar_##name(#name, &ctg_test_##name);   \
  static void ctg_test_##name(::ctg::harness::TestContext& ctx)
