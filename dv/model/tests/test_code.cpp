#include <set>

#include "check.h"

using namespace bgn;

static Code base_code(bool full) {
  Code c;
  c.nb = 6;
  c.z = 48;
  c.start_group[0] = 1;
  c.start_group[1] = 2;
  for (int i = 0; i < kLayers; ++i)
    for (int j = 0; j < c.nb; ++j) c.e[i][j] = Entry{true, static_cast<uint16_t>((7 * i + 5 * j) % c.z), static_cast<uint8_t>(1 + i + 2 * j)};
  c.e[0][c.nb - 1].nz = full;
  return c;
}

static void test_loader_rules() {
  for (bool full : {false, true}) {
    const Code legal = base_code(full);
    CHECK(check_code_reason(legal) == kLoadOk, "legal %s code refused: %s", full ? "full" : "staircase",
          check_code(legal).c_str());

    Code c = legal;
    c.z = 31;
    CHECK(check_code_reason(c) == kLoadZ, "Z = 31");
    c.z = 193;
    CHECK(check_code_reason(c) == kLoadZ, "Z = 193");

    c = legal;
    c.nb = 2;
    CHECK(check_code_reason(c) == kLoadNb, "Nb = 2");
    c.nb = 37;
    CHECK(check_code_reason(c) == kLoadNb, "Nb = 37");

    c = legal;
    c.e[1][c.nb - 1].nz = false;
    CHECK(check_code_reason(c) == kLoadParityForm, "p1 missing in layer 1");
    c = legal;
    c.e[0][c.nb - 2].nz = false;
    CHECK(check_code_reason(c) == kLoadParityForm, "p0 missing in layer 0");
    c = legal;
    c.e[1][c.nb - 2].nz = false;
    CHECK(check_code_reason(c) == kLoadParityForm, "p0 missing in layer 1");

    c = legal;
    c.e[1][2].shift = static_cast<uint16_t>(c.z);
    CHECK(check_code_reason(c) == kLoadShift, "shift equal to Z");
    c.e[1][2].nz = false;
    CHECK(check_code_reason(c) == kLoadOk, "shift of a zero entry is ignored");

    c = legal;
    c.e[0][c.nb - 1].coef = 0;
    c.e[0][c.nb - 1].nz = true;
    CHECK(check_code_reason(c) == kLoadCoef, "zero coefficient in p1 of layer 0");
    c = legal;
    c.e[1][0].coef = 0;
    CHECK(check_code_reason(c) == kLoadCoef, "zero coefficient in a data column");

    c = legal;
    c.e[0][1].nz = c.e[1][1].nz = false;
    CHECK(check_code_reason(c) == kLoadDataColumn, "empty data column");

    c = legal;
    for (int j = 0; j < c.nb - 2; ++j) c.e[0][j].nz = false;
    if (!full) {
      CHECK(check_code_reason(c) == kLoadLayerWeight, "layer 0 with one entry");
    } else {
      CHECK(check_code_reason(c) == kLoadOk, "full form keeps two entries in layer 0");
    }

    c = legal;
    c.start_group[1] = c.groups();
    CHECK(check_code_reason(c) == kLoadStartGroup, "start group ceil(Z/16)");
    c.start_group[1] = c.groups() - 1;
    CHECK(check_code_reason(c) == kLoadOk, "start group ceil(Z/16) - 1");
    c.z = 33;
    c.start_group[0] = 2;
    c.start_group[1] = 3;
    CHECK(check_code_reason(c) == kLoadStartGroup, "start group 3 for Z = 33");
    c.start_group[1] = 2;
    for (int i = 0; i < kLayers; ++i)
      for (int j = 0; j < c.nb; ++j) c.e[i][j].shift %= 33;
    if (check_code_reason(c) != kLoadNotInvertible)
      CHECK(check_code_reason(c) == kLoadOk, "Z = 33 with start group 2: %s", check_code(c).c_str());
  }

  // staircase whose layer 0 holds p0 alone
  Code c = base_code(false);
  c.nb = 5;
  c.e[0][4].nz = false;
  for (int j = 0; j < 3; ++j) c.e[0][j].nz = false;
  CHECK(check_code_reason(c) == kLoadLayerWeight, "staircase layer 0 with p0 only");

  // smallest full form: one data column, in layer 1 only
  c = base_code(true);
  c.nb = 3;
  c.e[0][0].nz = false;
  c.e[1][0].nz = true;
  CHECK(check_code_reason(c) == kLoadOk || check_code_reason(c) == kLoadNotInvertible, "Nb = 3 full form");

  // precedence: lowest reason number wins
  c = base_code(true);
  c.z = 20;
  c.e[0][0].coef = 0;
  CHECK(check_code_reason(c) == kLoadZ, "Z rule before the coefficient rule");
  c = base_code(true);
  c.e[0][0].coef = 0;
  c.start_group[0] = 9;
  CHECK(check_code_reason(c) == kLoadCoef, "coefficient rule before the start group rule");
}

// Full form with g = 1 (all four parity coefficients equal) is singular for any d.
static void test_invertibility() {
  Code c = base_code(true);
  const int p0 = c.nb - 2, p1 = c.nb - 1;
  for (int i = 0; i < kLayers; ++i)
    for (int j : {p0, p1}) c.e[i][j].coef = 9;
  CHECK(parity_loop(c).g == 1, "g = 1");
  CHECK(check_code_reason(c) == kLoadNotInvertible, "g = 1 refused");

  // g of order 3 with L = 3: d = Z / 3 = 16 on Z = 48
  const uint8_t g3 = gf_tables().exp[21];
  c.e[0][p0] = Entry{true, 0, 1};
  c.e[0][p1] = Entry{true, 16, g3};
  c.e[1][p0] = Entry{true, 0, 1};
  c.e[1][p1] = Entry{true, 0, 1};
  ParityLoop loop = parity_loop(c);
  CHECK(loop.g == g3 && loop.d == 16 && loop.length == 3, "g %d d %d L %d", loop.g, loop.d, loop.length);
  CHECK(check_code_reason(c) == kLoadNotInvertible, "g^3 = 1 with L = 3 refused");
  c.e[0][p1].shift = 8;  // d = 8, L = 6: g^6 = 1 as well
  CHECK(check_code_reason(c) == kLoadNotInvertible, "g^6 = 1 with L = 6 refused");
  c.e[0][p1].shift = 3;  // d = 3, L = 16: g^16 = g != 1
  loop = parity_loop(c);
  CHECK(loop.length == 16 && check_code_reason(c) == kLoadOk, "L = 16 accepted");
  c.e[0][p1].shift = 0;  // d = 0, L = 1: g != 1
  CHECK(parity_loop(c).length == 1 && check_code_reason(c) == kLoadOk, "d = 0 accepted");
}

// WINDOWS OF THE SOFT ENGINE
static std::set<int> window(const Code& c, int layer, int group, int column) {
  std::set<int> symbols;
  for (int l = 0; l < 16; ++l) symbols.insert((16 * group + c.e[layer][column].shift + l) % c.z);
  return symbols;
}

static bool overlap(const std::set<int>& a, const std::set<int>& b) {
  for (int x : a)
    if (b.count(x)) return true;
  return false;
}

static void test_default_code() {
  const Code& c = default_code();
  CHECK(check_code(c).empty(), "default code refused: %s", check_code(c).c_str());
  CHECK(c.nb == 32 && c.z == 192 && c.full_parity(), "default geometry");
  int edges = 0;
  for (int i = 0; i < kLayers; ++i)
    for (int j = 0; j < c.nb; ++j) edges += c.e[i][j].nz ? c.z : 0;
  CHECK(edges == 12288, "12,288 edges, got %d", edges);

  // turnaround: first group against the last two of the other layer, second against the last
  const int groups = c.groups();
  int conflicts = 0;
  for (int from = 0; from < kLayers; ++from) {
    const int to = 1 - from;
    const int last = (c.start_group[from] + groups - 1) % groups;
    const int before_last = (c.start_group[from] + groups - 2) % groups;
    const int first = c.start_group[to];
    const int second = (c.start_group[to] + 1) % groups;
    for (int j = 0; j < c.nb; ++j) {
      conflicts += overlap(window(c, to, first, j), window(c, from, last, j));
      conflicts += overlap(window(c, to, first, j), window(c, from, before_last, j));
      conflicts += overlap(window(c, to, second, j), window(c, from, last, j));
    }
  }
  CHECK(conflicts == 0, "%d turnaround conflicts", conflicts);

  // no 4-cycles: no two symbols share both checks
  std::vector<int> pairs(c.z * c.z, 0);
  for (int j = 0; j < c.nb; ++j)
    for (int sym = 0; sym < c.z; ++sym) {
      const int r0 = (sym - c.e[0][j].shift + c.z) % c.z;
      const int r1 = (sym - c.e[1][j].shift + c.z) % c.z;
      ++pairs[r0 * c.z + r1];
    }
  int shared = 0;
  for (int count : pairs) shared += count > 1;
  CHECK(shared == 0, "%d check pairs shared by two symbols", shared);

  // length-8 cycles a-b-c-d: the product rho_a rho_c / (rho_b rho_d) is never 1
  std::vector<int> delta(c.nb);
  std::vector<uint8_t> rho(c.nb);
  for (int j = 0; j < c.nb; ++j) {
    delta[j] = (c.e[0][j].shift - c.e[1][j].shift + c.z) % c.z;
    rho[j] = gf_div(c.e[1][j].coef, c.e[0][j].coef);
  }
  int cycles = 0, weight4 = 0;
  for (int a = 0; a < c.nb; ++a)
    for (int b = 0; b < c.nb; ++b)
      for (int cc = 0; cc < c.nb; ++cc)
        for (int d = 0; d < c.nb; ++d) {
          if (a == b || b == cc || cc == d || d == a) continue;
          if ((delta[a] - delta[b] + delta[cc] - delta[d] + 2 * c.z) % c.z) continue;
          ++cycles;
          weight4 += gf_mul(rho[a], rho[cc]) == gf_mul(rho[b], rho[d]);
        }
  CHECK(cycles > 0 && weight4 == 0, "%d of %d base 8-cycles carry a weight-4 codeword", weight4, cycles);

  const ParityLoop loop = parity_loop(c);
  CHECK(gf_pow(loop.g, loop.length) != 1, "parity block invertible");

  // the committed table for the harness matches the model's constant
  const std::string table = check::read_text("dv/tests/cases/default_code.txt");
  CHECK(!table.empty(), "dv/tests/cases/default_code.txt missing");
  Code parsed;
  CHECK(parse_code_table(table, parsed), "default_code.txt does not parse");
  CHECK(code_table_text(parsed) == code_table_text(c), "default_code.txt differs from default_code.inc");
  CHECK(!parse_code_table("32 192 0 0\n0 40 1 0 1\n", parsed), "column outside Nb refused by the parser");
}

int main() {
  test_loader_rules();
  test_invertibility();
  test_default_code();
  return check::finish();
}
