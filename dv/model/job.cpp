#include "job.h"

#include <stdexcept>

#include "hdd.h"

#if __has_include("ems.h")
#include "ems.h"
#define BGN_MODEL_HAS_EMS 1
#else
#define BGN_MODEL_HAS_EMS 0
#endif

namespace bgn {

std::vector<std::array<int8_t, 6>> job_bit_llrs(const Code& code, const Regs& regs, int die, bool soft,
                                                const std::vector<uint8_t>& hard_bits,
                                                const std::vector<uint8_t>* soft_a,
                                                const std::vector<uint8_t>* soft_b) {
  if (die < 0 || die >= kDies) throw std::invalid_argument("die outside 0 to 15");
  if (soft && (!soft_a || !soft_b)) throw std::invalid_argument("soft job without soft planes");
  std::vector<std::array<int8_t, 6>> llrs(code.n());
  for (int n = 0; n < code.n(); ++n)
    for (int b = 0; b < 6; ++b) {
      const size_t k = 6 * static_cast<size_t>(n) + b;
      const int entry = soft ? llr_entry(true, get_bit(hard_bits, k), get_bit(*soft_a, k), get_bit(*soft_b, k))
                             : llr_entry(false, get_bit(hard_bits, k), 0, 0);
      llrs[n][b] = llr_store(regs.llr[die][entry]);
    }
  return llrs;
}

namespace {

struct Decode {
  bool converged = false;
  int iterations = 0;
  std::vector<uint8_t> decisions;
};

void count_flips(const Code& code, const std::vector<uint8_t>& hard_bits, const std::vector<uint8_t>& decisions,
                 Result& result) {
  result.flips01 = 0;
  result.flips10 = 0;
  for (int n = 0; n < code.n(); ++n)
    for (int b = 0; b < 6; ++b) {
      const int read = get_bit(hard_bits, 6 * static_cast<size_t>(n) + b);
      const int decoded = (decisions[n] >> b) & 1;
      result.flips01 += !read && decoded;
      result.flips10 += read && !decoded;
    }
}

// Converged decode: OK with data and flips when the CRC matches, else UNCORRECTABLE with the CRC flag.
Result converged_outcome(const Code& code, const std::vector<uint8_t>& hard_bits, const Decode& decode, int ok_status,
                         int path) {
  Result result;
  result.path = path;
  result.iterations = decode.iterations;
  result.decisions = decode.decisions;
  std::vector<uint8_t> data = symbols_to_data(code, decode.decisions);
  if (data_crc_ok(data)) {
    result.status = ok_status;
    result.data = std::move(data);
    count_flips(code, hard_bits, decode.decisions, result);
  } else {
    result.status = kStUncorrectable;
    result.crc_flag = true;
  }
  return result;
}

Decode run_ems(const Code& code, const Regs& regs, int die, bool soft, const std::vector<uint8_t>& hard_bits,
               const std::vector<uint8_t>* soft_a, const std::vector<uint8_t>* soft_b) {
#if BGN_MODEL_HAS_EMS
  const auto llrs = job_bit_llrs(code, regs, die, soft, hard_bits, soft_a, soft_b);
  const EmsResult ems = ems_decode(code, llrs, regs.ems_max_iter, !regs.early_stop_disable);
  return Decode{ems.converged, ems.iterations, ems.decisions};
#else
  (void)code, (void)regs, (void)die, (void)soft, (void)hard_bits, (void)soft_a, (void)soft_b;
  throw std::logic_error("the model was built without the EMS decoder");
#endif
}

}  // namespace

Result decode_job(const Code& code, const Regs& regs, bool soft, const std::vector<uint8_t>& hard_bits,
                  const std::vector<uint8_t>* soft_a, const std::vector<uint8_t>* soft_b,
                  bool soft_engine_present, int die) {
  Result result;
  if (!check_code(code).empty()) {
    result.status = kStCodeError;
    result.path = kPathParser;
    return result;
  }
  if (hard_bits.size() < plane_bytes(code)) throw std::invalid_argument("hard plane shorter than 6N bits");
  if (soft && (!soft_a || !soft_b || soft_a->size() < plane_bytes(code) || soft_b->size() < plane_bytes(code)))
    throw std::invalid_argument("soft job needs two soft planes of 6N bits");
  if (soft && !soft_engine_present) throw std::logic_error("soft job without a soft engine");

  const int path = soft ? kPathSoft : kPathFast;
  const bool early_stop = !regs.early_stop_disable;

  // ERASED PAGE
  if (zero_bits(code, hard_bits) <= regs.erased_threshold) {
    result.status = kStErased;
    result.path = path;
    return result;
  }

  const std::vector<uint8_t> hard = plane_to_symbols(code, hard_bits);

  // SOFT JOB
  if (soft) {
    Decode decode;
    if (early_stop && is_codeword(code, hard)) {
      decode = Decode{true, 0, hard};
    } else {
      decode = run_ems(code, regs, die, true, hard_bits, soft_a, soft_b);
    }
    if (decode.converged) return converged_outcome(code, hard_bits, decode, kStOkSoft, kPathSoft);
    result.status = kStUncorrectable;
    result.path = kPathSoft;
    result.iterations = decode.iterations;
    result.decisions = decode.decisions;
    return result;
  }

  // FAST PATH
  const HddResult hdd = hdd_decode(code, hard, regs.hdd_max_iter, early_stop);
  const Decode fast{hdd.converged, hdd.iterations, hdd.decisions};
  if (fast.converged) {
    result = converged_outcome(code, hard_bits, fast, kStOkFast, kPathFast);
    if (result.status == kStOkFast) return result;
  } else {
    result.status = kStReread;
    result.path = kPathFast;
    result.iterations = fast.iterations;
    result.decisions = fast.decisions;
  }
  if (!(regs.fallback_enable && soft_engine_present)) return result;

  // HARD-INPUT FALLBACK
  // A hard plane that is already a codeword failed only on its CRC and ends at once, whatever the table.
  const Decode fallback = early_stop && is_codeword(code, hard)
                              ? Decode{true, 0, hard}
                              : run_ems(code, regs, die, false, hard_bits, nullptr, nullptr);
  if (fallback.converged) return converged_outcome(code, hard_bits, fallback, kStOkSoft, kPathSoft);
  result = Result();
  result.status = kStReread;
  result.path = kPathSoft;
  result.iterations = fallback.iterations;
  result.decisions = fallback.decisions;
  return result;
}

uint64_t completion_word(int tag, const Result& result) {
  uint64_t word = static_cast<uint64_t>(tag & 31);
  word |= static_cast<uint64_t>(result.status & 15) << 8;
  word |= static_cast<uint64_t>(result.path & 3) << 12;
  word |= static_cast<uint64_t>(result.crc_flag) << 14;
  word |= static_cast<uint64_t>(result.iterations & 31) << 16;
  word |= static_cast<uint64_t>(result.flips01 & 0xFFFF) << 24;
  word |= static_cast<uint64_t>(result.flips10 & 0xFFFF) << 40;
  return word;
}

}  // namespace bgn
