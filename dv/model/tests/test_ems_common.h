#pragma once
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <tuple>
#include <random>
#include <vector>

#include "code.h"
#include "ems.h"
#include "gf64.h"

namespace ems_test {

struct Tally {
  int checks = 0;
  int failures = 0;
};

inline Tally& tally() {
  static Tally t;
  return t;
}

#define EXPECT(cond, ...)                                     \
  do {                                                        \
    ++ems_test::tally().checks;                               \
    if (!(cond)) {                                            \
      ++ems_test::tally().failures;                           \
      if (ems_test::tally().failures <= 20) {                 \
        std::printf("FAIL %s:%d: ", __FILE__, __LINE__);      \
        std::printf(__VA_ARGS__);                             \
        std::printf("\n");                                    \
      }                                                       \
    }                                                         \
  } while (0)

inline int finish(const char* name) {
  const Tally& t = tally();
  if (t.checks == 0) {
    std::printf("%s: no checks ran\n", name);
    return 1;
  }
  std::printf("%s: %d checks, %d failures\n", name, t.checks, t.failures);
  return t.failures ? 1 : 0;
}

inline bgn::Message make_message(const std::vector<int>& syms, const std::vector<int>& costs) {
  bgn::Message msg{};
  for (int k = 0; k < bgn::kMsgLen; ++k) {
    msg[k].sym = static_cast<uint8_t>(syms[k]);
    msg[k].cost = static_cast<uint8_t>(costs[k]);
  }
  return msg;
}

inline std::vector<bgn::MsgEntry> as_list(const bgn::Message& msg) {
  return std::vector<bgn::MsgEntry>(msg.begin(), msg.end());
}

// Sorted random message. repeats allows symbols to recur (chain messages),
// max_step bounds the cost steps so that ties and saturation both occur.
inline bgn::Message random_message(std::mt19937& rng, bool repeats, int max_step, int cost_max = 127) {
  bgn::Message msg{};
  std::vector<int> pool(64);
  for (int x = 0; x < 64; ++x) pool[x] = x;
  std::shuffle(pool.begin(), pool.end(), rng);
  int cost = 0;
  for (int k = 0; k < bgn::kMsgLen; ++k) {
    if (k > 0) cost = std::min(cost + static_cast<int>(rng() % (max_step + 1)), cost_max);
    msg[k].cost = static_cast<uint8_t>(cost);
    msg[k].sym = static_cast<uint8_t>(repeats ? rng() % 8 : pool[k]);
  }
  return msg;
}

// Random staircase code with every entry nonzero except (0, nb-1).
inline bgn::Code random_code(std::mt19937& rng, int nb, int z) {
  bgn::Code code;
  code.nb = nb;
  code.z = z;
  for (int i = 0; i < bgn::kLayers; ++i)
    for (int j = 0; j < nb; ++j) {
      code.e[i][j].nz = !(i == 0 && j == nb - 1);
      code.e[i][j].shift = static_cast<uint16_t>(rng() % z);
      code.e[i][j].coef = static_cast<uint8_t>(1 + rng() % 63);
    }
  return code;
}

// Parity for random data on a staircase code.
inline std::vector<uint8_t> random_codeword(std::mt19937& rng, const bgn::Code& code) {
  const int z = code.z;
  const int nb = code.nb;
  std::vector<uint8_t> word(code.n(), 0);
  for (int s = 0; s < code.k(); ++s) word[s] = static_cast<uint8_t>(rng() % 64);

  for (int layer = 0; layer < bgn::kLayers; ++layer) {
    const int parity = layer == 0 ? nb - 2 : nb - 1;
    for (int r = 0; r < z; ++r) {
      uint8_t sum = 0;
      for (int j = 0; j < nb; ++j)
        if (j != parity && code.e[layer][j].nz) sum ^= bgn::gf_mul(code.e[layer][j].coef, word[code.symbol(layer, j, r)]);
      word[code.symbol(layer, parity, r)] = bgn::gf_div(sum, code.e[layer][parity].coef);
    }
  }
  return word;
}

// Independent ECN: the four bubble paths are sorted lists, so the bubble
// check equals a merge ordered by (cost, path, position).
inline std::vector<bgn::MsgEntry> merge_reference(const bgn::Message& p, const bgn::Message& q, int steps) {
  std::vector<std::tuple<int, int, int, uint8_t>> all;
  for (int b = 0; b < bgn::kMsgLen; ++b) {
    all.emplace_back(std::min(p[0].cost + q[b].cost, 127), 0, b, p[0].sym ^ q[b].sym);
    all.emplace_back(std::min(p[1].cost + q[b].cost, 127), 1, b, p[1].sym ^ q[b].sym);
  }
  for (int a = 2; a < bgn::kMsgLen; ++a) {
    all.emplace_back(std::min(p[a].cost + q[0].cost, 127), 2, a, p[a].sym ^ q[0].sym);
    all.emplace_back(std::min(p[a].cost + q[1].cost, 127), 3, a, p[a].sym ^ q[1].sym);
  }
  std::sort(all.begin(), all.end());
  std::vector<bgn::MsgEntry> out;
  for (int k = 0; k < steps && k < static_cast<int>(all.size()); ++k) {
    bgn::MsgEntry entry;
    entry.cost = static_cast<uint8_t>(std::get<0>(all[k]));
    entry.sym = std::get<3>(all[k]);
    out.push_back(entry);
  }
  return out;
}


// Box-Muller, so that the noise does not depend on the library's distributions
inline double gaussian(std::mt19937_64& rng) {
  const double u1 = (static_cast<double>(rng() >> 11) + 1.0) / 9007199254740993.0;
  const double u2 = static_cast<double>(rng() >> 11) / 9007199254740992.0;
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(6.283185307179586 * u2);
}

// BPSK over AWGN at Eb/N0 in dB, LLRs scaled so that clip maps to 31.
inline std::vector<std::array<int8_t, 6>> awgn_llrs(std::mt19937_64& rng, const bgn::Code& code,
                                                    const std::vector<uint8_t>& word, double ebn0_db,
                                                    double clip = 20.0) {
  const double rate = static_cast<double>(code.k()) / code.n();
  const double sigma = std::sqrt(1.0 / (2.0 * rate * std::pow(10.0, ebn0_db / 10.0)));
  std::vector<std::array<int8_t, 6>> llrs(word.size());
  for (size_t s = 0; s < word.size(); ++s)
    for (int b = 0; b < 6; ++b) {
      const double y = (((word[s] >> b) & 1) ? -1.0 : 1.0) + sigma * gaussian(rng);
      const double level = std::round(2.0 * y / (sigma * sigma) * 31.0 / clip);
      llrs[s][b] = static_cast<int8_t>(std::max(-31.0, std::min(31.0, level)));
    }
  return llrs;
}

}  // namespace ems_test
