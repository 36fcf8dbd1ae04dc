#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vbgn_sch_vnu.h"
#include "tb_schdp.h"
#include "verilated.h"

using namespace schdp;

namespace {

constexpr int kLatency = 3;
constexpr long kWatchdogCycles = 2000000;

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
struct Harness {
  static constexpr int latency = kLatency;

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbgn_sch_vnu> dut;
  long cycle = 0;
  long checked = 0;
  int failures = 0;
  std::string scenario;
  uint32_t seed = 0;
  std::deque<Slot> in_flight;

  Harness(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vbgn_sch_vnu(context.get()));
  }

  void fail(const std::string& detail) {
    ++failures;
    if (failures <= 20)
      std::printf("FAIL %s seed 0x%08X cycle %ld: %s\n", scenario.c_str(), seed, cycle, detail.c_str());
  }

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

  void check_output() {
    if (!dut->vnu_out_valid) {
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
    for (int lane = 0; lane < kLanes; ++lane) compare_lane(slot, lane);
    ++checked;
  }

  void step(const Slot* slot) {
    dut->clk = 0;
    dut->vnu_in_valid = slot != nullptr;
    if (slot) {
      for (int lane = 0; lane < kLanes; ++lane) {
        put_msg(dut->vnu_in_c2v.data(), lane * kMsgBits, slot->c2v[lane]);
        put_msg(dut->vnu_in_v2c.data(), lane * kMsgBits, slot->v2c[lane]);
      }
      dut->vnu_in_coef = slot->coef;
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
    dut->vnu_in_valid = 0;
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
  run_slots(harness, "random", 0x5C2D0001, Mix::kRandom, 6000, 0);
  run_slots(harness, "gaps", 0x5C2D0002, Mix::kRandom, 1500, 30);
  run_slots(harness, "overlap", 0x5C2D0003, Mix::kOverlap, 500, 5);
  run_slots(harness, "disjoint", 0x5C2D0004, Mix::kDisjoint, 300, 5);
  run_slots(harness, "equal", 0x5C2D0005, Mix::kEqual, 300, 5);
  run_slots(harness, "saturating", 0x5C2D0006, Mix::kSaturating, 500, 5);
  run_resets(harness, 0x5C2D0007, Mix::kRandom);
  harness.dut->final();
  if (harness.checked == 0) {
    std::printf("FAIL no slot was checked\n");
    return 1;
  }
  std::printf("test-sch-vnu: %s, %ld slots, %d failures\n", harness.failures ? "FAILED" : "passed", harness.checked,
              harness.failures);
  return harness.failures ? 1 : 0;
}
