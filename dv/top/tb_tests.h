#pragma once
#include <functional>
#include <vector>

#include "tb_env.h"

namespace tb {

struct TestInfo {
  const char* name;
  const char* group;  // directed, random, perf, soft
  std::vector<const char*> seeds;
  std::function<void(Env&)> run;
};

const std::vector<TestInfo>& all_tests();

}  // namespace tb
