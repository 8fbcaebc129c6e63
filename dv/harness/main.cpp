#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "dut.h"
#include "runner.h"
#include "sim.h"

namespace ctg::harness {

Report& global_report() {
  static Report report;
  return report;
}

Report& TestContext::report() { return global_report(); }

void TestContext::check(bool condition, const std::string& text) {
  if (!condition) report().error(text);
}

void TestContext::note(const std::string& text) { report().note(text); }

std::vector<TestCase>& test_registry() {
  static std::vector<TestCase> tests;
  return tests;
}

TestRegistrar::TestRegistrar(const char* name, TestBody body) { test_registry().push_back(TestCase{name, body}); }

}  // namespace ctg::harness

namespace {

void usage() {
  std::printf("usage: harness --test NAME [--seed N] [--out DIR] [+verilator+...]\n");
  std::printf("       harness --list\n");
}

}  // namespace

int main(int argc, char** argv) {
  using namespace ctg::harness;
  std::string name;
  uint64_t seed = 1;
  std::string out_dir = ".";
  std::vector<std::string> plus;
  for (int a = 1; a < argc; ++a) {
    const std::string argument = argv[a];
    if (argument == "--list") {
      for (const TestCase& test : test_registry()) std::printf("%s\n", test.name.c_str());
      return 0;
    } else if (argument == "--test" && a + 1 < argc) {
      name = argv[++a];
    } else if (argument == "--seed" && a + 1 < argc) {
      seed = std::strtoull(argv[++a], nullptr, 0);
    } else if (argument == "--out" && a + 1 < argc) {
      out_dir = argv[++a];
    } else if (!argument.empty() && argument[0] == '+') {
      plus.push_back(argument);
    } else {
      usage();
      return 2;
    }
  }
  set_plus_arguments(plus);

  const TestCase* found = nullptr;
  for (const TestCase& test : test_registry())
    if (test.name == name) found = &test;
  if (!found) {
    std::printf("FAIL %s: no such test in the %s build\n", name.c_str(), kBuildName);
    return 1;
  }

  TestContext ctx;
  ctx.name = name;
  ctx.seed = seed;
  ctx.out_dir = out_dir;
  std::printf("RUN  %s (%s build, seed %llu)\n", name.c_str(), kBuildName, (unsigned long long)seed);
  std::fflush(stdout);
  const auto start = std::chrono::steady_clock::now();
  std::string reason;
  try {
    found->body(ctx);
  } catch (const Failure& failure) {
    reason = failure.what();
  } catch (const std::exception& error) {
    reason = std::string("exception: ") + error.what();
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  const int errors = global_report().errors();
  if (reason.empty() && errors == 0) {
    std::printf("PASS %s (%.1f s)\n", name.c_str(), seconds);
    return 0;
  }
  if (reason.empty()) reason = format("%d check%s failed", errors, errors == 1 ? "" : "s");
  else if (errors) reason += format(" (after %d failed check%s)", errors, errors == 1 ? "" : "s");
  std::printf("FAIL %s (%.1f s): %s\n", name.c_str(), seconds, reason.c_str());
  return 1;
}
