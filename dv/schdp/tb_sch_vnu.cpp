#include <cstdio>
#include <string>
#include <vector>

#include "Vbgn_sch_vnu.h"
#include "tb_schdp.h"
#include "verilated.h"

using namespace schdp;

namespace {

constexpr int kLatency = 3;

struct Expected {
  C2vWord word;
  Posterior post;
};

struct Slot {
  long index = 0;
  long cycle = 0;
  uint8_t coef = 1;
  std::array<Message, kLanes> c2v{};  // check domain
  std::array<Message, kLanes> v2c{};  // check domain
  std::array<Expected, kLanes> want{};
};

// Stored c2v, then the posterior update from its decompressed form
Expected expected_lane(const Slot& slot, int lane) {
  const uint8_t inverse = bgn::gf_inv(slot.coef);
  Expected want;
  want.word = bgn::compress(bgn::msg_scale(slot.c2v[lane], inverse));
  want.post = bgn::vn_update(bgn::msg_scale(slot.v2c[lane], inverse), bgn::decompress(want.word));
  return want;
}

// STIMULUS
enum class Mix { kRandom, kOverlap, kDisjoint, kEqual, kSaturating };

Message with_costs(Stimulus& stim, std::array<uint8_t, 16> symbols, int max_step) {
  Message msg{};
  int cost = 0;
  for (int k = 0; k < 16; ++k) {
    if (k > 0) cost = std::min(cost + stim.below(max_step + 1), bgn::kMsgCostMax);
    msg[k].sym = symbols[k];
    msg[k].cost = static_cast<uint8_t>(cost);
  }
  return msg;
}

// c2v drawn from the v2c symbols, compacted with fill repeats of its last symbol
Message overlap_c2v(Stimulus& stim, const Message& v2c, int max_step) {
  std::array<uint8_t, 16> symbols;
  for (int k = 0; k < 16; ++k) symbols[k] = v2c[k].sym;
  std::shuffle(symbols.begin(), symbols.end(), stim.rng());
  const int foreign = stim.below(17);
  for (int k = 0; k < foreign; ++k) {
    uint8_t sym;
    bool taken;
    do {
      sym = static_cast<uint8_t>(stim.below(64));
      taken = false;
      for (const MsgEntry& entry : v2c) taken = taken || entry.sym == sym;
      for (int m = 0; m < k; ++m) taken = taken || symbols[m] == sym;
    } while (taken);
    symbols[k] = sym;
  }
  Message msg = with_costs(stim, symbols, max_step);
  if (stim.chance(40)) {
    const int kept = 1 + stim.below(16);
    for (int k = kept; k < 16; ++k) {
      msg[k].sym = msg[kept - 1].sym;
      msg[k].cost = bgn::kMsgCostMax;
    }
  }
  return msg;
}

Message disjoint_c2v(Stimulus& stim, const Message& v2c, int max_step) {
  std::array<uint8_t, 16> symbols;
  std::vector<uint8_t> pool;
  for (int x = 0; x < 64; ++x) {
    bool taken = false;
    for (const MsgEntry& entry : v2c) taken = taken || entry.sym == x;
    if (!taken) pool.push_back(static_cast<uint8_t>(x));
  }
  std::shuffle(pool.begin(), pool.end(), stim.rng());
  for (int k = 0; k < 16; ++k) symbols[k] = pool[k];
  return with_costs(stim, symbols, max_step);
}

Slot make_slot(Stimulus& stim, Mix mix, long index) {
  Slot slot;
  slot.index = index;
  slot.coef = stim.coef();
  for (int lane = 0; lane < kLanes; ++lane) {
    Mix lane_mix = mix;
    if (mix == Mix::kRandom && stim.chance(30)) lane_mix = static_cast<Mix>(1 + stim.below(4));

    Message v2c;
    if (lane_mix == Mix::kEqual) {
      v2c = stim.sorted_message(0);
    } else if (lane_mix == Mix::kSaturating) {
      v2c = stim.sorted_message(stim.chance(50) ? 127 : 40);
    } else {
      const Posterior post = stim.posterior();
      const Message old = stim.chance(15) ? bgn::zero_message() : bgn::decompress(stim.c2v_word(post.msg));
      v2c = bgn::vn_v2c(post.msg, old);
    }
    slot.v2c[lane] = bgn::msg_scale(v2c, slot.coef);

    switch (lane_mix) {
      case Mix::kOverlap:
        slot.c2v[lane] = overlap_c2v(stim, slot.v2c[lane], 1 + stim.below(20));
        break;
      case Mix::kDisjoint:
        slot.c2v[lane] = disjoint_c2v(stim, slot.v2c[lane], stim.below(20));
        break;
      case Mix::kEqual:
        slot.c2v[lane] = overlap_c2v(stim, slot.v2c[lane], 0);
        for (MsgEntry& entry : slot.c2v[lane]) entry.cost = 0;
        break;
      case Mix::kSaturating:
        slot.c2v[lane] = overlap_c2v(stim, slot.v2c[lane], 60);
        break;
      default:
        slot.c2v[lane] = stim.cnu_output(stim.chance(30));
        break;
    }
    // A repeat below the fill cost, which the CNU never sends but the rule covers
    if (lane_mix != Mix::kEqual && stim.chance(20)) {
      const int later = 1 + stim.below(15);
      slot.c2v[lane][later].sym = slot.c2v[lane][stim.below(later)].sym;
    }
    slot.want[lane] = expected_lane(slot, lane);
  }
  return slot;
}

// HARNESS
struct Harness : SlotHarness<Harness, Vbgn_sch_vnu, Slot, kLatency> {
  using SlotHarness::SlotHarness;

  void drive(const Slot* slot) {
    dut->vnu_in_valid = slot != nullptr;
    if (!slot) return;
    for (int lane = 0; lane < kLanes; ++lane) {
      put_msg(dut->vnu_in_c2v.data(), lane * kMsgBits, slot->c2v[lane]);
      put_msg(dut->vnu_in_v2c.data(), lane * kMsgBits, slot->v2c[lane]);
    }
    dut->vnu_in_coef = slot->coef;
  }

  bool output_valid() const { return dut->vnu_out_valid; }

  void compare_lane(const Slot& slot, int lane) {
    const Expected& want = slot.want[lane];
    const C2vWord word = get_c2v(dut->vnu_out_c2v.data(), lane * kC2vBits);
    const Message post = get_msg(dut->vnu_out_post.data(), lane * kPostMsgBits, kPostEntryBits);
    const int floor = static_cast<int>(get_bits(words_of(dut->vnu_out_floor), lane * kPostCostBits, kPostCostBits));
    const int dec = static_cast<int>(get_bits(words_of(dut->vnu_out_dec), lane * kSymBits, kSymBits));
    const bool word_ok = word.sym == want.word.sym && word.inc == want.word.inc;
    const bool post_ok = same_msg(post, want.post.msg) && floor == want.post.floor;
    const bool dec_ok = dec == want.post.msg[0].sym;
    if (word_ok && post_ok && dec_ok) return;
    fail("slot " + std::to_string(slot.index) + " lane " + std::to_string(lane) + " h " + std::to_string(slot.coef) +
         "\n  c2v in        " + msg_text(slot.c2v[lane]) + "\n  v2c in        " + msg_text(slot.v2c[lane]) +
         "\n  c2v expected  " + c2v_text(want.word) + "\n  c2v seen      " + c2v_text(word) +
         "\n  post expected " + msg_text(want.post.msg) + " floor " + std::to_string(want.post.floor) +
         "\n  post seen     " + msg_text(post) + " floor " + std::to_string(floor) + " dec " + std::to_string(dec));
  }

  Slot next_slot(Stimulus& stim, Mix mix, long index) const { return make_slot(stim, mix, index); }
};

}  // namespace

int main(int argc, char** argv) {
  Harness harness(argc, argv);
  run_slots(harness, "random", 0x5C2D0001, Mix::kRandom, 6000, 0);
  run_slots(harness, "gaps", 0x5C2D0002, Mix::kRandom, 1500, 30);
  run_slots(harness, "overlap", 0x5C2D0003, Mix::kOverlap, 500, 5);
  run_slots(harness, "disjoint", 0x5C2D0004, Mix::kDisjoint, 300, 5);
  run_slots(harness, "equal", 0x5C2D0005, Mix::kEqual, 300, 5);
  run_slots(harness, "saturating", 0x5C2D0006, Mix::kSaturating, 500, 5);
  run_resets(harness, 0x5C2D0007, Mix::kRandom);
  return harness.finish("test-sch-vnu");
}
