#include "tb_tests.h"

namespace tb {

// The soft and power groups read the clock enables, which are wires of the RTL that a netlist
// does not keep, so the netlist model holds the directed and random groups only.
void register_soft(std::vector<TestInfo>&) {}
void register_power(std::vector<TestInfo>&) {}

}  // namespace tb
