#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbgn_llr.h"
#include "demap.h"
#include "job.h"
#include "tb_unit.h"
#include "verilated.h"

namespace {

constexpr int kSymbols = 16;
constexpr int kEntryBits = 13;
constexpr int kMsgBits = 208;
constexpr int kFloorBits = 7;
constexpr int kTableEntries = 10;
constexpr long kWatchdogCycles = 3000000;

using Table = std::array<int, kTableEntries>;  // as driven, -32..31

// BUS PACKING
template <typename T>
uint32_t* words_of(T& signal) {
  return signal.data();
}

// One cycle of input: 16 symbols, each with three 6-bit planes
struct Beat {
  bool soft = false;
  std::array<uint8_t, kSymbols> hard{}, soft_a{}, soft_b{};
  uint32_t tag = 0;
  int table_index = 0;  // table in force when the beat is presented
  long cycle = 0;
};

// Expected output from the job model's demapper
bgn::Demapped expected_symbol(const Table& table, const Beat& beat, int symbol) {
  std::array<int8_t, 6> llr;
  for (int b = 0; b < 6; ++b) {
    const int hard = (beat.hard[symbol] >> b) & 1;
    const int soft_a = (beat.soft_a[symbol] >> b) & 1;
    const int soft_b = (beat.soft_b[symbol] >> b) & 1;
    llr[b] = bgn::llr_store(table[bgn::llr_entry(beat.soft, hard, soft_a, soft_b)]);
  }
  return bgn::demap(llr);
}

// SCENARIOS
struct Event {
  bool load = false;
  Table table{};
  bool valid = false;
  Beat beat;
};

struct Scenario {
  std::string name;
  uint32_t seed = 0;
  std::vector<Event> events;  // one per cycle
};

Table random_table(std::mt19937& rng, int magnitude_max) {
  Table table;
  for (int& value : table) value = static_cast<int>(rng() % (2 * magnitude_max + 1)) - magnitude_max;
  return table;
}

Beat random_beat(std::mt19937& rng, bool soft) {
  Beat beat;
  beat.soft = soft;
  for (int s = 0; s < kSymbols; ++s) {
    beat.hard[s] = static_cast<uint8_t>(rng() % 64);
    beat.soft_a[s] = static_cast<uint8_t>(rng() % 64);
    beat.soft_b[s] = static_cast<uint8_t>(rng() % 64);
  }
  return beat;
}

void push_load(Scenario& s, const Table& table) {
  Event event;
  event.load = true;
  event.table = table;
  s.events.push_back(event);
}

void push_beat(Scenario& s, const Beat& beat) {
  Event event;
  event.valid = true;
  event.beat = beat;
  s.events.push_back(event);
}

void push_idle(Scenario& s, int cycles) {
  for (int c = 0; c < cycles; ++c) s.events.push_back(Event());
}

// Every level combination of a bit sextet, 16 symbols a beat
void sweep_levels(Scenario& s, const Table& table) {
  push_load(s, table);
  Beat beat;
  beat.soft = true;
  int slot = 0;
  for (int code = 0; code < (1 << 18); ++code) {
    for (int b = 0; b < 6; ++b) {
      const int level = (code >> (3 * b)) & 7;
      const uint8_t mask = static_cast<uint8_t>(1u << b);
      beat.hard[slot] = static_cast<uint8_t>((beat.hard[slot] & ~mask) | (((level >> 2) & 1) << b));
      beat.soft_a[slot] = static_cast<uint8_t>((beat.soft_a[slot] & ~mask) | (((level >> 1) & 1) << b));
      beat.soft_b[slot] = static_cast<uint8_t>((beat.soft_b[slot] & ~mask) | ((level & 1) << b));
    }
    if (++slot == kSymbols) {
      push_beat(s, beat);
      slot = 0;
    }
  }
}

std::vector<Scenario> build_scenarios() {
  std::vector<Scenario> all;
  auto start = [&](const char* name, uint32_t seed) {
    all.push_back(Scenario());
    all.back().name = name;
    all.back().seed = seed;
    return std::mt19937(seed);
  };

  {
    std::mt19937 rng = start("random_tables", 0x11A0001);
    for (int block = 0; block < 60; ++block) {
      push_load(all.back(), random_table(rng, 31));
      const int beats = 1 + static_cast<int>(rng() % 60);
      for (int k = 0; k < beats; ++k) {
        push_beat(all.back(), random_beat(rng, rng() % 2));
        if (rng() % 5 == 0) push_idle(all.back(), 1 + static_cast<int>(rng() % 3));
      }
    }
  }
  {
    // Loads land between inputs, while earlier beats are still in the pipeline
    std::mt19937 rng = start("load_timing", 0x11A0002);
    for (int k = 0; k < 3000; ++k) {
      if (rng() % 4 == 0) push_load(all.back(), random_table(rng, 31));
      push_beat(all.back(), random_beat(rng, rng() % 3 != 0));
    }
  }
  {
    std::mt19937 rng = start("hard_input", 0x11A0003);
    for (int magnitude = 0; magnitude <= 31; ++magnitude) {
      Table table = random_table(rng, 31);
      table[8] = magnitude;
      table[9] = -magnitude;
      push_load(all.back(), table);
      for (int k = 0; k < 20; ++k) push_beat(all.back(), random_beat(rng, false));
    }
  }
  {
    std::mt19937 rng = start("extreme_values", 0x11A0004);
    const Table tables[] = {{31, 31, 31, 31, -31, -31, -31, -31, 31, -31},
                            {-31, -31, -31, -31, -31, -31, -31, -31, -31, -31},
                            {0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
                            {31, 1, -1, 0, -31, 30, -30, 2, 1, -1},
                            {-32, 31, -32, 31, -32, 31, -32, 31, -32, 31},
                            {-32, -32, -32, -32, -32, -32, -32, -32, -32, -32}};
    for (const Table& table : tables) {
      push_load(all.back(), table);
      for (int k = 0; k < 200; ++k) push_beat(all.back(), random_beat(rng, k % 4 != 0));
    }
  }
  {
    // All 8^6 level patterns on tables whose magnitudes tie in every way at entry 16
    start("tie_sweep", 0x11A0005);
    sweep_levels(all.back(), {0, 1, 2, 3, -1, -2, -3, 0, 1, -1});
    sweep_levels(all.back(), {5, 5, 5, -5, -5, -5, 10, -10, 5, -5});
    sweep_levels(all.back(), {1, 2, 3, 4, -5, -6, -7, -31, 2, -2});
  }
  for (Scenario& s : all) push_idle(s, 64);
  return all;
}

// HARNESS
struct Harness {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbgn_llr> dut;
  long cycle = 0;
  int failures = 0;
  long latency = -1;
  long beats_checked = 0;

  explicit Harness(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vbgn_llr(context.get()));
  }

  void fail(const Scenario& s, const std::string& detail) {
    ++failures;
    if (failures <= 25) std::printf("FAIL %s seed 0x%08X cycle %ld: %s\n", s.name.c_str(), s.seed, cycle, detail.c_str());
  }

  void tick() { clock_cycle(*dut, *context, cycle, kWatchdogCycles); }

  void reset() {
    dut->llr_cfg_load = 0;
    dut->llr_in_valid = 0;
    dut->rst_n = 0;
    for (int c = 0; c < 5; ++c) tick();
    dut->rst_n = 1;
    tick();
  }

  void compare(const Scenario& s, const std::vector<Table>& tables, const Beat& beat) {
    for (int symbol = 0; symbol < kSymbols; ++symbol) {
      const bgn::Demapped want = expected_symbol(tables[beat.table_index], beat, symbol);
      bool same = static_cast<int>(get_bits(words_of(dut->llr_out_floor), symbol * kFloorBits, kFloorBits)) == want.floor;
      int first_bad = -1;
      for (int e = 0; e < 16; ++e) {
        const uint32_t field = get_bits(words_of(dut->llr_out_msg), symbol * kMsgBits + e * kEntryBits, kEntryBits);
        if ((field & 63) != want.entry[e].sym || (field >> 6) != want.entry[e].cost) {
          same = false;
          if (first_bad < 0) first_bad = e;
        }
      }
      if (!same) {
        char text[240];
        const int e = first_bad < 0 ? 0 : first_bad;
        const uint32_t field = get_bits(words_of(dut->llr_out_msg), symbol * kMsgBits + e * kEntryBits, kEntryBits);
        std::snprintf(text, sizeof text,
                      "beat %u symbol %d (%s, hard %02x A %02x B %02x): entry %d expected %d/%d seen %d/%d, floor "
                      "expected %d seen %u",
                      beat.tag, symbol, beat.soft ? "soft" : "hard", beat.hard[symbol], beat.soft_a[symbol],
                      beat.soft_b[symbol], e, want.entry[e].sym, want.entry[e].cost, field & 63, field >> 6, want.floor,
                      get_bits(words_of(dut->llr_out_floor), symbol * kFloorBits, kFloorBits));
        fail(s, text);
      }
    }
  }

  void run(const Scenario& s) {
    reset();
    std::vector<Table> tables(1);
    tables[0].fill(0);
    bool table_loaded = false;
    std::deque<Beat> in_flight;
    uint32_t tag = 0;
    long seen = 0;

    for (const Event& event : s.events) {
      dut->llr_cfg_load = event.load;
      dut->llr_in_valid = event.valid;
      if (event.load) {
        uint64_t packed = 0;
        for (int k = 0; k < kTableEntries; ++k) packed |= static_cast<uint64_t>(event.table[k] & 63) << (6 * k);
        dut->llr_cfg_table = packed;
      }
      if (event.valid) {
        Beat beat = event.beat;
        beat.tag = tag++;
        beat.table_index = static_cast<int>(tables.size()) - 1;
        beat.cycle = cycle;
        if (!table_loaded) fail(s, "scenario drives data before a table load");
        dut->llr_in_soft = beat.soft;
        for (int symbol = 0; symbol < kSymbols; ++symbol) {
          const uint32_t bits = beat.hard[symbol] | (beat.soft_a[symbol] << 6) | (static_cast<uint32_t>(beat.soft_b[symbol]) << 12);
          put_bits(words_of(dut->llr_in_bits), 18 * symbol, 18, bits);
        }
        put_user(beat.tag);
        in_flight.push_back(beat);
      }
      dut->clk = 0;
      dut->eval();

      if (dut->llr_out_valid) {
        if (in_flight.empty()) {
          fail(s, "output with no input in flight");
        } else {
          const Beat& beat = in_flight.front();
          const uint32_t user = get_user();
          if (user != beat.tag) fail(s, "user field " + std::to_string(user) + ", expected " + std::to_string(beat.tag));
          const long delay = cycle - beat.cycle;
          if (latency < 0) latency = delay;
          if (delay != latency)
            fail(s, "latency " + std::to_string(delay) + " after " + std::to_string(latency) + " before");
          compare(s, tables, beat);
          in_flight.pop_front();
          ++seen;
        }
      } else if (!in_flight.empty() && latency >= 0 && cycle - in_flight.front().cycle > latency) {
        fail(s, "beat " + std::to_string(in_flight.front().tag) + " never came out");
        in_flight.pop_front();
      }

      dut->clk = 1;
      dut->eval();
      context->timeInc(1);
      ++cycle;
      if (event.load) {
        tables.push_back(event.table);
        table_loaded = true;
      }
      if (cycle > kWatchdogCycles) {
        std::printf("FAIL watchdog at %ld cycles\n", cycle);
        std::exit(1);
      }
    }
    if (!in_flight.empty()) fail(s, std::to_string(in_flight.size()) + " beats never came out");
    beats_checked += seen;
    std::printf("%-16s seed 0x%08X: %ld beats checked, %zu table loads\n", s.name.c_str(), s.seed, seen, tables.size() - 1);
  }

  void put_user(uint32_t value) { dut->llr_in_user = value & 0xFFFF; }
  uint32_t get_user() { return dut->llr_out_user & 0xFFFF; }
};

}  // namespace

int main(int argc, char** argv) {
  Harness harness(argc, argv);
  for (const Scenario& s : build_scenarios()) harness.run(s);
  if (harness.beats_checked == 0 || harness.latency < 0) {
    std::printf("FAIL no output was checked\n");
    return 1;
  }
  harness.dut->final();
  std::printf("latency %ld cycles, %ld beats\n", harness.latency, harness.beats_checked);
  std::printf("test-llr: %s, %d failures\n", harness.failures ? "FAILED" : "passed", harness.failures);
  return harness.failures ? 1 : 0;
}
