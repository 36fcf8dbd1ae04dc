#pragma once
#include <cstdio>
#include <fstream>
#include <random>
#include <string>
#include <vector>

#include "code.h"
#include "gf64.h"
#include "job.h"

namespace check {

struct Tally {
  int passed = 0;
  int failed = 0;
};

inline Tally& tally() {
  static Tally t;
  return t;
}

#define CHECK(cond, ...)                                     \
  do {                                                       \
    if (cond) {                                              \
      ++check::tally().passed;                               \
    } else {                                                 \
      ++check::tally().failed;                               \
      if (check::tally().failed <= 30) {                     \
        std::printf("FAIL %s:%d: ", __FILE__, __LINE__);     \
        std::printf(__VA_ARGS__);                            \
        std::printf("\n");                                   \
      }                                                      \
    }                                                        \
  } while (0)

// A test that ran no check fails too.
inline int finish() {
  const Tally& t = tally();
  std::printf("%d passed, %d failed\n", t.passed, t.failed);
  return (t.failed || !t.passed) ? 1 : 0;
}

inline std::string read_text(const std::string& path) {
  std::ifstream in(path);
  if (!in) return "";
  return std::string(std::istreambuf_iterator<char>(in), std::istreambuf_iterator<char>());
}

// RANDOM LEGAL CODES
// Every entry of both layers is drawn nonzero with probability one half,
// then the loader rules are repaired; a non-invertible full form is redrawn.
inline bgn::Code random_code(std::mt19937_64& rng, int nb, int z, bool full) {
  for (;;) {
    bgn::Code c;
    c.nb = nb;
    c.z = z;
    for (int i = 0; i < bgn::kLayers; ++i) c.start_group[i] = static_cast<int>(rng() % c.groups());
    for (int i = 0; i < bgn::kLayers; ++i)
      for (int j = 0; j < nb - 2; ++j) c.e[i][j].nz = rng() & 1;
    for (int j = 0; j < nb - 2; ++j)
      if (!c.e[0][j].nz && !c.e[1][j].nz) c.e[rng() & 1][j].nz = true;
    c.e[0][nb - 2].nz = c.e[1][nb - 2].nz = c.e[1][nb - 1].nz = true;
    c.e[0][nb - 1].nz = full;
    for (int i = 0; i < bgn::kLayers; ++i)
      for (int j = 0; j < nb; ++j)
        if (c.e[i][j].nz) {
          c.e[i][j].shift = static_cast<uint16_t>(rng() % z);
          c.e[i][j].coef = static_cast<uint8_t>(1 + rng() % 63);
        }
    if (bgn::check_code(c).empty()) return c;
  }
}

inline std::vector<uint8_t> random_bytes(std::mt19937_64& rng, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (auto& b : bytes) b = static_cast<uint8_t>(rng());
  return bytes;
}

inline std::vector<uint8_t> random_sector(std::mt19937_64& rng, const bgn::Code& c) {
  return random_bytes(rng, c.data_bytes() - 4);
}

}  // namespace check
