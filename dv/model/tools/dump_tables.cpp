#include <cstdio>

#include "gf64.h"

int main(int argc, char** argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: dump_tables OUTPUT\n");
    return 2;
  }
  std::FILE* out = std::fopen(argv[1], "w");
  if (!out) {
    std::fprintf(stderr, "dump_tables: cannot write %s\n", argv[1]);
    return 1;
  }
  const bgn::GfTables& t = bgn::gf_tables();
  std::fprintf(out, "poly %u\nexp", bgn::kGfPoly);
  for (int i = 0; i < 63; ++i) std::fprintf(out, " %d", t.exp[i]);
  std::fprintf(out, "\nlog");
  for (int a = 0; a < 64; ++a) std::fprintf(out, " %d", t.log[a]);
  std::fprintf(out, "\ninv");
  for (int a = 0; a < 64; ++a) std::fprintf(out, " %d", t.inv[a]);
  std::fprintf(out, "\n");
  for (int a = 0; a < 64; ++a) {
    std::fprintf(out, "mul %d", a);
    for (int b = 0; b < 64; ++b) std::fprintf(out, " %d", bgn::gf_mul(a, b));
    std::fprintf(out, "\n");
  }
  return std::fclose(out) == 0 ? 0 : 1;
}
