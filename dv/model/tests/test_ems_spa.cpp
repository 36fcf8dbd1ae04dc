#include "job.h"
#include "spa.h"
#include "test_ems_common.h"

using namespace bgn;

namespace {

void transform() {
  std::mt19937_64 rng(0x5A1);
  std::array<double, 64> a, b, conv{};
  for (int x = 0; x < 64; ++x) {
    a[x] = (rng() % 1000) / 1000.0;
    b[x] = (rng() % 1000) / 1000.0;
  }
  for (int x = 0; x < 64; ++x)
    for (int y = 0; y < 64; ++y) conv[x ^ y] += a[x] * b[y];
  std::array<double, 64> ta = a, tb = b, tc = conv;
  walsh_hadamard(ta);
  walsh_hadamard(tb);
  walsh_hadamard(tc);
  double worst = 0.0;
  for (int x = 0; x < 64; ++x) worst = std::max(worst, std::fabs(tc[x] - ta[x] * tb[x]));
  EXPECT(worst < 1e-9, "transform of a GF(2)^6 convolution is the product, error %g", worst);
  std::array<double, 64> twice = a;
  walsh_hadamard(twice);
  walsh_hadamard(twice);
  worst = 0.0;
  for (int x = 0; x < 64; ++x) worst = std::max(worst, std::fabs(twice[x] - 64.0 * a[x]));
  EXPECT(worst < 1e-9, "transform applied twice, error %g", worst);
}

void quantizer() {
  Quantizer llr;
  llr.enabled = true;
  llr.bits = 8;
  llr.frac = 2;
  EXPECT(llr.apply(1.3) == 1.25 && llr.apply(-40.0) == -32.0 && llr.apply(40.0) == 31.75, "signed (8,2)");
  Quantizer prob;
  prob.enabled = true;
  prob.bits = 4;
  prob.frac = 4;
  prob.is_signed = false;
  EXPECT(prob.apply(1.0) == 15.0 / 16.0 && prob.apply(0.02) == 0.0 && prob.apply(0.05) == 1.0 / 16.0, "unsigned (4,4)");
}

void decodes() {
  std::mt19937_64 rng(0x5A2);
  const Code& code = default_code();
  const double sigma = std::sqrt(1.0 / (2.0 * code.k() / code.n() * std::pow(10.0, 0.55)));
  std::vector<uint8_t> data(code.k());
  for (uint8_t& symbol : data) symbol = static_cast<uint8_t>(rng() % 64);
  const std::vector<uint8_t> word = encode_symbols(code, data);
  std::vector<std::array<double, 6>> llrs(word.size());
  for (size_t s = 0; s < word.size(); ++s)
    for (int b = 0; b < 6; ++b) {
      const double sign = ((word[s] >> b) & 1) ? -1.0 : 1.0;
      llrs[s][b] = 2.0 * (sign + sigma * ems_test::gaussian(rng)) / (sigma * sigma);
    }

  SpaConfig config;
  config.max_iter = 10;
  const EmsResult log_result = log_spa_decode(code, llrs, config);
  const EmsResult prob_result = prob_spa_decode(code, llrs, config);
  EXPECT(log_result.converged && log_result.decisions == word, "log-SPA at 5.5 dB");
  EXPECT(prob_result.converged && prob_result.decisions == word, "probability SPA at 5.5 dB");
  EXPECT(log_result.iterations == prob_result.iterations, "float SPA iterations %d and %d", log_result.iterations,
         prob_result.iterations);

  config.input.enabled = config.message.enabled = true;
  config.input.bits = config.message.bits = 10;
  config.input.frac = config.message.frac = 2;
  const EmsResult quantized = log_spa_decode(code, llrs, config);
  EXPECT(quantized.converged && quantized.decisions == word, "log-SPA with (10,2) input and messages at 5.5 dB");
}

}  // namespace

int main() {
  transform();
  quantizer();
  decodes();
  return ems_test::finish("test_ems_spa");
}
