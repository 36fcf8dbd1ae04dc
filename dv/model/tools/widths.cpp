// Usage: widths [frames_per_point] [threads] [all|spa|ems|hard|nand] [min_errors] [max_frames]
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

double band_high(int errors, int frames);

// At least frames frames, then more until min_errors frame errors or max_frames frames
Row run(const Code& code, const std::string& decoder, const std::string& setting, const Decoder& decode, double ebn0,
        int frames, int threads, int min_errors = 0, int max_frames = 0) {
  Row row;
  row.decoder = decoder;
  row.setting = setting;
  row.ebn0 = ebn0;
  std::atomic<int> next(0);
  std::atomic<int> errors_so_far(0);
  std::mutex lock;
  std::vector<std::thread> workers;
  const int limit = std::max(frames, max_frames);
  for (int t = 0; t < threads; ++t)
    workers.emplace_back([&]() {
      for (int index = next++; index < limit; index = next++) {
        if (index >= frames && errors_so_far >= min_errors) break;
        const Frame frame = make_frame(code, ebn0, index);
        const EmsResult result = decode(frame.llrs);
        long errors = 0;
        for (size_t s = 0; s < frame.word.size(); ++s) errors += result.decisions[s] != frame.word[s];
        std::lock_guard<std::mutex> guard(lock);
        ++row.frames;
        row.frame_errors += errors != 0;
        errors_so_far = row.frame_errors;
        row.symbol_errors += errors;
        row.iterations += result.iterations;
      }
    });
  for (std::thread& worker : workers) worker.join();
  std::printf("%-9s %-28s %.3f  FER %4d/%-5d  SER %.2e  iterations %.2f\n", decoder.c_str(), setting.c_str(), ebn0,
              row.frame_errors, row.frames,
              static_cast<double>(row.symbol_errors) / (static_cast<double>(row.frames) * code.n()),
              static_cast<double>(row.iterations) / row.frames);
  std::fflush(stdout);
  return row;
}

// Upper end of the 95% Wilson interval of a frame error rate
double band_high(int errors, int frames) {
  const double z = 1.96;
  const double p = static_cast<double>(errors) / frames;
  const double centre = p + z * z / (2.0 * frames);
  const double spread = z * std::sqrt(p * (1.0 - p) / frames + z * z / (4.0 * frames * frames));
  return (centre + spread) / (1.0 + z * z / frames);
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
  std::printf("============================  ========  ============  ==========  ==========\n");
  std::printf("setting                       point     frame errors  SER         iterations\n");
  std::printf("============================  ========  ============  ==========  ==========\n");
  for (const Row& row : rows) {
    if (row.decoder != decoder) continue;
    std::printf("%-28s  %-8.4g  %4d / %-5d  %.2e    %.2f\n", row.setting.c_str(), row.ebn0, row.frame_errors, row.frames,
                static_cast<double>(row.symbol_errors) / (static_cast<double>(row.frames) * frame_n),
                static_cast<double>(row.iterations) / row.frames);
  }
  std::printf("============================  ========  ============  ==========  ==========\n");
}

}  // namespace

int main(int argc, char** argv) {
  const int frames = argc > 1 ? std::atoi(argv[1]) : 30;
  const int threads = argc > 2 ? std::atoi(argv[2]) : 2;
  const std::string section = argc > 3 ? argv[3] : "all";
  const int min_errors = argc > 4 ? std::atoi(argv[4]) : 50;
  const int max_frames = argc > 5 ? std::atoi(argv[5]) : 5000;
  if (frames <= 0 || threads <= 0 ||
      (section != "all" && section != "spa" && section != "ems" && section != "hard" && section != "nand")) {
    std::fprintf(stderr, "usage: widths [frames_per_point] [threads] [all|spa|ems|hard|nand] [min_errors] [max_frames]\n");
    return 2;
  }
  const bool run_spa = section == "all" || section == "spa";
  const bool run_ems = section == "all" || section == "ems";
  const bool run_hard = section == "all" || section == "hard";
  const bool run_nand = section == "all" || section == "nand";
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

  // EMS: float against bit-exact at several increment, cost, posterior and LLR widths. The first point
  // lies near a bit-exact FER of 1e-1 and runs every setting, the second near 1e-2 runs the chosen
  // widths and each width one bit wider.
  struct EmsSetting {
    int inc;
    int cost;
    int post;
    int llr;
    bool old_fill;
    bool near_target;
  };
  const EmsSetting ems_settings[] = {
      {4, 7, 7, 6, false, true},  {5, 7, 7, 6, false, true},  {4, 8, 7, 6, false, true}, {4, 7, 8, 6, false, true},
      {4, 7, 7, 7, false, true},  {3, 7, 7, 6, false, false}, {2, 7, 7, 6, false, false}, {4, 6, 7, 6, false, false},
      {4, 7, 7, 5, false, false}, {3, 7, 7, 6, true, false}};
  const double ems_points[] = {4.5, 4.6};
  for (int p = 0; p < 2 && run_ems; ++p) {
    const double ebn0 = ems_points[p];
    rows.push_back(run(code, "EMS", "float", [&](const Llrs& l) { return ems_decode_float(code, l, 8, true); }, ebn0,
                       frames, threads, min_errors, max_frames));
    for (const EmsSetting& setting : ems_settings) {
      if (p == 1 && !setting.near_target) continue;
      EmsConfig config;
      config.inc_bits = setting.inc;
      config.cost_max = (1 << setting.cost) - 1;
      config.post_max = (1 << setting.post) - 1;
      config.fill_at_top = setting.old_fill;
      const int llr_width = setting.llr;
      const std::string name = "inc " + std::to_string(setting.inc) + " cost " + std::to_string(setting.cost) +
                               " post " + std::to_string(setting.post) + " llr " + std::to_string(llr_width) +
                               (setting.old_fill ? " fill 127" : "");
      rows.push_back(run(code, "EMS", name,
                         [&, config, llr_width](const Llrs& l) {
                           return ems_decode(code, fixed_llrs(l, llr_width), 8, true, config);
                         },
                         ebn0, frames, threads, min_errors, max_frames));
    }
  }

  // HARD-INPUT TABLE MAGNITUDE
  // The fallback decode sees one magnitude for every bit. The float decoder is scale free, so it runs
  // once per raw bit error rate. The point column holds the magnitude.
  const double raw_bers[] = {0.0014, 0.0011};
  const int magnitudes[] = {0, 6, 8, 12, 16, 24, 31};  // 0 is the float reference
  for (double ber : raw_bers) {
    if (!run_hard) break;
    Row reference;
    for (int magnitude : magnitudes) {
      const bool exact = magnitude != 0;
      Row row;
      row.decoder = "hard";
      row.setting = std::string(exact ? "bit-exact" : "float") + " ber " + std::to_string(ber).substr(0, 6);
      row.ebn0 = magnitude;
      row.frames = frames;
      std::atomic<int> next(0);
      std::mutex lock;
      std::vector<std::thread> workers;
      for (int t = 0; t < threads; ++t)
        workers.emplace_back([&]() {
          for (int index = next++; index < frames; index = next++) {
            std::mt19937_64 rng(kSeedBsc ^ (0x9E3779B97F4A7C15ull * static_cast<uint64_t>(index + 1)) ^
                                static_cast<uint64_t>(std::llround(ber * 1e6)));
            std::vector<uint8_t> data(code.k());
            for (uint8_t& symbol : data) symbol = static_cast<uint8_t>(rng() % 64);
            const std::vector<uint8_t> word = encode_symbols(code, data);
            const std::vector<uint8_t> read = flip_bits(word, ber, rng);
            const int level = exact ? magnitude : 16;
            std::vector<std::array<int8_t, 6>> fixed_in(word.size());
            Llrs real_in(word.size());
            for (size_t s = 0; s < word.size(); ++s)
              for (int b = 0; b < 6; ++b) {
                fixed_in[s][b] = static_cast<int8_t>(((read[s] >> b) & 1) ? -level : level);
                real_in[s][b] = fixed_in[s][b];
              }
            const EmsResult result =
                exact ? ems_decode(code, fixed_in, 8, true) : ems_decode_float(code, real_in, 8, true);
            long errors = 0;
            for (size_t s = 0; s < word.size(); ++s) errors += result.decisions[s] != word[s];
            std::lock_guard<std::mutex> guard(lock);
            row.frame_errors += errors != 0;
            row.symbol_errors += errors;
            row.iterations += result.iterations;
          }
        });
      for (std::thread& worker : workers) worker.join();
      if (!exact) reference = row;
      const bool within = row.frame_errors <= reference.frame_errors ||
                          static_cast<double>(row.frame_errors) / frames <= band_high(reference.frame_errors, frames);
      std::printf("hard      %-16s magnitude %2d  FER %4d/%-5d  iterations %.2f%s\n", row.setting.c_str(), magnitude,
                  row.frame_errors, frames, static_cast<double>(row.iterations) / frames,
                  exact ? (within ? "  within float band" : "  ABOVE float band") : "");
      std::fflush(stdout);
      rows.push_back(row);
    }
  }

  // NAND TABLE SCALE
  // Soft reads decoded with the die table of the read model scaled by 0.75 and 1.5 against the
  // unscaled table, on the same frames. The point column holds the cell sigma.
  const double table_scales[] = {1.0, 0.75, 1.5};
  const double nand_points[] = {0.0762, 0.0742};
  for (double scale : table_scales) {
    if (!run_nand) break;
    for (double sigma : nand_points) {
      Row row;
      row.decoder = "nand";
      row.setting = "table x" + std::to_string(scale).substr(0, 4);
      row.ebn0 = sigma;
      row.frames = frames;
      const ReadModel model = nand_read_model(sigma);
      const std::array<int8_t, 10> table = llr_table(model, kLlrScale * scale);
      std::atomic<int> next(0);
      std::mutex lock;
      std::vector<std::thread> workers;
      for (int t = 0; t < threads; ++t)
        workers.emplace_back([&]() {
          for (int index = next++; index < frames; index = next++) {
            std::mt19937_64 rng(kSeedNand ^ (0x9E3779B97F4A7C15ull * static_cast<uint64_t>(index + 1)) ^
                                static_cast<uint64_t>(std::llround(sigma * 100000.0)));
            std::vector<uint8_t> data(code.k());
            for (uint8_t& symbol : data) symbol = static_cast<uint8_t>(rng() % 64);
            const std::vector<uint8_t> word = encode_symbols(code, data);
            const ReadPlanes planes = read_word(model, word, rng);
            std::vector<std::array<int8_t, 6>> fixed_in(word.size());
            for (size_t n = 0; n < word.size(); ++n)
              for (int b = 0; b < 6; ++b) {
                const size_t k = 6 * n + b;
                fixed_in[n][b] = table[llr_entry(true, get_bit(planes.hard, k), get_bit(planes.soft_a, k),
                                                 get_bit(planes.soft_b, k))];
              }
            const EmsResult result = ems_decode(code, fixed_in, 8, true);
            long errors = 0;
            for (size_t s = 0; s < word.size(); ++s) errors += result.decisions[s] != word[s];
            std::lock_guard<std::mutex> guard(lock);
            row.frame_errors += errors != 0;
            row.symbol_errors += errors;
            row.iterations += result.iterations;
          }
        });
      for (std::thread& worker : workers) worker.join();
      std::printf("nand      %-16s sigma %.4f  FER %4d/%-5d  iterations %.2f\n", row.setting.c_str(), sigma,
                  row.frame_errors, frames, static_cast<double>(row.iterations) / frames);
      std::fflush(stdout);
      rows.push_back(row);
    }
  }

  print_table(rows, "log-SPA", code.n());
  print_table(rows, "prob-SPA", code.n());
  print_table(rows, "EMS", code.n());
  print_table(rows, "hard", code.n());
  print_table(rows, "nand", code.n());
  return 0;
}
