#include <cstring>

#include "job.h"
#include "spa.h"
#include "test_ems_common.h"

using namespace bgn;

namespace {

using Vector = std::array<double, 64>;
using Llrs = std::vector<std::array<double, 6>>;

// PLAIN REFERENCE
// The sum-product arithmetic written one loop per rule, without the shortcuts of the decoders.
// The decoders must give the same decisions, iteration counts and posteriors to the last bit.
namespace plain {

double quantize(const Quantizer& quantizer, double value) {
  if (!quantizer.enabled) return value;
  const double levels = static_cast<double>(1LL << quantizer.frac);
  const double top = static_cast<double>((1LL << (quantizer.bits - (quantizer.is_signed ? 1 : 0))) - 1) / levels;
  const double bottom = quantizer.is_signed ? -static_cast<double>(1LL << (quantizer.bits - 1)) / levels : 0.0;
  return std::min(top, std::max(bottom, std::nearbyint(value * levels) / levels));
}

Vector product(const Vector& a, const Vector& b) {
  Vector out;
  for (int z = 0; z < 64; ++z) {
    double sum = 0.0;
    for (int x = 0; x < 64; ++x)
      if (a[x] != 0.0) sum += a[x] * b[x ^ z];
    out[z] = sum;
  }
  const double peak = *std::max_element(out.begin(), out.end());
  if (peak > 0.0)
    for (double& value : out) value /= peak;
  return out;
}

struct Edges {
  std::vector<int> symbol;
  std::vector<uint8_t> coef;
  std::vector<int> check_start;
  std::vector<std::vector<int>> of_symbol;
};

Edges edges_of(const Code& code) {
  Edges edges;
  edges.of_symbol.resize(code.n());
  for (int layer = 0; layer < kLayers; ++layer)
    for (int r = 0; r < code.z; ++r) {
      edges.check_start.push_back(static_cast<int>(edges.symbol.size()));
      for (int j : layer_columns(code, layer)) {
        const int s = code.symbol(layer, j, r);
        edges.of_symbol[s].push_back(static_cast<int>(edges.symbol.size()));
        edges.symbol.push_back(s);
        edges.coef.push_back(code.e[layer][j].coef);
      }
    }
  edges.check_start.push_back(static_cast<int>(edges.symbol.size()));
  return edges;
}

Vector symbol_llr(const std::array<double, 6>& llr) {
  Vector out;
  for (int x = 0; x < 64; ++x) {
    double sum = 0.0;
    for (int b = 0; b < 6; ++b)
      if ((x >> b) & 1) sum -= llr[b];
    out[x] = sum;
  }
  return out;
}

Vector to_check(const Vector& values, uint8_t coef) {
  Vector out;
  for (int x = 0; x < 64; ++x) out[gf_mul(static_cast<uint8_t>(x), coef)] = values[x];
  return out;
}

Vector to_variable(const Vector& values, uint8_t coef) {
  Vector out;
  for (int x = 0; x < 64; ++x) out[x] = values[gf_mul(static_cast<uint8_t>(x), coef)];
  return out;
}

bool syndrome_zero(const Edges& edges, const std::vector<uint8_t>& decisions) {
  for (size_t c = 0; c + 1 < edges.check_start.size(); ++c) {
    uint8_t sum = 0;
    for (int e = edges.check_start[c]; e < edges.check_start[c + 1]; ++e)
      sum ^= gf_mul(edges.coef[e], decisions[edges.symbol[e]]);
    if (sum) return false;
  }
  return true;
}

// Every combine is done, also those with the identity
template <typename Combine>
std::vector<Vector> exclusive(const std::vector<Vector>& in, const Vector& identity, Combine combine) {
  const int degree = static_cast<int>(in.size());
  std::vector<Vector> forward(degree), backward(degree), out(degree);
  forward[0] = identity;
  for (int k = 1; k < degree; ++k) forward[k] = combine(forward[k - 1], in[k - 1]);
  backward[degree - 1] = identity;
  for (int k = degree - 2; k >= 0; --k) backward[k] = combine(backward[k + 1], in[k + 1]);
  for (int k = 0; k < degree; ++k) out[k] = combine(forward[k], backward[k]);
  return out;
}

void quantize_log(Vector& msg, const Quantizer& quantizer, bool relative_to_best) {
  if (relative_to_best) {
    const double best = *std::max_element(msg.begin(), msg.end());
    for (double& value : msg) value = -quantize(quantizer, best - value);
  } else {
    const double origin = msg[0];
    for (double& value : msg) value = quantize(quantizer, value - origin);
  }
}

bool normalize_sum(Vector& values) {
  double sum = 0.0;
  for (double value : values) sum += value;
  if (!(sum > 0.0)) {
    values.fill(1.0 / 64.0);
    return false;
  }
  for (double& value : values) value /= sum;
  return true;
}

EmsResult decode(const Code& code, const Llrs& llrs, const SpaConfig& config, bool log_domain) {
  const Edges edges = edges_of(code);
  const int n = code.n();
  std::vector<Vector> input(n);
  for (int s = 0; s < n; ++s) {
    input[s] = symbol_llr(llrs[s]);
    if (log_domain) {
      quantize_log(input[s], config.input, config.relative_to_best);
    } else {
      const double peak = *std::max_element(input[s].begin(), input[s].end());
      for (double& value : input[s]) value = std::exp(value - peak);
      normalize_sum(input[s]);
      for (double& value : input[s]) value = quantize(config.input, value);
    }
  }
  Vector start;
  start.fill(log_domain ? 0.0 : 1.0 / 64.0);
  std::vector<Vector> c2v(edges.symbol.size(), start), v2c(edges.symbol.size());
  EmsResult result{false, 0, std::vector<uint8_t>(n)};
  if (config.posteriors) config.posteriors->resize(n);

  auto decide = [&]() {
    for (int s = 0; s < n; ++s) {
      Vector post = input[s];
      for (int e : edges.of_symbol[s])
        for (int x = 0; x < 64; ++x) post[x] = log_domain ? post[x] + c2v[e][x] : post[x] * c2v[e][x];
      result.decisions[s] = static_cast<uint8_t>(std::max_element(post.begin(), post.end()) - post.begin());
      if (config.posteriors) (*config.posteriors)[s] = post;
    }
    return syndrome_zero(edges, result.decisions);
  };

  if (config.early_stop && decide()) {
    result.converged = true;
    return result;
  }
  for (int iteration = 1; iteration <= config.max_iter; ++iteration) {
    for (size_t e = 0; e < edges.symbol.size(); ++e) {
      const int s = edges.symbol[e];
      Vector msg = input[s];
      for (int other : edges.of_symbol[s])
        if (other != static_cast<int>(e))
          for (int x = 0; x < 64; ++x) msg[x] = log_domain ? msg[x] + c2v[other][x] : msg[x] * c2v[other][x];
      if (log_domain) {
        quantize_log(msg, config.message, config.relative_to_best);
      } else {
        normalize_sum(msg);
        for (double& value : msg) value = quantize(config.message, value);
      }
      v2c[e] = msg;
    }

    for (size_t c = 0; c + 1 < edges.check_start.size(); ++c) {
      const int first = edges.check_start[c];
      const int degree = edges.check_start[c + 1] - first;
      std::vector<Vector> in(degree);
      for (int k = 0; k < degree; ++k) {
        in[k] = to_check(v2c[first + k], edges.coef[first + k]);
        if (log_domain) {
          const double peak = *std::max_element(in[k].begin(), in[k].end());
          for (double& value : in[k]) value = std::exp(value - peak);
        } else {
          walsh_hadamard(in[k]);
        }
      }
      std::vector<Vector> out;
      if (log_domain) {
        Vector delta{};
        delta[0] = 1.0;
        out = exclusive(in, delta, product);
      } else {
        Vector ones;
        ones.fill(1.0);
        out = exclusive(in, ones, [](const Vector& a, const Vector& b) {
          Vector pointwise;
          for (int x = 0; x < 64; ++x) pointwise[x] = a[x] * b[x];
          return pointwise;
        });
      }
      for (int k = 0; k < degree; ++k) {
        Vector msg = out[k];
        if (log_domain) {
          for (double& value : msg) value = std::log(std::max(value, 1e-300));
          quantize_log(msg, config.message, config.relative_to_best);
        } else {
          walsh_hadamard(msg);
          for (double& value : msg) value = std::max(value / 64.0, 0.0);
          normalize_sum(msg);
          for (double& value : msg) value = quantize(config.message, value);
        }
        c2v[first + k] = to_variable(msg, edges.coef[first + k]);
      }
    }

    result.iterations = iteration;
    const bool zero = decide();
    if (zero && config.early_stop) {
      result.converged = true;
      return result;
    }
    result.converged = zero;
  }
  return result;
}

}  // namespace plain

// CHECKS
Quantizer grid(int bits, int frac, bool is_signed) {
  Quantizer quantizer;
  quantizer.enabled = true;
  quantizer.bits = bits;
  quantizer.frac = frac;
  quantizer.is_signed = is_signed;
  return quantizer;
}

bool same_bits(double a, double b) { return std::memcmp(&a, &b, sizeof(double)) == 0; }

// Ties, both zeros, values far outside the range and huge values for each kind of grid
void quantizer_rounding() {
  std::mt19937_64 rng(0x5A3);
  const Quantizer grids[] = {grid(8, 2, true), grid(10, 2, true), grid(6, 1, false), grid(16, 16, false),
                             grid(12, 12, false)};
  int mismatches = 0;
  for (const Quantizer& quantizer : grids) {
    const double levels = static_cast<double>(1LL << quantizer.frac);
    std::vector<double> values = {0.0, -0.0, 1e300, -1e300, 1e17, -1e17, 4503599627370497.0};
    for (int k = -3000; k <= 3000; ++k) values.push_back((k + 0.5) / levels);
    for (int k = 0; k < 20000; ++k) {
      const double spread = std::ldexp(1.0, static_cast<int>(rng() % 20) - 10);
      values.push_back((static_cast<double>(rng() >> 11) / 9007199254740992.0 - 0.5) * 600.0 * spread);
    }
    for (double value : values) mismatches += !same_bits(quantizer.apply(value), plain::quantize(quantizer, value));
  }
  EXPECT(mismatches == 0, "Quantizer::apply against nearbyint rounding: %d mismatches", mismatches);
}

// Random vectors with a wide range, exact zeros and a zero vector, for every kernel on this processor
void product_kernels() {
  std::mt19937_64 rng(0x5A4);
  std::vector<std::pair<Vector, Vector>> pairs;
  for (int k = 0; k < 3000; ++k) {
    Vector a, b;
    for (int x = 0; x < 64; ++x) {
      a[x] = rng() % 9 == 0 ? 0.0 : std::exp(-static_cast<double>(rng() % 4000) / 40.0);
      b[x] = rng() % 13 == 0 ? 0.0 : std::exp(-static_cast<double>(rng() % 4000) / 40.0);
    }
    if (k == 0) a.fill(0.0);
    pairs.emplace_back(a, b);
  }
  for (ProductKernel kernel : {ProductKernel::kPortable, ProductKernel::kAvx512}) {
    const bool present = product_kernel_present(kernel);
    std::printf("%s product kernel %s\n", kernel == ProductKernel::kPortable ? "portable" : "AVX-512",
                present ? "checked" : "not present on this processor");
    if (!present) continue;
    int mismatches = 0;
    for (const auto& pair : pairs) {
      const Vector got = check_product(pair.first, pair.second, kernel);
      const Vector want = plain::product(pair.first, pair.second);
      mismatches += std::memcmp(got.data(), want.data(), sizeof(Vector)) != 0;
    }
    EXPECT(mismatches == 0, "product kernel %d: %d of %zu vectors differ", static_cast<int>(kernel), mismatches,
           pairs.size());
  }
}

// A small random code from 2.0 to 3.05 dB, where some frames fail, every width-study setting kind, both
// domains, and a decode cut after one iteration. Frames that fail make the decisions depend on
// every message, and the posteriors must agree to the last bit.
void decoders() {
  std::mt19937 code_rng(0x5A5);
  const Code code = ems_test::random_code(code_rng, 8, 32);

  struct Setting {
    const char* name;
    bool log_domain;
    SpaConfig config;
  };
  std::vector<Setting> settings;
  SpaConfig config;
  settings.push_back({"log float", true, config});
  settings.push_back({"prob float", false, config});
  config.input = grid(8, 2, true);
  settings.push_back({"log B (8,2) signed", true, config});
  config.message = grid(8, 1, true);
  config.input = config.message;
  settings.push_back({"log B&C (8,1) signed", true, config});
  config = SpaConfig();
  config.relative_to_best = true;
  config.input = grid(6, 1, false);
  settings.push_back({"log B (6,1) cost", true, config});
  config.message = config.input;
  settings.push_back({"log B&C (6,1) cost", true, config});
  config = SpaConfig();
  config.input = config.message = grid(12, 12, false);
  settings.push_back({"prob B&C (12,12)", false, config});
  config = SpaConfig();
  config.max_iter = 1;
  config.early_stop = false;
  settings.push_back({"log float, one iteration", true, config});
  config.relative_to_best = true;
  config.input = config.message = grid(7, 1, false);
  settings.push_back({"log B&C (7,1) cost, one iteration", true, config});

  std::mt19937 data_rng(0x5A6);
  std::mt19937_64 noise_rng(0x5A7);
  std::vector<std::vector<uint8_t>> words;
  std::vector<Llrs> frames;
  for (int f = 0; f < 8; ++f) {
    const double ebn0 = 2.0 + 0.15 * f;
    const double sigma = std::sqrt(1.0 / (2.0 * code.k() / code.n() * std::pow(10.0, ebn0 / 10.0)));
    words.push_back(ems_test::random_codeword(data_rng, code));
    Llrs llrs(code.n());
    for (int s = 0; s < code.n(); ++s)
      for (int b = 0; b < 6; ++b) {
        const double y = (((words.back()[s] >> b) & 1) ? -1.0 : 1.0) + sigma * ems_test::gaussian(noise_rng);
        llrs[s][b] = 2.0 * y / (sigma * sigma);
      }
    frames.push_back(llrs);
  }

  for (const Setting& setting : settings) {
    int failed = 0;
    int differ = 0;
    for (size_t f = 0; f < frames.size(); ++f) {
      std::vector<Vector> got_posteriors, want_posteriors;
      SpaConfig run = setting.config;
      run.posteriors = &got_posteriors;
      const EmsResult got =
          setting.log_domain ? log_spa_decode(code, frames[f], run) : prob_spa_decode(code, frames[f], run);
      run.posteriors = &want_posteriors;
      const EmsResult want = plain::decode(code, frames[f], run, setting.log_domain);
      const bool same_posteriors =
          got_posteriors.size() == want_posteriors.size() &&
          std::memcmp(got_posteriors.data(), want_posteriors.data(), got_posteriors.size() * sizeof(Vector)) == 0;
      differ += got.decisions != want.decisions || got.iterations != want.iterations ||
                got.converged != want.converged || !same_posteriors;
      failed += want.decisions != words[f];
    }
    std::printf("%-34s %zu frames, %d wrong\n", setting.name, frames.size(), failed);
    EXPECT(differ == 0, "%s: %d of %zu frames differ from the plain reference", setting.name, differ, frames.size());
    EXPECT(failed > 0, "%s: no frame fails, so the comparison shows little", setting.name);
  }
}

}  // namespace

int main() {
  quantizer_rounding();
  product_kernels();
  decoders();
  return ems_test::finish("test_spa_exact");
}
