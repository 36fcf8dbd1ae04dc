#include "test_ems_common.h"

using namespace bgn;

namespace {

bool same_message(const Message& a, const Message& b) {
  for (int k = 0; k < kMsgLen; ++k)
    if (a[k].sym != b[k].sym || a[k].cost != b[k].cost) return false;
  return true;
}

Message reference_compact(const std::vector<MsgEntry>& entries) {
  Message out{};
  std::vector<int> kept;
  for (const MsgEntry& entry : entries) {
    if (static_cast<int>(kept.size()) == kMsgLen) break;
    if (std::find(kept.begin(), kept.end(), entry.sym) != kept.end()) continue;
    out[kept.size()] = entry;
    kept.push_back(entry.sym);
  }
  for (size_t k = kept.size(); k < static_cast<size_t>(kMsgLen); ++k) out[k] = {static_cast<uint8_t>(kept.back()), 127};
  return out;
}

// Forward-backward written out again on the merge reference
std::vector<Message> reference_check(const std::vector<Message>& u) {
  const int dc = static_cast<int>(u.size());
  std::vector<Message> f(dc), b(dc), c2v(dc);
  auto chain = [](const Message& p, const Message& q) {
    const std::vector<MsgEntry> list = ems_test::merge_reference(p, q, kMsgLen);
    Message out{};
    std::copy(list.begin(), list.end(), out.begin());
    return out;
  };
  f[0] = u[0];
  for (int k = 1; k + 1 < dc; ++k) f[k] = chain(f[k - 1], u[k]);
  b[dc - 1] = u[dc - 1];
  for (int k = dc - 2; k >= 1; --k) b[k] = chain(b[k + 1], u[k]);
  c2v[0] = reference_compact(std::vector<MsgEntry>(b[1].begin(), b[1].end()));
  c2v[dc - 1] = reference_compact(std::vector<MsgEntry>(f[dc - 2].begin(), f[dc - 2].end()));
  for (int k = 1; k + 1 < dc; ++k)
    c2v[k] = reference_compact(ems_test::merge_reference(b[k + 1], f[k - 1], kMergeSteps));
  return c2v;
}

void degree_two() {
  std::mt19937 rng(0xD2);
  const Message u0 = ems_test::random_message(rng, false, 5);
  const Message u1 = ems_test::random_message(rng, false, 5);
  const std::vector<Message> c2v = cnu_check({u0, u1});
  EXPECT(c2v.size() == 2, "degree 2 output count");
  EXPECT(same_message(c2v[0], u1) && same_message(c2v[1], u0), "degree 2 swaps its inputs");
}

// Distinct input symbols, as the variable node sends them, then repeated ones, which
// leave few symbols for compaction and so reach its fill.
void random_degrees(uint32_t seed, bool repeats) {
  std::mt19937 rng(seed);
  for (int trial = 0; trial < 700; ++trial) {
    const int dc = 2 + trial % 35;
    const int max_step = trial % 5 == 0 ? 0 : 3 + trial % 20;
    std::vector<Message> u(dc);
    for (Message& msg : u) msg = ems_test::random_message(rng, repeats, max_step);
    const std::vector<Message> c2v = cnu_check(u);
    const std::vector<Message> expect = reference_check(u);
    for (int k = 0; k < dc; ++k)
      EXPECT(same_message(c2v[k], expect[k]), "random check seed 0x%X trial %d degree %d edge %d", seed, trial, dc, k);

    // Entry 0 of every output is the sum of the other edges' best symbols
    for (int k = 0; k < dc; ++k) {
      uint8_t sum = 0;
      for (int m = 0; m < dc; ++m)
        if (m != k) sum ^= u[m][0].sym;
      EXPECT(c2v[k][0].sym == sum && c2v[k][0].cost == 0, "seed 0x%X trial %d edge %d best symbol", seed, trial, k);
      bool sorted = true;
      for (int e = 1; e < kMsgLen; ++e) sorted = sorted && c2v[k][e].cost >= c2v[k][e - 1].cost;
      EXPECT(sorted, "seed 0x%X trial %d edge %d sorted", seed, trial, k);
    }
  }
}

}  // namespace

int main() {
  std::printf("message length %d, merge length %d\n", kMsgLen, kMergeSteps);
  degree_two();
  random_degrees(0xC4EC, false);
  random_degrees(0xC4ED, true);
  return ems_test::finish("test_ems_cnu");
}
