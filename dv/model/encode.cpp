#include <stdexcept>

#include "gf64.h"
#include "job.h"

namespace bgn {

// SYNDROME
std::vector<uint8_t> syndrome(const Code& code, const std::vector<uint8_t>& symbols) {
  const int z = code.z;
  std::vector<uint8_t> s(kLayers * z, 0);
  for (int i = 0; i < kLayers; ++i)
    for (int j = 0; j < code.nb; ++j) {
      const Entry& entry = code.e[i][j];
      if (!entry.nz) continue;
      for (int r = 0; r < z; ++r) s[i * z + r] ^= gf_mul(entry.coef, symbols[j * z + (r + entry.shift) % z]);
    }
  return s;
}

bool is_codeword(const Code& code, const std::vector<uint8_t>& symbols) {
  for (uint8_t v : syndrome(code, symbols))
    if (v) return false;
  return true;
}

int zero_bits(const Code& code, const std::vector<uint8_t>& plane) {
  int zeros = 0;
  for (size_t k = 0; k < 6 * static_cast<size_t>(code.n()); ++k) zeros += !get_bit(plane, k);
  return zeros;
}

// ENCODER
namespace {

using Column = std::vector<uint8_t>;

// y[r] = h x[(r + s) mod Z]
Column apply(const Entry& entry, const Column& x, int z) {
  Column y(z);
  for (int r = 0; r < z; ++r) y[r] = gf_mul(entry.coef, x[(r + entry.shift) % z]);
  return y;
}

// inverse of apply: x[c] = h^-1 y[(c - s) mod Z]
Column solve(const Entry& entry, const Column& y, int z) {
  const uint8_t h_inv = gf_inv(entry.coef);
  Column x(z);
  for (int c = 0; c < z; ++c) x[c] = gf_mul(h_inv, y[((c - entry.shift) % z + z) % z]);
  return x;
}

void add_into(Column& acc, const Column& x) {
  for (size_t r = 0; r < acc.size(); ++r) acc[r] ^= x[r];
}

}  // namespace

std::vector<uint8_t> encode_symbols(const Code& code, const std::vector<uint8_t>& data_symbols) {
  if (!check_code(code).empty()) throw std::invalid_argument("illegal code: " + check_code(code));
  if (data_symbols.size() != static_cast<size_t>(code.k())) throw std::invalid_argument("data is not K symbols");
  const int z = code.z;
  const int p0 = code.nb - 2;
  const int p1 = code.nb - 1;

  std::vector<uint8_t> word(code.n(), 0);
  std::copy(data_symbols.begin(), data_symbols.end(), word.begin());
  const std::vector<uint8_t> t = syndrome(code, word);
  const Column t0(t.begin(), t.begin() + z);
  const Column t1(t.begin() + z, t.end());

  const Entry& a = code.e[0][p0];
  const Entry& b = code.e[0][p1];
  const Entry& c = code.e[1][p0];
  const Entry& e = code.e[1][p1];

  Column parity0;
  if (!code.full_parity()) {
    parity0 = solve(a, t0, z);
  } else {
    // u = h_A^-1 R^-sA (t0 + B E^-1 t1)
    Column v = t0;
    add_into(v, apply(b, solve(e, t1, z), z));
    const Column u = solve(a, v, z);

    // p0 = (1 + g^L)^-1 sum_k g^k R^(k d) u
    const ParityLoop loop = parity_loop(code);
    Column sum(z, 0);
    uint8_t g_power = 1;
    for (int k = 0; k < loop.length; ++k) {
      const int rotation = static_cast<int>((static_cast<long>(k) * loop.d) % z);
      for (int r = 0; r < z; ++r) sum[r] ^= gf_mul(g_power, u[(r + rotation) % z]);
      g_power = gf_mul(g_power, loop.g);
    }
    const uint8_t scale = gf_inv(1 ^ gf_pow(loop.g, loop.length));
    parity0.resize(z);
    for (int r = 0; r < z; ++r) parity0[r] = gf_mul(scale, sum[r]);
  }

  // p1 = E^-1 (t1 + C p0)
  Column w = t1;
  add_into(w, apply(c, parity0, z));
  const Column parity1 = solve(e, w, z);

  std::copy(parity0.begin(), parity0.end(), word.begin() + p0 * z);
  std::copy(parity1.begin(), parity1.end(), word.begin() + p1 * z);
  return word;
}

std::vector<uint8_t> encode(const Code& code, const std::vector<uint8_t>& sector) {
  const size_t d = code.data_bytes();
  if (sector.size() + 4 != d) throw std::invalid_argument("sector is not D - 4 bytes");
  std::vector<uint8_t> data = sector;
  const uint32_t crc = crc32c(sector);
  for (int b = 0; b < 4; ++b) data.push_back(static_cast<uint8_t>(crc >> (8 * b)));
  return encode_symbols(code, data_to_symbols(code, data));
}

}  // namespace bgn
