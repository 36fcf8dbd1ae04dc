#include <sstream>
#include <string>

#include "check.h"
#include "ems.h"
#include "hdd.h"

using namespace bgn;

namespace {

// Every entry nonzero, so each symbol has two checks and single errors are correctable.
Code dense_code(std::mt19937_64& rng, int nb, int z) {
  for (;;) {
    Code c = check::random_code(rng, nb, z, true);
    for (int i = 0; i < kLayers; ++i)
      for (int j = 0; j < nb - 2; ++j)
        if (!c.e[i][j].nz)
          c.e[i][j] = Entry{true, static_cast<uint16_t>(rng() % z), static_cast<uint8_t>(1 + rng() % 63)};
    if (check_code(c).empty()) return c;
  }
}

struct Word {
  std::vector<uint8_t> data;   // D bytes, CRC included
  std::vector<uint8_t> sent;   // N symbols
};

Word good_word(std::mt19937_64& rng, const Code& code) {
  Word word;
  const auto sector = check::random_sector(rng, code);
  word.sent = encode(code, sector);
  word.data = symbols_to_data(code, word.sent);
  return word;
}

// A codeword whose data field fails its own CRC.
Word wrong_word(std::mt19937_64& rng, const Code& code) {
  Word word = good_word(rng, code);
  word.data[rng() % (word.data.size() - 4)] ^= static_cast<uint8_t>(1u << (rng() % 8));
  word.sent = encode_symbols(code, data_to_symbols(code, word.data));
  return word;
}

std::vector<uint8_t> with_symbol_errors(std::mt19937_64& rng, const Code& code, std::vector<uint8_t> symbols,
                                        int errors) {
  for (int e = 0; e < errors; ++e) symbols[rng() % code.n()] ^= static_cast<uint8_t>(1 + rng() % 63);
  return symbols;
}

// Soft A marks every bit that differs from the sent word, and a share of the others.
std::vector<uint8_t> weak_plane(std::mt19937_64& rng, const Code& code, const std::vector<uint8_t>& sent,
                                const std::vector<uint8_t>& hard, int weak_percent) {
  const auto sent_plane = symbols_to_plane(sent);
  std::vector<uint8_t> plane(hard.size(), 0);
  for (size_t k = 0; k < 6 * static_cast<size_t>(code.n()); ++k)
    set_bit(plane, k, get_bit(sent_plane, k) != get_bit(hard, k) || static_cast<int>(rng() % 100) < weak_percent);
  return plane;
}

// Flip counts straight from the planes, independent of the decoder.
void expect_flips(const Code& code, const Result& res, const std::vector<uint8_t>& sent,
                  const std::vector<uint8_t>& hard, const char* what) {
  const auto decoded = symbols_to_plane(sent);
  uint32_t flips01 = 0, flips10 = 0;
  for (size_t k = 0; k < 6 * static_cast<size_t>(code.n()); ++k) {
    flips01 += !get_bit(hard, k) && get_bit(decoded, k);
    flips10 += get_bit(hard, k) && !get_bit(decoded, k);
  }
  CHECK(res.flips01 == flips01 && res.flips10 == flips10, "%s: flips %u/%u, planes give %u/%u", what, res.flips01,
        res.flips10, flips01, flips10);
}

void expect_failed(const Result& res, int status, int path, bool crc, const char* what) {
  CHECK(res.status == status && res.path == path && res.crc_flag == crc, "%s: status %d path %d crc %d", what,
        res.status, res.path, res.crc_flag);
  CHECK(res.data.empty() && res.flips01 == 0 && res.flips10 == 0, "%s: data or flips reported", what);
}

const int8_t kGraded[kLlrEntries] = {24, 12, 6, 2, -24, -12, -6, -2, 10, -10};

// SOFT JOBS
void test_soft_jobs() {
  std::mt19937_64 rng(0x534A4F42u);
  const Code code = dense_code(rng, 8, 48);
  Regs regs;
  for (int k = 0; k < kLlrEntries; ++k) regs.llr[0][k] = kGraded[k];

  // correctable
  const Word word = good_word(rng, code);
  const auto hard = symbols_to_plane(with_symbol_errors(rng, code, word.sent, 6));
  const auto soft_a = weak_plane(rng, code, word.sent, hard, 5);
  const auto soft_b = weak_plane(rng, code, word.sent, hard, 50);
  Result res = decode_job(code, regs, true, hard, &soft_a, &soft_b, true);
  CHECK(res.status == kStOkSoft && res.path == kPathSoft && !res.crc_flag && res.iterations >= 1,
        "soft job with 6 errors: status %d, %d iterations", res.status, res.iterations);
  CHECK(res.data == word.data, "soft job data");
  expect_flips(code, res, word.sent, hard, "soft job");

  // no convergence within the budget
  const Word lost = good_word(rng, code);
  const auto noisy = symbols_to_plane(with_symbol_errors(rng, code, lost.sent, code.n() / 3));
  const std::vector<uint8_t> all_weak(noisy.size(), 0xFF);
  regs.ems_max_iter = 5;
  res = decode_job(code, regs, true, noisy, &all_weak, &all_weak, true);
  expect_failed(res, kStUncorrectable, kPathSoft, false, "soft job without convergence");
  CHECK(res.iterations == 5, "soft job without convergence reports the budget: %d", res.iterations);
  regs.ems_max_iter = 8;

  // the hard plane is a codeword with a bad CRC
  const Word wrong = wrong_word(rng, code);
  const auto wrong_plane = symbols_to_plane(wrong.sent);
  const std::vector<uint8_t> none(wrong_plane.size(), 0);
  res = decode_job(code, regs, true, wrong_plane, &none, &none, true);
  expect_failed(res, kStUncorrectable, kPathSoft, true, "soft job on a wrong codeword");
  CHECK(res.iterations == 0, "soft job on a wrong codeword: %d iterations", res.iterations);

  // converges to the wrong codeword from a noisy read of it
  const auto near_wrong = symbols_to_plane(with_symbol_errors(rng, code, wrong.sent, 4));
  const auto near_a = weak_plane(rng, code, wrong.sent, near_wrong, 5);
  res = decode_job(code, regs, true, near_wrong, &near_a, &none, true);
  expect_failed(res, kStUncorrectable, kPathSoft, true, "soft job converging to a wrong codeword");
  CHECK(res.iterations >= 1, "soft job converging to a wrong codeword: %d iterations", res.iterations);

  // early stop disabled: the whole budget, even on a clean word
  regs.early_stop_disable = true;
  regs.ems_max_iter = 2;
  const auto clean = symbols_to_plane(word.sent);
  res = decode_job(code, regs, true, clean, &none, &none, true);
  CHECK(res.status == kStOkSoft && res.iterations == 2 && res.data == word.data, "clean soft job without early stop");
  res = decode_job(code, regs, true, wrong_plane, &none, &none, true);
  expect_failed(res, kStUncorrectable, kPathSoft, true, "wrong codeword without early stop");
  CHECK(res.iterations == 2, "wrong codeword without early stop: %d iterations", res.iterations);
}

// FALLBACK JOBS
void test_fallback_jobs() {
  std::mt19937_64 rng(0x46414C4Cu);
  const Code code = dense_code(rng, 8, 48);
  Regs regs;

  // fast path fails and the hard-input EMS decode succeeds, with the EMS iteration count
  bool found = false;
  for (int attempt = 0; attempt < 200 && !found; ++attempt) {
    const Word word = good_word(rng, code);
    const auto received = with_symbol_errors(rng, code, word.sent, 3 + attempt % 8);
    const HddResult fast = hdd_decode(code, received, regs.hdd_max_iter, true);
    if (fast.converged) continue;
    const auto hard = symbols_to_plane(received);
    const Result res = decode_job(code, regs, false, hard, nullptr, nullptr, true);
    if (res.status != kStOkSoft) continue;
    found = true;
    const EmsResult ems = ems_decode(code, job_bit_llrs(code, regs, 0, false, hard, nullptr, nullptr),
                                     regs.ems_max_iter, true);
    CHECK(res.path == kPathSoft && !res.crc_flag && res.iterations == ems.iterations,
          "fallback success: path %d, %d iterations, EMS ran %d", res.path, res.iterations, ems.iterations);
    CHECK(res.data == word.data, "fallback data");
    expect_flips(code, res, word.sent, hard, "fallback");
  }
  CHECK(found, "no word found that only the fallback corrects");

  // both decoders fail
  const Word lost = good_word(rng, code);
  const auto noisy = symbols_to_plane(with_symbol_errors(rng, code, lost.sent, code.n() / 3));
  regs.ems_max_iter = 3;
  Result res = decode_job(code, regs, false, noisy, nullptr, nullptr, true);
  expect_failed(res, kStReread, kPathSoft, false, "fallback without convergence");
  CHECK(res.iterations == 3, "fallback without convergence reports the EMS budget: %d", res.iterations);
  regs.fallback_enable = false;
  res = decode_job(code, regs, false, noisy, nullptr, nullptr, true);
  expect_failed(res, kStReread, kPathFast, false, "fallback disabled");
  CHECK(res.iterations == regs.hdd_max_iter, "fallback disabled reports the fast budget: %d", res.iterations);
  regs.fallback_enable = true;

  // a wrong codeword passes the fast path's syndrome, fails its CRC and ends at once on the soft path
  const Word wrong = wrong_word(rng, code);
  const auto wrong_plane = symbols_to_plane(wrong.sent);
  res = decode_job(code, regs, false, wrong_plane, nullptr, nullptr, true);
  expect_failed(res, kStUncorrectable, kPathSoft, true, "fallback of a wrong codeword");
  CHECK(res.iterations == 0, "fallback of a wrong codeword: %d iterations", res.iterations);

  // the same with an inverted hard-input table, which does not change the outcome
  Regs inverted = regs;
  inverted.llr[0][8] = -12;
  inverted.llr[0][9] = 12;
  res = decode_job(code, inverted, false, wrong_plane, nullptr, nullptr, true);
  expect_failed(res, kStUncorrectable, kPathSoft, true, "fallback of a wrong codeword, inverted table");
  CHECK(res.iterations == 0, "fallback of a wrong codeword, inverted table: %d iterations", res.iterations);

  // early stop disabled: both decoders run their budgets
  regs.early_stop_disable = true;
  regs.hdd_max_iter = 4;
  res = decode_job(code, regs, false, wrong_plane, nullptr, nullptr, true);
  expect_failed(res, kStUncorrectable, kPathSoft, true, "fallback of a wrong codeword without early stop");
  CHECK(res.iterations == 3, "fallback without early stop reports the EMS budget: %d", res.iterations);
}

// Demapped decisions that form a codeword while the hard plane does not: the first stop test is at
// the end of iteration 1.
void test_first_stop_test() {
  std::mt19937_64 rng(0x53544F50u);
  const Code code = dense_code(rng, 6, 40);
  Regs regs;
  const int8_t table[kLlrEntries] = {12, 12, -4, -4, -12, -12, 4, 4, 12, -12};
  for (int k = 0; k < kLlrEntries; ++k) regs.llr[0][k] = table[k];

  const Word word = good_word(rng, code);
  const auto hard = symbols_to_plane(with_symbol_errors(rng, code, word.sent, 3));
  const auto sent_plane = symbols_to_plane(word.sent);
  std::vector<uint8_t> soft_a(hard.size(), 0);
  for (size_t k = 0; k < 6 * static_cast<size_t>(code.n()); ++k)
    set_bit(soft_a, k, get_bit(sent_plane, k) != get_bit(hard, k));
  const std::vector<uint8_t> soft_b(hard.size(), 0);
  CHECK(!is_codeword(code, plane_to_symbols(code, hard)), "the hard plane must not be a codeword");
  const auto llrs = job_bit_llrs(code, regs, 0, true, hard, &soft_a, &soft_b);
  std::vector<uint8_t> demapped(code.n());
  for (int n = 0; n < code.n(); ++n) demapped[n] = ems_demap(llrs[n]).msg[0].sym;
  CHECK(demapped == word.sent, "the demapped decisions must be the sent codeword");

  const Result res = decode_job(code, regs, true, hard, &soft_a, &soft_b, true);
  CHECK(res.status == kStOkSoft && res.iterations >= 1, "inverted weak levels: status %d after %d iterations",
        res.status, res.iterations);
  CHECK(res.data == word.data, "inverted weak levels: data");
}

// Early stop at the end of layer 0 where layer 1 would change a decision, from the stored case. The
// job must report the codeword of the boundary.
void test_layer_zero_stop() {
  std::istringstream in(check::read_text("dv/tests/cases/early_stop_layer0.txt"));
  const Code& code = default_code();
  uint64_t seed = 0;
  std::vector<size_t> flips;
  for (std::string key; in >> key;) {
    if (key == "sector_seed") in >> seed;
    if (key == "flips")
      for (size_t k; in >> k;) flips.push_back(k);
  }
  CHECK(seed && !flips.empty(), "dv/tests/cases/early_stop_layer0.txt missing or empty");
  if (!seed || flips.empty()) return;

  std::mt19937_64 rng(seed);
  std::vector<uint8_t> sector(code.data_bytes() - 4);
  for (auto& byte : sector) byte = static_cast<uint8_t>(rng());
  const auto sent = encode(code, sector);
  auto hard = symbols_to_plane(sent);
  for (size_t k : flips) set_bit(hard, k, !get_bit(hard, k));

  Regs regs;
  const auto llrs = job_bit_llrs(code, regs, 0, false, hard, nullptr, nullptr);
  const EmsResult stop = ems_decode(code, llrs, regs.ems_max_iter, true);
  const EmsResult whole = ems_decode(code, llrs, stop.iterations, false);
  CHECK(stop.converged && stop.iterations >= 2 && whole.decisions != stop.decisions,
        "stored case no longer stops at layer 0 with a later change (%d iterations)", stop.iterations);

  const std::vector<uint8_t> none(hard.size(), 0);
  const Result res = decode_job(code, regs, true, hard, &none, &none, true);
  CHECK(res.status == kStOkSoft && res.iterations == stop.iterations && res.data == symbols_to_data(code, sent),
        "layer 0 stop: status %d after %d iterations", res.status, res.iterations);
  CHECK(res.decisions == stop.decisions && is_codeword(code, res.decisions), "layer 0 stop: decisions");
}

}  // namespace

int main() {
  test_soft_jobs();
  test_fallback_jobs();
  test_first_stop_test();
  test_layer_zero_stop();
  return check::finish();
}
