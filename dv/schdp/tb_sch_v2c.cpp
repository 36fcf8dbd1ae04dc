#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vbgn_sch_v2c.h"
#include "tb_schdp.h"
#include "verilated.h"

using namespace schdp;

namespace {

constexpr int kLatency = 3;
constexpr long kWatchdogCycles = 2000000;

struct Slot {
  long index = 0;
  long cycle = 0;
  bool zero = false;
  uint8_t coef = 1;
  std::array<Message, kLanes> post{};
  std::array<C2vWord, kLanes> c2v{};
  std::array<Message, kLanes> want{};
};

Message expected_lane(const Slot& slot, int lane) {
  const Message old = slot.zero ? bgn::zero_message() : bgn::decompress(slot.c2v[lane]);
  return bgn::msg_scale(bgn::vn_v2c(slot.post[lane], old), slot.coef);
}

// CORNER LANES
// Matched symbols with large old costs push c_k far below zero, the others sit
// at the posterior maximum against a floor of 0, so c_k - m exceeds 127
// before the clamp. The old c2v reads back through its own clamp at 127.
void saturating_lane(Stimulus& stim, Message& post, C2vWord& word) {
  post = stim.sorted_message(127);
  for (int k = 1; k < 16; ++k)
    post[k].cost = static_cast<uint16_t>(stim.chance(70) ? bgn::kPostCostMax : post[k].cost);
  for (int k = 0; k < 16; ++k) word.sym[k] = post[0].sym;
  for (uint8_t& inc : word.inc) inc = kIncMax;
  if (stim.chance(50)) {
    // First occurrence at the top of the message
    for (int k = 0; k < 15; ++k) word.sym[k] = static_cast<uint8_t>(post[0].sym ^ (1 + stim.below(63)));
    word.sym[15] = post[0].sym;
  }
  for (int k = 0; k < 15; ++k)
    if (word.sym[k] != post[0].sym)
      for (int p = 1; p < 16; ++p)
        if (word.sym[k] == post[p].sym) word.sym[k] = post[0].sym;
}

void equal_lane(Stimulus& stim, Message& post, C2vWord& word) {
  post = stim.sorted_message(0);
  for (int k = 0; k < 16; ++k) word.sym[k] = post[stim.below(16)].sym;
  for (uint8_t& inc : word.inc) inc = 0;
}

enum class Mix { kRandom, kSaturating, kEqual, kZero };

Slot make_slot(Stimulus& stim, Mix mix, long index) {
  Slot slot;
  slot.index = index;
  slot.coef = stim.coef();
  slot.zero = mix == Mix::kZero || (mix == Mix::kRandom && stim.chance(10));
  for (int lane = 0; lane < kLanes; ++lane) {
    if (mix == Mix::kSaturating || (mix == Mix::kRandom && stim.chance(5))) {
      saturating_lane(stim, slot.post[lane], slot.c2v[lane]);
    } else if (mix == Mix::kEqual || (mix == Mix::kRandom && stim.chance(5))) {
      equal_lane(stim, slot.post[lane], slot.c2v[lane]);
    } else {
      slot.post[lane] = stim.posterior().msg;
      slot.c2v[lane] = stim.c2v_word(slot.post[lane]);
    }
    slot.want[lane] = expected_lane(slot, lane);
  }
  return slot;
}

// HARNESS
struct Harness {
  static constexpr int latency = kLatency;

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbgn_sch_v2c> dut;
  long cycle = 0;
  long checked = 0;
  int failures = 0;
  std::string scenario;
  uint32_t seed = 0;
  std::deque<Slot> in_flight;

  Harness(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vbgn_sch_v2c(context.get()));
  }

  void fail(const std::string& detail) {
    ++failures;
    if (failures <= 20)
      std::printf("FAIL %s seed 0x%08X cycle %ld: %s\n", scenario.c_str(), seed, cycle, detail.c_str());
  }

  void check_output() {
    if (!dut->v2c_out_valid) {
      if (!in_flight.empty() && cycle - in_flight.front().cycle >= kLatency) {
        fail("slot " + std::to_string(in_flight.front().index) + " did not leave after " + std::to_string(kLatency) +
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
    if (cycle - slot.cycle != kLatency)
      fail("slot " + std::to_string(slot.index) + " left after " + std::to_string(cycle - slot.cycle) + " cycles");
    for (int lane = 0; lane < kLanes; ++lane) {
      const Message seen = get_msg(dut->v2c_out_msg.data(), lane * kMsgBits);
      if (!same_msg(seen, slot.want[lane])) {
        fail("slot " + std::to_string(slot.index) + " lane " + std::to_string(lane) + (slot.zero ? " (c2v zero)" : "") +
             " h " + std::to_string(slot.coef) + "\n  post     " + msg_text(slot.post[lane]) + "\n  c2v      " +
             c2v_text(slot.c2v[lane]) + "\n  expected " + msg_text(slot.want[lane]) + "\n  seen     " + msg_text(seen));
      }
    }
    ++checked;
  }

  void step(const Slot* slot) {
    dut->clk = 0;
    dut->v2c_in_valid = slot != nullptr;
    if (slot) {
      for (int lane = 0; lane < kLanes; ++lane) {
        put_msg(dut->v2c_in_post.data(), lane * kPostMsgBits, slot->post[lane], kPostEntryBits);
        put_c2v(dut->v2c_in_c2v.data(), lane * kC2vBits, slot->c2v[lane]);
      }
      dut->v2c_in_c2v_zero = slot->zero;
      dut->v2c_in_coef = slot->coef;
      in_flight.push_back(*slot);
      in_flight.back().cycle = cycle;
    }
    dut->eval();
    check_output();
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    if (++cycle > kWatchdogCycles) {
      std::printf("FAIL watchdog at %ld cycles\n", cycle);
      std::exit(1);
    }
  }

  Slot next_slot(Stimulus& stim, Mix mix, long index) const { return make_slot(stim, mix, index); }

  void reset() {
    dut->rst_n = 0;
    dut->v2c_in_valid = 0;
    for (int c = 0; c < 4; ++c) {
      dut->clk = 0;
      dut->eval();
      dut->clk = 1;
      dut->eval();
      ++cycle;
    }
    dut->rst_n = 1;
    in_flight.clear();
  }

  void drain() {
    for (int c = 0; c < kLatency + 4; ++c) step(nullptr);
    if (!in_flight.empty()) fail(std::to_string(in_flight.size()) + " slots never left");
    in_flight.clear();
  }
};

}  // namespace

int main(int argc, char** argv) {
  Harness harness(argc, argv);
  run_slots(harness, "random", 0x5C2C0001, Mix::kRandom, 6000, 0);
  run_slots(harness, "gaps", 0x5C2C0002, Mix::kRandom, 2000, 30);
  run_slots(harness, "saturating", 0x5C2C0003, Mix::kSaturating, 500, 10);
  run_slots(harness, "equal", 0x5C2C0004, Mix::kEqual, 300, 10);
  run_slots(harness, "c2v_zero", 0x5C2C0006, Mix::kZero, 300, 10);
  run_resets(harness, 0x5C2C0005, Mix::kRandom);
  harness.dut->final();
  if (harness.checked == 0) {
    std::printf("FAIL no slot was checked\n");
    return 1;
  }
  std::printf("test-sch-v2c: %s, %ld slots, %d failures\n", harness.failures ? "FAILED" : "passed", harness.checked,
              harness.failures);
  return harness.failures ? 1 : 0;
}
