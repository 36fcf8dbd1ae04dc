#include "tb_tests.h"

namespace tb {

void register_power(std::vector<TestInfo>& tests) { (void)tests; }

}  // namespace tb
