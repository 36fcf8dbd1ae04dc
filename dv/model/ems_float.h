#pragma once
#include <array>
#include <cstdint>
#include <vector>

#include "code.h"
#include "ems.h"

namespace bgn {

struct FloatEntry {
  uint8_t sym = 0;
  double cost = 0.0;
};

using FloatMessage = std::array<FloatEntry, kMsgLen>;

struct FloatPosterior {
  FloatMessage msg{};
  double floor = 0.0;
};

// CHECK AND VARIABLE NODES
std::vector<FloatEntry> ecn_float(const FloatMessage& p, const FloatMessage& q, int steps);
// Missing entries are filled with the last kept symbol at the cost of the last input entry.
FloatMessage compact_float(const std::vector<FloatEntry>& entries);
std::vector<FloatMessage> cnu_check_float(const std::vector<FloatMessage>& v2c);
FloatMessage vn_v2c_float(const FloatMessage& posterior, const FloatMessage& c2v_old);
FloatPosterior vn_update_float(const FloatMessage& v2c, const FloatMessage& c2v_new);
FloatPosterior ems_demap_float(const std::array<double, 6>& llr);

// DECODER
// Same message length, schedule and stop rule as ems_decode; bit LLRs in any scale.
EmsResult ems_decode_float(const Code& code, const std::vector<std::array<double, 6>>& bit_llrs, int max_iter,
                           bool early_stop);

}  // namespace bgn
