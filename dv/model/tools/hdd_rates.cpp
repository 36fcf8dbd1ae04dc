#include <cstdio>
#include <cstdlib>

#include "channel.h"
#include "hdd.h"
#include "job.h"

using namespace bgn;

struct Tally {
  int frames = 0;
  int failed = 0;
  int wrong = 0;  // converged to another codeword
  long iterations = 0;
};

static Tally run(const std::vector<uint8_t>& sent, int frames, std::mt19937_64& rng, double p,
                 const ReadModel* model) {
  const Code& code = default_code();
  Tally t;
  for (int f = 0; f < frames; ++f) {
    const std::vector<uint8_t> received =
        model ? plane_to_symbols(code, read_word(*model, sent, rng).hard) : flip_bits(sent, p, rng);
    const HddResult res = hdd_decode(code, received, kIterMax, true);
    ++t.frames;
    t.failed += !res.converged;
    t.wrong += res.converged && res.decisions != sent;
    t.iterations += res.iterations;
  }
  return t;
}

static void print(const char* channel, double ber, const Tally& t) {
  std::printf("%-12s %10.2e %7d %7d %7d %8.2f %10.2e\n", channel, ber, t.frames, t.failed, t.wrong,
              static_cast<double>(t.iterations) / t.frames, static_cast<double>(t.failed + t.wrong) / t.frames);
}

int main(int argc, char** argv) {
  const int frames = argc > 1 ? std::atoi(argv[1]) : 1000;
  const Code& code = default_code();
  std::mt19937_64 data_rng(kSeedSectors);
  std::mt19937_64 rng(kSeedBsc);

  std::printf("%-12s %10s %7s %7s %7s %8s %10s\n", "channel", "raw BER", "frames", "failed", "wrong", "mean it",
              "FER");
  for (double p : {1e-5, 2e-5, 5e-5, 1e-4, 2e-4, 3e-4, 5e-4, 7e-4, 1e-3}) {
    const auto sent = encode(code, std::vector<uint8_t>(code.data_bytes() - 4, static_cast<uint8_t>(data_rng())));
    print("bsc", p, run(sent, frames, rng, p, nullptr));
  }
  for (double sigma : {0.045, 0.050, 0.055}) {
    const ReadModel model = nand_read_model(sigma);
    const auto sent = encode(code, std::vector<uint8_t>(code.data_bytes() - 4, static_cast<uint8_t>(data_rng())));
    char name[32];
    std::snprintf(name, sizeof name, "nand %.3f", sigma);
    print(name, raw_ber(model), run(sent, frames, rng, 0.0, &model));
  }
  return 0;
}
