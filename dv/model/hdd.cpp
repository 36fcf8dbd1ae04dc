#include "hdd.h"

#include <algorithm>
#include <stdexcept>

#include "gf64.h"
#include "job.h"

namespace bgn {

void hdd_iteration(const Code& code, const std::vector<uint8_t>& s, std::vector<uint8_t>& counts,
                   std::vector<uint8_t>& decisions, std::vector<uint8_t>& reliability) {
  const int z = code.z;
  std::vector<uint8_t> next_counts(kLayers * z, 0);
  for (int j = 0; j < code.nb; ++j)
    for (int c = 0; c < z; ++c) {
      const int n = j * z + c;
      const uint8_t d = decisions[n];
      const int r = reliability[n];

      uint8_t vote[kLayers];
      int row[kLayers];
      int count[kLayers];
      for (int i = 0; i < kLayers; ++i) {
        const Entry& entry = code.e[i][j];
        if (!entry.nz) {
          vote[i] = d;
          row[i] = -1;
          count[i] = 0;
          continue;
        }
        row[i] = ((c - entry.shift) % z + z) % z;
        vote[i] = d ^ gf_mul(gf_inv(entry.coef), s[i * z + row[i]]);
        count[i] = counts[i * z + row[i]];
      }

      const int agree = (vote[0] == d) + (vote[1] == d);
      uint8_t new_d = d;
      int new_r = r;
      if (agree == 2) {
        new_r = std::min(r + 1, kHddRelMax);
      } else if (agree == 1) {
        const int other = vote[0] == d ? 1 : 0;
        if (r == 0 && count[other] == 0)
          new_d = vote[other];
        else
          new_r = std::max(r - 1, 0);
      } else if (vote[0] == vote[1]) {
        if (r <= 1) {
          new_d = vote[0];
          new_r = 0;
        } else {
          new_r = r - 2;
        }
      } else if (count[0] == 1 && count[1] == kHddCountMax) {
        new_d = vote[0];
        new_r = 0;
      } else if (count[1] == 1 && count[0] == kHddCountMax) {
        new_d = vote[1];
        new_r = 0;
      } else {
        new_r = std::max(r - 1, 0);
      }

      // Both votes disagree, so both entries are nonzero
      if (agree == 0)
        for (int i = 0; i < kLayers; ++i) {
          uint8_t& total = next_counts[i * z + row[i]];
          total = static_cast<uint8_t>(std::min(total + 1, kHddCountMax));
        }

      decisions[n] = new_d;
      reliability[n] = static_cast<uint8_t>(new_r);
    }
  counts.swap(next_counts);
}

static bool all_zero(const std::vector<uint8_t>& s) {
  for (uint8_t v : s)
    if (v) return false;
  return true;
}

HddResult hdd_decode(const Code& code, const std::vector<uint8_t>& hard, int max_iter, bool early_stop) {
  if (max_iter < 1 || max_iter > kIterMax) throw std::invalid_argument("HDD budget outside 1 to 16");
  if (hard.size() != static_cast<size_t>(code.n())) throw std::invalid_argument("hard read is not N symbols");
  HddResult result;
  result.decisions = hard;
  result.reliability.assign(code.n(), kHddRelInit);
  result.counts.assign(kLayers * code.z, 0);

  std::vector<uint8_t> s = syndrome(code, result.decisions);
  if (early_stop && all_zero(s)) {
    result.converged = true;
    return result;
  }
  for (int t = 1; t <= max_iter; ++t) {
    hdd_iteration(code, s, result.counts, result.decisions, result.reliability);
    s = syndrome(code, result.decisions);
    result.iterations = t;
    if (all_zero(s) && (early_stop || t == max_iter)) {
      result.converged = true;
      break;
    }
  }
  return result;
}

}  // namespace bgn
