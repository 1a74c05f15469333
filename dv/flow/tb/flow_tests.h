// Flow table harness tests
#pragma once

#include <functional>
#include <vector>

#include "flow_env.h"

namespace swl::flow {

struct TestCase {
  const char* name;
  std::function<void(FlowEnv&)> run;
  uint64_t cycle_limit = 3000000;
};

const std::vector<TestCase>& test_cases();

}  // namespace swl::flow
