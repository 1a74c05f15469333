// Top-level test cases
#pragma once

#include <functional>
#include <string>
#include <vector>

#include "tb_bench.h"

struct TestCase {
  const char* name;
  std::function<void(Bench&)> run;
  bool random_init = false;
};

const std::vector<TestCase>& test_cases();
