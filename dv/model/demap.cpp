#include "demap.h"

#include <algorithm>
#include <cstdlib>

#include "job.h"

namespace bgn {

Demapped demap(const std::array<int8_t, 6>& llr) {
  uint8_t hard = 0;
  for (int b = 0; b < 6; ++b)
    if (llr[b] < 0) hard |= static_cast<uint8_t>(1u << b);

  // key = cost * 64 + symbol, so one sort gives the (cost, symbol) order
  std::array<int, 64> key;
  for (int x = 0; x < 64; ++x) {
    int cost = 0;
    for (int b = 0; b < 6; ++b)
      if (((x ^ hard) >> b) & 1) cost += std::abs(static_cast<int>(llr[b]));
    key[x] = std::min(cost, kCostMax) * 64 + x;
  }
  std::sort(key.begin(), key.end());

  Demapped out;
  for (int k = 0; k < 16; ++k) out.entry[k] = DemapEntry{static_cast<uint8_t>(key[k] % 64), static_cast<uint8_t>(key[k] / 64)};
  out.floor = key[16] / 64;
  return out;
}

}  // namespace bgn
