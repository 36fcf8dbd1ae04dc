#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vbgn_cnu.h"
#include "ems.h"
#include "tb_unit.h"
#include "verilated.h"

using bgn::Message;
using bgn::MsgEntry;

namespace {

#ifndef CNU_LANES
#define CNU_LANES 16
#endif
constexpr int kLanes = CNU_LANES;
constexpr int kEntryBits = 13;
constexpr int kMsgBits = bgn::kMsgLen * kEntryBits;
constexpr int kLatencyMax = 24;
constexpr long kWatchdogCycles = 2000000;

// A model built at another message length than the RTL fails here rather than in the run
constexpr size_t kBusWords = (kLanes * kMsgBits + 31) / 32;
static_assert(std::remove_reference<decltype(Vbgn_cnu::cnu_in_msg)>::type::Words == kBusWords,
              "message length of the model differs from the RTL");
static_assert(std::remove_reference<decltype(Vbgn_cnu::cnu_out_c2v)>::type::Words == kBusWords,
              "message length of the model differs from the RTL");

using LaneMessages = std::array<Message, kLanes>;

// BUS PACKING
void pack(uint32_t* words, const LaneMessages& lanes) {
  for (int lane = 0; lane < kLanes; ++lane)
    for (int e = 0; e < bgn::kMsgLen; ++e) {
      const uint32_t field = (static_cast<uint32_t>(lanes[lane][e].cost) << 6) | lanes[lane][e].sym;
      put_bits(words, lane * kMsgBits + e * kEntryBits, kEntryBits, field);
    }
}

MsgEntry unpack_entry(const uint32_t* words, int lane, int e) {
  const uint32_t field = get_bits(words, lane * kMsgBits + e * kEntryBits, kEntryBits);
  MsgEntry entry;
  entry.sym = static_cast<uint8_t>(field & 63);
  entry.cost = static_cast<uint8_t>(field >> 6);
  return entry;
}

// STIMULUS
enum class Style { kRandom, kEqual, kTies, kSaturated, kSubgroup, kInputRepeats };

Message make_message(std::mt19937& rng, Style style) {
  Message msg{};
  std::vector<int> pool(64);
  for (int x = 0; x < 64; ++x) pool[x] = x;
  std::shuffle(pool.begin(), pool.end(), rng);
  // Symbols 0..15 are closed under addition, so every chain message repeats symbols
  if (style == Style::kSubgroup) {
    for (int k = 0; k < 16; ++k) pool[k] = k;
    std::shuffle(pool.begin(), pool.begin() + 16, rng);
  }

  const int max_step = static_cast<int>(rng() % 4) == 0 ? 1 : 1 + static_cast<int>(rng() % 24);
  int cost = 0;
  for (int k = 0; k < bgn::kMsgLen; ++k) {
    if (k > 0) {
      switch (style) {
        case Style::kEqual: break;
        case Style::kTies: cost += static_cast<int>(rng() % 2); break;
        case Style::kSaturated: cost = 127; break;
        default: cost += static_cast<int>(rng() % (max_step + 1)); break;
      }
    }
    cost = std::min(cost, 127);
    msg[k].cost = static_cast<uint8_t>(cost);
    msg[k].sym = static_cast<uint8_t>(style == Style::kInputRepeats ? rng() % 6 : pool[k]);
  }
  return msg;
}

struct Check {
  int id = 0;
  int degree = 0;
  std::vector<LaneMessages> v2c;  // edge order
  std::vector<LaneMessages> c2v;  // expected, edge order
  long last_in = -1;
  int inputs_done = 0;
  int outputs_done = 0;
  long first_out = -1;
  bool late = false;
  bool reported = false;
};

enum class Act { kIdle, kEdge, kFlush };

struct Step {
  Act act = Act::kIdle;
  int check = -1;
  int edge = 0;
};

struct Scenario {
  std::string name;
  uint32_t seed = 0;
  std::vector<Check> checks;
  std::vector<Step> steps;
  bool continuous = false;  // every edge of every check back to back
};

Check new_check(std::mt19937& rng, int id, int degree, Style style) {
  Check check;
  check.id = id;
  check.degree = degree;
  check.v2c.resize(degree);
  for (auto& edge : check.v2c)
    for (auto& msg : edge) msg = make_message(rng, style);
  std::vector<std::vector<Message>> per_lane(kLanes, std::vector<Message>(degree));
  for (int lane = 0; lane < kLanes; ++lane)
    for (int k = 0; k < degree; ++k) per_lane[lane][k] = check.v2c[k][lane];
  check.c2v.resize(degree);
  for (int lane = 0; lane < kLanes; ++lane) {
    const std::vector<Message> out = bgn::cnu_check(per_lane[lane]);
    for (int k = 0; k < degree; ++k) check.c2v[k][lane] = out[k];
  }
  return check;
}

void add_check(Scenario& scenario, std::mt19937& rng, int degree, Style style, double gap_chance, int stop_after = -1) {
  const int id = static_cast<int>(scenario.checks.size());
  scenario.checks.push_back(new_check(rng, id, degree, style));
  const int edges = stop_after >= 0 ? stop_after : degree;
  for (int k = 0; k < edges; ++k) {
    while (gap_chance > 0 && std::uniform_real_distribution<double>(0, 1)(rng) < gap_chance)
      scenario.steps.push_back({Act::kIdle, -1, 0});
    scenario.steps.push_back({Act::kEdge, id, k});
  }
}

void add_idle(Scenario& scenario, int cycles) {
  for (int c = 0; c < cycles; ++c) scenario.steps.push_back({Act::kIdle, -1, 0});
}

void add_flush(Scenario& scenario) { scenario.steps.push_back({Act::kFlush, -1, 0}); }

int random_degree(std::mt19937& rng) { return 2 + static_cast<int>(rng() % 35); }

// SCENARIOS
std::vector<Scenario> build_scenarios() {
  std::vector<Scenario> all;
  auto start = [&](const char* name, uint32_t seed) {
    all.push_back(Scenario());
    all.back().name = name;
    all.back().seed = seed;
    return std::mt19937(seed);
  };

  {
    std::mt19937 rng = start("every_degree", 0xC0DE0002);
    for (int degree = 2; degree <= bgn::kDegreeMax; ++degree) {
      add_check(all.back(), rng, degree, Style::kRandom, 0.0);
      add_idle(all.back(), 30);
    }
  }
  {
    std::mt19937 rng = start("back_to_back", 0xC0DE0003);
    all.back().continuous = true;
    for (int c = 0; c < 60; ++c) add_check(all.back(), rng, random_degree(rng), Style::kRandom, 0.0);
  }
  {
    std::mt19937 rng = start("back_to_back_31_32", 0xC0DE0004);
    all.back().continuous = true;
    for (int c = 0; c < 24; ++c) add_check(all.back(), rng, 31 + c % 2, Style::kRandom, 0.0);
  }
  const struct {
    const char* name;
    uint32_t seed;
    Style style;
  } styled[] = {{"equal_costs", 0xC0DE0005, Style::kEqual},
                {"ties_at_16", 0xC0DE0006, Style::kTies},
                {"saturated", 0xC0DE0007, Style::kSaturated},
                {"chain_repeats", 0xC0DE0008, Style::kSubgroup}};
  for (const auto& entry : styled) {
    std::mt19937 rng = start(entry.name, entry.seed);
    for (int c = 0; c < 12; ++c) add_check(all.back(), rng, c < 2 ? 2 + c : random_degree(rng), entry.style, 0.0);
  }
  {
    std::mt19937 rng = start("idle_slots", 0xC0DE0009);
    for (int c = 0; c < 40; ++c) add_check(all.back(), rng, random_degree(rng), Style::kRandom, c % 2 ? 0.3 : 0.05);
  }
  {
    std::mt19937 rng = start("flush", 0xC0DE000A);
    Scenario& s = all.back();
    // In the input phase
    add_check(s, rng, 20, Style::kRandom, 0.0, 7);
    add_flush(s);
    add_check(s, rng, 12, Style::kRandom, 0.0);
    add_idle(s, 40);
    // Between the last input and the first output, and in the output phase
    for (int delay = 0; delay < 40; delay += 3) {
      add_check(s, rng, 10 + delay % 27, Style::kRandom, 0.0);
      add_idle(s, delay);
      add_flush(s);
      add_check(s, rng, random_degree(rng), Style::kRandom, 0.0);
      add_idle(s, 50);
    }
    // While the next check is arriving
    add_check(s, rng, 30, Style::kRandom, 0.0);
    add_check(s, rng, 25, Style::kRandom, 0.0, 10);
    add_flush(s);
    add_check(s, rng, 8, Style::kRandom, 0.0);
    add_idle(s, 50);
  }
  {
    std::mt19937 rng = start("random", 0xC0DE000B);
    Scenario& s = all.back();
    for (int c = 0; c < 200; ++c) {
      const int pick = static_cast<int>(rng() % 10);
      const Style style = pick < 6 ? Style::kRandom : (pick == 6 ? Style::kTies : (pick == 7 ? Style::kSubgroup : (pick == 8 ? Style::kSaturated : Style::kEqual)));
      const int degree = random_degree(rng);
      if (rng() % 40 == 0) {
        add_check(s, rng, degree, style, 0.1, static_cast<int>(rng() % degree));
        add_idle(s, static_cast<int>(rng() % 30));
        add_flush(s);
      } else {
        add_check(s, rng, degree, style, rng() % 3 == 0 ? 0.2 : 0.0);
      }
      if (rng() % 8 == 0) add_idle(s, static_cast<int>(rng() % 40));
    }
  }
  {
    std::mt19937 rng = start("input_repeats", 0xC0DE000C);
    for (int c = 0; c < 10; ++c) add_check(all.back(), rng, random_degree(rng), Style::kInputRepeats, 0.0);
  }
  for (Scenario& s : all) add_idle(s, kLatencyMax + 2 * bgn::kDegreeMax + 8);
  return all;
}

// HARNESS
struct Harness {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbgn_cnu> dut;
  long cycle = 0;
  int failures = 0;
  int worst_latency = -1;
  long failed_outputs = 0;

  explicit Harness(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vbgn_cnu(context.get()));
  }

  int scenario_failures = 0;

  void fail(const Scenario& s, const char* format, const std::string& detail) {
    ++failures;
    if (++scenario_failures <= 6)
      std::printf("FAIL %s seed 0x%08X cycle %ld: %s%s\n", s.name.c_str(), s.seed, cycle, format, detail.c_str());
  }

  void tick() { clock_cycle(*dut, *context, cycle, kWatchdogCycles); }

  void idle_inputs() {
    dut->cnu_flush = 0;
    dut->cnu_in_valid = 0;
    dut->cnu_in_first = 0;
    dut->cnu_in_last = 0;
  }

  void reset() {
    idle_inputs();
    dut->rst_n = 0;
    for (int c = 0; c < 5; ++c) tick();
    dut->rst_n = 1;
    tick();
  }

  std::string entry_text(const char* what, int check, int degree, int lane, int edge, int e, MsgEntry want, MsgEntry got) {
    char text[200];
    std::snprintf(text, sizeof text, "check %d degree %d lane %d edge %d %s entry %d: expected %d/%d, seen %d/%d", check,
                  degree, lane, edge, what, e, want.sym, want.cost, got.sym, got.cost);
    return text;
  }

  // Runs one scenario; returns edges and cycles of the busy span for the rate figure.
  void run(Scenario& s, long& edges_in, long& span) {
    reset();
    scenario_failures = 0;
    std::deque<Check*> pending;  // started and not fully output, in order
    long prev_last_out = -1;
    long first_in = -1;
    long last_out = -1;
    edges_in = 0;

    for (const Step& step : s.steps) {
      idle_inputs();
      if (step.act == Act::kEdge) {
        Check& check = s.checks[step.check];
        if (step.edge == 0) pending.push_back(&check);
        dut->cnu_in_valid = 1;
        dut->cnu_in_first = step.edge == 0;
        dut->cnu_in_last = step.edge == check.degree - 1;
        pack(dut->cnu_in_msg.data(), check.v2c[step.edge]);
        check.inputs_done = step.edge + 1;
        if (check.inputs_done == check.degree) check.last_in = cycle;
        if (first_in < 0) first_in = cycle;
        ++edges_in;
      } else if (step.act == Act::kFlush) {
        dut->cnu_flush = 1;
      }
      dut->clk = 0;
      dut->eval();

      // Outputs as the consumer samples them at this edge
      Check* front = pending.empty() ? nullptr : pending.front();
      if (dut->cnu_out_valid) {
        if (!front || front->inputs_done < front->degree) {
          fail(s, "output with no complete check waiting", "");
        } else {
          const int position = front->outputs_done;
          const int edge = front->degree - 1 - position;
          if (position == 0) {
            front->first_out = cycle;
            const long bound = std::max(front->last_in + kLatencyMax, prev_last_out + 1);
            if (cycle > prev_last_out + 1)
              worst_latency = std::max(worst_latency, static_cast<int>(cycle - front->last_in));
            if (cycle > bound && !front->late) fail(s, "first output late", " check " + std::to_string(front->id) + " by " + std::to_string(cycle - bound) + " cycles");
          }
          if (dut->cnu_out_first != (position == 0) || dut->cnu_out_last != (position == front->degree - 1))
            fail(s, "first/last flags wrong", " check " + std::to_string(front->id) + " position " + std::to_string(position));
          int bad_entries = 0;
          std::string first_bad;
          for (int lane = 0; lane < kLanes; ++lane)
            for (int e = 0; e < bgn::kMsgLen; ++e) {
              const MsgEntry c2v = unpack_entry(dut->cnu_out_c2v.data(), lane, e);
              const MsgEntry v2c = unpack_entry(dut->cnu_out_v2c.data(), lane, e);
              const MsgEntry want_c2v = front->c2v[edge][lane][e];
              const MsgEntry want_v2c = front->v2c[edge][lane][e];
              if (c2v.sym != want_c2v.sym || c2v.cost != want_c2v.cost) {
                if (bad_entries++ == 0) first_bad = entry_text("c2v", front->id, front->degree, lane, edge, e, want_c2v, c2v);
              }
              if (v2c.sym != want_v2c.sym || v2c.cost != want_v2c.cost) {
                if (bad_entries++ == 0) first_bad = entry_text("v2c", front->id, front->degree, lane, edge, e, want_v2c, v2c);
              }
            }
          if (bad_entries > 0) {
            ++failed_outputs;
            if (!front->reported) {
              front->reported = true;
              fail(s, "", first_bad + " (" + std::to_string(bad_entries) + " entries differ in this output)");
            }
          }
          if (++front->outputs_done == front->degree) {
            prev_last_out = cycle;
            last_out = cycle;
            pending.pop_front();
          }
        }
      } else if (front && front->outputs_done > 0) {
        fail(s, "gap inside a check's outputs", " check " + std::to_string(front->id));
      } else if (front && front->inputs_done == front->degree) {
        const long bound = std::max(front->last_in + kLatencyMax, prev_last_out + 1);
        if (cycle > bound && !front->late) {
          fail(s, "no output by the latency bound", " check " + std::to_string(front->id));
          front->late = true;
        }
        if (cycle > bound + 4 * bgn::kDegreeMax) {
          fail(s, "check dropped", " check " + std::to_string(front->id));
          pending.pop_front();
        }
      }

      dut->clk = 1;
      dut->eval();
      context->timeInc(1);
      ++cycle;

      if (step.act == Act::kFlush) {
        pending.clear();
        prev_last_out = -1;
      }
    }

    for (Check* check : pending)
      fail(s, "check never completed", " check " + std::to_string(check->id));
    int expected_checks = 0;
    int bad_checks = 0;
    for (const Check& check : s.checks) {
      expected_checks += check.outputs_done == check.degree;
      bad_checks += check.reported;
    }
    span = last_out >= 0 && first_in >= 0 ? last_out - first_in + 1 : 0;
    std::printf("%-20s seed 0x%08X: %zu checks, %d complete, %d with wrong outputs, %ld edges in %ld cycles\n",
                s.name.c_str(), s.seed, s.checks.size(), expected_checks, bad_checks, edges_in, span);
  }
};

}  // namespace

int main(int argc, char** argv) {
  Harness harness(argc, argv);
  std::printf("message length %d, merge length %d, %d lanes\n", bgn::kMsgLen, bgn::kMergeSteps, kLanes);
  std::vector<Scenario> scenarios = build_scenarios();
  for (Scenario& s : scenarios) {
    long edges = 0;
    long span = 0;
    harness.run(s, edges, span);

    // Sustained rate: an unbroken stream must leave within its edge count plus
    // one latency and one longest check, which a short check waiting behind a long one costs.
    if (s.continuous && span > edges + kLatencyMax + bgn::kDegreeMax) {
      ++harness.failures;
      std::printf("FAIL %s: %ld edges took %ld cycles, more than one per cycle\n", s.name.c_str(), edges, span);
    }
  }
  std::printf("worst first-output latency %d cycles after the last input (limit %d), checks not held back by the previous one\n",
              harness.worst_latency, kLatencyMax);
  if (harness.worst_latency < 0) {
    std::printf("FAIL no output was ever seen\n");
    return 1;
  }
  harness.dut->final();
  std::printf("test-cnu: %s, %d failures, %ld outputs differ from the model\n", harness.failures ? "FAILED" : "passed",
              harness.failures, harness.failed_outputs);
  return harness.failures ? 1 : 0;
}
