#pragma once
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "ems.h"
#include "gf64.h"
#include "tb_unit.h"
#include "verilated.h"

namespace schdp {

using bgn::C2vWord;
using bgn::Message;
using bgn::MsgEntry;
using bgn::Posterior;

#ifndef SCHDP_LANES
#define SCHDP_LANES 16
#endif
constexpr int kLanes = SCHDP_LANES;

// Field widths follow the model's maxima, as the RTL follows its localparams
constexpr int bits_for(int max) { return max > 0 ? 1 + bits_for(max >> 1) : 0; }
constexpr int kSymBits = 6;
constexpr int kCostBits = bits_for(bgn::kMsgCostMax);
constexpr int kPostCostBits = bits_for(bgn::kPostCostMax);
constexpr int kIncBits = bgn::kIncBits;
constexpr int kEntryBits = kSymBits + kCostBits;
constexpr int kMsgBits = bgn::kMsgLen * kEntryBits;
constexpr int kPostEntryBits = kSymBits + kPostCostBits;
constexpr int kPostMsgBits = bgn::kMsgLen * kPostEntryBits;
constexpr int kIncLsb = bgn::kMsgLen * kSymBits;
constexpr int kC2vBits = kIncLsb + (bgn::kMsgLen - 1) * kIncBits;
constexpr int kIncMax = (1 << kIncBits) - 1;

// BUS PACKING
// Buses narrower than 65 bits are plain integers in the Verilated model
template <std::size_t Words>
uint32_t* words_of(VlWide<Words>& signal) {
  return signal.data();
}
inline uint32_t* words_of(uint32_t& signal) { return &signal; }
inline uint32_t* words_of(uint64_t& signal) { return reinterpret_cast<uint32_t*>(&signal); }

// Messages by default, posterior entries with entry_bits = kPostEntryBits
inline void put_msg(uint32_t* words, int lsb, const Message& msg, int entry_bits = kEntryBits) {
  for (int e = 0; e < bgn::kMsgLen; ++e)
    put_bits(words, lsb + e * entry_bits, entry_bits, (static_cast<uint32_t>(msg[e].cost) << kSymBits) | msg[e].sym);
}

inline Message get_msg(const uint32_t* words, int lsb, int entry_bits = kEntryBits) {
  Message msg{};
  for (int e = 0; e < bgn::kMsgLen; ++e) {
    const uint32_t field = get_bits(words, lsb + e * entry_bits, entry_bits);
    msg[e].sym = static_cast<uint8_t>(field & 63);
    msg[e].cost = static_cast<uint16_t>(field >> kSymBits);
  }
  return msg;
}

inline void put_c2v(uint32_t* words, int lsb, const C2vWord& word) {
  for (int k = 0; k < bgn::kMsgLen; ++k) put_bits(words, lsb + k * kSymBits, kSymBits, word.sym[k]);
  for (int k = 1; k < bgn::kMsgLen; ++k)
    put_bits(words, lsb + kIncLsb + (k - 1) * kIncBits, kIncBits, word.inc[k - 1]);
}

inline C2vWord get_c2v(const uint32_t* words, int lsb) {
  C2vWord word;
  for (int k = 0; k < bgn::kMsgLen; ++k) word.sym[k] = static_cast<uint8_t>(get_bits(words, lsb + k * kSymBits, kSymBits));
  for (int k = 1; k < bgn::kMsgLen; ++k)
    word.inc[k - 1] = static_cast<uint8_t>(get_bits(words, lsb + kIncLsb + (k - 1) * kIncBits, kIncBits));
  return word;
}

inline bool same_msg(const Message& a, const Message& b) {
  for (int e = 0; e < bgn::kMsgLen; ++e)
    if (a[e].sym != b[e].sym || a[e].cost != b[e].cost) return false;
  return true;
}

inline std::string msg_text(const Message& msg) {
  std::string text;
  char item[16];
  for (const MsgEntry& entry : msg) {
    std::snprintf(item, sizeof item, "%s%02x/%d", text.empty() ? "" : " ", entry.sym, entry.cost);
    text += item;
  }
  return text;
}

inline std::string c2v_text(const C2vWord& word) {
  std::string text;
  char item[16];
  for (int k = 0; k < bgn::kMsgLen; ++k) {
    std::snprintf(item, sizeof item, "%s%02x+%d", k ? " " : "", word.sym[k], k ? word.inc[k - 1] : 0);
    text += item;
  }
  return text;
}

// STIMULUS
class Stimulus {
 public:
  explicit Stimulus(uint32_t seed) : rng_(seed) {}

  int below(int n) { return static_cast<int>(rng_() % static_cast<uint32_t>(n)); }
  bool chance(int percent) { return below(100) < percent; }
  uint8_t coef() { return static_cast<uint8_t>(1 + below(63)); }

  // Distinct symbols, cost 0 first, nondecreasing steps up to max_step, clamped at 127
  Message sorted_message(int max_step, bool subgroup = false) {
    std::array<uint8_t, 64> pool;
    for (int x = 0; x < 64; ++x) pool[x] = static_cast<uint8_t>(x);
    std::shuffle(pool.begin(), pool.end(), rng_);
    // Symbols 0..15 are closed under addition, so check-node outputs repeat symbols
    if (subgroup) {
      for (int k = 0; k < 16; ++k) pool[k] = static_cast<uint8_t>(k);
      std::shuffle(pool.begin(), pool.begin() + 16, rng_);
    }
    Message msg{};
    int cost = 0;
    for (int k = 0; k < bgn::kMsgLen; ++k) {
      if (k > 0) cost = std::min(cost + below(max_step + 1), bgn::kMsgCostMax);
      msg[k].sym = pool[k];
      msg[k].cost = static_cast<uint8_t>(cost);
    }
    return msg;
  }

  // Demapped vector of random bit LLRs
  Posterior demapped(int magnitude_max) {
    std::array<int8_t, 6> llr;
    for (int8_t& value : llr) value = static_cast<int8_t>(below(2 * magnitude_max + 1) - magnitude_max);
    return bgn::ems_demap(llr);
  }

  // One output of the model's check node on random v2c, still in the check domain
  Message cnu_output(bool subgroup) {
    const int degree = 2 + below(subgroup ? 10 : 8);
    std::vector<Message> v2c(degree);
    const int max_step = chance(25) ? 1 : 1 + below(30);
    for (Message& msg : v2c) msg = sorted_message(max_step, subgroup);
    const std::vector<Message> c2v = bgn::cnu_check(v2c);
    return c2v[below(degree)];
  }

  // Posterior after a model update, which reaches the 127 clamp more often
  Posterior updated() {
    const Posterior start = demapped(31);
    const Message old = bgn::decompress(bgn::compress(cnu_output(chance(30))));
    const Message v2c = bgn::vn_v2c(start.msg, old);
    const Message c2v = bgn::decompress(bgn::compress(cnu_output(chance(30))));
    return bgn::vn_update(v2c, c2v);
  }

  Posterior posterior() {
    switch (below(6)) {
      case 0:
        return demapped(1 + below(31));
      case 1:
        return updated();
      case 2: {
        // All costs equal
        Posterior post;
        post.msg = sorted_message(0);
        post.floor = 0;
        return post;
      }
      case 3: {
        Posterior post;
        post.msg = sorted_message(chance(50) ? 127 : 20);
        post.floor = bgn::kMsgCostMax;
        return post;
      }
      default:
        return demapped(31);
    }
  }

  // Stored c2v word in the variable domain, sometimes built around the posterior's symbols
  C2vWord c2v_word(const Message& post) {
    C2vWord word;
    switch (below(6)) {
      case 0:
      case 1:
        return bgn::compress(bgn::msg_scale(cnu_output(chance(30)), coef()));
      case 2:
        // Symbols taken from the posterior, repeats allowed
        for (uint8_t& sym : word.sym) sym = post[below(16)].sym;
        for (uint8_t& inc : word.inc) inc = static_cast<uint8_t>(below(kIncMax + 1));
        return word;
      case 3: {
        // Fill: the last symbols repeat at the largest steps
        const int kept = 1 + below(16);
        for (int k = 0; k < 16; ++k) word.sym[k] = k < kept ? post[below(16)].sym : word.sym[kept - 1];
        for (int k = 1; k < 16; ++k) word.inc[k - 1] = static_cast<uint8_t>(k < kept ? below(kIncMax + 1) : kIncMax);
        return word;
      }
      case 4:
        // Flat or steepest costs
        for (uint8_t& sym : word.sym) sym = static_cast<uint8_t>(below(64));
        for (uint8_t& inc : word.inc) inc = chance(50) ? 0 : kIncMax;
        return word;
      default:
        for (uint8_t& sym : word.sym) sym = static_cast<uint8_t>(below(64));
        for (uint8_t& inc : word.inc) inc = static_cast<uint8_t>(below(kIncMax + 1));
        return word;
    }
  }

  std::mt19937& rng() { return rng_; }

 private:
  std::mt19937 rng_;
};

// RESET
// Four cycles with rst_n low. They count as cycles but do not advance the simulation time.
template <typename Model>
void hold_reset(Model& dut, long& cycle) {
  dut.rst_n = 0;
  for (int c = 0; c < 4; ++c) {
    dut.clk = 0;
    dut.eval();
    dut.clk = 1;
    dut.eval();
    ++cycle;
  }
  dut.rst_n = 1;
}

// SLOT HARNESS
// Clock, reset, watchdog and the in-order latency check of a unit that takes one slot a
// cycle and returns it Latency cycles later. The test derives from it and gives
// drive(slot or nullptr), output_valid() and compare_lane(slot, lane).
template <typename Test, typename Model, typename Slot, int Latency>
struct SlotHarness {
  static constexpr int latency = Latency;
  static constexpr long kWatchdogCycles = 2000000;

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Model> dut;
  long cycle = 0;
  long checked = 0;
  int failures = 0;
  std::string scenario;
  uint32_t seed = 0;
  std::deque<Slot> in_flight;

  SlotHarness(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Model(context.get()));
  }

  void fail(const std::string& detail) {
    ++failures;
    if (failures <= 20)
      std::printf("FAIL %s seed 0x%08X cycle %ld: %s\n", scenario.c_str(), seed, cycle, detail.c_str());
  }

  void check_output() {
    if (!test().output_valid()) {
      if (!in_flight.empty() && cycle - in_flight.front().cycle >= Latency) {
        fail("slot " + std::to_string(in_flight.front().index) + " did not leave after " + std::to_string(Latency) +
             " cycles");
        in_flight.pop_front();
      }
      return;
    }
    if (in_flight.empty()) {
      fail("output valid with no slot in flight");
      return;
    }
    const Slot slot = in_flight.front();
    in_flight.pop_front();
    if (cycle - slot.cycle != Latency)
      fail("slot " + std::to_string(slot.index) + " left after " + std::to_string(cycle - slot.cycle) + " cycles");
    for (int lane = 0; lane < kLanes; ++lane) test().compare_lane(slot, lane);
    ++checked;
  }

  void step(const Slot* slot) {
    dut->clk = 0;
    test().drive(slot);
    if (slot) {
      in_flight.push_back(*slot);
      in_flight.back().cycle = cycle;
    }
    dut->eval();
    check_output();
    clock_rise(*dut, *context, cycle, kWatchdogCycles);
  }

  void reset() {
    test().drive(nullptr);
    hold_reset(*dut, cycle);
    in_flight.clear();
  }

  void drain() {
    for (int c = 0; c < Latency + 4; ++c) step(nullptr);
    if (!in_flight.empty()) fail(std::to_string(in_flight.size()) + " slots never left");
    in_flight.clear();
  }

  // Summary line and exit code
  int finish(const char* name) {
    dut->final();
    if (checked == 0) {
      std::printf("FAIL no slot was checked\n");
      return 1;
    }
    std::printf("%s: %s, %ld slots, %d failures\n", name, failures ? "FAILED" : "passed", checked, failures);
    return failures ? 1 : 0;
  }

 private:
  Test& test() { return static_cast<Test&>(*this); }
};

// SLOT RUNS
// A harness gives reset(), step(slot or nullptr), drain(), next_slot(stimulus, mix, index),
// its latency, and the scenario, seed and checked fields.
template <typename Harness, typename Mix>
void run_slots(Harness& harness, const char* name, uint32_t seed, Mix mix, int slots, int gap_percent) {
  harness.scenario = name;
  harness.seed = seed;
  Stimulus stim(seed);
  const long before = harness.checked;
  harness.reset();
  for (int index = 0; index < slots; ++index) {
    while (stim.chance(gap_percent)) harness.step(nullptr);
    const auto slot = harness.next_slot(stim, mix, index);
    harness.step(&slot);
  }
  harness.drain();
  std::printf("%-12s seed 0x%08X: %ld slots checked\n", name, seed, harness.checked - before);
}

// A reset in mid-stream drops every slot in flight
template <typename Harness, typename Mix>
void run_resets(Harness& harness, uint32_t seed, Mix mix) {
  harness.scenario = "reset";
  harness.seed = seed;
  Stimulus stim(seed);
  harness.reset();
  for (int round = 0; round < 50; ++round) {
    const int count = 1 + stim.below(Harness::latency);
    for (int index = 0; index < count; ++index) {
      const auto slot = harness.next_slot(stim, mix, index);
      harness.step(&slot);
    }
    harness.reset();
    for (int c = 0; c < Harness::latency + 2; ++c) harness.step(nullptr);
  }
  std::printf("%-12s seed 0x%08X: 50 resets with slots in flight\n", "reset", seed);
}

}  // namespace schdp
