#include "code.h"

#include <fstream>
#include <numeric>
#include <sstream>

#include "gf64.h"

namespace bgn {

ParityLoop parity_loop(const Code& c) {
  const int p0 = c.nb - 2;
  const int p1 = c.nb - 1;
  const Entry& a = c.e[0][p0];
  const Entry& b = c.e[0][p1];
  const Entry& cc = c.e[1][p0];
  const Entry& e = c.e[1][p1];
  ParityLoop loop;
  loop.g = gf_div(gf_mul(b.coef, cc.coef), gf_mul(e.coef, a.coef));
  loop.d = ((b.shift - e.shift + cc.shift - a.shift) % c.z + 2 * c.z) % c.z;
  loop.length = loop.d ? c.z / std::gcd(loop.d, c.z) : 1;
  return loop;
}

int check_code_reason(const Code& c) {
  if (c.z < kZMin || c.z > kZMax) return kLoadZ;
  if (c.nb < 3 || c.nb > kNbMax) return kLoadNb;

  const int p0 = c.nb - 2;
  const int p1 = c.nb - 1;
  const bool staircase = c.e[0][p0].nz && c.e[1][p0].nz && c.e[1][p1].nz && !c.e[0][p1].nz;
  const bool full = c.e[0][p0].nz && c.e[1][p0].nz && c.e[1][p1].nz && c.e[0][p1].nz;
  if (!staircase && !full) return kLoadParityForm;

  for (int i = 0; i < kLayers; ++i)
    for (int j = 0; j < c.nb; ++j)
      if (c.e[i][j].nz && c.e[i][j].shift >= c.z) return kLoadShift;
  // a coefficient above 63 cannot come from the 6-bit register field
  for (int i = 0; i < kLayers; ++i)
    for (int j = 0; j < c.nb; ++j)
      if (c.e[i][j].nz && (c.e[i][j].coef == 0 || c.e[i][j].coef > 63)) return kLoadCoef;

  for (int j = 0; j < c.nb - 2; ++j)
    if (!c.e[0][j].nz && !c.e[1][j].nz) return kLoadDataColumn;
  for (int i = 0; i < kLayers; ++i) {
    int weight = 0;
    for (int j = 0; j < c.nb; ++j) weight += c.e[i][j].nz;
    if (weight < 2) return kLoadLayerWeight;
  }

  for (int i = 0; i < kLayers; ++i)
    if (c.start_group[i] < 0 || c.start_group[i] >= c.groups()) return kLoadStartGroup;

  if (full) {
    const ParityLoop loop = parity_loop(c);
    if (gf_pow(loop.g, loop.length) == 1) return kLoadNotInvertible;
  }
  return kLoadOk;
}

std::string check_code(const Code& c) {
  static const char* const kReasons[] = {
      "",
      "Z outside 32 to 192",
      "Nb outside 3 to 36",
      "parity entries in neither allowed form",
      "a shift of a nonzero entry at least Z",
      "a nonzero entry with coefficient 0",
      "a data column with no nonzero entry",
      "a layer with fewer than two nonzero entries",
      "a starting group at least ceil(Z / 16)",
      "full parity block not invertible",
  };
  return kReasons[check_code_reason(c)];
}

const Code& default_code() {
  static const Code code =
#include "default_code.inc"
      ;
  return code;
}

std::string code_table_text(const Code& c) {
  std::ostringstream out;
  out << c.nb << ' ' << c.z << ' ' << c.start_group[0] << ' ' << c.start_group[1] << '\n';
  for (int i = 0; i < kLayers; ++i)
    for (int j = 0; j < c.nb; ++j)
      if (c.e[i][j].nz) out << i << ' ' << j << " 1 " << c.e[i][j].shift << ' ' << int(c.e[i][j].coef) << '\n';
  return out.str();
}

bool parse_code_table(const std::string& text, Code& c) {
  std::istringstream lines(text);
  std::string body, line;
  while (std::getline(lines, line)) body += line.substr(0, line.find('#')) + '\n';
  std::istringstream in(body);
  Code parsed;
  if (!(in >> parsed.nb >> parsed.z >> parsed.start_group[0] >> parsed.start_group[1])) return false;
  if (parsed.nb < 1 || parsed.nb > kNbMax) return false;
  int i, j, nz, shift, coef;
  while (in >> i >> j >> nz >> shift >> coef) {
    if (i < 0 || i >= kLayers || j < 0 || j >= parsed.nb || shift < 0 || shift > 255 || coef < 0 || coef > 63)
      return false;
    parsed.e[i][j] = Entry{nz != 0, static_cast<uint16_t>(shift), static_cast<uint8_t>(coef)};
  }
  if (!in.eof()) return false;
  c = parsed;
  return true;
}

bool read_code_table(const std::string& path, Code& c) {
  std::ifstream file(path);
  if (!file) return false;
  std::ostringstream text;
  text << file.rdbuf();
  return parse_code_table(text.str(), c);
}

}  // namespace bgn
