#pragma once
#include <array>
#include <cstdint>

namespace bgn {

struct DemapEntry {
  uint8_t sym = 0;
  uint8_t cost = 0;
};

struct Demapped {
  std::array<DemapEntry, 16> entry;
  int floor = 0;  // cost of the 17th candidate
};

// Six signed bit LLRs (bit i of the symbol), each -31..31.
Demapped demap(const std::array<int8_t, 6>& llr);

// Cost of any candidate, saturated at 127; beyond the 17th it never reaches the output.
int demap_cost(const std::array<int8_t, 6>& llr, uint8_t symbol);

}  // namespace bgn
