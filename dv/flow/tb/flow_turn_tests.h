// Flow table harness tests of slot turns, stream holds and the APB reset edge
#pragma once

#include <vector>

#include "flow_tests.h"

namespace swl::flow {

// Returns tests with these appended
std::vector<TestCase> with_turn_tests(std::vector<TestCase> tests);

}  // namespace swl::flow
