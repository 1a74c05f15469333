// Harness entry: one named test on one build per run
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_tests.h"

#ifndef TB_BUILD
#define TB_BUILD 0
#endif

static uint64_t name_seed(const std::string& name) {
  uint64_t hash = 1469598103934665603ull;
  for (char c : name) hash = (hash ^ static_cast<unsigned char>(c)) * 1099511628211ull;
  return hash;
}

static const char* plusarg(int argc, char** argv, const char* prefix) {
  size_t length = std::strlen(prefix);
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], prefix, length) == 0) return argv[i] + length;
  }
  return nullptr;
}

int main(int argc, char** argv) {
  const char* name = nullptr;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] != '+' && argv[i][0] != '-') name = argv[i];
  }
  if (!name || std::strcmp(name, "list") == 0) {
    for (const TestCase& test : test_cases()) std::printf("%s\n", test.name);
    return name ? 0 : 2;
  }

  const TestCase* test = nullptr;
  for (const TestCase& candidate : test_cases()) {
    if (std::strcmp(candidate.name, name) == 0) test = &candidate;
  }
  if (!test) {
    std::printf("%s: no such test\n", name);
    return 2;
  }

  swl::Build build = TB_BUILD == 2 ? swl::Build::Reduced : TB_BUILD ? swl::Build::Small : swl::Build::Large;
  uint64_t seed = name_seed(name) + TB_BUILD * 7919;
  if (const char* value = plusarg(argc, argv, "+seed=")) seed = std::strtoull(value, nullptr, 0);

  Checks checks(name);
  Dut dut(argc, argv, test->random_init, seed);
  {
    Bench bench(dut, checks, build, seed);
    if (const char* value = plusarg(argc, argv, "+trace=")) bench.env.trace_cycles = std::strtoull(value, nullptr, 0);
    test->run(bench);
    checks.note("%llu cycles, seed %llu, RREADY low in %llu cycles (%llu of them beside lookups of unknown reads "
                "only, which could not be checked and fail)",
                static_cast<unsigned long long>(bench.env.cycle()), static_cast<unsigned long long>(seed),
                static_cast<unsigned long long>(bench.memory.rready_low_cycles),
                static_cast<unsigned long long>(bench.memory.rready_low_unchecked));
  }
  dut.finish();
  if (const char* path = plusarg(argc, argv, "+cov=")) dut.write_coverage(path);

  std::printf("%s: %llu passed, %llu failed\n", name, static_cast<unsigned long long>(checks.passed()),
              static_cast<unsigned long long>(checks.failed()));
  return checks.failed() ? 1 : 0;
}
