// Sum-product decoders over GF(64) for the width study.
#include "spa.h"

#include <algorithm>
#include <cmath>
#include <cstring>
#include <stdexcept>

#include "gf64.h"

namespace bgn {

using Vector = std::array<double, 64>;

double Quantizer::apply(double value) const {
  if (!enabled) return value;
  const double levels = static_cast<double>(1LL << frac);
  const double top = static_cast<double>((1LL << (bits - (is_signed ? 1 : 0))) - 1) / levels;
  const double bottom = is_signed ? -static_cast<double>(1LL << (bits - 1)) / levels : 0.0;
  return std::min(top, std::max(bottom, std::nearbyint(value * levels) / levels));
}

void walsh_hadamard(Vector& values) {
  for (int half = 1; half < 64; half <<= 1)
    for (int base = 0; base < 64; base += 2 * half)
      for (int k = base; k < base + half; ++k) {
        const double a = values[k];
        const double b = values[k + half];
        values[k] = a + b;
        values[k + half] = a - b;
      }
}

namespace {

// EDGES
struct Graph {
  std::vector<int> symbol;       // per edge
  std::vector<uint8_t> coef;     // per edge
  std::vector<int> check_start;  // edges of check c are check_start[c] .. check_start[c + 1] - 1
  std::vector<std::vector<int>> symbol_edges;
};

Graph build_graph(const Code& code) {
  Graph graph;
  graph.symbol_edges.resize(code.n());
  for (int layer = 0; layer < kLayers; ++layer) {
    const std::vector<int> columns = layer_columns(code, layer);
    for (int r = 0; r < code.z; ++r) {
      graph.check_start.push_back(static_cast<int>(graph.symbol.size()));
      for (int j : columns) {
        const int s = code.symbol(layer, j, r);
        graph.symbol_edges[s].push_back(static_cast<int>(graph.symbol.size()));
        graph.symbol.push_back(s);
        graph.coef.push_back(code.e[layer][j].coef);
      }
    }
  }
  graph.check_start.push_back(static_cast<int>(graph.symbol.size()));
  return graph;
}

// Symbol log ratios ln(P(x) / P(0)) from bit LLRs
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

// out[z] = sum over x of a[x] b[x ^ z]. Copies of b with the low three index bits
// permuted make every inner loop run over eight contiguous entries. Two blocks of eight
// outputs are summed at a time in vector registers, over x in rising order as a plain loop
// would, so the sums are the same to the last bit.
Vector convolve(const Vector& a, const Vector& b) {
  typedef double Pair __attribute__((vector_size(16)));
  alignas(16) double permuted[8][64];
  for (int low = 0; low < 8; ++low)
    for (int y = 0; y < 64; ++y) permuted[low][y] = b[y ^ low];
  alignas(16) double sum[64];
  for (int block = 0; block < 8; block += 2) {
    Pair s0 = {}, s1 = {}, s2 = {}, s3 = {}, s4 = {}, s5 = {}, s6 = {}, s7 = {};
    for (int x = 0; x < 64; ++x) {
      const double weight = a[x];
      if (weight == 0.0) continue;
      const Pair scale = {weight, weight};
      const Pair* low = reinterpret_cast<const Pair*>(permuted[x & 7] + 8 * ((x >> 3) ^ block));
      const Pair* high = reinterpret_cast<const Pair*>(permuted[x & 7] + 8 * ((x >> 3) ^ (block + 1)));
      s0 += scale * low[0];
      s1 += scale * low[1];
      s2 += scale * low[2];
      s3 += scale * low[3];
      s4 += scale * high[0];
      s5 += scale * high[1];
      s6 += scale * high[2];
      s7 += scale * high[3];
    }
    Pair* target = reinterpret_cast<Pair*>(sum + 8 * block);
    target[0] = s0;
    target[1] = s1;
    target[2] = s2;
    target[3] = s3;
    target[4] = s4;
    target[5] = s5;
    target[6] = s6;
    target[7] = s7;
  }
  Vector out;
  std::copy(sum, sum + 64, out.begin());
  return out;
}

// Same peak as std::max_element and the same quotients, two lanes at a time
void scale_to_peak(Vector& values) {
  typedef double Pair __attribute__((vector_size(16)));
  Pair lanes[4];
  std::memcpy(lanes, values.data(), sizeof(lanes));
  for (int k = 8; k < 64; k += 8) {
    Pair next[4];
    std::memcpy(next, values.data() + k, sizeof(next));
    for (int j = 0; j < 4; ++j) lanes[j] = lanes[j] > next[j] ? lanes[j] : next[j];
  }
  double peak = lanes[0][0];
  for (int j = 0; j < 4; ++j) peak = std::max(peak, std::max(lanes[j][0], lanes[j][1]));
  if (!(peak > 0.0)) return;
  const Pair divisor = {peak, peak};
  for (int k = 0; k < 64; k += 2) {
    Pair pair;
    std::memcpy(&pair, values.data() + k, sizeof(pair));
    pair /= divisor;
    std::memcpy(values.data() + k, &pair, sizeof(pair));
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

bool syndrome_zero(const Graph& graph, const std::vector<uint8_t>& decisions) {
  for (size_t c = 0; c + 1 < graph.check_start.size(); ++c) {
    uint8_t sum = 0;
    for (int e = graph.check_start[c]; e < graph.check_start[c + 1]; ++e)
      sum ^= gf_mul(graph.coef[e], decisions[graph.symbol[e]]);
    if (sum) return false;
  }
  return true;
}

// Forward-backward over one check: out[k] combines every input but k
template <typename Combine>
std::vector<Vector> exclusive(const std::vector<Vector>& in, Vector identity, Combine combine) {
  const int degree = static_cast<int>(in.size());
  std::vector<Vector> forward(degree), backward(degree), out(degree);
  forward[0] = identity;
  for (int k = 1; k < degree; ++k) forward[k] = combine(forward[k - 1], in[k - 1]);
  backward[degree - 1] = identity;
  for (int k = degree - 2; k >= 0; --k) backward[k] = combine(backward[k + 1], in[k + 1]);
  for (int k = 0; k < degree; ++k) out[k] = combine(forward[k], backward[k]);
  return out;
}

}  // namespace

// LOG-DOMAIN SPA
namespace {

void quantize_log(Vector& msg, const Quantizer& quantizer, bool relative_to_best) {
  if (relative_to_best) {
    const double best = *std::max_element(msg.begin(), msg.end());
    for (double& value : msg) value = -quantizer.apply(best - value);
  } else {
    const double origin = msg[0];
    for (double& value : msg) value = quantizer.apply(value - origin);
  }
}

}  // namespace

EmsResult log_spa_decode(const Code& code, const std::vector<std::array<double, 6>>& bit_llrs,
                         const SpaConfig& config) {
  const Graph graph = build_graph(code);
  const int n = code.n();
  const size_t edges = graph.symbol.size();
  if (static_cast<int>(bit_llrs.size()) != n) throw std::invalid_argument("log_spa_decode: one LLR set per symbol");

  std::vector<Vector> input(n);
  for (int s = 0; s < n; ++s) {
    input[s] = symbol_llr(bit_llrs[s]);
    quantize_log(input[s], config.input, config.relative_to_best);
  }
  std::vector<Vector> c2v(edges, Vector{});
  std::vector<Vector> v2c(edges);
  EmsResult result{false, 0, std::vector<uint8_t>(n)};

  auto decide = [&]() {
    for (int s = 0; s < n; ++s) {
      Vector post = input[s];
      for (int e : graph.symbol_edges[s])
        for (int x = 0; x < 64; ++x) post[x] += c2v[e][x];
      result.decisions[s] = static_cast<uint8_t>(std::max_element(post.begin(), post.end()) - post.begin());
    }
    return syndrome_zero(graph, result.decisions);
  };

  if (config.early_stop && decide()) {
    result.converged = true;
    return result;
  }
  for (int iteration = 1; iteration <= config.max_iter; ++iteration) {
    // Variable nodes
    for (size_t e = 0; e < edges; ++e) {
      const int s = graph.symbol[e];
      Vector msg = input[s];
      for (int other : graph.symbol_edges[s])
        if (other != static_cast<int>(e))
          for (int x = 0; x < 64; ++x) msg[x] += c2v[other][x];
      quantize_log(msg, config.message, config.relative_to_best);
      v2c[e] = msg;
    }

    // Check nodes: exp, convolve, log
    for (size_t c = 0; c + 1 < graph.check_start.size(); ++c) {
      const int first = graph.check_start[c];
      const int degree = graph.check_start[c + 1] - first;
      std::vector<Vector> linear(degree);
      for (int k = 0; k < degree; ++k) {
        const Vector msg = to_check(v2c[first + k], graph.coef[first + k]);
        const double peak = *std::max_element(msg.begin(), msg.end());
        for (int x = 0; x < 64; ++x) linear[k][x] = std::exp(msg[x] - peak);
      }
      Vector delta{};
      delta[0] = 1.0;
      const std::vector<Vector> out = exclusive(linear, delta, [](const Vector& a, const Vector& b) {
        Vector product = convolve(a, b);
        scale_to_peak(product);
        return product;
      });
      for (int k = 0; k < degree; ++k) {
        Vector msg;
        for (int x = 0; x < 64; ++x) msg[x] = std::log(std::max(out[k][x], 1e-300));
        quantize_log(msg, config.message, config.relative_to_best);
        c2v[first + k] = to_variable(msg, graph.coef[first + k]);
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

// PROBABILITY-DOMAIN SPA
EmsResult prob_spa_decode(const Code& code, const std::vector<std::array<double, 6>>& bit_llrs,
                          const SpaConfig& config) {
  const Graph graph = build_graph(code);
  const int n = code.n();
  const size_t edges = graph.symbol.size();
  if (static_cast<int>(bit_llrs.size()) != n) throw std::invalid_argument("prob_spa_decode: one LLR set per symbol");

  std::vector<Vector> input(n);
  for (int s = 0; s < n; ++s) {
    const Vector llr = symbol_llr(bit_llrs[s]);
    const double peak = *std::max_element(llr.begin(), llr.end());
    for (int x = 0; x < 64; ++x) input[s][x] = std::exp(llr[x] - peak);
    normalize_sum(input[s]);
    for (double& value : input[s]) value = config.input.apply(value);
  }
  Vector uniform;
  uniform.fill(1.0 / 64.0);
  std::vector<Vector> c2v(edges, uniform);
  std::vector<Vector> v2c(edges);
  EmsResult result{false, 0, std::vector<uint8_t>(n)};

  auto decide = [&]() {
    for (int s = 0; s < n; ++s) {
      Vector post = input[s];
      for (int e : graph.symbol_edges[s])
        for (int x = 0; x < 64; ++x) post[x] *= c2v[e][x];
      result.decisions[s] = static_cast<uint8_t>(std::max_element(post.begin(), post.end()) - post.begin());
    }
    return syndrome_zero(graph, result.decisions);
  };

  if (config.early_stop && decide()) {
    result.converged = true;
    return result;
  }
  for (int iteration = 1; iteration <= config.max_iter; ++iteration) {
    // Variable nodes, normalized to a sum of one before quantization
    for (size_t e = 0; e < edges; ++e) {
      const int s = graph.symbol[e];
      Vector msg = input[s];
      for (int other : graph.symbol_edges[s])
        if (other != static_cast<int>(e))
          for (int x = 0; x < 64; ++x) msg[x] *= c2v[other][x];
      normalize_sum(msg);
      for (double& value : msg) value = config.message.apply(value);
      v2c[e] = msg;
    }

    // Check nodes in the transform domain
    for (size_t c = 0; c + 1 < graph.check_start.size(); ++c) {
      const int first = graph.check_start[c];
      const int degree = graph.check_start[c + 1] - first;
      std::vector<Vector> spectrum(degree);
      for (int k = 0; k < degree; ++k) {
        spectrum[k] = to_check(v2c[first + k], graph.coef[first + k]);
        walsh_hadamard(spectrum[k]);
      }
      Vector ones;
      ones.fill(1.0);
      const std::vector<Vector> out = exclusive(spectrum, ones, [](const Vector& a, const Vector& b) {
        Vector product;
        for (int x = 0; x < 64; ++x) product[x] = a[x] * b[x];
        return product;
      });
      for (int k = 0; k < degree; ++k) {
        Vector msg = out[k];
        walsh_hadamard(msg);
        for (double& value : msg) value = std::max(value / 64.0, 0.0);
        normalize_sum(msg);
        for (double& value : msg) value = config.message.apply(value);
        c2v[first + k] = to_variable(msg, graph.coef[first + k]);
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

}  // namespace bgn
