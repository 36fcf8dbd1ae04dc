#pragma once
#include <cstdint>
#include <cstdio>
#include <cstdlib>

#include "verilated.h"

// BUS PACKING
inline void put_bits(uint32_t* words, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit & 31);
    if ((value >> b) & 1)
      words[bit >> 5] |= mask;
    else
      words[bit >> 5] &= ~mask;
  }
}

inline uint32_t get_bits(const uint32_t* words, int lsb, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; ++b) value |= ((words[(lsb + b) >> 5] >> ((lsb + b) & 31)) & 1u) << b;
  return value;
}

// CHECKS
// Counts a check and prints the first 30 failures with their cycle. The testbench declares the
// counters checks and failures and the cycle count cycle.
#define EXPECT(cond, ...)                       \
  do {                                          \
    ++checks;                                   \
    if (!(cond)) {                              \
      ++failures;                               \
      if (failures <= 30) {                     \
        std::printf("FAIL cycle %ld: ", cycle); \
        std::printf(__VA_ARGS__);               \
        std::printf("\n");                      \
      }                                         \
    }                                           \
  } while (0)

// CLOCK
// Rising edge, then the cycle count against the watchdog
template <typename Model>
void clock_rise(Model& dut, VerilatedContext& context, long& cycle, long watchdog) {
  dut.clk = 1;
  dut.eval();
  context.timeInc(1);
  if (++cycle > watchdog) {
    std::printf("FAIL watchdog at %ld cycles\n", cycle);
    std::exit(1);
  }
}

// Whole cycle with the inputs as they stand
template <typename Model>
void clock_cycle(Model& dut, VerilatedContext& context, long& cycle, long watchdog) {
  dut.clk = 0;
  dut.eval();
  clock_rise(dut, context, cycle, watchdog);
}
