#pragma once
#include <cstdint>
#include <vector>

#include "code.h"

namespace bgn {

constexpr int kHddRelMax = 3;
constexpr int kHddRelInit = 1;
constexpr int kHddCountMax = 2;  // a check count of 2 stands for two or more

struct HddResult {
  bool converged = false;
  int iterations = 0;
  std::vector<uint8_t> decisions;    // N symbols
  std::vector<uint8_t> reliability;  // N values, 0..3
  std::vector<uint8_t> counts;       // 2 Z check counts of the last iteration, layout of syndrome()
};

// hard holds the N hard-read symbols; max_iter is 1..16.
HddResult hdd_decode(const Code& code, const std::vector<uint8_t>& hard, int max_iter, bool early_stop);

// One flooding iteration on the state, from syndrome s and the check counts of
// the previous iteration (both in the layout of syndrome()). counts is
// replaced by the counts of this iteration.
void hdd_iteration(const Code& code, const std::vector<uint8_t>& s, std::vector<uint8_t>& counts,
                   std::vector<uint8_t>& decisions, std::vector<uint8_t>& reliability);

}  // namespace bgn
