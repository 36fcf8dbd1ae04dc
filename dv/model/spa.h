#pragma once
#include <array>
#include <vector>

#include "code.h"
#include "ems.h"

namespace bgn {

// Fixed-point rounding to (bits, frac): frac fractional bits, one of the bits
// is a sign bit when is_signed. Values outside the range saturate.
struct Quantizer {
  bool enabled = false;
  int bits = 8;
  int frac = 2;
  bool is_signed = true;
  double apply(double value) const;
};

struct SpaConfig {
  int max_iter = 10;
  bool early_stop = true;
  Quantizer input;    // decoder input
  Quantizer message;  // v2c and c2v messages
  // Log domain only: quantize ln(max P / P(x)) as an unsigned cost instead of ln(P(x) / P(0)).
  bool relative_to_best = false;
  // When set, receives every symbol's posterior at the last decision
  std::vector<std::array<double, 64>>* posteriors = nullptr;
};

// Both decoders use the flooding schedule over full 64-entry vectors and stop
// on a zero syndrome after an iteration. Bit LLRs are ln(P(0) / P(1)).
// Log domain: messages are ln(P(x) / P(0)) and the check node is an exact
// log-sum-exp (Jacobian logarithm) convolution with forward-backward recursion.
EmsResult log_spa_decode(const Code& code, const std::vector<std::array<double, 6>>& bit_llrs, const SpaConfig& config);
// Probability domain: normalized probability vectors, check node through the
// Walsh-Hadamard transform over GF(2)^6.
EmsResult prob_spa_decode(const Code& code, const std::vector<std::array<double, 6>>& bit_llrs,
                          const SpaConfig& config);

// In place, unnormalized: applying it twice multiplies by 64.
void walsh_hadamard(std::array<double, 64>& values);

// out[z] = sum over x of a[x] b[x ^ z], divided by its largest entry: one step of the log-domain
// check node in the exponential domain. Both kernels give the same quotients to the last bit. The
// decoder takes the AVX-512 one when the processor has it, and kAvx512 falls back to the
// portable one otherwise.
enum class ProductKernel { kPortable, kAvx512 };
std::array<double, 64> check_product(const std::array<double, 64>& a, const std::array<double, 64>& b,
                                     ProductKernel kernel);
bool product_kernel_present(ProductKernel kernel);

}  // namespace bgn
