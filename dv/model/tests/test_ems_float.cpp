#include "ems_float.h"
#include "job.h"
#include "test_ems_common.h"

using namespace bgn;

namespace {

FloatMessage to_float(const Message& msg) {
  FloatMessage out{};
  for (int k = 0; k < kMsgLen; ++k) out[k] = {msg[k].sym, static_cast<double>(msg[k].cost)};
  return out;
}

void nodes_match_without_saturation() {
  // Small costs never reach 127, so float and bit-exact nodes agree entry by entry
  std::mt19937 rng(0xF10A);
  for (int trial = 0; trial < 300; ++trial) {
    const int dc = 2 + trial % 8;
    std::vector<Message> u(dc);
    std::vector<FloatMessage> uf(dc);
    for (int k = 0; k < dc; ++k) {
      u[k] = ems_test::random_message(rng, false, 3);
      uf[k] = to_float(u[k]);
    }
    const std::vector<Message> c2v = cnu_check(u);
    const std::vector<FloatMessage> c2vf = cnu_check_float(uf);
    for (int k = 0; k < dc; ++k)
      for (int e = 0; e < kMsgLen; ++e) {
        if (c2v[k][e].cost == 127) continue;  // filled tail
        EXPECT(c2v[k][e].sym == c2vf[k][e].sym && c2v[k][e].cost == c2vf[k][e].cost, "trial %d edge %d entry %d", trial,
               k, e);
      }

    const Message post = ems_test::random_message(rng, false, 4);
    const Message old = ems_test::random_message(rng, false, 4);
    const Message v2c = vn_v2c(post, old);
    const FloatMessage v2cf = vn_v2c_float(to_float(post), to_float(old));
    bool same = true;
    for (int e = 0; e < kMsgLen; ++e) same = same && v2c[e].sym == v2cf[e].sym && v2c[e].cost == v2cf[e].cost;
    EXPECT(same, "trial %d v2c", trial);
    const Posterior next = vn_update(v2c, old);
    const FloatPosterior nextf = vn_update_float(v2cf, to_float(old));
    same = next.floor == nextf.floor;
    for (int e = 0; e < kMsgLen; ++e) same = same && next.msg[e].sym == nextf.msg[e].sym && next.msg[e].cost == nextf.msg[e].cost;
    EXPECT(same, "trial %d VN update", trial);
  }
}

void decodes() {
  std::mt19937_64 rng(0xF10B);
  const Code& code = default_code();
  const double sigma = std::sqrt(1.0 / (2.0 * code.k() / code.n() * std::pow(10.0, 0.5)));
  for (int frame = 0; frame < 2; ++frame) {
    std::vector<uint8_t> data(code.k());
    for (uint8_t& symbol : data) symbol = static_cast<uint8_t>(rng() % 64);
    const std::vector<uint8_t> word = encode_symbols(code, data);
    std::vector<std::array<double, 6>> llrs(word.size());
    std::vector<std::array<double, 6>> scaled(word.size());
    std::vector<std::array<double, 6>> clean(word.size());
    for (size_t s = 0; s < word.size(); ++s)
      for (int b = 0; b < 6; ++b) {
        const double sign = ((word[s] >> b) & 1) ? -1.0 : 1.0;
        llrs[s][b] = 2.0 * (sign + sigma * ems_test::gaussian(rng)) / (sigma * sigma);
        scaled[s][b] = 2.5 * llrs[s][b];
        clean[s][b] = sign * (1.0 + (rng() % 100) / 10.0);
      }

    const EmsResult result = ems_decode_float(code, llrs, 8, true);
    EXPECT(result.converged && result.decisions == word, "float frame %d at 5 dB: converged %d", frame, result.converged);

    // Min-sum arithmetic has no scale of its own
    const EmsResult other = ems_decode_float(code, scaled, 8, true);
    EXPECT(other.iterations == result.iterations && other.decisions == result.decisions, "float frame %d scale", frame);

    const EmsResult zero = ems_decode_float(code, clean, 8, true);
    EXPECT(zero.converged && zero.iterations == 1 && zero.decisions == word, "float clean codeword");
  }
}

}  // namespace

int main() {
  nodes_match_without_saturation();
  decodes();
  return ems_test::finish("test_ems_float");
}
