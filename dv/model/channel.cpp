#include "channel.h"

#include <algorithm>
#include <cmath>
#include <limits>

#include "job.h"

namespace bgn {

namespace {

double normal_cdf(double x, double mean, double sigma) { return 0.5 * std::erfc(-(x - mean) / (sigma * std::sqrt(2.0))); }

double probability(double low, double high, double mean, double sigma) {
  return normal_cdf(high, mean, sigma) - normal_cdf(low, mean, sigma);
}

double region_llr(const ReadModel& m, double low, double high) {
  const double p0 = std::max(probability(low, high, m.mean0, m.sigma0), 1e-300);
  const double p1 = std::max(probability(low, high, m.mean1, m.sigma1), 1e-300);
  return std::log(p0 / p1);
}

int8_t quantize(double llr, double scale) {
  const double q = std::round(llr * scale);
  return static_cast<int8_t>(std::clamp(q, -static_cast<double>(kLlrMax), static_cast<double>(kLlrMax)));
}

}  // namespace

double code_rate(const Code& code) { return static_cast<double>(code.k()) / code.n(); }

double awgn_sigma(double ebn0_db, double rate) {
  return std::sqrt(1.0 / (2.0 * rate * std::pow(10.0, ebn0_db / 10.0)));
}

// BPSK maps bit 0 to +1 and bit 1 to -1. The soft thresholds sit at half and
// one sigma from zero.
ReadModel awgn_read_model(double ebn0_db, double rate) {
  const double sigma = awgn_sigma(ebn0_db, rate);
  ReadModel m;
  m.sigma0 = m.sigma1 = sigma;
  m.inner = 0.5 * sigma;
  m.outer = 1.0 * sigma;
  return m;
}

// Two neighbouring program states of a late-life cell, 0.4 V apart. The lower
// state (read as 1, like the erased state) is 20% wider. The hard read sits
// at the midpoint and the soft reads 40 and 80 mV either side of it.
ReadModel nand_read_model(double sigma) {
  ReadModel m;
  m.mean1 = 2.40;
  m.sigma1 = 1.2 * sigma;
  m.mean0 = 2.80;
  m.sigma0 = sigma;
  m.hard = 2.60;
  m.inner = 0.04;
  m.outer = 0.08;
  return m;
}

// Level 4 h + 2 a + b. Soft A is set outside hard +- inner and soft B outside
// hard +- outer, so a = 0 with b = 1 cannot be read; those two levels take
// the value of their a = 0, b = 0 neighbour.
std::array<double, 10> level_llrs(const ReadModel& m) {
  const double inf = std::numeric_limits<double>::infinity();
  const double t = m.hard;
  std::array<double, 10> llr{};
  llr[0] = llr[1] = region_llr(m, t, t + m.inner);
  llr[2] = region_llr(m, t + m.inner, t + m.outer);
  llr[3] = region_llr(m, t + m.outer, inf);
  llr[4] = llr[5] = region_llr(m, t - m.inner, t);
  llr[6] = region_llr(m, t - m.outer, t - m.inner);
  llr[7] = region_llr(m, -inf, t - m.outer);
  llr[8] = region_llr(m, t, inf);
  llr[9] = region_llr(m, -inf, t);
  return llr;
}

std::array<int8_t, 10> llr_table(const ReadModel& m, double scale) {
  const auto llr = level_llrs(m);
  std::array<int8_t, 10> table{};
  for (int k = 0; k < 10; ++k) table[k] = quantize(llr[k], scale);
  return table;
}

double raw_ber(const ReadModel& m) {
  return 0.5 * normal_cdf(m.hard, m.mean0, m.sigma0) + 0.5 * (1.0 - normal_cdf(m.hard, m.mean1, m.sigma1));
}

ReadPlanes read_word(const ReadModel& m, const std::vector<uint8_t>& symbols, std::mt19937_64& rng) {
  std::normal_distribution<double> noise(0.0, 1.0);
  ReadPlanes planes;
  const size_t bytes = (6 * symbols.size() + 7) / 8;
  planes.hard.assign(bytes, 0);
  planes.soft_a.assign(bytes, 0);
  planes.soft_b.assign(bytes, 0);
  for (size_t n = 0; n < symbols.size(); ++n)
    for (int b = 0; b < 6; ++b) {
      const bool one = (symbols[n] >> b) & 1;
      const double v = one ? m.mean1 + m.sigma1 * noise(rng) : m.mean0 + m.sigma0 * noise(rng);
      const double distance = std::fabs(v - m.hard);
      const size_t k = 6 * n + b;
      set_bit(planes.hard, k, v < m.hard);
      set_bit(planes.soft_a, k, distance >= m.inner);
      set_bit(planes.soft_b, k, distance >= m.outer);
    }
  return planes;
}

std::vector<std::array<double, 6>> awgn_llrs(const std::vector<uint8_t>& symbols, double sigma, std::mt19937_64& rng) {
  std::normal_distribution<double> noise(0.0, sigma);
  std::vector<std::array<double, 6>> llrs(symbols.size());
  for (size_t n = 0; n < symbols.size(); ++n)
    for (int b = 0; b < 6; ++b) {
      const double y = (((symbols[n] >> b) & 1) ? -1.0 : 1.0) + noise(rng);
      llrs[n][b] = 2.0 * y / (sigma * sigma);
    }
  return llrs;
}

std::vector<std::array<int8_t, 6>> quantize_llrs(const std::vector<std::array<double, 6>>& llrs, double scale) {
  std::vector<std::array<int8_t, 6>> out(llrs.size());
  for (size_t n = 0; n < llrs.size(); ++n)
    for (int b = 0; b < 6; ++b) out[n][b] = quantize(llrs[n][b], scale);
  return out;
}

std::vector<uint8_t> flip_bits(const std::vector<uint8_t>& symbols, double p, std::mt19937_64& rng) {
  std::bernoulli_distribution flip(p);
  std::vector<uint8_t> out(symbols);
  for (auto& s : out)
    for (int b = 0; b < 6; ++b)
      if (flip(rng)) s ^= static_cast<uint8_t>(1u << b);
  return out;
}

}  // namespace bgn
