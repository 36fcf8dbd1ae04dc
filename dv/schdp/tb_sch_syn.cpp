#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbgn_sch_syn.h"
#include "code.h"
#include "job.h"
#include "tb_schdp.h"
#include "verilated.h"

using namespace schdp;

namespace {

constexpr int kLatency = 3;
constexpr long kWatchdogCycles = 3000000;

// BUILD SIZE
// The reduced build keeps syndromes of circulants up to 32 only, so its codes are drawn at
// Z = 32 and the reduced code takes the place of the default code.
#ifdef BGN_REDUCED
constexpr int kZLargest = 32;
#else
constexpr int kZLargest = 192;
#endif

int fit_z(int z) { return std::min(z, kZLargest); }

struct Update {
  int column = 0;
  int base = 0;
  uint32_t mask = 0;
  std::array<uint8_t, kLanes> old_sym{};
  std::array<uint8_t, kLanes> new_sym{};
  bool last = false;
};

struct Report {
  long due = 0;
  bool zero = false;
  long index = 0;
};

uint32_t entry_bits(const bgn::Entry& entry) {
  return entry.nz ? (1u << 14) | (static_cast<uint32_t>(entry.shift) << 6) | entry.coef : 0u;
}

// CODES
// No loader rule applies here, so entries may be zero anywhere.
bgn::Code random_code(Stimulus& stim, int z, bool twins) {
  bgn::Code code;
  code.z = z;
  code.nb = 3 + stim.below(twins ? 12 : 34);
  if (twins && code.nb % 2) ++code.nb;
  for (int j = 0; j < code.nb; ++j)
    for (int i = 0; i < bgn::kLayers; ++i) {
      bgn::Entry& entry = code.e[i][j];
      entry.nz = stim.chance(70);
      entry.shift = static_cast<uint16_t>(entry.nz ? stim.below(z) : 0);
      entry.coef = static_cast<uint8_t>(entry.nz ? stim.coef() : 0);
    }
  // Twin columns carry equal entries, so equal symbols in both cancel
  if (twins)
    for (int j = 1; j < code.nb; j += 2)
      for (int i = 0; i < bgn::kLayers; ++i) code.e[i][j] = code.e[i][j - 1];
  return code;
}

int random_z(Stimulus& stim) {
  switch (stim.below(4)) {
    case 0:
      return fit_z(16 * (2 + stim.below(11)));
    case 1:
      return stim.chance(50) ? 32 : fit_z(192);
    default:
      return fit_z(32 + stim.below(161));
  }
}

// HARNESS
struct Harness {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbgn_sch_syn> dut;
  long cycle = 0;
  long reports = 0;
  long zero_reports = 0;
  long updates = 0;
  int failures = 0;
  std::string scenario;
  uint32_t seed = 0;
  bgn::Code code;
  std::vector<uint8_t> decisions;
  std::deque<Report> pending;
  long marks = 0;

  Harness(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vbgn_sch_syn(context.get()));
  }

  void fail(const std::string& detail) {
    ++failures;
    if (failures <= 20)
      std::printf("FAIL %s seed 0x%08X cycle %ld (Z %d, Nb %d): %s\n", scenario.c_str(), seed, cycle, code.z, code.nb,
                  detail.c_str());
  }

  bool syndrome_zero() const {
    for (uint8_t value : bgn::syndrome(code, decisions))
      if (value) return false;
    return true;
  }

  void check_output() {
    while (!pending.empty() && pending.front().due < cycle) {
      fail("test " + std::to_string(pending.front().index) + " was never reported");
      pending.pop_front();
    }
    if (!dut->ssyn_done_valid) return;
    if (pending.empty() || pending.front().due != cycle) {
      fail("report with no test due in this cycle");
      return;
    }
    const Report report = pending.front();
    pending.pop_front();
    ++reports;
    if (report.zero) ++zero_reports;
    if (static_cast<bool>(dut->ssyn_done_zero) != report.zero)
      fail("test " + std::to_string(report.index) + " expected zero " + std::to_string(report.zero) + " seen " +
           std::to_string(dut->ssyn_done_zero));
  }

  // One cycle, with an optional clear and update
  void step(bool clear, const Update* update) {
    dut->clk = 0;
    dut->ssyn_clear = clear;
    dut->ssyn_z = static_cast<uint8_t>(code.z);
    dut->ssyn_upd_valid = update != nullptr;
    if (clear) {
      // An update in the clear cycle has already been applied to the cleared decisions
      if (!update) std::fill(decisions.begin(), decisions.end(), 0);
      while (!pending.empty() && pending.back().due > cycle) pending.pop_back();
    }
    if (update) {
      dut->ssyn_upd_desc = (entry_bits(code.e[1][update->column]) << 15) | entry_bits(code.e[0][update->column]);
      dut->ssyn_upd_base = static_cast<uint8_t>(update->base);
      dut->ssyn_upd_mask = static_cast<uint16_t>(update->mask);
      dut->ssyn_upd_last = update->last;
      for (int lane = 0; lane < kLanes; ++lane) {
        put_bits(words_of(dut->ssyn_upd_old), lane * kSymBits, kSymBits, update->old_sym[lane]);
        put_bits(words_of(dut->ssyn_upd_new), lane * kSymBits, kSymBits, update->new_sym[lane]);
      }
      ++updates;
      if (update->last) pending.push_back({cycle + kLatency, syndrome_zero(), marks++});
    }
    dut->eval();
    check_output();
    clock_rise(*dut, *context, cycle, kWatchdogCycles);
  }

  void reset() {
    dut->ssyn_clear = 0;
    dut->ssyn_upd_valid = 0;
    hold_reset(*dut, cycle);
    pending.clear();
  }

  void start(const bgn::Code& next) {
    code = next;
    decisions.assign(code.n(), 0);
    step(true, nullptr);
  }

  void drain() {
    for (int c = 0; c < kLatency + 3; ++c) step(false, nullptr);
    if (!pending.empty()) fail(std::to_string(pending.size()) + " tests never reported");
    pending.clear();
  }
};

// STIMULUS
// Live lanes take the tracked decision as old; dead lanes carry noise.
Update make_update(Harness& harness, Stimulus& stim, int column, int base, uint32_t mask,
                   const std::vector<uint8_t>* target) {
  Update update;
  update.column = column;
  update.base = base;
  update.mask = mask;
  const int z = harness.code.z;
  for (int lane = 0; lane < kLanes; ++lane) {
    const int symbol = column * z + (base + lane) % z;
    if ((mask >> lane) & 1) {
      update.old_sym[lane] = harness.decisions[symbol];
      update.new_sym[lane] = target ? (*target)[symbol] : static_cast<uint8_t>(stim.below(64));
      harness.decisions[symbol] = update.new_sym[lane];
    } else {
      update.old_sym[lane] = static_cast<uint8_t>(stim.below(64));
      update.new_sym[lane] = static_cast<uint8_t>(stim.below(64));
    }
  }
  return update;
}

uint32_t random_mask(Stimulus& stim) {
  switch (stim.below(4)) {
    case 0:
      return 0xFFFF;
    case 1:
      return 0xFFFFu >> stim.below(16);
    default:
      return static_cast<uint32_t>(stim.below(1 << 16));
  }
}

void random_updates(Harness& harness, Stimulus& stim, int count, int mark_percent) {
  for (int k = 0; k < count; ++k) {
    const int column = stim.below(harness.code.nb);
    Update update = make_update(harness, stim, column, stim.below(harness.code.z), random_mask(stim), nullptr);
    update.last = stim.chance(mark_percent);
    harness.step(false, &update);
  }
}

// Every symbol of the target in windows of 16 from a random start per column,
// with a wrapping window sometimes split into two updates as the scheduler does.
// The last window is marked and may be left one symbol short.
void write_target(Harness& harness, Stimulus& stim, const std::vector<uint8_t>& target, bool short_by_one) {
  const int z = harness.code.z;
  std::vector<int> columns(harness.code.nb);
  for (int j = 0; j < harness.code.nb; ++j) columns[j] = j;
  std::shuffle(columns.begin(), columns.end(), stim.rng());
  std::vector<Update> updates;
  for (int column : columns) {
    const int start = stim.below(z);
    for (int offset = 0; offset < z; offset += kLanes) {
      const int live = std::min(kLanes, z - offset);
      const uint32_t mask = (1u << live) - 1;
      const int base = (start + offset) % z;
      if (stim.chance(20) && live > 1) {
        const int split = 1 + stim.below(live - 1);
        updates.push_back(make_update(harness, stim, column, base, mask & ((1u << split) - 1), &target));
        updates.push_back(make_update(harness, stim, column, base, mask & ~((1u << split) - 1), &target));
      } else {
        updates.push_back(make_update(harness, stim, column, base, mask, &target));
      }
    }
  }
  if (short_by_one) {
    // Undo one live lane of the last window in the tracker and the update
    Update& last = updates.back();
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!((last.mask >> lane) & 1)) continue;
      const int symbol = last.column * z + (last.base + lane) % z;
      last.new_sym[lane] = static_cast<uint8_t>(last.new_sym[lane] ^ (1 + stim.below(63)));
      harness.decisions[symbol] = last.new_sym[lane];
      break;
    }
  }
  // Only the last window carries a test, so the decisions tracked so far are
  // already those it must see.
  updates.back().last = true;
  for (const Update& update : updates) harness.step(false, &update);
}

std::vector<uint8_t> twin_target(Stimulus& stim, const bgn::Code& code) {
  std::vector<uint8_t> target(code.n());
  for (int j = 0; j < code.nb; j += 2)
    for (int c = 0; c < code.z; ++c) {
      target[j * code.z + c] = static_cast<uint8_t>(stim.below(64));
      target[(j + 1) * code.z + c] = target[j * code.z + c];
    }
  return target;
}

void summary(Harness& harness, const char* name, long reports_before, long zero_before) {
  std::printf("%-14s seed 0x%08X: %ld tests, %ld zero\n", name, harness.seed, harness.reports - reports_before,
              harness.zero_reports - zero_before);
}

void run_random(Harness& harness, const char* name, uint32_t seed, bool twins, int codes) {
  harness.scenario = name;
  harness.seed = seed;
  Stimulus stim(seed);
  const long reports = harness.reports;
  const long zeros = harness.zero_reports;
  harness.reset();
  for (int n = 0; n < codes; ++n) {
    harness.start(random_code(stim, random_z(stim), twins));
    for (int round = 0; round < 3; ++round) {
      random_updates(harness, stim, 20 + stim.below(60), 10);
      const std::vector<uint8_t> target =
          twins && stim.chance(70) ? twin_target(stim, harness.code) : std::vector<uint8_t>(harness.code.n(), 0);
      write_target(harness, stim, target, stim.chance(25));
      // Later updates are applied but do not count towards that test
      random_updates(harness, stim, stim.below(5), 0);
      if (stim.chance(50)) write_target(harness, stim, target, false);
    }
    harness.drain();
  }
  summary(harness, name, reports, zeros);
}

void run_default_code(Harness& harness) {
  harness.scenario = "default_code";
  harness.seed = 0x5C2E0003;
  Stimulus stim(harness.seed);
  const long reports = harness.reports;
  const long zeros = harness.zero_reports;
  harness.reset();
  bgn::Code code = bgn::default_code();
  if (code.z > kZLargest && !(bgn::read_code_table("dv/tests/cases/reduced_code.txt", code) &&
                              bgn::check_code(code).empty() && code.z <= kZLargest)) {
    harness.fail("cannot read or use dv/tests/cases/reduced_code.txt");
    return;
  }
  harness.start(code);
  for (int word = 0; word < 12; ++word) {
    std::vector<uint8_t> data(code.k());
    for (uint8_t& sym : data) sym = static_cast<uint8_t>(stim.below(64));
    const std::vector<uint8_t> codeword = bgn::encode_symbols(code, data);
    random_updates(harness, stim, 30, 10);
    write_target(harness, stim, codeword, word % 3 == 2);
    random_updates(harness, stim, 3, 0);
    if (word % 4 == 3) harness.start(code);
  }
  harness.drain();
  summary(harness, "default_code", reports, zeros);
}

// Clears land in every cycle around a marked update, and in the same cycle as an update
void run_clears(Harness& harness) {
  harness.scenario = "clears";
  harness.seed = 0x5C2E0004;
  Stimulus stim(harness.seed);
  const long reports = harness.reports;
  const long zeros = harness.zero_reports;
  harness.reset();
  harness.start(random_code(stim, fit_z(40 + stim.below(100)), false));
  for (int round = 0; round < 400; ++round) {
    if (round % 50 == 0) harness.start(random_code(stim, random_z(stim), false));
    random_updates(harness, stim, stim.below(6), 40);
    const int gap = stim.below(kLatency + 2);
    for (int c = 0; c < gap; ++c) {
      if (stim.chance(50)) {
        Update update = make_update(harness, stim, stim.below(harness.code.nb), stim.below(harness.code.z),
                                    random_mask(stim), nullptr);
        update.last = stim.chance(50);
        harness.step(false, &update);
      } else {
        harness.step(false, nullptr);
      }
    }
    if (stim.chance(50)) {
      harness.step(true, nullptr);
    } else {
      // The update of the clear cycle applies to the cleared syndromes
      std::fill(harness.decisions.begin(), harness.decisions.end(), 0);
      Update update = make_update(harness, stim, stim.below(harness.code.nb), stim.below(harness.code.z),
                                  random_mask(stim), nullptr);
      update.last = stim.chance(70);
      if (stim.chance(30)) update.new_sym = update.old_sym;
      for (int lane = 0; lane < kLanes; ++lane)
        if ((update.mask >> lane) & 1) {
          const int symbol = update.column * harness.code.z + (update.base + lane) % harness.code.z;
          harness.decisions[symbol] = update.new_sym[lane];
        }
      harness.step(true, &update);
    }
  }
  harness.drain();
  summary(harness, "clears", reports, zeros);
}

// A reset with updates in flight leaves no report and zero syndromes
void run_reset(Harness& harness) {
  harness.scenario = "reset";
  harness.seed = 0x5C2E0005;
  Stimulus stim(harness.seed);
  const long reports = harness.reports;
  const long zeros = harness.zero_reports;
  harness.reset();
  for (int round = 0; round < 30; ++round) {
    harness.start(random_code(stim, random_z(stim), false));
    random_updates(harness, stim, 1 + stim.below(kLatency + 1), 60);
    harness.reset();
    std::fill(harness.decisions.begin(), harness.decisions.end(), 0);
    Update update = make_update(harness, stim, stim.below(harness.code.nb), 0, 0, nullptr);
    update.last = true;
    harness.step(false, &update);
    harness.drain();
  }
  summary(harness, "reset", reports, zeros);
}

}  // namespace

int main(int argc, char** argv) {
  Harness harness(argc, argv);
  run_random(harness, "random_codes", 0x5C2E0001, false, 40);
  run_random(harness, "twin_codes", 0x5C2E0002, true, 40);
  run_default_code(harness);
  run_clears(harness);
  run_reset(harness);
  harness.dut->final();
  if (harness.reports == 0 || harness.zero_reports == 0 || harness.zero_reports == harness.reports) {
    std::printf("FAIL tests did not cover both outcomes (%ld tests, %ld zero)\n", harness.reports,
                harness.zero_reports);
    return 1;
  }
  std::printf("test-sch-syn: %s, %ld updates, %ld tests, %d failures\n", harness.failures ? "FAILED" : "passed",
              harness.updates, harness.reports, harness.failures);
  return harness.failures ? 1 : 0;
}
