#include <algorithm>

#include "check.h"
#include "demap.h"

using namespace bgn;

static void expect_vector(const Demapped& out, const std::vector<int>& symbols, const std::vector<int>& costs, int floor,
                          const char* name) {
  bool same = out.floor == floor;
  for (int k = 0; k < 16; ++k) same &= out.entry[k].sym == symbols[k] && out.entry[k].cost == costs[k];
  CHECK(same, "%s: demapped vector differs (floor %d)", name, out.floor);
}

// Hard-input case: every magnitude equal, so entries 7 to 16 tie at cost 2|L|
// and the lower symbol values win. Symbols with two bits set, in order:
// 3 5 6 9 10 12 17 18 20 | 24 (the 17th, which gives the floor).
static void test_tie_rule() {
  const std::array<int8_t, 6> plus = {12, 12, 12, 12, 12, 12};
  expect_vector(demap(plus), {0, 1, 2, 4, 8, 16, 32, 3, 5, 6, 9, 10, 12, 17, 18, 20},
                {0, 12, 12, 12, 12, 12, 12, 24, 24, 24, 24, 24, 24, 24, 24, 24}, 24, "hard 0");

  // hard decision 42 (bits 1, 3 and 5 negative)
  const std::array<int8_t, 6> mixed = {12, -12, 12, -12, 12, -12};
  expect_vector(demap(mixed), {42, 10, 34, 40, 43, 46, 58, 2, 8, 11, 14, 26, 32, 35, 38, 41},
                {0, 12, 12, 12, 12, 12, 12, 24, 24, 24, 24, 24, 24, 24, 24, 24}, 24, "hard 42");

  // LLR 0 decides 0 and costs nothing, so symbols 0 and 1 share cost 0
  const std::array<int8_t, 6> erased_bit = {0, 20, 20, 20, 20, 20};
  const Demapped out = demap(erased_bit);
  CHECK(out.entry[0].sym == 0 && out.entry[1].sym == 1 && out.entry[1].cost == 0, "zero LLR ties at cost 0");
  CHECK(out.entry[2].sym == 2 && out.entry[3].sym == 3 && out.entry[3].cost == 20, "then 2 and 3 at cost 20");
}

static void test_saturation() {
  const std::array<int8_t, 6> strong = {31, 31, 31, 31, 31, 31};
  CHECK(demap_cost(strong, 15) == 124, "four bits: 124");
  CHECK(demap_cost(strong, 31) == 127, "five bits saturate: %d", demap_cost(strong, 31));
  CHECK(demap_cost(strong, 63) == 127, "six bits saturate: %d", demap_cost(strong, 63));
  const Demapped out = demap(strong);
  CHECK(out.entry[15].cost == 62 && out.floor == 62, "floor of strong input");

  CHECK(llr_store(-32) == -31 && llr_store(32) == 31 && llr_store(-31) == -31 && llr_store(5) == 5,
        "table store clamps to -31..31");
  Regs regs;
  regs.llr[3][8] = -32;
  regs.llr[3][9] = 31;
  const Code& code = default_code();
  const std::vector<uint8_t> zeros(plane_bytes(code), 0);
  const auto llrs = job_bit_llrs(code, regs, 3, false, zeros, nullptr, nullptr);
  CHECK(llrs[0][0] == -31 && llrs[code.n() - 1][5] == -31, "a stored -32 reads as -31");
}

// Reference: stable sort of all candidates by cost, symbols already ascending.
static void test_random_against_sort() {
  std::mt19937_64 rng(0x44454D41u);
  int mismatches = 0;
  for (int trial = 0; trial < 2000; ++trial) {
    std::array<int8_t, 6> llr;
    for (auto& l : llr) l = static_cast<int8_t>(static_cast<int>(rng() % 63) - 31);
    if (trial % 5 == 0)
      for (auto& l : llr) l = static_cast<int8_t>(l > 0 ? 7 : -7);
    int hard = 0;
    for (int b = 0; b < 6; ++b) hard |= (llr[b] < 0) << b;
    std::vector<std::pair<int, int>> all;
    for (int x = 0; x < 64; ++x) {
      int cost = 0;
      for (int b = 0; b < 6; ++b)
        if (((x ^ hard) >> b) & 1) cost += llr[b] < 0 ? -llr[b] : llr[b];
      all.push_back({std::min(cost, 127), x});
    }
    std::stable_sort(all.begin(), all.end(), [](auto& a, auto& b) { return a.first < b.first; });
    const Demapped out = demap(llr);
    bool same = out.floor == all[16].first && out.entry[0].cost == 0;
    for (int k = 0; k < 16; ++k) same &= out.entry[k].sym == all[k].second && out.entry[k].cost == all[k].first;
    mismatches += !same;
  }
  CHECK(mismatches == 0, "%d of 2000 random LLR sets differ from the sorted reference", mismatches);
}

int main() {
  test_tie_rule();
  test_saturation();
  test_random_against_sort();
  return check::finish();
}
