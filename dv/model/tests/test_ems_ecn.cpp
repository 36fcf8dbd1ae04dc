#include <algorithm>
#include <tuple>

#include "test_ems_common.h"

using namespace bgn;
using ems_test::as_list;
using ems_test::make_message;

namespace {

void directed_walk() {
  const Message p = make_message({1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16},
                                 {0, 1, 2, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16});
  const Message q = make_message({16, 32, 48, 0, 17, 33, 49, 1, 18, 34, 50, 2, 19, 35, 51, 3},
                                 {0, 1, 3, 6, 9, 12, 15, 18, 21, 24, 27, 30, 33, 36, 39, 42});
  std::vector<EcnPick> picks;
  const std::vector<MsgEntry> out = ecn(as_list(p), as_list(q), 9, EmsConfig(), &picks);

  // Worked by hand: ties at steps 1, 3, 5 and 7 go to the lower bubble
  const int bubble[9] = {0, 0, 1, 1, 2, 0, 3, 1, 2};
  const int row[9] = {0, 0, 1, 1, 2, 0, 2, 1, 3};
  const int col[9] = {0, 1, 0, 1, 0, 2, 1, 2, 0};
  const int cost[9] = {0, 1, 1, 2, 2, 3, 3, 4, 4};
  EXPECT(out.size() == 9, "directed walk length %zu", out.size());
  for (int t = 0; t < 9 && t < static_cast<int>(out.size()); ++t) {
    EXPECT(picks[t].bubble == bubble[t] && picks[t].row == row[t] && picks[t].col == col[t],
           "directed step %d picked bubble %d at (%d,%d), expected %d at (%d,%d)", t, picks[t].bubble,
           picks[t].row, picks[t].col, bubble[t], row[t], col[t]);
    EXPECT(out[t].cost == cost[t], "directed step %d cost %d, expected %d", t, out[t].cost, cost[t]);
    EXPECT(out[t].sym == (p[row[t]].sym ^ q[col[t]].sym), "directed step %d symbol", t);
  }
}

void saturated_grid() {
  // Every entry off (0, 0) saturates, so bubble 0 wins all ties along row 0
  std::vector<int> syms(16);
  std::vector<int> costs(16, 127);
  for (int k = 0; k < 16; ++k) syms[k] = k;
  costs[0] = 0;
  const Message p = make_message(syms, costs);
  const Message q = make_message(syms, costs);
  std::vector<EcnPick> picks;
  const std::vector<MsgEntry> out = ecn(as_list(p), as_list(q), 20, EmsConfig(), &picks);
  for (int t = 0; t < 16; ++t)
    EXPECT(picks[t].bubble == 0 && picks[t].col == t, "saturated step %d took bubble %d", t, picks[t].bubble);
  for (int t = 16; t < 20; ++t)
    EXPECT(picks[t].bubble == 1 && picks[t].col == t - 16, "saturated step %d took bubble %d col %d", t,
           picks[t].bubble, picks[t].col);
  EXPECT(out[0].cost == 0, "saturated first cost");
  for (int t = 1; t < 20; ++t) EXPECT(out[t].cost == 127, "saturated step %d cost %d", t, out[t].cost);

  // Sums over 127 clamp rather than wrap
  const Message big = make_message(syms, {0, 60, 70, 80, 90, 100, 110, 120, 127, 127, 127, 127, 127, 127, 127, 127});
  const std::vector<MsgEntry> clamp = ecn(as_list(big), as_list(big), 20);
  for (const MsgEntry& entry : clamp) EXPECT(entry.cost <= 127, "clamped cost %d", entry.cost);
  EXPECT(clamp[19].cost == 127, "clamp tail cost %d", clamp[19].cost);
}

void all_equal_costs() {
  std::vector<int> syms(16);
  for (int k = 0; k < 16; ++k) syms[k] = 2 * k + 1;
  const Message p = make_message(syms, std::vector<int>(16, 0));
  const Message q = make_message(syms, std::vector<int>(16, 0));
  const std::vector<MsgEntry> out = ecn(as_list(p), as_list(q), 16);
  for (int t = 0; t < 16; ++t) EXPECT(out[t].sym == (p[0].sym ^ q[t].sym) && out[t].cost == 0, "equal costs step %d", t);
}

void compaction() {
  std::vector<MsgEntry> entries;
  const int syms[20] = {5, 9, 5, 7, 9, 9, 1, 2, 3, 4, 5, 6, 8, 10, 11, 12, 13, 14, 15, 16};
  for (int k = 0; k < 20; ++k) entries.push_back({static_cast<uint8_t>(syms[k]), static_cast<uint8_t>(k)});
  const Message out = compact(entries);
  const int kept[16] = {5, 9, 7, 1, 2, 3, 4, 6, 8, 10, 11, 12, 13, 14, 15, 16};
  const int cost[16] = {0, 1, 3, 6, 7, 8, 9, 11, 12, 13, 14, 15, 16, 17, 18, 19};
  for (int k = 0; k < 16; ++k)
    EXPECT(out[k].sym == kept[k] && out[k].cost == cost[k], "compaction entry %d: %d/%d", k, out[k].sym, out[k].cost);

  // Too few distinct symbols: the last kept symbol fills in at cost 127
  std::vector<MsgEntry> few;
  for (int k = 0; k < 16; ++k) few.push_back({static_cast<uint8_t>(k % 3), static_cast<uint8_t>(k)});
  const Message short_msg = compact(few);
  EXPECT(short_msg[0].sym == 0 && short_msg[1].sym == 1 && short_msg[2].sym == 2, "short compaction head");
  for (int k = 3; k < 16; ++k)
    EXPECT(short_msg[k].sym == 2 && short_msg[k].cost == 127, "short compaction fill %d", k);
}

void random_against_merge() {
  std::mt19937 rng(0xECB0);
  for (int trial = 0; trial < 20000; ++trial) {
    const int max_step = trial % 4 == 0 ? 0 : (trial % 4 == 1 ? 2 : (trial % 4 == 2 ? 12 : 60));
    const Message p = ems_test::random_message(rng, trial % 2, max_step);
    const Message q = ems_test::random_message(rng, trial % 3 == 0, max_step);
    const int steps = trial % 2 ? 20 : 16;
    std::vector<EcnPick> picks;
    const std::vector<MsgEntry> out = ecn(as_list(p), as_list(q), steps, EmsConfig(), &picks);
    const std::vector<MsgEntry> expect = ems_test::merge_reference(p, q, steps);
    bool same = out.size() == expect.size();
    for (size_t k = 0; same && k < out.size(); ++k) same = out[k].sym == expect[k].sym && out[k].cost == expect[k].cost;
    EXPECT(same, "random ECN trial %d differs from the merge reference", trial);
    EXPECT(out[0].cost == 0, "random ECN trial %d first cost %d", trial, out[0].cost);
    int worst_row = 0;
    for (int t = 0; t < steps; ++t) worst_row = std::max(worst_row, picks[t].row - t);
    EXPECT(worst_row <= 0, "random ECN trial %d took a row beyond its step", trial);
  }
}

}  // namespace

int main() {
  directed_walk();
  saturated_grid();
  all_equal_costs();
  compaction();
  random_against_merge();
  return ems_test::finish("test_ems_ecn");
}
