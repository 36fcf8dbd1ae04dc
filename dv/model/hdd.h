#pragma once
#include <cstdint>
#include <vector>

#include "code.h"

namespace bgn {

constexpr int kHddRelMax = 3;
constexpr int kHddRelInit = 1;

struct HddResult {
  bool converged = false;
  int iterations = 0;
  std::vector<uint8_t> decisions;    // N symbols
  std::vector<uint8_t> reliability;  // N values, 0..3
};

// hard holds the N hard-read symbols; max_iter is 1..16.
HddResult hdd_decode(const Code& code, const std::vector<uint8_t>& hard, int max_iter, bool early_stop);

// One flooding iteration on the state, from syndrome s (layout of syndrome()).
void hdd_iteration(const Code& code, const std::vector<uint8_t>& s, std::vector<uint8_t>& decisions,
                   std::vector<uint8_t>& reliability);

}  // namespace bgn
