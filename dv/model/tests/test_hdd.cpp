#include "check.h"
#include "hdd.h"

using namespace bgn;

static Code make_code(int nb, int z, const std::vector<std::array<int, 4>>& entries) {
  Code c;
  c.nb = nb;
  c.z = z;
  for (const auto& e : entries) c.e[e[0]][e[1]] = Entry{true, static_cast<uint16_t>(e[2]), static_cast<uint8_t>(e[3])};
  return c;
}

static bool all_zero(const std::vector<uint8_t>& s) {
  for (uint8_t v : s)
    if (v) return false;
  return true;
}

// Second implementation of the fast path: votes are scattered from the checks,
// the a = 0 symbols are gathered per check afterwards and the decision table
// is written as a chain of (a, v0 == v1, r, counts) tests.
static HddResult reference_hdd(const Code& code, const std::vector<uint8_t>& hard, int max_iter, bool early_stop) {
  const int z = code.z;
  HddResult res;
  res.decisions = hard;
  res.reliability.assign(code.n(), 1);
  res.counts.assign(kLayers * z, 0);
  std::vector<uint8_t> s = syndrome(code, res.decisions);
  if (early_stop && all_zero(s)) {
    res.converged = true;
    return res;
  }
  for (int t = 1; t <= max_iter; ++t) {
    std::vector<uint8_t> votes[kLayers] = {res.decisions, res.decisions};
    std::vector<int> seen[kLayers] = {std::vector<int>(code.n(), 0), std::vector<int>(code.n(), 0)};
    for (int i = 0; i < kLayers; ++i)
      for (int j = 0; j < code.nb; ++j) {
        if (!code.e[i][j].nz) continue;
        for (int r = 0; r < z; ++r) {
          const int n = code.symbol(i, j, r);
          votes[i][n] = res.decisions[n] ^ gf_div(s[i * z + r], code.e[i][j].coef);
          seen[i][n] = res.counts[i * z + r];
        }
      }
    std::vector<uint8_t> counts(kLayers * z, 0);
    for (int i = 0; i < kLayers; ++i)
      for (int j = 0; j < code.nb; ++j) {
        if (!code.e[i][j].nz) continue;
        for (int r = 0; r < z; ++r) {
          const int n = code.symbol(i, j, r);
          if (votes[0][n] != res.decisions[n] && votes[1][n] != res.decisions[n] && counts[i * z + r] < 2)
            ++counts[i * z + r];
        }
      }
    for (int n = 0; n < code.n(); ++n) {
      const uint8_t d = res.decisions[n], v0 = votes[0][n], v1 = votes[1][n];
      const int r = res.reliability[n], k0 = seen[0][n], k1 = seen[1][n];
      const int a = (v0 == d) + (v1 == d);
      if (a == 2) {
        res.reliability[n] = r == 3 ? 3 : r + 1;
      } else if (a == 1 && r == 0 && v0 != d && k0 == 0) {
        res.decisions[n] = v0;
      } else if (a == 1 && r == 0 && v1 != d && k1 == 0) {
        res.decisions[n] = v1;
      } else if (a == 1) {
        res.reliability[n] = r ? r - 1 : 0;
      } else if (v0 == v1 && r <= 1) {
        res.decisions[n] = v0;
        res.reliability[n] = 0;
      } else if (v0 == v1) {
        res.reliability[n] = r - 2;
      } else if (k0 == 1 && k1 == 2) {
        res.decisions[n] = v0;
        res.reliability[n] = 0;
      } else if (k1 == 1 && k0 == 2) {
        res.decisions[n] = v1;
        res.reliability[n] = 0;
      } else {
        res.reliability[n] = r ? r - 1 : 0;
      }
    }
    res.counts = counts;
    s = syndrome(code, res.decisions);
    res.iterations = t;
    if (all_zero(s) && (early_stop || t == max_iter)) {
      res.converged = true;
      break;
    }
  }
  return res;
}

static std::vector<uint8_t> random_word(std::mt19937_64& rng, const Code& code) {
  return encode(code, check::random_sector(rng, code));
}

// WEIGHT-2 COLUMNS, ONE ERROR
// Nb = 3, Z = 32, full form. Symbol 10 of column 0 sits in check 10 of layer 0
// (with symbols 47 and 83) and check 7 of layer 1 (with symbols 56 and 65).
// Iteration 1: both votes of symbol 10 equal the sent value, r = 1, so it is
// corrected with r = 0. The four neighbours see a = 1 with r = 1 and keep
// their decision with r = 0. Every other symbol sees a = 2 and goes to r = 2.
// The syndrome is then zero: converged after 1 iteration.
static void test_single_error_by_hand() {
  const Code code = make_code(3, 32, {{0, 0, 0, 1}, {0, 1, 5, 2}, {0, 2, 9, 3}, {1, 0, 3, 4}, {1, 1, 17, 5}, {1, 2, 26, 7}});
  CHECK(check_code(code).empty(), "hand code refused: %s", check_code(code).c_str());
  std::mt19937_64 rng(0x48414E44u);
  const std::vector<uint8_t> sent = random_word(rng, code);
  std::vector<uint8_t> received = sent;
  received[10] ^= 0x15;

  const HddResult res = hdd_decode(code, received, 16, true);
  CHECK(res.converged && res.iterations == 1, "converged %d after %d iterations", res.converged, res.iterations);
  CHECK(res.decisions == sent, "decisions differ from the sent word");
  int wrong_rel = 0;
  for (int n = 0; n < code.n(); ++n) {
    const bool neighbour = n == 10 || n == 47 || n == 83 || n == 56 || n == 65;
    wrong_rel += res.reliability[n] != (neighbour ? 0 : 2);
  }
  CHECK(wrong_rel == 0, "%d reliabilities differ from the hand trace", wrong_rel);
}

// WEIGHT-1 DATA COLUMN, ONE ERROR
// Staircase, Nb = 3, Z = 32; column 0 is in layer 0 only and both layers have
// degree 2. An error e on symbol 7 of column 0 lies in layer-0 check 3 with
// symbol m = 32 + 14 of p0. Iteration 1: both see a = 1 with r = 1, so nothing
// changes. Iteration 2: both have r = 0 and flip, which moves the error to m
// as f = e h_00 / h_01. Iteration 3: m sees two equal votes and is corrected,
// while symbol 7 flips back. m was then the one a = 0 symbol of check 3, so in
// iteration 4 neither symbol acts on that check's vote and nothing changes.
// Iteration 5 repeats iteration 2, so the pattern has period 3 and the decode
// never converges.
static void test_weight_one_oscillation() {
  const Code code = make_code(3, 32, {{0, 0, 4, 6}, {0, 1, 11, 9}, {1, 1, 2, 13}, {1, 2, 20, 17}});
  CHECK(check_code(code).empty(), "staircase hand code refused: %s", check_code(code).c_str());
  std::mt19937_64 rng(0x4F534349u);
  const std::vector<uint8_t> sent = random_word(rng, code);
  const uint8_t e = 0x2B;
  std::vector<uint8_t> received = sent;
  received[7] ^= e;
  const int m = 32 + (7 - 4 + 11);
  const uint8_t f = gf_div(gf_mul(e, 6), 9);

  std::vector<uint8_t> moved = sent;
  moved[m] ^= f;
  for (int budget : {1, 2, 3, 4, 5, 6, 15, 16}) {
    const HddResult res = hdd_decode(code, received, budget, true);
    CHECK(!res.converged && res.iterations == budget, "budget %d: converged %d after %d", budget, res.converged,
          res.iterations);
    const std::vector<uint8_t>& expected = budget % 3 == 2 ? moved : received;
    CHECK(res.decisions == expected, "budget %d: decisions differ from the hand trace", budget);
  }
  const HddResult res = hdd_decode(code, received, 3, true);
  CHECK(res.reliability[7] == 0 && res.reliability[m] == 0, "oscillating symbols at r = 0");
  CHECK(res.reliability[64 + (m - 32 - 2 + 20) % 32] == 2, "layer-1 partner of m at r = 2");
  int other_counts = 0;
  for (int k = 0; k < 64; ++k) other_counts += k != 3 && k != 32 + (m - 32 - 2 + 32) % 32 && res.counts[k] != 0;
  CHECK(res.counts[3] == 1 && res.counts[32 + (m - 32 - 2 + 32) % 32] == 1 && other_counts == 0,
        "m alone counted in both its checks after iteration 3");
}

static void test_default_code_errors() {
  const Code& code = default_code();
  std::mt19937_64 rng(0x44454641u);
  const std::vector<uint8_t> sent = random_word(rng, code);

  HddResult res = hdd_decode(code, sent, 16, true);
  CHECK(res.converged && res.iterations == 0 && res.decisions == sent, "codeword: 0 iterations");

  std::vector<uint8_t> received = sent;
  received[5 * 192 + 40] ^= 0x01;
  res = hdd_decode(code, received, 16, true);
  CHECK(res.converged && res.iterations == 1 && res.decisions == sent, "one error: %d iterations", res.iterations);

  // two errors in different checks of both layers
  const int n1 = 3 * 192 + 17, n2 = 20 * 192 + 150;
  bool share = false;
  for (int i = 0; i < kLayers; ++i) {
    const int q1 = (17 - code.e[i][3].shift + 192) % 192, q2 = (150 - code.e[i][20].shift + 192) % 192;
    share |= q1 == q2;
  }
  CHECK(!share, "directed double error must not share a check");
  received = sent;
  received[n1] ^= 0x3F;
  received[n2] ^= 0x20;
  res = hdd_decode(code, received, 16, true);
  CHECK(res.converged && res.iterations == 1 && res.decisions == sent, "two errors: %d iterations", res.iterations);
}

// TWO ERRORS IN ONE CHECK, BY HAND
// Symbols of columns 4 and 9 in layer-0 check 10 of the default code. Iteration
// 1 runs without counts: both wrong symbols see two different wrong votes and
// every clean symbol of the three unsatisfied checks sees one, so all of them
// drop to r = 0 and nothing flips. Check 10 counts both wrong symbols and
// their layer-1 checks count one each. Iteration 2: each wrong symbol takes the
// vote of its layer-1 check, and the clean symbols ignore the vote of check 10.
static void test_shared_check_by_hand() {
  const Code& code = default_code();
  const int z = code.z;
  std::mt19937_64 rng(0x50414952u);
  const std::vector<uint8_t> sent = random_word(rng, code);
  const int first = code.symbol(0, 4, 10), second = code.symbol(0, 9, 10);
  const uint8_t first_error = 0x15, second_error = 0x2A;
  CHECK(gf_mul(code.e[0][4].coef, first_error) != gf_mul(code.e[0][9].coef, second_error),
        "hand pair must not cancel in check 10");
  std::vector<uint8_t> decisions = sent;
  decisions[first] ^= first_error;
  decisions[second] ^= second_error;
  const int row_first = ((first % z) - code.e[1][4].shift + z) % z;
  const int row_second = ((second % z) - code.e[1][9].shift + z) % z;

  std::vector<uint8_t> reliability(code.n(), kHddRelInit);
  std::vector<uint8_t> counts(kLayers * z, 0);
  std::vector<uint8_t> s = syndrome(code, decisions);
  const std::vector<uint8_t> received = decisions;
  hdd_iteration(code, s, counts, decisions, reliability);
  CHECK(decisions == received, "iteration 1 flips nothing");
  int wrong_rel = 0;
  for (int n = 0; n < code.n(); ++n) {
    const int j = n / z, c = n % z;
    bool touched = false;
    for (int i = 0; i < kLayers; ++i) {
      const int row = (c - code.e[i][j].shift + z) % z;
      touched |= (i == 0 && row == 10) || (i == 1 && (row == row_first || row == row_second));
    }
    wrong_rel += reliability[n] != (touched ? 0 : 2);
  }
  CHECK(wrong_rel == 0, "%d reliabilities differ from the hand trace after iteration 1", wrong_rel);
  int wrong_counts = 0;
  for (int k = 0; k < kLayers * z; ++k) {
    const int expected = k == 10 ? 2 : (k == z + row_first || k == z + row_second) ? 1 : 0;
    wrong_counts += counts[k] != expected;
  }
  CHECK(wrong_counts == 0, "%d check counts differ from the hand trace after iteration 1", wrong_counts);

  s = syndrome(code, decisions);
  hdd_iteration(code, s, counts, decisions, reliability);
  CHECK(decisions == sent, "iteration 2 corrects both symbols and nothing else");
  CHECK(reliability[first] == 0 && reliability[second] == 0, "corrected symbols at r = 0");
}

// TWO ERRORS IN ONE CHECK, RANDOM
// Pairs whose errors cancel in the shared check (h1 e1 = h2 e2, one value pair
// in 63) are skipped. That check is then satisfied, and each wrong symbol is
// the one wrong symbol of an unsatisfied check in which every symbol sees the
// same votes, so no rule of the decoder can tell it from its neighbours.
static void test_shared_check_pairs() {
  const Code& code = default_code();
  std::mt19937_64 rng(0x53484152u);
  const std::vector<uint8_t> sent = random_word(rng, code);
  int decoded = 0, failed = 0, cancelled = 0, slow = 0;
  for (int trial = 0; trial < 4000; ++trial) {
    const int layer = static_cast<int>(rng() % kLayers);
    const int row = static_cast<int>(rng() % code.z);
    const int first_col = static_cast<int>(rng() % code.nb);
    int second_col = static_cast<int>(rng() % (code.nb - 1));
    second_col += second_col >= first_col;
    const uint8_t first_error = static_cast<uint8_t>(1 + rng() % 63);
    const uint8_t second_error = static_cast<uint8_t>(1 + rng() % 63);
    if (gf_mul(code.e[layer][first_col].coef, first_error) == gf_mul(code.e[layer][second_col].coef, second_error)) {
      ++cancelled;
      continue;
    }
    std::vector<uint8_t> received = sent;
    received[code.symbol(layer, first_col, row)] ^= first_error;
    received[code.symbol(layer, second_col, row)] ^= second_error;
    const HddResult res = hdd_decode(code, received, 16, true);
    if (res.converged && res.decisions == sent) {
      ++decoded;
      slow += res.iterations != 2;
    } else {
      ++failed;
      if (failed <= 5)
        std::printf("pair layer %d row %d columns %d and %d, errors %02x and %02x: converged %d after %d\n", layer, row,
                    first_col, second_col, first_error, second_error, res.converged, res.iterations);
    }
  }
  std::printf("shared-check pairs: %d decoded, %d failed, %d cancelling pairs skipped\n", decoded, failed, cancelled);
  CHECK(failed == 0, "%d of %d shared-check pairs not decoded", failed, decoded + failed);
  CHECK(slow == 0, "%d shared-check pairs took other than 2 iterations", slow);
  CHECK(decoded > 3800, "too few pairs run (%d)", decoded);
}

// ONE ERROR IN EVERY BLOCK COLUMN
static void test_single_errors_every_column() {
  const Code& code = default_code();
  std::mt19937_64 rng(0x53494E47u);
  const std::vector<uint8_t> sent = random_word(rng, code);
  int wrong = 0, runs = 0;
  for (int j = 0; j < code.nb; ++j)
    for (int trial = 0; trial < 8; ++trial) {
      std::vector<uint8_t> received = sent;
      received[j * code.z + static_cast<int>(rng() % code.z)] ^= static_cast<uint8_t>(1 + rng() % 63);
      const HddResult res = hdd_decode(code, received, 16, true);
      ++runs;
      wrong += !(res.converged && res.iterations == 1 && res.decisions == sent);
    }
  CHECK(wrong == 0, "%d of %d single errors not corrected in one iteration", wrong, runs);
}

static void test_stop_rules() {
  const Code& code = default_code();
  std::mt19937_64 rng(0x53544F50u);
  const std::vector<uint8_t> sent = random_word(rng, code);

  // early stop disabled: a codeword still runs the whole budget
  HddResult res = hdd_decode(code, sent, 7, false);
  CHECK(res.converged && res.iterations == 7 && res.decisions == sent, "codeword without early stop");
  int not_saturated = 0;
  for (uint8_t r : res.reliability) not_saturated += r != 3;
  CHECK(not_saturated == 0, "reliability saturates at 3");

  std::vector<uint8_t> received = sent;
  received[100] ^= 0x0C;
  res = hdd_decode(code, received, 16, false);
  CHECK(res.converged && res.iterations == 16 && res.decisions == sent, "one error without early stop");
  res = hdd_decode(code, received, 1, false);
  CHECK(res.converged && res.iterations == 1, "budget 1 without early stop, success at the last iteration");

  bool threw = false;
  try {
    hdd_decode(code, sent, 0, true);
  } catch (const std::invalid_argument&) {
    threw = true;
  }
  CHECK(threw, "budget 0 refused");
  threw = false;
  try {
    hdd_decode(code, sent, 17, true);
  } catch (const std::invalid_argument&) {
    threw = true;
  }
  CHECK(threw, "budget 17 refused");
}

// Random codes of both forms and random error patterns against the second implementation.
static void test_against_reference() {
  std::mt19937_64 rng(0x52454648u);
  int runs = 0, mismatches = 0, converged = 0;
  const int sizes[] = {32, 45, 64, 100, 192};
  for (int round = 0; round < 40; ++round) {
    const Code code = check::random_code(rng, 3 + static_cast<int>(rng() % 10), sizes[rng() % 5], rng() & 1);
    const std::vector<uint8_t> sent = random_word(rng, code);
    for (int trial = 0; trial < 5; ++trial) {
      std::vector<uint8_t> received = sent;
      const int errors = static_cast<int>(rng() % 8);
      for (int k = 0; k < errors; ++k) received[rng() % code.n()] ^= static_cast<uint8_t>(1 + rng() % 63);
      // a pair in one check on every other trial
      const int layer = static_cast<int>(rng() % kLayers), row = static_cast<int>(rng() % code.z);
      std::vector<int> columns;
      for (int j = 0; j < code.nb; ++j)
        if (code.e[layer][j].nz) columns.push_back(j);
      if (trial % 2 == 1 && columns.size() >= 2) {
        const size_t first = rng() % columns.size(), second = (first + 1 + rng() % (columns.size() - 1)) % columns.size();
        received[code.symbol(layer, columns[first], row)] ^= static_cast<uint8_t>(1 + rng() % 63);
        received[code.symbol(layer, columns[second], row)] ^= static_cast<uint8_t>(1 + rng() % 63);
      }
      const int budget = 1 + static_cast<int>(rng() % 16);
      const bool early = rng() % 4 != 0;
      const HddResult a = hdd_decode(code, received, budget, early);
      const HddResult b = reference_hdd(code, received, budget, early);
      ++runs;
      converged += a.converged;
      mismatches += a.converged != b.converged || a.iterations != b.iterations || a.decisions != b.decisions ||
                    a.reliability != b.reliability || a.counts != b.counts;
    }
  }
  CHECK(mismatches == 0, "%d of %d random decodes differ from the second implementation", mismatches, runs);
  CHECK(converged > runs / 10 && converged < runs, "random decodes should both converge and fail (%d of %d)",
        converged, runs);
}

int main() {
  test_single_error_by_hand();
  test_weight_one_oscillation();
  test_default_code_errors();
  test_shared_check_by_hand();
  test_shared_check_pairs();
  test_single_errors_every_column();
  test_stop_rules();
  test_against_reference();
  return check::finish();
}
