#pragma once
#include <array>
#include <cstdint>
#include <random>
#include <vector>

#include "code.h"

namespace bgn {

// NAMED SEEDS
constexpr uint64_t kSeedSectors = 0x53454354;  // "SECT"
constexpr uint64_t kSeedAwgn = 0x4157474E;     // "AWGN"
constexpr uint64_t kSeedNand = 0x4E414E44;     // "NAND"
constexpr uint64_t kSeedBsc = 0x42534321;      // "BSC!"

// Table units per nat: a 6-bit entry of 31 stands for an LLR of 15.5.
constexpr double kLlrScale = 2.0;

// Two Gaussian cell-voltage distributions, read at one hard threshold and at
// two soft thresholds on each side of it. For BPSK the "voltage" is the
// received sample.
struct ReadModel {
  double mean0 = 1.0;   // bit stored as 0
  double sigma0 = 1.0;
  double mean1 = -1.0;  // bit stored as 1, below mean0
  double sigma1 = 1.0;
  double hard = 0.0;    // read threshold: below it the hard bit is 1
  double inner = 0.5;   // soft A threshold offset from hard
  double outer = 1.0;   // soft B threshold offset from hard
};

struct ReadPlanes {
  std::vector<uint8_t> hard;
  std::vector<uint8_t> soft_a;
  std::vector<uint8_t> soft_b;
};

double code_rate(const Code& code);  // K / N
double awgn_sigma(double ebn0_db, double rate);
ReadModel awgn_read_model(double ebn0_db, double rate);
ReadModel nand_read_model(double sigma);

// LLR of each table entry (8 read levels, hard 0, hard 1) from the distributions.
std::array<double, 10> level_llrs(const ReadModel& model);
std::array<int8_t, 10> llr_table(const ReadModel& model, double scale = kLlrScale);
double raw_ber(const ReadModel& model);  // hard reads, zeros and ones equally likely

ReadPlanes read_word(const ReadModel& model, const std::vector<uint8_t>& symbols, std::mt19937_64& rng);

// BPSK over AWGN with the channel LLR 2y / sigma^2 of every bit, and its 6-bit quantization.
std::vector<std::array<double, 6>> awgn_llrs(const std::vector<uint8_t>& symbols, double sigma, std::mt19937_64& rng);
std::vector<std::array<int8_t, 6>> quantize_llrs(const std::vector<std::array<double, 6>>& llrs,
                                                 double scale = kLlrScale);

// Binary symmetric channel on the symbol bits.
std::vector<uint8_t> flip_bits(const std::vector<uint8_t>& symbols, double p, std::mt19937_64& rng);

}  // namespace bgn
