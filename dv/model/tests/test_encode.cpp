#include <filesystem>

#include "check.h"

using namespace bgn;

// Scatter form of H c: symbol c of column j adds into check (c - s) mod Z.
static bool scatter_zero(const Code& code, const std::vector<uint8_t>& word) {
  std::vector<uint8_t> s(kLayers * code.z, 0);
  for (int i = 0; i < kLayers; ++i)
    for (int j = 0; j < code.nb; ++j) {
      if (!code.e[i][j].nz) continue;
      for (int c = 0; c < code.z; ++c) {
        const int r = (c - code.e[i][j].shift + code.z) % code.z;
        s[i * code.z + r] ^= gf_mul(code.e[i][j].coef, word[j * code.z + c]);
      }
    }
  for (uint8_t v : s)
    if (v) return false;
  return true;
}

struct WordFile {
  std::FILE* file = nullptr;
  WordFile(const std::string& path, const Code& code) {
    file = std::fopen(path.c_str(), "w");
    if (!file) return;
    std::fprintf(file, "code %d %d %d %d\n", code.nb, code.z, code.start_group[0], code.start_group[1]);
    for (int i = 0; i < kLayers; ++i)
      for (int j = 0; j < code.nb; ++j)
        if (code.e[i][j].nz) std::fprintf(file, "entry %d %d 1 %d %d\n", i, j, code.e[i][j].shift, code.e[i][j].coef);
  }
  void add(const std::vector<uint8_t>& word) {
    if (!file) return;
    std::fprintf(file, "word");
    for (uint8_t s : word) std::fprintf(file, " %d", s);
    std::fprintf(file, "\n");
  }
  ~WordFile() {
    if (file) std::fclose(file);
  }
};

static void encode_and_check(const Code& code, const std::vector<uint8_t>& sector, WordFile& out, const char* name) {
  const std::vector<uint8_t> word = encode(code, sector);
  CHECK(static_cast<int>(word.size()) == code.n(), "%s: N symbols", name);
  CHECK(is_codeword(code, word), "%s: H c != 0", name);
  CHECK(scatter_zero(code, word), "%s: scatter form of H c != 0", name);

  const std::vector<uint8_t> data = symbols_to_data(code, word);
  CHECK(std::equal(sector.begin(), sector.end(), data.begin()), "%s: not systematic", name);
  CHECK(data_crc_ok(data), "%s: CRC field wrong", name);
  int pad = 0;
  for (int k = 8 * code.data_bytes(); k < 6 * code.k(); ++k) pad += (word[k / 6] >> (k % 6)) & 1;
  CHECK(pad == 0, "%s: pad bits set", name);
  out.add(word);
}

int main(int argc, char** argv) {
  const std::string words_dir = std::string(argc > 1 ? argv[1] : ".") + "/words";
  std::filesystem::create_directories(words_dir);
  std::mt19937_64 rng(0x454E434Fu);

  // DEFAULT CODE
  {
    const Code& code = default_code();
    WordFile out(words_dir + "/default_code.txt", code);
    CHECK(out.file != nullptr, "cannot write %s", words_dir.c_str());
    encode_and_check(code, std::vector<uint8_t>(code.data_bytes() - 4, 0x00), out, "default, zero sector");
    encode_and_check(code, std::vector<uint8_t>(code.data_bytes() - 4, 0xFF), out, "default, ones sector");
    for (int w = 0; w < 8; ++w) encode_and_check(code, check::random_sector(rng, code), out, "default, random");
  }

  // RANDOM LEGAL CODES, BOTH FORMS
  const int sizes[] = {32, 33, 48, 77, 100, 191, 192};
  int index = 0;
  for (bool full : {false, true})
    for (int z : sizes) {
      const int nb = 3 + static_cast<int>(rng() % 14);
      const Code code = check::random_code(rng, nb, z, full);
      char name[64];
      std::snprintf(name, sizeof name, "%s_z%d_nb%d", full ? "full" : "stair", z, nb);
      WordFile out(words_dir + "/random_" + std::to_string(index++) + "_" + name + ".txt", code);
      CHECK(out.file != nullptr, "cannot write word file for %s", name);
      for (int w = 0; w < 3; ++w) encode_and_check(code, check::random_sector(rng, code), out, name);
    }

  // widest code and the smallest of each form
  for (bool full : {false, true}) {
    const Code wide = check::random_code(rng, 36, 192, full);
    WordFile out(words_dir + std::string("/random_wide_") + (full ? "full" : "stair") + ".txt", wide);
    encode_and_check(wide, check::random_sector(rng, wide), out, "Nb = 36");
    const Code narrow = check::random_code(rng, 3, 32, full);
    WordFile out_narrow(words_dir + std::string("/random_narrow_") + (full ? "full" : "stair") + ".txt", narrow);
    encode_and_check(narrow, check::random_sector(rng, narrow), out_narrow, "Nb = 3");
  }
  return check::finish();
}
