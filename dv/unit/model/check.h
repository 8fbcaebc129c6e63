#pragma once

#include <cmath>
#include <cstdio>
#include <functional>
#include <sstream>
#include <string>
#include <vector>

namespace ctg::unit {

struct TestCase {
  std::string name;
  std::function<void()> body;
};

std::vector<TestCase>& registry();
void record_failure(const std::string& text, const char* file, int line);

struct Registrar {
  Registrar(const char* name, std::function<void()> body) { registry().push_back({name, std::move(body)}); }
};

template <typename A, typename B>
void check_equal(const A& actual, const B& expected, const char* text, const char* file, int line) {
  if (!(actual == expected)) {
    std::ostringstream message;
    message << text << ": got " << +actual << ", expected " << +expected;
    record_failure(message.str(), file, line);
  }
}

inline void check_near(double actual, double expected, double tolerance, const char* text, const char* file,
                       int line) {
  if (!(std::fabs(actual - expected) <= tolerance)) {
    std::ostringstream message;
    message << text << ": got " << actual << ", expected " << expected << " within " << tolerance;
    record_failure(message.str(), file, line);
  }
}

}  // namespace ctg::unit

#define CTG_JOIN2(a, b) a##b
#define CTG_JOIN(a, b) CTG_JOIN2(a, b)
#define TEST(name)                                                           \
  static void name();                                                        \
  static ::ctg::unit::Registrar CTG_JOIN(registrar_, name)(#name, name);     \
  static void name()
#define CHECK(condition) \
  ((condition) ? void(0) : ::ctg::unit::record_failure(#condition, __FILE__, __LINE__))
#define CHECK_EQ(actual, expected) \
  ::ctg::unit::check_equal((actual), (expected), #actual " == " #expected, __FILE__, __LINE__)
#define CHECK_NEAR(actual, expected, tolerance) \
  ::ctg::unit::check_near((actual), (expected), (tolerance), #actual, __FILE__, __LINE__)
