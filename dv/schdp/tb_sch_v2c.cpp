#include <cstdio>
#include <string>

#include "Vbgn_sch_v2c.h"
#include "tb_schdp.h"
#include "verilated.h"

using namespace schdp;

namespace {

constexpr int kLatency = 3;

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
struct Harness : SlotHarness<Harness, Vbgn_sch_v2c, Slot, kLatency> {
  using SlotHarness::SlotHarness;

  void drive(const Slot* slot) {
    dut->v2c_in_valid = slot != nullptr;
    if (!slot) return;
    for (int lane = 0; lane < kLanes; ++lane) {
      put_msg(dut->v2c_in_post.data(), lane * kPostMsgBits, slot->post[lane], kPostEntryBits);
      put_c2v(dut->v2c_in_c2v.data(), lane * kC2vBits, slot->c2v[lane]);
    }
    dut->v2c_in_c2v_zero = slot->zero;
    dut->v2c_in_coef = slot->coef;
  }

  bool output_valid() const { return dut->v2c_out_valid; }

  void compare_lane(const Slot& slot, int lane) {
    const Message seen = get_msg(dut->v2c_out_msg.data(), lane * kMsgBits);
    if (same_msg(seen, slot.want[lane])) return;
    fail("slot " + std::to_string(slot.index) + " lane " + std::to_string(lane) + (slot.zero ? " (c2v zero)" : "") +
         " h " + std::to_string(slot.coef) + "\n  post     " + msg_text(slot.post[lane]) + "\n  c2v      " +
         c2v_text(slot.c2v[lane]) + "\n  expected " + msg_text(slot.want[lane]) + "\n  seen     " + msg_text(seen));
  }

  Slot next_slot(Stimulus& stim, Mix mix, long index) const { return make_slot(stim, mix, index); }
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
  return harness.finish("test-sch-v2c");
}
