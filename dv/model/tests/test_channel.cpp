#include <cmath>

#include "channel.h"
#include "check.h"

using namespace bgn;

static double measured_ber(const std::vector<uint8_t>& sent, const std::vector<uint8_t>& plane) {
  const auto sent_plane = symbols_to_plane(sent);
  long errors = 0;
  for (size_t k = 0; k < 6 * sent.size(); ++k) errors += get_bit(sent_plane, k) != get_bit(plane, k);
  return static_cast<double>(errors) / (6.0 * sent.size());
}

static void test_awgn() {
  CHECK(std::fabs(awgn_sigma(0.0, 0.5) - 1.0) < 1e-12, "sigma at 0 dB, rate 1/2");
  CHECK(std::fabs(code_rate(default_code()) - 0.9375) < 1e-12, "default code rate");

  const Code& code = default_code();
  std::mt19937_64 data_rng(kSeedSectors);
  const auto sent = encode(code, check::random_sector(data_rng, code));

  // hard reads at 2 dB against Q(1 / sigma)
  const ReadModel model = awgn_read_model(2.0, code_rate(code));
  std::mt19937_64 rng(kSeedAwgn);
  double errors = 0;
  const int frames = 10;
  for (int f = 0; f < frames; ++f) errors += measured_ber(sent, read_word(model, sent, rng).hard);
  const double expected = 0.5 * std::erfc(1.0 / (model.sigma0 * std::sqrt(2.0)));
  CHECK(std::fabs(errors / frames - expected) < 0.05 * expected, "AWGN BER %.5f, expected %.5f", errors / frames,
        expected);
  CHECK(std::fabs(raw_ber(model) - expected) < 1e-12, "raw_ber of BPSK");

  // symmetric table, stronger outside
  const auto llr = level_llrs(model);
  CHECK(std::fabs(llr[8] + llr[9]) < 1e-9 && std::fabs(llr[3] + llr[7]) < 1e-9, "symmetric LLRs");
  CHECK(llr[0] > 0 && llr[0] < llr[2] && llr[2] < llr[3], "levels of hard 0 ordered");
  CHECK(llr[4] < 0 && llr[4] > llr[6] && llr[6] > llr[7], "levels of hard 1 ordered");
  const auto table = llr_table(model);
  for (int k = 0; k < 10; ++k)
    CHECK(table[k] == std::max(-31.0, std::min(31.0, std::round(kLlrScale * llr[k]))), "entry %d quantized", k);

  // channel LLR signs follow the hard read
  std::mt19937_64 llr_rng(kSeedAwgn + 1);
  const double sigma = awgn_sigma(2.0, code_rate(code));
  const auto soft = awgn_llrs(sent, sigma, llr_rng);
  std::vector<uint8_t> signs(sent.size(), 0);
  for (size_t n = 0; n < sent.size(); ++n)
    for (int b = 0; b < 6; ++b) signs[n] |= static_cast<uint8_t>((soft[n][b] < 0) << b);
  const double ber = measured_ber(sent, symbols_to_plane(signs));
  CHECK(std::fabs(ber - expected) < 0.15 * expected, "LLR sign BER %.5f", ber);
  const auto q = quantize_llrs({{100.0, -100.0, 0.26, -0.26, 0.24, 0.0}});
  CHECK(q[0][0] == 31 && q[0][1] == -31 && q[0][2] == 1 && q[0][3] == -1 && q[0][4] == 0 && q[0][5] == 0,
        "quantizer clamps and rounds");
}

static void test_nand() {
  const Code& code = default_code();
  std::mt19937_64 data_rng(kSeedSectors + 1);
  const auto sent = encode(code, check::random_sector(data_rng, code));
  const ReadModel model = nand_read_model(0.07);

  std::mt19937_64 rng(kSeedNand);
  std::mt19937_64 again(kSeedNand);
  const ReadPlanes first = read_word(model, sent, rng);
  const ReadPlanes repeat = read_word(model, sent, again);
  CHECK(first.hard == repeat.hard && first.soft_a == repeat.soft_a && first.soft_b == repeat.soft_b,
        "same seed, same read");
  const ReadPlanes second = read_word(model, sent, rng);
  CHECK(second.hard != first.hard, "next read differs");

  double errors = 0;
  int impossible = 0;
  for (int f = 0; f < 10; ++f) {
    const ReadPlanes read = read_word(model, sent, rng);
    errors += measured_ber(sent, read.hard);
    for (size_t k = 0; k < 6 * sent.size(); ++k) impossible += !get_bit(read.soft_a, k) && get_bit(read.soft_b, k);
  }
  CHECK(std::fabs(errors / 10 - raw_ber(model)) < 0.05 * raw_ber(model), "NAND BER %.5f, expected %.5f", errors / 10,
        raw_ber(model));
  CHECK(impossible == 0, "soft B set without soft A");

  // the wider lower state spills above the threshold, so a read of 0 is the less reliable one
  const auto llr = level_llrs(model);
  CHECK(llr[9] < 0 && llr[8] > 0 && -llr[9] > llr[8], "asymmetric hard LLRs %.2f %.2f", llr[8], llr[9]);

  // a clean read decodes on the fast path with the model's own table
  Regs regs;
  const auto table = llr_table(model);
  for (int k = 0; k < 10; ++k) regs.llr[2][k] = table[k];
  const ReadPlanes quiet = read_word(nand_read_model(0.03), sent, rng);
  const Result res = decode_job(code, regs, false, quiet.hard, nullptr, nullptr, false, 2);
  CHECK(res.status == kStOkFast && res.iterations <= 1, "quiet NAND read: status %d", res.status);
}

static void test_bsc() {
  std::mt19937_64 rng(kSeedBsc);
  const std::vector<uint8_t> zeros(6144, 0);
  const auto flipped = flip_bits(zeros, 0.01, rng);
  const double ber = measured_ber(zeros, symbols_to_plane(flipped));
  CHECK(std::fabs(ber - 0.01) < 0.001, "BSC rate %.5f", ber);
}

int main() {
  test_awgn();
  test_nand();
  test_bsc();
  return check::finish();
}
