#include "test_ems_common.h"

using namespace bgn;
using ems_test::make_message;

namespace {

bool same_message(const Message& a, const Message& b) {
  for (int k = 0; k < kMsgLen; ++k)
    if (a[k].sym != b[k].sym || a[k].cost != b[k].cost) return false;
  return true;
}

void compression() {
  // Steps up to 15 survive exactly
  const Message fine = make_message({3, 1, 4, 15, 9, 2, 6, 5, 35, 8, 7, 32, 38, 46, 26, 43},
                                    {0, 0, 1, 3, 7, 14, 29, 29, 30, 37, 44, 48, 55, 62, 69, 69});
  EXPECT(same_message(decompress(compress(fine)), fine), "4-bit round trip");
  const C2vWord fine_word = compress(fine);
  EXPECT(fine_word.sym[15] == 43 && fine_word.inc[0] == 0 && fine_word.inc[3] == 4 && fine_word.inc[5] == 15,
         "word fields");

  // Large steps saturate at 15 and the costs come back lower
  const Message coarse = make_message({0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15},
                                      {0, 10, 11, 30, 30, 31, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127});
  const C2vWord word = compress(coarse);
  const int inc[15] = {10, 1, 15, 0, 1, 15, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  for (int k = 0; k < 15; ++k) EXPECT(word.inc[k] == inc[k], "increment %d is %d", k, word.inc[k]);
  const Message back = decompress(word);
  const int cost[16] = {0, 10, 11, 26, 26, 27, 42, 42, 42, 42, 42, 42, 42, 42, 42, 42};
  for (int k = 0; k < 16; ++k) EXPECT(back[k].cost == cost[k] && back[k].sym == k, "decompressed %d", k);

  // The fill of a short compaction comes back at the last kept cost, not at 127
  std::vector<MsgEntry> few;
  for (int k = 0; k < 16; ++k) few.push_back({static_cast<uint8_t>(k % 4), static_cast<uint16_t>(3 * k)});
  const Message compacted = compact(few);
  EXPECT(compacted[4].sym == 3 && compacted[4].cost == 127, "compaction fill %d/%d", compacted[4].sym, compacted[4].cost);
  const C2vWord filled_word = compress(compacted);
  EXPECT(filled_word.inc[2] == 3 && filled_word.inc[3] == 0 && filled_word.inc[14] == 0, "fill increments %d %d",
         filled_word.inc[3], filled_word.inc[14]);
  const Message filled = decompress(filled_word);
  EXPECT(filled[3].cost == 9 && filled[4].cost == 9 && filled[15].cost == 9 && msg_floor(filled) == 9,
         "filled tail %d %d %d", filled[3].cost, filled[4].cost, filled[15].cost);

  // A repeated symbol with a real step is still fill
  const Message repeat = make_message({5, 9, 9, 9, 1, 2, 3, 4, 6, 7, 8, 10, 11, 12, 13, 14},
                                      {0, 4, 20, 40, 41, 42, 43, 44, 45, 46, 47, 48, 49, 50, 51, 52});
  const Message repeat_back = decompress(compress(repeat));
  EXPECT(repeat_back[2].cost == 4 && repeat_back[3].cost == 4 && repeat_back[4].cost == 5, "repeated symbol %d %d %d",
         repeat_back[2].cost, repeat_back[3].cost, repeat_back[4].cost);

  // Read back clamps at 127
  C2vWord steep{};
  for (int k = 0; k < 16; ++k) steep.sym[k] = static_cast<uint8_t>(k);
  for (int k = 0; k < 15; ++k) steep.inc[k] = 15;
  const Message steep_back = decompress(steep);
  EXPECT(steep_back[8].cost == 120 && steep_back[9].cost == 127 && steep_back[15].cost == 127, "clamped read back %d %d",
         steep_back[8].cost, steep_back[9].cost);

  // Other increment widths
  EmsConfig narrow;
  narrow.inc_bits = 2;
  const Message narrow_back = decompress(compress(fine, narrow), narrow);
  EXPECT(narrow_back[4].cost == 6 && narrow_back[6].cost == 12 && narrow_back[15].cost == 31, "2-bit read back %d %d %d",
         narrow_back[4].cost, narrow_back[6].cost, narrow_back[15].cost);
  EmsConfig three;
  three.inc_bits = 3;
  const Message three_back = decompress(compress(fine, three), three);
  EXPECT(three_back[6].cost == 21 && three_back[15].cost == 61, "3-bit read back %d %d", three_back[6].cost,
         three_back[15].cost);
  EmsConfig five;
  five.inc_bits = 5;
  EXPECT(same_message(decompress(compress(coarse, five), five), make_message({0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15},
                                                                            {0, 10, 11, 30, 30, 31, 62, 62, 62, 62, 62, 62, 62, 62, 62, 62})),
         "5-bit read back");

  std::mt19937 rng(0xC0DE);
  for (int trial = 0; trial < 2000; ++trial) {
    const Message msg = ems_test::random_message(rng, false, 15);
    EXPECT(same_message(decompress(compress(msg)), msg), "random round trip %d", trial);
  }
}

}  // namespace

int main() {
  compression();
  return ems_test::finish("test_ems_check");
}
