// Usage: widths [frames_per_point] [threads] [all|spa|ems|hard]
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <mutex>
#include <string>
#include <thread>
#include <vector>

#include "channel.h"
#include "ems.h"
#include "ems_float.h"
#include "job.h"
#include "spa.h"

using namespace bgn;

namespace {

using Llrs = std::vector<std::array<double, 6>>;
using Decoder = std::function<EmsResult(const Llrs&)>;

struct Row {
  std::string decoder;
  std::string setting;
  double ebn0 = 0.0;
  int frames = 0;
  int frame_errors = 0;
  long symbol_errors = 0;
  long iterations = 0;
};

struct Frame {
  std::vector<uint8_t> word;
  Llrs llrs;
};

// The same frames for every decoder at one Eb/N0, so the settings are compared pairwise
Frame make_frame(const Code& code, double ebn0, int index) {
  std::mt19937_64 rng(kSeedAwgn ^ (0x9E3779B97F4A7C15ull * static_cast<uint64_t>(index + 1)) ^
                      static_cast<uint64_t>(std::llround(ebn0 * 1000.0)));
  std::vector<uint8_t> data(code.k());
  for (uint8_t& symbol : data) symbol = static_cast<uint8_t>(rng() % 64);
  Frame frame;
  frame.word = encode_symbols(code, data);
  frame.llrs = awgn_llrs(frame.word, awgn_sigma(ebn0, code_rate(code)), rng);
  return frame;
}

Row run(const Code& code, const std::string& decoder, const std::string& setting, const Decoder& decode, double ebn0,
        int frames, int threads) {
  Row row;
  row.decoder = decoder;
  row.setting = setting;
  row.ebn0 = ebn0;
  row.frames = frames;
  std::atomic<int> next(0);
  std::mutex lock;
  std::vector<std::thread> workers;
  for (int t = 0; t < threads; ++t)
    workers.emplace_back([&]() {
      for (int index = next++; index < frames; index = next++) {
        const Frame frame = make_frame(code, ebn0, index);
        const EmsResult result = decode(frame.llrs);
        long errors = 0;
        for (size_t s = 0; s < frame.word.size(); ++s) errors += result.decisions[s] != frame.word[s];
        std::lock_guard<std::mutex> guard(lock);
        row.frame_errors += errors != 0;
        row.symbol_errors += errors;
        row.iterations += result.iterations;
      }
    });
  for (std::thread& worker : workers) worker.join();
  std::printf("%-9s %-16s %.2f dB  FER %3d/%-4d  SER %.2e  iterations %.2f\n", decoder.c_str(), setting.c_str(), ebn0,
              row.frame_errors, frames, static_cast<double>(row.symbol_errors) / (static_cast<double>(frames) * code.n()),
              static_cast<double>(row.iterations) / frames);
  std::fflush(stdout);
  return row;
}

// Bit LLRs of a given width, with the clip level of the 6-bit table (15.5 nats)
std::vector<std::array<int8_t, 6>> fixed_llrs(const Llrs& llrs, int width) {
  const int top = (1 << (width - 1)) - 1;
  const double scale = top / 15.5;
  std::vector<std::array<int8_t, 6>> out(llrs.size());
  for (size_t s = 0; s < llrs.size(); ++s)
    for (int b = 0; b < 6; ++b)
      out[s][b] = static_cast<int8_t>(std::max(-top, std::min(top, static_cast<int>(std::lround(llrs[s][b] * scale)))));
  return out;
}

Quantizer fixed(int bits, int frac, bool is_signed) {
  Quantizer q;
  q.enabled = true;
  q.bits = bits;
  q.frac = frac;
  q.is_signed = is_signed;
  return q;
}

std::string label(const char* where, int bits, int frac) {
  return std::string(where) + " (" + std::to_string(bits) + "," + std::to_string(frac) + ")";
}

void print_table(const std::vector<Row>& rows, const char* decoder, int frame_n) {
  std::printf("\n.. table for %s\n\n", decoder);
  std::printf("====================  ========  ============  ==========  ==========\n");
  std::printf("setting               point     frame errors  SER         iterations\n");
  std::printf("====================  ========  ============  ==========  ==========\n");
  for (const Row& row : rows) {
    if (row.decoder != decoder) continue;
    std::printf("%-20s  %-8.4g  %4d / %-5d  %.2e    %.2f\n", row.setting.c_str(), row.ebn0, row.frame_errors, row.frames,
                static_cast<double>(row.symbol_errors) / (static_cast<double>(row.frames) * frame_n),
                static_cast<double>(row.iterations) / row.frames);
  }
  std::printf("====================  ========  ============  ==========  ==========\n");
}

}  // namespace

int main(int argc, char** argv) {
  const int frames = argc > 1 ? std::atoi(argv[1]) : 30;
  const int threads = argc > 2 ? std::atoi(argv[2]) : 2;
  const std::string section = argc > 3 ? argv[3] : "all";
  if (frames <= 0 || threads <= 0 || (section != "all" && section != "spa" && section != "ems" && section != "hard")) {
    std::fprintf(stderr, "usage: widths [frames_per_point] [threads] [all|spa|ems|hard]\n");
    return 2;
  }
  const bool run_spa = section == "all" || section == "spa";
  const bool run_ems = section == "all" || section == "ems";
  const bool run_hard = section == "all" || section == "hard";
  const Code& code = default_code();
  std::vector<Row> rows;

  // SUM-PRODUCT, LOG DOMAIN: decoder input, then input and messages. Signed
  // settings hold ln(P(x) / P(0)), unsigned ones the cost ln(max P / P(x)).
  const double spa_points[] = {4.4, 4.6};
  const int log_frames = std::max(1, frames / 2);
  struct LogSetting {
    const char* where;
    int bits;
    int frac;
    bool best;
    bool both;
  };
  const LogSetting log_settings[] = {{"B", 8, 2, false, false},  {"B", 8, 1, false, false},  {"B", 10, 2, false, false},
                                     {"B&C", 8, 1, false, true}, {"B&C", 10, 2, false, true}, {"B cost", 6, 1, true, false},
                                     {"B cost", 7, 1, true, false}, {"B&C cost", 6, 1, true, true}, {"B&C cost", 7, 1, true, true}};
  for (double ebn0 : spa_points) {
    if (!run_spa) break;
    SpaConfig config;
    rows.push_back(run(code, "log-SPA", "float", [&](const Llrs& l) { return log_spa_decode(code, l, config); }, ebn0,
                       log_frames, threads));
    for (const LogSetting& setting : log_settings) {
      SpaConfig quantized = config;
      quantized.relative_to_best = setting.best;
      quantized.input = fixed(setting.bits, setting.frac, !setting.best);
      if (setting.both) quantized.message = quantized.input;
      rows.push_back(run(code, "log-SPA", label(setting.where, setting.bits, setting.frac),
                         [&](const Llrs& l) { return log_spa_decode(code, l, quantized); }, ebn0, log_frames, threads));
    }
  }

  // SUM-PRODUCT, PROBABILITY DOMAIN
  for (double ebn0 : spa_points) {
    if (!run_spa) break;
    SpaConfig config;
    rows.push_back(run(code, "prob-SPA", "float", [&](const Llrs& l) { return prob_spa_decode(code, l, config); }, ebn0, frames, threads));
    for (int bits : {8, 12, 16}) {
      SpaConfig input = config;
      input.input = fixed(bits, bits, false);
      rows.push_back(run(code, "prob-SPA", label("B", bits, bits),
                         [&](const Llrs& l) { return prob_spa_decode(code, l, input); }, ebn0, frames, threads));
    }
    for (int bits : {12, 16}) {
      SpaConfig both = config;
      both.input = both.message = fixed(bits, bits, false);
      rows.push_back(run(code, "prob-SPA", label("B&C", bits, bits),
                         [&](const Llrs& l) { return prob_spa_decode(code, l, both); }, ebn0, frames, threads));
    }
  }

  // EMS: float against bit-exact at several increment, cost and LLR widths
  const double ems_points[] = {4.6, 4.7, 4.8};
  for (double ebn0 : ems_points) {
    if (!run_ems) break;
    rows.push_back(run(code, "EMS", "float", [&](const Llrs& l) { return ems_decode_float(code, l, 8, true); }, ebn0,
                       4 * frames, threads));
    const int settings[][3] = {{2, 7, 6}, {3, 7, 6}, {4, 7, 6}, {3, 6, 6}, {3, 8, 6}, {3, 7, 5}};
    for (const auto& setting : settings) {
      EmsConfig config;
      config.inc_bits = setting[0];
      config.cost_max = (1 << setting[1]) - 1;
      const int llr_width = setting[2];
      const std::string name = "inc " + std::to_string(setting[0]) + " cost " + std::to_string(setting[1]) + " llr " +
                               std::to_string(llr_width);
      rows.push_back(run(code, "EMS", name,
                         [&, config, llr_width](const Llrs& l) {
                           return ems_decode(code, fixed_llrs(l, llr_width), 8, true, config);
                         },
                         ebn0, 4 * frames, threads));
    }
  }

  // HARD-INPUT TABLE MAGNITUDE: the fallback decode sees one magnitude for every bit.
  // The point column holds the magnitude, the raw bit error rate is 0.15%.
  const int magnitudes[] = {2, 4, 8, 12, 16, 24, 31};
  for (int magnitude : magnitudes) {
    if (!run_hard) break;
    for (int exact = 1; exact >= 0; --exact) {
      Row row;
      row.decoder = "hard";
      row.setting = exact ? "bit-exact" : "float";
      row.ebn0 = magnitude;
      row.frames = frames;
      for (int index = 0; index < frames; ++index) {
        std::mt19937_64 rng(kSeedBsc ^ (0x9E3779B97F4A7C15ull * static_cast<uint64_t>(index + 1)));
        std::vector<uint8_t> data(code.k());
        for (uint8_t& symbol : data) symbol = static_cast<uint8_t>(rng() % 64);
        const std::vector<uint8_t> word = encode_symbols(code, data);
        const std::vector<uint8_t> read = flip_bits(word, 0.0015, rng);
        std::vector<std::array<int8_t, 6>> fixed_in(word.size());
        Llrs real_in(word.size());
        for (size_t s = 0; s < word.size(); ++s)
          for (int b = 0; b < 6; ++b) {
            fixed_in[s][b] = static_cast<int8_t>(((read[s] >> b) & 1) ? -magnitude : magnitude);
            real_in[s][b] = fixed_in[s][b];
          }
        const EmsResult result = exact ? ems_decode(code, fixed_in, 8, true) : ems_decode_float(code, real_in, 8, true);
        long errors = 0;
        for (size_t s = 0; s < word.size(); ++s) errors += result.decisions[s] != word[s];
        row.frame_errors += errors != 0;
        row.symbol_errors += errors;
        row.iterations += result.iterations;
      }
      std::printf("hard      %-16s magnitude %2d  FER %3d/%-4d\n", row.setting.c_str(), magnitude, row.frame_errors, frames);
      std::fflush(stdout);
      rows.push_back(row);
    }
  }

  print_table(rows, "log-SPA", code.n());
  print_table(rows, "prob-SPA", code.n());
  print_table(rows, "EMS", code.n());
  print_table(rows, "hard", code.n());
  return 0;
}
