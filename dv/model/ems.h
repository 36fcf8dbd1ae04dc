#pragma once
#include <array>
#include <cstdint>
#include <vector>

#include "code.h"

namespace bgn {

// MESSAGE LENGTH
// Only the testbench of the reduced check-node lane sets BGN_MODEL_NM. The merge stays a
// quarter longer than a message (20 steps at 16 entries).
#ifndef BGN_MODEL_NM
#define BGN_MODEL_NM 16
#endif

// MESSAGE FORMAT
constexpr int kMsgLen = BGN_MODEL_NM;
constexpr int kMsgCostMax = 127;
constexpr int kPostCostMax = 127;
constexpr int kIncBits = 4;
constexpr int kMergeSteps = kMsgLen + kMsgLen / 4;
constexpr int kDegreeMax = 36;

// The bubbles walk rows 0 and 1 and columns 0 and 1 of the grid, so a merge longer than
// those 4 * kMsgLen - 4 entries would run out of live bubbles.
static_assert(kMsgLen >= 4 && kMsgLen <= 16, "message length outside 4..16");
static_assert(kMergeSteps >= kMsgLen && kMergeSteps <= 4 * kMsgLen - 4, "merge length outside its grid");

struct MsgEntry {
  uint8_t sym = 0;
  uint16_t cost = 0;
};

using Message = std::array<MsgEntry, kMsgLen>;

struct Posterior {
  Message msg{};
  uint16_t floor = 0;
};

// Stored c2v: symbols in the variable domain and the cost steps between neighbours.
struct C2vWord {
  std::array<uint8_t, kMsgLen> sym{};
  std::array<uint8_t, kMsgLen - 1> inc{};
};

// Widths that the width study varies; the defaults are the hardware's.
struct EmsConfig {
  int cost_max = kMsgCostMax;  // messages and the demapper
  int post_max = kPostCostMax;  // posterior costs and floor
  int inc_bits = kIncBits;
  bool fill_at_top = false;  // earlier rule: compaction fill reads back from cost_max
};

// Bubble that produced one ECN output entry.
struct EcnPick {
  int bubble = 0;
  int row = 0;
  int col = 0;
};

// CHECK NODE
std::vector<MsgEntry> ecn(const std::vector<MsgEntry>& p, const std::vector<MsgEntry>& q, int steps,
                          const EmsConfig& config = EmsConfig(), std::vector<EcnPick>* picks = nullptr);
Message compact(const std::vector<MsgEntry>& entries, const EmsConfig& config = EmsConfig());
// v2c in the check domain, edge order in and out.
std::vector<Message> cnu_check(const std::vector<Message>& v2c, const EmsConfig& config = EmsConfig());

// C2V STORAGE
C2vWord compress(const Message& c2v, const EmsConfig& config = EmsConfig());
Message decompress(const C2vWord& word, const EmsConfig& config = EmsConfig());

// VARIABLE NODE
// Cost of symbol x: its first occurrence, otherwise the floor.
int msg_cost(const Message& msg, uint8_t sym, int floor);
inline int msg_floor(const Message& msg) { return msg[kMsgLen - 1].cost; }
Message msg_scale(const Message& msg, uint8_t coef);  // every symbol times coef
Message zero_message();
// Both in the variable domain; the result is not yet multiplied by h.
Message vn_v2c(const Message& posterior, const Message& c2v_old, const EmsConfig& config = EmsConfig());
Posterior vn_update(const Message& v2c, const Message& c2v_new, const EmsConfig& config = EmsConfig());

// DEMAPPER
// Six bit LLRs, bit i of the symbol; the cost saturates at config.cost_max.
Posterior ems_demap(const std::array<int8_t, 6>& llr, const EmsConfig& config = EmsConfig());

// DECODER
struct EmsResult {
  bool converged;
  int iterations;
  std::vector<uint8_t> decisions;
};

// The first stop test is at the end of iteration 1. A hard plane that is already a codeword
// ends with 0 iterations before the decode, which the caller tests.
EmsResult ems_decode(const Code& code, const std::vector<std::array<int8_t, 6>>& bit_llrs, int max_iter,
                     bool early_stop);
EmsResult ems_decode(const Code& code, const std::vector<std::array<int8_t, 6>>& bit_llrs, int max_iter,
                     bool early_stop, const EmsConfig& config);

// Nonzero block columns of a layer in edge order.
std::vector<int> layer_columns(const Code& code, int layer);
bool ems_is_codeword(const Code& code, const std::vector<uint8_t>& symbols);

}  // namespace bgn
