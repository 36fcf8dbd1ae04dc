#pragma once
#include <cstdio>
#include <cstdlib>

#include "verilated.h"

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
