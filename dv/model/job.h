#pragma once
#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

#include "code.h"

namespace bgn {

// STATUS AND PATH CODES
enum Status : int {
  kStOkFast = 0,
  kStOkSoft = 1,
  kStOkEncode = 2,
  kStErased = 3,
  kStReread = 4,
  kStUncorrectable = 5,
  kStAborted = 6,
  kStTimeout = 7,
  kStDmaError = 8,
  kStCodeError = 9,
  kStLengthError = 10,
  kStOpcodeError = 11,
};

enum Path : int {
  kPathParser = 0,
  kPathFast = 1,
  kPathSoft = 2,
  kPathEncode = 3,
};

constexpr int kDies = 16;
constexpr int kLlrEntries = 10;  // 8 read levels, then hard 0 and hard 1
constexpr int kLlrMax = 31;
constexpr int kCostMax = 127;
constexpr int kIterMax = 16;

// REGISTER VALUES SAMPLED AT DISPATCH
struct Regs {
  int hdd_max_iter = 16;            // 1..16
  int ems_max_iter = 8;             // 1..16
  bool early_stop_disable = false;
  bool fallback_enable = true;
  int erased_threshold = 64;        // zero bits, inclusive
  uint32_t cycle_limit = 0;         // 0 disables; the harness applies it
  int8_t llr[kDies][kLlrEntries];  // stored values, -31..31

  Regs() {
    for (auto& die : llr)
      for (int k = 0; k < kLlrEntries; ++k) die[k] = (k < 4 || k == 8) ? 12 : -12;
  }
};

// Read level of one bit: 4 * hard + 2 * soft A + soft B for soft jobs.
inline int llr_entry(bool soft, int hard, int soft_a, int soft_b) {
  return soft ? 4 * hard + 2 * soft_a + soft_b : 8 + hard;
}

// A register write of -32 is stored as -31.
inline int8_t llr_store(int value) {
  if (value < -kLlrMax) return -kLlrMax;
  if (value > kLlrMax) return kLlrMax;
  return static_cast<int8_t>(value);
}

// BIT, SYMBOL AND BYTE PACKING
// A plane is the 6N-bit codeword bitstream packed LSB first into bytes,
// ceil(6N / 8) bytes, unused bits of the last byte zero.
inline int get_bit(const std::vector<uint8_t>& bytes, size_t k) { return (bytes[k >> 3] >> (k & 7)) & 1; }
inline void set_bit(std::vector<uint8_t>& bytes, size_t k, int value) {
  if (value)
    bytes[k >> 3] |= static_cast<uint8_t>(1u << (k & 7));
  else
    bytes[k >> 3] &= static_cast<uint8_t>(~(1u << (k & 7)));
}

size_t plane_bytes(const Code& code);  // ceil(6N / 8)
std::vector<uint8_t> symbols_to_plane(const std::vector<uint8_t>& symbols);
std::vector<uint8_t> plane_to_symbols(const Code& code, const std::vector<uint8_t>& plane);  // N symbols
std::vector<uint8_t> symbols_to_data(const Code& code, const std::vector<uint8_t>& symbols);  // D bytes
std::vector<uint8_t> data_to_symbols(const Code& code, const std::vector<uint8_t>& data);     // K symbols, pad bits zero

// CRC-32C, reflected, initial value and final XOR 0xFFFFFFFF
uint32_t crc32c(const uint8_t* bytes, size_t length);
inline uint32_t crc32c(const std::vector<uint8_t>& bytes) { return crc32c(bytes.data(), bytes.size()); }
bool data_crc_ok(const std::vector<uint8_t>& data);  // CRC of bytes 0..D-5 against D-4..D-1 little endian

// SYNDROME AND ERASED PAGES
// s[i * Z + r] is S_i[r]
std::vector<uint8_t> syndrome(const Code& code, const std::vector<uint8_t>& symbols);
bool is_codeword(const Code& code, const std::vector<uint8_t>& symbols);
int zero_bits(const Code& code, const std::vector<uint8_t>& plane);  // over the 6N codeword bits

// ENCODER
// sector holds D-4 bytes; the CRC is appended. Returns the N codeword symbols.
std::vector<uint8_t> encode(const Code& code, const std::vector<uint8_t>& sector);
// Parity for K data symbols as given, no CRC inserted.
std::vector<uint8_t> encode_symbols(const Code& code, const std::vector<uint8_t>& data_symbols);

// DECODE JOB
struct Result {
  int status = kStOkFast;
  int path = kPathFast;
  bool crc_flag = false;
  int iterations = 0;
  uint32_t flips01 = 0;
  uint32_t flips10 = 0;
  std::vector<uint8_t> data;       // D bytes, written to DRAM only for OK statuses
  std::vector<uint8_t> decisions;  // final N decisions of the completing decoder, empty if none ran
};

// Planes as above. soft_a and soft_b are used for soft jobs only. Without a
// soft engine, fallback is treated as disabled and a soft job throws.
Result decode_job(const Code& code, const Regs& regs, bool soft, const std::vector<uint8_t>& hard_bits,
                  const std::vector<uint8_t>* soft_a, const std::vector<uint8_t>* soft_b,
                  bool soft_engine_present, int die = 0);

// Bit LLRs of every symbol from the die table, for the soft engine.
std::vector<std::array<int8_t, 6>> job_bit_llrs(const Code& code, const Regs& regs, int die, bool soft,
                                                const std::vector<uint8_t>& hard_bits,
                                                const std::vector<uint8_t>* soft_a,
                                                const std::vector<uint8_t>* soft_b);

// Completion word as on the completion port.
uint64_t completion_word(int tag, const Result& result);

}  // namespace bgn
