#include "job.h"
#include "test_ems_common.h"

using namespace bgn;

namespace {

int symbol_errors(const std::vector<uint8_t>& a, const std::vector<uint8_t>& b) {
  int errors = 0;
  for (size_t s = 0; s < a.size(); ++s) errors += a[s] != b[s];
  return errors;
}

std::vector<uint8_t> random_data(std::mt19937_64& rng, const Code& code) {
  std::vector<uint8_t> data(code.k());
  for (uint8_t& symbol : data) symbol = static_cast<uint8_t>(rng() % 64);
  return data;
}

void clean_codeword() {
  std::mt19937_64 rng(0xC1EA);
  const Code& code = default_code();
  const std::vector<uint8_t> word = encode_symbols(code, random_data(rng, code));
  std::vector<std::array<int8_t, 6>> llrs(word.size());
  for (size_t s = 0; s < word.size(); ++s)
    for (int b = 0; b < 6; ++b) {
      const int magnitude = static_cast<int>(rng() % 32);
      llrs[s][b] = static_cast<int8_t>(((word[s] >> b) & 1) ? -std::max(magnitude, 1) : magnitude);
    }

  // Already a codeword: the decode itself first tests at the end of iteration 1
  const EmsResult stopped = ems_decode(code, llrs, 8, true);
  EXPECT(stopped.converged && stopped.iterations == 1 && stopped.decisions == word,
         "clean codeword: converged %d after %d iterations", stopped.converged, stopped.iterations);

  // Without early stop the full budget runs and the codeword stays
  const EmsResult full = ems_decode(code, llrs, 3, false);
  EXPECT(full.converged && full.iterations == 3 && full.decisions == word,
         "clean codeword without early stop: converged %d, %d iterations, %d errors", full.converged, full.iterations,
         symbol_errors(full.decisions, word));
}

// The reported iteration is the one in progress at the stop: the same decode
// without early stop has converged after it and had not converged before it.
void check_stop_rule(const Code& code, const std::vector<std::array<int8_t, 6>>& llrs, const EmsResult& result,
                     const char* what) {
  if (!result.converged) return;
  const EmsResult exact = ems_decode(code, llrs, result.iterations, false);
  EXPECT(exact.converged, "%s: no convergence after %d iterations without early stop", what, result.iterations);
  if (result.iterations >= 2) {
    const EmsResult before = ems_decode(code, llrs, result.iterations - 1, false);
    EXPECT(!before.converged, "%s: already converged after %d iterations", what, result.iterations - 1);
  }
}

void default_code_noise() {
  std::mt19937_64 rng(0xA5C0);
  const Code& code = default_code();
  int corrected = 0;
  for (int frame = 0; frame < 4; ++frame) {
    const std::vector<uint8_t> word = encode_symbols(code, random_data(rng, code));
    const auto llrs = ems_test::awgn_llrs(rng, code, word, 5.0);
    std::vector<uint8_t> hard(word.size());
    for (size_t s = 0; s < word.size(); ++s)
      for (int b = 0; b < 6; ++b) hard[s] |= static_cast<uint8_t>((llrs[s][b] < 0) << b);
    const int raw = symbol_errors(hard, word);

    const EmsResult result = ems_decode(code, llrs, 8, true);
    const int left = symbol_errors(result.decisions, word);
    EXPECT(raw > 150, "frame %d has only %d raw symbol errors", frame, raw);
    EXPECT(result.converged && left == 0 && result.iterations >= 1 && result.iterations <= 8,
           "frame %d: %d raw errors, %d left, converged %d after %d iterations", frame, raw, left, result.converged,
           result.iterations);
    corrected += left == 0;
    if (frame < 2) check_stop_rule(code, llrs, result, "default code");
  }
  std::printf("default code at 5.0 dB: %d of 4 frames corrected\n", corrected);
}

void hard_input() {
  // Hard-input LLRs as the fallback uses them: one magnitude for every bit
  std::mt19937_64 rng(0x4A3D);
  const Code& code = default_code();
  const std::vector<uint8_t> word = encode_symbols(code, random_data(rng, code));
  std::vector<uint8_t> read = word;
  for (int flip = 0; flip < 60; ++flip) read[rng() % read.size()] ^= static_cast<uint8_t>(1 << (rng() % 6));
  std::vector<std::array<int8_t, 6>> llrs(word.size());
  for (size_t s = 0; s < word.size(); ++s)
    for (int b = 0; b < 6; ++b) llrs[s][b] = static_cast<int8_t>(((read[s] >> b) & 1) ? -9 : 9);
  const EmsResult result = ems_decode(code, llrs, 8, true);
  EXPECT(result.converged && result.decisions == word, "hard-input decode: converged %d, %d errors left",
         result.converged, symbol_errors(result.decisions, word));
}

void small_codes() {
  // Staircase codes of other sizes, including Z that is no multiple of 16
  std::mt19937 code_rng(0x5CA1);
  std::mt19937_64 rng(0x5CA2);
  const int sizes[4][2] = {{3, 32}, {6, 40}, {12, 57}, {36, 32}};
  for (const auto& size : sizes) {
    const Code code = ems_test::random_code(code_rng, size[0], size[1]);
    std::mt19937 word_rng(static_cast<unsigned>(rng()));
    const std::vector<uint8_t> word = ems_test::random_codeword(word_rng, code);
    EXPECT(ems_is_codeword(code, word), "test encoder gave no codeword for Nb %d, Z %d", size[0], size[1]);
    const auto llrs = ems_test::awgn_llrs(rng, code, word, 6.0);
    const EmsResult result = ems_decode(code, llrs, 16, true);
    EXPECT(result.decisions.size() == word.size(), "decision count");
    EXPECT(result.converged && result.decisions == word, "Nb %d, Z %d: converged %d, %d errors left", size[0], size[1],
           result.converged, symbol_errors(result.decisions, word));
    check_stop_rule(code, llrs, result, "small code");
    EXPECT(result.iterations >= 0 && result.iterations <= 16, "iteration count %d", result.iterations);
  }
}

}  // namespace

int main() {
  clean_codeword();
  default_code_noise();
  hard_input();
  small_codes();
  return ems_test::finish("test_ems_decode");
}
