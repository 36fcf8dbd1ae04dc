#include "demap.h"
#include "test_ems_common.h"

using namespace bgn;
using ems_test::make_message;

namespace {

std::vector<int> seq(int first, int count, int step = 1) {
  std::vector<int> out;
  for (int k = 0; k < count; ++k) out.push_back(first + k * step);
  return out;
}

void expect_message(const Message& msg, const std::vector<int>& syms, const std::vector<int>& costs, const char* what) {
  for (int k = 0; k < kMsgLen; ++k)
    EXPECT(msg[k].sym == syms[k] && msg[k].cost == costs[k], "%s entry %d: %d/%d, expected %d/%d", what, k, msg[k].sym,
           msg[k].cost, syms[k], costs[k]);
}

void v2c_rules() {
  // First iteration: the old c2v is all zero and v2c is the posterior
  const Message post = make_message(seq(10, 16), seq(0, 16, 2));
  expect_message(vn_v2c(post, zero_message()), seq(10, 16), seq(0, 16, 2), "v2c on zero c2v");

  // Negative differences move the minimum below zero before normalization
  std::vector<int> old_syms = {12, 10};
  for (int k = 0; k < 14; ++k) old_syms.push_back(40 + k);
  std::vector<int> old_costs = {0, 5};
  for (int k = 0; k < 14; ++k) old_costs.push_back(40);
  const Message v2c = vn_v2c(post, make_message(old_syms, old_costs));
  expect_message(v2c, {11, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 10, 12},
                 {0, 4, 6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 26, 28, 33, 42}, "v2c with negative differences");

  // The normalized difference clamps at 127
  const Message steep = make_message(seq(0, 16), {0, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127});
  std::vector<int> clamp_syms = {5, 0};
  for (int k = 0; k < 14; ++k) clamp_syms.push_back(30 + k);
  const Message clamp_old = make_message(clamp_syms, {0, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127});
  const Message clamped = vn_v2c(steep, clamp_old);
  // c = -127 for symbol 0, 127 for symbol 5 and 0 for the rest. v2c sorts after the
  // clamp, so symbol 5 (254 before the clamp) keeps its posterior place.
  const std::vector<int> clamp_expect_syms = seq(0, 16);
  expect_message(clamped, clamp_expect_syms, {0, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127},
                 "v2c clamp");
}

void update_rules() {
  // Candidates: v2c order, then c2v symbols that v2c lacks
  const Message v2c = make_message(seq(1, 16), seq(0, 16));
  const Message c2v = make_message({3, 20, 1, 21, 2, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32},
                                   {0, 0, 2, 5, 6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 26, 28});
  const Posterior post = vn_update(v2c, c2v);
  expect_message(post.msg, {1, 3, 2, 20, 21, 22, 23, 24, 25, 4, 26, 5, 6, 27, 7, 8},
                 {0, 0, 5, 13, 18, 21, 23, 25, 27, 29, 29, 30, 31, 31, 32, 33}, "VN update");
  EXPECT(post.floor == 33, "VN floor from the 17th candidate: %d", post.floor);

  // Only 16 candidates: the floor comes from the two message floors
  std::vector<int> reversed = seq(16, 16, -1);
  const Posterior flat = vn_update(v2c, make_message(reversed, seq(0, 16)));
  expect_message(flat.msg, seq(1, 16), std::vector<int>(16, 0), "VN with 16 candidates");
  EXPECT(flat.floor == 15, "VN floor from the message floors: %d", flat.floor);

  // Values sort before the clamp, so symbol 20 (227) beats symbol 2 (254)
  const Message high = make_message(seq(1, 16), {0, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127});
  std::vector<int> high_syms = {1};
  for (int k = 0; k < 15; ++k) high_syms.push_back(20 + k);
  std::vector<int> high_costs = {0, 100};
  for (int k = 0; k < 14; ++k) high_costs.push_back(127);
  const Posterior top = vn_update(high, make_message(high_syms, high_costs));
  std::vector<int> top_syms = {1, 20};
  for (int x = 2; x <= 15; ++x) top_syms.push_back(x);
  std::vector<int> top_costs = {0};
  for (int k = 0; k < 15; ++k) top_costs.push_back(127);
  expect_message(top.msg, top_syms, top_costs, "VN clamp after sort");
  EXPECT(top.floor == 127, "VN clamped floor %d", top.floor);

  // Repeated c2v entries are candidates once
  const Message filled = make_message({40, 41, 42, 42, 42, 42, 42, 42, 42, 42, 42, 42, 42, 42, 42, 42},
                                      {0, 1, 2, 9, 16, 23, 30, 37, 44, 51, 58, 65, 72, 79, 86, 93});
  const Posterior once = vn_update(v2c, filled);
  int count42 = 0;
  for (const MsgEntry& entry : once.msg) count42 += entry.sym == 42;
  EXPECT(count42 == 1, "symbol 42 appears %d times", count42);
}

void demap_rules() {
  const Posterior post = ems_demap({5, -3, 0, 31, -31, 2});
  expect_message(post.msg, {18, 22, 50, 54, 16, 20, 19, 23, 48, 52, 51, 55, 17, 21, 49, 53},
                 {0, 0, 2, 2, 3, 3, 5, 5, 5, 5, 7, 7, 8, 8, 10, 10}, "demap");
  EXPECT(post.floor == 31, "demap floor %d", post.floor);

  const Posterior strong = ems_demap({-31, -31, -31, -31, -31, -31});
  EXPECT(strong.msg[0].sym == 63 && strong.msg[1].cost == 31 && strong.msg[7].cost == 62, "strong demap");
  EXPECT(strong.msg[15].cost == 62 && strong.floor == 62, "strong demap tail %d floor %d", strong.msg[15].cost, strong.floor);
  const Posterior hard = ems_demap({-20, 20, -20, 20, -20, 20});
  EXPECT(hard.msg[0].sym == 21 && hard.msg[6].cost == 20 && hard.msg[7].cost == 40 && hard.floor == 40, "hard-input demap floor %d",
         hard.floor);

  // Cross-check against the job model's demapper
  std::mt19937 rng(0xDE4A);
  for (int trial = 0; trial < 3000; ++trial) {
    std::array<int8_t, 6> llr;
    for (int8_t& value : llr) value = static_cast<int8_t>(static_cast<int>(rng() % 63) - 31);
    if (trial % 3 == 0)
      for (int8_t& value : llr) value = static_cast<int8_t>(value >= 0 ? 12 : -12);
    const Posterior mine = ems_demap(llr);
    const Demapped theirs = demap(llr);
    bool same = mine.floor == theirs.floor;
    for (int k = 0; k < kMsgLen; ++k)
      same = same && mine.msg[k].sym == theirs.entry[k].sym && mine.msg[k].cost == theirs.entry[k].cost;
    EXPECT(same, "demap trial %d differs from the job model", trial);
  }
}

}  // namespace

int main() {
  v2c_rules();
  update_rules();
  demap_rules();
  return ems_test::finish("test_ems_vn");
}
