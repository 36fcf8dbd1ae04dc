#include "check.h"

using namespace bgn;

static Code staircase_weight_one() {
  Code c;
  c.nb = 3;
  c.z = 32;
  c.e[0][0] = Entry{true, 4, 6};
  c.e[0][1] = Entry{true, 11, 9};
  c.e[1][1] = Entry{true, 2, 13};
  c.e[1][2] = Entry{true, 20, 17};
  return c;
}

static std::vector<uint8_t> with_crc(const std::vector<uint8_t>& sector) {
  std::vector<uint8_t> data = sector;
  const uint32_t crc = crc32c(sector);
  for (int b = 0; b < 4; ++b) data.push_back(static_cast<uint8_t>(crc >> (8 * b)));
  return data;
}

static Result hard_job(const Code& code, const Regs& regs, const std::vector<uint8_t>& word, bool soft_engine) {
  return decode_job(code, regs, false, symbols_to_plane(word), nullptr, nullptr, soft_engine);
}

static void test_fast_path() {
  const Code& code = default_code();
  std::mt19937_64 rng(0x4A4F4246u);
  const auto sector = check::random_sector(rng, code);
  const auto sent = encode(code, sector);
  Regs regs;

  Result res = hard_job(code, regs, sent, false);
  CHECK(res.status == kStOkFast && res.path == kPathFast && res.iterations == 0 && !res.crc_flag, "clean word");
  CHECK(res.data == with_crc(sector) && res.flips01 == 0 && res.flips10 == 0, "clean word data and flips");

  // one symbol error on bits 0 and 3
  std::vector<uint8_t> received = sent;
  const int n = 17 * 192 + 99;
  received[n] ^= 0x09;
  const int bit0 = sent[n] & 1, bit3 = (sent[n] >> 3) & 1;
  res = hard_job(code, regs, received, false);
  CHECK(res.status == kStOkFast && res.iterations == 1, "single error: status %d after %d", res.status, res.iterations);
  CHECK(res.flips01 == static_cast<uint32_t>(bit0 + bit3) && res.flips10 == static_cast<uint32_t>(2 - bit0 - bit3),
        "flips %u/%u", res.flips01, res.flips10);

  regs.early_stop_disable = true;
  regs.hdd_max_iter = 5;
  res = hard_job(code, regs, sent, false);
  CHECK(res.status == kStOkFast && res.iterations == 5, "early stop disabled: %d iterations", res.iterations);
  res = hard_job(code, regs, received, false);
  CHECK(res.status == kStOkFast && res.iterations == 5 && res.flips01 + res.flips10 == 2, "one error, 5 iterations");

  // no convergence, fallback disabled
  regs = Regs();
  regs.fallback_enable = false;
  received = sent;
  for (int k = 0; k < 300; ++k) received[rng() % code.n()] ^= static_cast<uint8_t>(1 + rng() % 63);
  res = hard_job(code, regs, received, true);
  CHECK(res.status == kStReread && res.path == kPathFast && res.iterations == 16 && !res.crc_flag, "REREAD");
  CHECK(res.data.empty() && res.flips01 == 0 && res.flips10 == 0, "REREAD carries no data or flips");
  regs.fallback_enable = true;
  res = hard_job(code, regs, received, false);
  CHECK(res.status == kStReread && res.path == kPathFast, "no soft engine: fallback treated as disabled");
}

static void test_erased() {
  const Code& code = default_code();
  Regs regs;
  std::vector<uint8_t> plane(plane_bytes(code), 0xFF);
  Result res = decode_job(code, regs, false, plane, nullptr, nullptr, false);
  CHECK(res.status == kStErased && res.path == kPathFast && res.iterations == 0 && res.data.empty(), "all ones");
  res = decode_job(code, regs, true, plane, &plane, &plane, true);
  CHECK(res.status == kStErased && res.path == kPathSoft && res.data.empty(), "all ones, soft job");

  // threshold is inclusive
  for (int k = 0; k < regs.erased_threshold; ++k) set_bit(plane, 97 * k + 5, 0);
  CHECK(zero_bits(code, plane) == regs.erased_threshold, "zero count");
  res = decode_job(code, regs, false, plane, nullptr, nullptr, false);
  CHECK(res.status == kStErased, "zero count equal to the threshold");
  set_bit(plane, 36000, 0);
  res = decode_job(code, regs, false, plane, nullptr, nullptr, false);
  CHECK(res.status != kStErased, "one zero above the threshold is decoded");
  regs.erased_threshold = 65;
  res = decode_job(code, regs, false, plane, nullptr, nullptr, false);
  CHECK(res.status == kStErased, "threshold raised to 65");

  // pad bits of the last byte do not count: Z = 33, Nb = 3 has 594 bits in 75 bytes
  std::mt19937_64 rng(0x50414453u);
  const Code small = check::random_code(rng, 3, 33, false);
  std::vector<uint8_t> ones = symbols_to_plane(std::vector<uint8_t>(small.n(), 63));
  CHECK(ones.size() == 75 && ones.back() == 0x03, "plane padding");
  CHECK(zero_bits(small, ones) == 0, "pad bits excluded");
  regs.erased_threshold = 0;
  res = decode_job(small, regs, false, ones, nullptr, nullptr, false);
  CHECK(res.status == kStErased, "threshold 0 with every codeword bit set");
}

static void test_crc_mismatch() {
  const Code& code = default_code();
  std::mt19937_64 rng(0x43524346u);
  std::vector<uint8_t> data = with_crc(check::random_sector(rng, code));
  data[code.data_bytes() - 1] ^= 0x80;
  const auto wrong = encode_symbols(code, data_to_symbols(code, data));
  CHECK(is_codeword(code, wrong), "CRC-failing word is a codeword");

  Regs regs;
  regs.fallback_enable = false;
  Result res = hard_job(code, regs, wrong, true);
  CHECK(res.status == kStUncorrectable && res.crc_flag && res.path == kPathFast && res.iterations == 0,
        "codeword with a bad CRC: status %d", res.status);
  CHECK(res.data.empty() && res.flips01 == 0 && res.flips10 == 0, "no data or flips after a CRC mismatch");

  std::vector<uint8_t> received = wrong;
  received[2 * 192 + 3] ^= 0x30;
  regs.fallback_enable = true;
  res = hard_job(code, regs, received, false);
  CHECK(res.status == kStUncorrectable && res.crc_flag && res.iterations == 1, "converged to a bad-CRC codeword");

#if __has_include("ems.h")
  res = hard_job(code, regs, wrong, true);
  CHECK(res.status == kStUncorrectable && res.crc_flag && res.path == kPathSoft, "fallback keeps the CRC mismatch");
#endif
}

static void test_code_and_pad() {
  Code bad = default_code();
  bad.e[0][3].coef = 0;
  Regs regs;
  const std::vector<uint8_t> plane(plane_bytes(default_code()), 0);
  Result res = decode_job(bad, regs, false, plane, nullptr, nullptr, false);
  CHECK(res.status == kStCodeError && res.path == kPathParser, "illegal code");

  bool threw = false;
  try {
    decode_job(default_code(), regs, true, plane, &plane, &plane, false);
  } catch (const std::logic_error&) {
    threw = true;
  }
  CHECK(threw, "soft job without a soft engine is refused");

  // D = 24 with six pad bits
  std::mt19937_64 rng(0x5A333321u);
  const Code small = check::random_code(rng, 3, 33, true);
  const auto sector = check::random_sector(rng, small);
  CHECK(sector.size() == 20, "sector of the Z = 33 code");
  res = hard_job(small, regs, encode(small, sector), false);
  CHECK(res.status == kStOkFast && res.data == with_crc(sector), "Z = 33 decode");
}

static void test_completion_word() {
  Result res;
  res.status = kStUncorrectable;
  res.path = kPathSoft;
  res.crc_flag = true;
  res.iterations = 16;
  res.flips01 = 0x1234;
  res.flips10 = 0xABCD;
  const uint64_t word = completion_word(0x1F, res);
  CHECK(word == (0x1Full | 5ull << 8 | 2ull << 12 | 1ull << 14 | 16ull << 16 | 0x1234ull << 24 | 0xABCDull << 40),
        "completion word %016llx", static_cast<unsigned long long>(word));
}

#if __has_include("ems.h")
// A single error in a weight-1 column defeats the fast path but not the soft engine.
static void test_soft_outcomes() {
  const Code code = staircase_weight_one();
  std::mt19937_64 rng(0x534F4654u);
  const auto sector = check::random_sector(rng, code);
  const auto sent = encode(code, sector);
  std::vector<uint8_t> received = sent;
  received[7] ^= 0x01;
  Regs regs;

  Result res = hard_job(code, regs, received, true);
  CHECK(res.status == kStOkSoft && res.path == kPathSoft && res.iterations >= 1, "fallback: status %d", res.status);
  CHECK(res.data == with_crc(sector) && res.flips01 + res.flips10 == 1, "fallback data and flips");

  const std::vector<uint8_t> hard = symbols_to_plane(sent);
  const std::vector<uint8_t> strong(hard.size(), 0xFF);
  res = decode_job(code, regs, true, hard, &strong, &strong, true);
  CHECK(res.status == kStOkSoft && res.path == kPathSoft && res.iterations == 0, "clean soft job, 0 iterations");
  regs.early_stop_disable = true;
  regs.ems_max_iter = 3;
  res = decode_job(code, regs, true, hard, &strong, &strong, true);
  CHECK(res.status == kStOkSoft && res.iterations == 3, "clean soft job without early stop: %d", res.iterations);
}
#endif

int main() {
  test_fast_path();
  test_erased();
  test_crc_mismatch();
  test_code_and_pad();
  test_completion_word();
#if __has_include("ems.h")
  test_soft_outcomes();
#endif
  return check::finish();
}
