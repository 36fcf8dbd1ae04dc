#include <array>
#include <stdexcept>

#include "job.h"

namespace bgn {

size_t plane_bytes(const Code& code) { return (6 * static_cast<size_t>(code.n()) + 7) / 8; }

std::vector<uint8_t> symbols_to_plane(const std::vector<uint8_t>& symbols) {
  std::vector<uint8_t> plane((6 * symbols.size() + 7) / 8, 0);
  for (size_t n = 0; n < symbols.size(); ++n)
    for (int b = 0; b < 6; ++b) set_bit(plane, 6 * n + b, (symbols[n] >> b) & 1);
  return plane;
}

std::vector<uint8_t> plane_to_symbols(const Code& code, const std::vector<uint8_t>& plane) {
  if (plane.size() < plane_bytes(code)) throw std::invalid_argument("plane shorter than 6N bits");
  std::vector<uint8_t> symbols(code.n(), 0);
  for (size_t n = 0; n < symbols.size(); ++n)
    for (int b = 0; b < 6; ++b) symbols[n] |= static_cast<uint8_t>(get_bit(plane, 6 * n + b) << b);
  return symbols;
}

std::vector<uint8_t> symbols_to_data(const Code& code, const std::vector<uint8_t>& symbols) {
  const size_t d = code.data_bytes();
  std::vector<uint8_t> data(d, 0);
  for (size_t k = 0; k < 8 * d; ++k) set_bit(data, k, (symbols[k / 6] >> (k % 6)) & 1);
  return data;
}

std::vector<uint8_t> data_to_symbols(const Code& code, const std::vector<uint8_t>& data) {
  const size_t d = code.data_bytes();
  if (data.size() != d) throw std::invalid_argument("data is not D bytes");
  std::vector<uint8_t> symbols(code.k(), 0);
  for (size_t k = 0; k < 8 * d; ++k) symbols[k / 6] |= static_cast<uint8_t>(get_bit(data, k) << (k % 6));
  return symbols;
}

// CRC-32C
static const std::array<uint32_t, 256>& crc_table() {
  static const std::array<uint32_t, 256> table = [] {
    std::array<uint32_t, 256> t{};
    for (uint32_t i = 0; i < 256; ++i) {
      uint32_t c = i;
      for (int k = 0; k < 8; ++k) c = (c & 1) ? (c >> 1) ^ 0x82F63B78u : c >> 1;
      t[i] = c;
    }
    return t;
  }();
  return table;
}

uint32_t crc32c(const uint8_t* bytes, size_t length) {
  const auto& table = crc_table();
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < length; ++i) crc = table[(crc ^ bytes[i]) & 0xFF] ^ (crc >> 8);
  return crc ^ 0xFFFFFFFFu;
}

bool data_crc_ok(const std::vector<uint8_t>& data) {
  if (data.size() < 4) return false;
  const size_t body = data.size() - 4;
  uint32_t stored = 0;
  for (int b = 0; b < 4; ++b) stored |= static_cast<uint32_t>(data[body + b]) << (8 * b);
  return crc32c(data.data(), body) == stored;
}

}  // namespace bgn
