#include "demap.h"

#include <algorithm>
#include <cstdlib>

#include "job.h"

namespace bgn {

int demap_cost(const std::array<int8_t, 6>& llr, uint8_t symbol) {
  int cost = 0;
  for (int b = 0; b < 6; ++b) {
    const int hard_bit = llr[b] < 0;
    if (((symbol >> b) & 1) != hard_bit) cost += std::abs(static_cast<int>(llr[b]));
  }
  return std::min(cost, kCostMax);
}

Demapped demap(const std::array<int8_t, 6>& llr) {
  // key = cost * 64 + symbol, so one sort gives the (cost, symbol) order
  std::array<int, 64> key;
  for (int x = 0; x < 64; ++x) key[x] = demap_cost(llr, static_cast<uint8_t>(x)) * 64 + x;
  std::sort(key.begin(), key.end());

  Demapped out;
  for (int k = 0; k < 16; ++k) out.entry[k] = DemapEntry{static_cast<uint8_t>(key[k] % 64), static_cast<uint8_t>(key[k] / 64)};
  out.floor = key[16] / 64;
  return out;
}

}  // namespace bgn
