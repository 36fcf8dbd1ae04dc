#include <cstring>

#include "check.h"

using namespace bgn;

// Shift-and-add product with reduction by x^6 + x + 1, kept apart from gf64.h.
static unsigned slow_mul(unsigned a, unsigned b) {
  unsigned product = 0;
  for (int i = 0; i < 6; ++i)
    if ((b >> i) & 1) product ^= a << i;
  for (int bit = 10; bit >= 6; --bit)
    if ((product >> bit) & 1) product ^= 0x43u << (bit - 6);
  return product;
}

static void test_crc() {
  const char* text = "123456789";
  CHECK(crc32c(reinterpret_cast<const uint8_t*>(text), std::strlen(text)) == 0xE3069283u, "CRC-32C check value");
  CHECK(crc32c(nullptr, 0) == 0x00000000u, "CRC-32C of nothing");

  // iSCSI test vectors of 32 bytes
  std::vector<uint8_t> zeros(32, 0x00), ones(32, 0xFF), ramp(32);
  for (int i = 0; i < 32; ++i) ramp[i] = static_cast<uint8_t>(i);
  CHECK(crc32c(zeros) == 0x8A9136AAu, "32 zero bytes: %08x", crc32c(zeros));
  CHECK(crc32c(ones) == 0x62A8AB43u, "32 0xFF bytes: %08x", crc32c(ones));
  CHECK(crc32c(ramp) == 0x46DD794Eu, "32 ascending bytes: %08x", crc32c(ramp));

  // stored little endian after the body
  std::vector<uint8_t> data(ramp);
  const uint32_t crc = crc32c(ramp);
  for (int b = 0; b < 4; ++b) data.push_back(static_cast<uint8_t>(crc >> (8 * b)));
  CHECK(data_crc_ok(data), "appended CRC accepted");
  data[5] ^= 0x10;
  CHECK(!data_crc_ok(data), "corrupted body refused");
}

static void test_gf() {
  const GfTables& t = gf_tables();
  CHECK(t.exp[0] == 1 && t.exp[1] == 2 && t.exp[5] == 32, "low powers of alpha");
  CHECK(t.exp[6] == 3, "alpha^6 = alpha + 1, got %d", t.exp[6]);
  CHECK(t.exp[7] == 6 && t.exp[62] == 33, "alpha^7 and alpha^62");
  CHECK(gf_inv(2) == 33 && gf_inv(1) == 1, "inverse of alpha");
  CHECK(gf_mul(32, 2) == 3, "alpha^5 * alpha");

  bool seen[64] = {};
  for (int i = 0; i < 63; ++i) seen[t.exp[i]] = true;
  int distinct = 0;
  for (int v = 1; v < 64; ++v) distinct += seen[v];
  CHECK(distinct == 63 && !seen[0], "alpha is primitive");

  int mismatches = 0;
  for (unsigned a = 0; a < 64; ++a)
    for (unsigned b = 0; b < 64; ++b) mismatches += gf_mul(a, b) != slow_mul(a, b);
  CHECK(mismatches == 0, "%d products differ from shift-and-add", mismatches);
  int bad_inverse = 0;
  for (unsigned a = 1; a < 64; ++a) bad_inverse += slow_mul(a, gf_inv(a)) != 1;
  CHECK(bad_inverse == 0, "%d inverses wrong", bad_inverse);
  CHECK(gf_pow(2, 63) == 1 && gf_pow(2, 21) != 1 && gf_pow(2, 9) != 1, "order of alpha is 63");
}

static void test_packing() {
  std::mt19937_64 rng(0x5041434Bu);

  // default code has no pad bits, Z = 33 with Nb = 3 has six
  const Code small = check::random_code(rng, 3, 33, false);
  for (const Code* c : {&default_code(), &small}) {
    std::vector<uint8_t> symbols(c->n());
    for (auto& s : symbols) s = static_cast<uint8_t>(rng() & 63);
    const auto plane = symbols_to_plane(symbols);
    CHECK(plane.size() == plane_bytes(*c), "plane size");
    CHECK(plane_to_symbols(*c, plane) == symbols, "plane round trip");
    CHECK(get_bit(plane, 6 * 7 + 2) == ((symbols[7] >> 2) & 1), "bit 6n + i is bit i of symbol n");

    const auto data = check::random_bytes(rng, c->data_bytes());
    const auto data_symbols = data_to_symbols(*c, data);
    CHECK(static_cast<int>(data_symbols.size()) == c->k(), "K data symbols");
    std::vector<uint8_t> word(data_symbols);
    word.resize(c->n(), 0);
    CHECK(symbols_to_data(*c, word) == data, "data round trip");
    const int pad = 6 * c->k() - 8 * c->data_bytes();
    int pad_set = 0;
    for (int k = 8 * c->data_bytes(); k < 6 * c->k(); ++k) pad_set += (data_symbols[k / 6] >> (k % 6)) & 1;
    CHECK(pad_set == 0, "pad bits zero (%d pad bits)", pad);
  }
  CHECK(default_code().data_bytes() == 4320, "D on the default code");
  CHECK(small.data_bytes() == 24, "D for Z = 33, Nb = 3");

  // first data byte holds stream bits 0..7: symbol 0 and the low two bits of symbol 1
  std::vector<uint8_t> word(default_code().n(), 0);
  word[0] = 0x2D;
  word[1] = 0x3E;
  CHECK(symbols_to_data(default_code(), word)[0] == (0x2D | ((0x3E & 3) << 6)), "byte order");
  CHECK(symbols_to_data(default_code(), word)[1] == (0x3E >> 2), "second byte");
}

int main() {
  test_crc();
  test_gf();
  test_packing();
  return check::finish();
}
