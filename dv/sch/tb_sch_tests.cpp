#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "Vtb_sch_top.h"
#include "tb_sch_bench.h"
#include "verilated.h"

using namespace schtb;

namespace {

// JOB BUILDERS
JobSpec soft_job(Bench& bench, const std::string& name, int code_index, int die, double sigma, int max_iter = 8,
                 bool esd = false) {
  const bgn::Code& code = bench.code(code_index);
  JobSpec spec;
  spec.name = name;
  spec.code = code_index;
  spec.die = die;
  spec.soft = true;
  spec.max_iter = max_iter;
  spec.esd = esd;
  const auto word = random_codeword(bench.rng(), code);
  if (sigma <= 0) {
    spec.hard = bgn::symbols_to_plane(word);
    spec.soft_a.assign(spec.hard.size(), 0xFF);
    spec.soft_b.assign(spec.hard.size(), 0xFF);
    return spec;
  }
  const bgn::ReadPlanes planes = bgn::read_word(bgn::nand_read_model(sigma), word, bench.rng());
  spec.hard = planes.hard;
  spec.soft_a = planes.soft_a;
  spec.soft_b = planes.soft_b;
  return spec;
}

JobSpec fallback_job(Bench& bench, const std::string& name, int code_index, int die, double ber, int max_iter = 8,
                     bool esd = false, bool with_crc = true) {
  const bgn::Code& code = bench.code(code_index);
  JobSpec spec;
  spec.name = name;
  spec.code = code_index;
  spec.die = die;
  spec.soft = false;
  spec.max_iter = max_iter;
  spec.esd = esd;
  const auto word = random_codeword(bench.rng(), code, with_crc);
  spec.hard = bgn::symbols_to_plane(ber > 0 ? bgn::flip_bits(word, ber, bench.rng()) : word);
  return spec;
}

// Soft die tables for the NAND read model at a few spreads
void load_soft_tables(Bench& bench) {
  const double sigmas[] = {0.06, 0.07, 0.08, 0.10};
  for (int d = 0; d < 4; ++d) bench.set_die_table(4 + d, table_from_model(bgn::nand_read_model(sigmas[d])));
  bench.set_die_table(9, LlrTable{20, 20, 9, 3, -20, -20, -9, -3, 7, -9});
  // The weakest level of each hard value has the sign of the other value
  bench.set_die_table(10, LlrTable{20, 12, 6, -2, -20, -12, -6, 2, 7, -9});
}

int outcome_count(const Bench& bench, const std::vector<int>& ids, int status, int min_iter = 0, int max_iter = 99) {
  int count = 0;
  for (int id : ids) {
    const Expect& e = bench.job(id).expect;
    count += !e.killed && e.status == status && e.iterations >= min_iter && e.iterations <= max_iter;
  }
  return count;
}

// TESTS
void test_soft_default(Bench& bench) {
  bench.load_code(0, reference_code());
  load_soft_tables(bench);
  bench.reset(4);
  std::vector<int> ids;
  ids.push_back(bench.add(soft_job(bench, "soft first after reset", 0, 5, 0.065)));
  ids.push_back(bench.add(soft_job(bench, "soft clean word", 0, 4, 0.0)));
  ids.push_back(bench.add(soft_job(bench, "soft sigma 0.060", 0, 4, 0.060)));
  ids.push_back(bench.add(soft_job(bench, "soft sigma 0.070", 0, 5, 0.070)));
  ids.push_back(bench.add(soft_job(bench, "soft sigma 0.075", 0, 9, 0.075)));
  ids.push_back(bench.add(soft_job(bench, "soft sigma 0.090", 0, 6, 0.090)));
  ids.push_back(bench.add(soft_job(bench, "soft table against the hard bit", 0, 10, 0.065)));
  bench.check(outcome_count(bench, ids, bgn::kStOkSoft, 0, 0) >= 1, -1, "no zero-iteration case in the set");
  bench.check(outcome_count(bench, ids, bgn::kStOkSoft, 2) >= 1, -1, "no case converging after two or more iterations");
  bench.check(outcome_count(bench, ids, bgn::kStUncorrectable) >= 1, -1, "no non-converged case in the set");
  bench.traffic().ready_percent = 60;
  bench.traffic().grant_delay_max = 20;
  bench.drain();
}

void test_fallback_default(Bench& bench) {
  bench.load_code(0, reference_code());
  bench.reset(4);
  std::vector<int> ids;
  ids.push_back(bench.add(fallback_job(bench, "fallback clean word, CRC broken", 0, 0, 0.0, 8, false, false)));
  ids.push_back(bench.add(fallback_job(bench, "fallback ber 0.0005", 0, 1, 0.0005)));
  ids.push_back(bench.add(fallback_job(bench, "fallback ber 0.0012", 0, 1, 0.0012)));
  ids.push_back(bench.add(fallback_job(bench, "fallback ber 0.002", 0, 2, 0.002)));
  ids.push_back(bench.add(fallback_job(bench, "fallback ber 0.004", 0, 3, 0.004)));
  JobSpec erased = fallback_job(bench, "fallback erased page", 0, 0, 0.0);
  std::fill(erased.hard.begin(), erased.hard.end(), 0xFF);
  ids.push_back(bench.add(erased));
  JobSpec nearly = fallback_job(bench, "fallback page with 65 zero bits", 0, 0, 0.0);
  std::fill(nearly.hard.begin(), nearly.hard.end(), 0xFF);
  for (int k = 0; k < 65; ++k) bgn::set_bit(nearly.hard, 97 * k + 3, 0);
  ids.push_back(bench.add(nearly));
  JobSpec soft_erased = soft_job(bench, "soft erased page", 0, 4, 0.0);
  std::fill(soft_erased.hard.begin(), soft_erased.hard.end(), 0xFF);
  ids.push_back(bench.add(soft_erased));
  bench.check(outcome_count(bench, ids, bgn::kStOkSoft, 0, 0) >= 1, -1, "no zero-iteration case in the set");
  bench.check(outcome_count(bench, ids, bgn::kStOkSoft, 2) >= 1, -1, "no case converging after two or more iterations");
  bench.check(outcome_count(bench, ids, bgn::kStReread) >= 1, -1, "no REREAD case in the set");
  bench.check(outcome_count(bench, ids, bgn::kStErased) >= 1, -1, "no erased case in the set");
  bench.traffic().ready_percent = 40;
  bench.traffic().grant_delay_max = 40;
  bench.drain();
}

void test_odd_codes(Bench& bench) {
  auto& rng = bench.rng();
  bgn::Code three;  // Nb = 3 staircase, every entry nonzero but (0, 2)
  three.nb = 3;
  three.z = fit_z(72);
  three.e[0][0] = bgn::Entry{true, static_cast<uint16_t>(17 % three.z), 33};
  three.e[1][0] = bgn::Entry{true, static_cast<uint16_t>(50 % three.z), 7};
  three.e[0][1] = bgn::Entry{true, static_cast<uint16_t>(3 % three.z), 41};
  three.e[1][1] = bgn::Entry{true, static_cast<uint16_t>(71 % three.z), 12};
  three.e[1][2] = bgn::Entry{true, static_cast<uint16_t>(29 % three.z), 60};
  three.start_group[0] = 4 % three.groups();
  three.start_group[1] = 2 % three.groups();
  bench.load_code(1, random_code(rng, 10, fit_z(100), true, 0.6));
  bench.load_code(2, random_code(rng, 6, fit_z(40), false, 0.5));
  bench.load_code(3, three);
  bench.load_code(4, random_code(rng, 4, fit_z(48), false, 0.5));
  bench.load_code(5, random_code(rng, 36, fit_z(192), false, 0.8));
  bench.load_code(6, random_code(rng, 8, fit_z(33), true, 0.6));
  bench.load_code(7, random_code(rng, 5, fit_z(191), false, 0.6));
  load_soft_tables(bench);
  bench.reset(4);

  const double soft_sigma[8] = {0, 0.075, 0.08, 0.08, 0.08, 0.065, 0.08, 0.075};
  const double hard_ber[8] = {0, 0.003, 0.004, 0.004, 0.004, 0.0015, 0.004, 0.003};
  std::vector<int> ids;
  for (int c = 1; c < 8; ++c) {
    const bgn::Code& code = bench.code(c);
    char name[80];
    std::snprintf(name, sizeof name, "code %d (Nb %d, Z %d) soft", c, code.nb, code.z);
    ids.push_back(bench.add(soft_job(bench, name, c, 4 + c % 4, soft_sigma[c], 8)));
    std::snprintf(name, sizeof name, "code %d (Nb %d, Z %d) fallback", c, code.nb, code.z);
    ids.push_back(bench.add(fallback_job(bench, name, c, c % 4, hard_ber[c], 8)));
  }
  bench.check(outcome_count(bench, ids, bgn::kStOkSoft, 1) >= 4, -1, "fewer than four decoded cases among the codes");
  bench.traffic().ready_percent = 70;
  bench.traffic().grant_delay_max = 10;
  bench.traffic().idle_kill_noise = true;
  bench.drain();
}

void test_back_to_back(Bench& bench) {
  bench.load_code(0, reference_code());
  bench.load_code(1, random_code(bench.rng(), 12, fit_z(64), true));
  load_soft_tables(bench);
  bench.reset(4);
  bench.add(soft_job(bench, "first codeword after reset", 0, 5, 0.068));
  bench.add(soft_job(bench, "second codeword on the same code", 0, 5, 0.068));
  bench.add(fallback_job(bench, "fallback behind them", 0, 1, 0.0015));
  bench.add(soft_job(bench, "small code, soft", 1, 6, 0.08));
  bench.add(soft_job(bench, "small code, soft again", 1, 6, 0.08));
  bench.drain();
}

void test_abort(Bench& bench) {
  bench.load_code(0, reference_code());
  bench.load_code(1, random_code(bench.rng(), 9, fit_z(40), false));
  bench.load_code(2, random_code(bench.rng(), 14, fit_z(100), true));
  load_soft_tables(bench);
  bench.reset(4);
  // Kill points lie in the first 9,000 cycles of a 16-iteration decode on the default code. A
  // shorter code decodes sooner, so its range shrinks with the code length.
  const long last_kill = 9000L * bench.code(0).n() / bgn::default_code().n();
  std::uniform_int_distribution<long> delay(20, last_kill);
  for (int round = 0; round < 3; ++round) {
    JobSpec victim = soft_job(bench, "killed mid-layer", 0, 7, 0.10, 16, true);
    victim.kill = Kill::kAfterStart;
    victim.kill_delay = delay(bench.rng());
    bench.note("round %d: kill %ld cycles after the first page read", round, victim.kill_delay);
    bench.add(victim);
    bench.add(soft_job(bench, "after the kill, Z = 40", 1, 6, 0.08, 8));
    bench.drain();
  }
  JobSpec timed = fallback_job(bench, "timed out mid-layer", 2, 2, 0.02, 16, true);
  timed.kill = Kill::kAfterStart;
  timed.timeout = true;
  timed.kill_delay = 500;
  bench.add(timed);
  bench.add(fallback_job(bench, "after the timeout, default code", 0, 1, 0.0015));
  JobSpec early = soft_job(bench, "killed before dispatch", 1, 6, 0.08);
  early.kill = Kill::kBeforeDispatch;
  bench.add(early);
  JobSpec early_timeout = fallback_job(bench, "timed out before dispatch", 2, 1, 0.003);
  early_timeout.kill = Kill::kBeforeDispatch;
  early_timeout.timeout = true;
  bench.add(early_timeout);
  bench.add(soft_job(bench, "after the early kills, Z = 100", 2, 5, 0.075));
  bench.drain();
}

// Kills at every few cycles of the first layers, so that some land between the end of a
// layer and its syndrome test, while decisions of the next layer wait in the slot queue
void test_kill_sweep(Bench& bench) {
  bench.load_code(0, reference_code());
  bench.load_code(1, random_code(bench.rng(), 9, fit_z(40), false));
  load_soft_tables(bench);
  bench.reset(4);
  for (long delay = 30; delay < 330; delay += 6) {
    JobSpec victim = soft_job(bench, "killed in the first layers", 1, 6, 0.10, 16, true);
    victim.kill = Kill::kAfterStart;
    victim.kill_delay = delay;
    bench.add(victim);
    bench.drain();
  }
  bench.add(soft_job(bench, "after the sweep, Z = 40", 1, 6, 0.08, 8));
  bench.drain();
}

void test_token(Bench& bench) {
  bench.load_code(0, reference_code());
  bench.load_code(1, random_code(bench.rng(), 8, fit_z(64), false));
  load_soft_tables(bench);
  bench.reset(4);

  // withheld for a long time, then granted
  bench.traffic().withhold = true;
  const int waiting = bench.add(soft_job(bench, "waits for the token", 0, 5, 0.068));
  bench.run_until([&] { return bench.top().sch_tok_req != 0; }, 5000, "a token request");
  bench.run(30000);
  bench.check(!bench.job(waiting).done, waiting, "finished without the token");
  bench.traffic().withhold = false;
  bench.traffic().grant_delay_max = 300;
  bench.drain();

  // killed while it waits
  bench.traffic().withhold = true;
  JobSpec killed = soft_job(bench, "killed while waiting for the token", 1, 6, 0.08);
  killed.kill = Kill::kWhileWaiting;
  bench.add(killed);
  bench.run_until([&] { return bench.top().sch_tok_req != 0; }, 5000, "a token request");
  bench.run(3000);
  bench.traffic().withhold = false;
  bench.add(soft_job(bench, "after the waiting kill", 1, 6, 0.08));
  bench.drain();

  // slow arbiter and slow output path
  bench.traffic().grant_delay_max = 2000;
  bench.traffic().release_delay_max = 3000;
  for (int k = 0; k < 4; ++k) bench.add(fallback_job(bench, "slow arbiter", 1, 1, 0.003));
  bench.drain();
}

void test_iterations(Bench& bench) {
  bench.load_code(0, reference_code());
  bench.load_code(1, random_code(bench.rng(), 8, fit_z(48), false));
  load_soft_tables(bench);
  bench.reset(4);
  bench.traffic().ready_percent = 80;

  // early stop disabled, every budget
  for (int budget = 1; budget <= 16; ++budget) {
    char name[64];
    std::snprintf(name, sizeof name, "early stop disabled, budget %d", budget);
    bench.add(fallback_job(bench, name, 1, budget % 4, 0.004, budget, true));
  }
  // early stop enabled, every budget
  for (int budget = 16; budget >= 1; --budget) {
    char name[64];
    std::snprintf(name, sizeof name, "early stop enabled, budget %d", budget);
    bench.add(soft_job(bench, name, 1, 4 + budget % 4, 0.07 + 0.001 * budget, budget, false));
  }
  bench.add(soft_job(bench, "clean word, early stop disabled, budget 2", 0, 4, 0.0, 2, true));
  bench.add(fallback_job(bench, "clean word, early stop disabled, budget 1", 1, 0, 0.0, 1, true));
  bench.add(soft_job(bench, "default code, budget 1", 0, 5, 0.07, 1, false));
  bench.drain();
}

// The decode stops at the layer-0 boundary of iteration t, and layer 1 of that
// iteration would have changed a decision: the same decode without early stop,
// cut after t iterations, ends with other decisions.
void test_layer_stop(Bench& bench) {
  bench.load_code(0, reference_code());
  bench.reset(4);
  const bgn::Code& code = bench.code(0);
  bgn::Regs regs;
  int found = 0;
  int trials = 0;
  for (; trials < 400 && !found; ++trials) {
    JobSpec spec = fallback_job(bench, "layer-boundary stop", 0, 0, 0.0018, 16, false, false);
    const auto llrs = bgn::job_bit_llrs(code, regs, 0, false, spec.hard, nullptr, nullptr);
    const bgn::EmsResult stopped = bgn::ems_decode(code, llrs, 16, true);
    if (!stopped.converged || stopped.iterations < 2) continue;
    const bgn::EmsResult full = bgn::ems_decode(code, llrs, stopped.iterations, false);
    if (full.decisions == stopped.decisions) continue;
    int changed = 0;
    for (int n = 0; n < code.n(); ++n) changed += full.decisions[n] != stopped.decisions[n];
    bench.note("trial %d stops in iteration %d after layer 0; layer 1 would change %d decisions", trials,
               stopped.iterations, changed);
    const int id = bench.add(spec);
    bench.check(bench.job(id).expect.decisions == stopped.decisions, id, "job expectation differs from the search");
    ++found;
  }
  bench.check(found == 1, -1, "the model search found no layer-boundary stop");
  bench.drain();
}

// Nb 36 staircase at Z = 184 in which the last group of each layer (group 2 of layer 0 and
// group 4 of layer 1) takes every window across Z. Each edge of the last check of a layer then
// needs a second slot write, which leaves about 36 cycles of writes after its last decision is
// queued, more than the stop test and the 16 flush cycles take.
bgn::Code wrap_end_code(std::mt19937_64& rng) {
  bgn::Code code;
  code.nb = 36;
  code.z = 184;
  code.start_group[0] = 3;
  code.start_group[1] = 5;
  for (int j = 0; j < code.nb; ++j) {
    if (j != code.nb - 1)
      code.e[0][j] = bgn::Entry{true, static_cast<uint16_t>(137 + (7 * j) % 15), static_cast<uint8_t>(1 + rng() % 63)};
    code.e[1][j] = bgn::Entry{true, static_cast<uint16_t>(105 + (11 * j) % 15), static_cast<uint8_t>(1 + rng() % 63)};
  }
  return code;
}

// Every codeword ends at a layer whose last check splits all its slot writes, so the
// controller reaches its drain state while the decision queue still holds writes
void test_drain_wait(Bench& bench) {
  bench.load_code(2, wrap_end_code(bench.rng()));
  load_soft_tables(bench);
  bench.reset(4);
  std::vector<int> ids;
  ids.push_back(bench.add(soft_job(bench, "clean word, one iteration, early stop disabled", 2, 4, 0.0, 1, true)));
  ids.push_back(bench.add(fallback_job(bench, "fallback, one iteration, early stop disabled", 2, 1, 0.002, 1, true)));
  ids.push_back(bench.add(soft_job(bench, "soft, two iterations", 2, 5, 0.07, 2, false)));
  ids.push_back(bench.add(fallback_job(bench, "fallback, three iterations", 2, 2, 0.001, 3, false)));
  ids.push_back(bench.add(fallback_job(bench, "clean fallback word, four iterations, early stop disabled", 2, 0, 0.0, 4,
                                       true)));
  bench.traffic().ready_percent = 70;
  bench.traffic().grant_delay_max = 10;
  bench.drain();
  for (int id : ids) {
    const Expect& e = bench.job(id).expect;
    bench.note("job %d, %s after %d iterations: %ld cycles in the drain state with slot writes pending", id,
               e.status == bgn::kStOkSoft ? "converged" : "not converged", e.iterations, bench.job(id).drain_wait);
    bench.check(bench.job(id).drain_wait > 0, id, "drain state never waited for the slot writer");
  }
}

void test_throughput(Bench& bench) {
  bench.load_code(0, bgn::default_code());
  load_soft_tables(bench);
  bench.reset(4);
  const int jobs = 5;
  for (int k = 0; k < jobs; ++k) bench.add(soft_job(bench, "throughput", 0, 5, 0.07, 8, true));
  bench.drain();
  const auto cycles = bench.result_cycles();
  if (static_cast<int>(cycles.size()) != jobs) {
    bench.fail(-1, "throughput run ended with %zu results", cycles.size());
    return;
  }
  const double per_codeword = static_cast<double>(cycles.back() - cycles.front()) / (jobs - 1);
  std::printf("throughput: %.0f cycles per codeword over %d codewords (limit 6553), first result at cycle %ld\n",
              per_codeword, jobs - 1, cycles.front());
  if (per_codeword > 6553) bench.fail(-1, "%.0f cycles per codeword, above 6553", per_codeword);
}

// Random codes, budgets, kills and port timing
void test_random(Bench& bench) {
  auto& rng = bench.rng();
  const int sizes[8][2] = {{32, 192}, {3, 32}, {36, 100}, {7, 57}, {18, 160}, {5, 191}, {12, 33}, {24, 80}};
  for (int c = 0; c < 8; ++c)
    bench.load_code(c, c == 0 ? reference_code() : random_code(rng, sizes[c][0], fit_z(sizes[c][1]), rng() & 1, 0.5 + 0.1 * (c % 5)));
  load_soft_tables(bench);
  bench.reset(3);
  Traffic& traffic = bench.traffic();
  traffic.ready_percent = 30 + static_cast<int>(rng() % 70);
  traffic.grant_delay_max = static_cast<int>(rng() % 100);
  traffic.release_delay_max = static_cast<int>(rng() % 1000);
  traffic.offer_gap_max = static_cast<int>(rng() % 300);
  traffic.idle_kill_noise = true;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int k = 0; k < 16; ++k) {
    const int c = static_cast<int>(rng() % 8);
    const bool soft = rng() & 1;
    const int budget = 1 + static_cast<int>(rng() % 16);
    const bool esd = rng() % 4 == 0;
    char name[64];
    std::snprintf(name, sizeof name, "random %d, code %d, %s", k, c, soft ? "soft" : "fallback");
    JobSpec spec = soft ? soft_job(bench, name, c, 4 + static_cast<int>(rng() % 4), 0.05 + 0.04 * unit(rng), budget, esd)
                        : fallback_job(bench, name, c, static_cast<int>(rng() % 4), 0.006 * unit(rng), budget, esd);
    const int roll = static_cast<int>(rng() % 20);
    if (roll == 0) spec.kill = Kill::kBeforeDispatch;
    if (roll == 1 || roll == 2) {
      spec.kill = Kill::kAfterStart;
      spec.kill_delay = static_cast<long>(rng() % 3000);
      spec.kill_may_miss = true;
    }
    spec.timeout = rng() & 1;
    if (roll == 3) std::fill(spec.hard.begin(), spec.hard.end(), 0xFF);
    bench.add(spec);
  }
  bench.drain();
}

struct TestCase {
  const char* name;
  uint64_t seed;
  std::function<void(Bench&)> run;
};

const TestCase kTests[] = {
    {"soft_default", 0x534F4654, test_soft_default},    // "SOFT"
    {"fallback_default", 0x46414C4C, test_fallback_default},  // "FALL"
    {"odd_codes", 0x4F444453, test_odd_codes},          // "ODDS"
    {"back_to_back", 0x42324221, test_back_to_back},    // "B2B!"
    {"abort", 0x4B494C4C, test_abort},                  // "KILL"
    {"token", 0x544F4B4E, test_token},                  // "TOKN"
    {"kill_sweep", 0x4B535750, test_kill_sweep},        // "KSWP"
    {"iterations", 0x49544552, test_iterations},        // "ITER"
    {"layer_stop", 0x4C415952, test_layer_stop},        // "LAYR"
    {"throughput", 0x52415445, test_throughput},        // "RATE"
    {"drain_wait", 0x4452414E, test_drain_wait},        // "DRAN"
    {"random", 0x524E4431, test_random},                // "RND1"
    {"random", 0x524E4432, test_random},                // "RND2"
    {"random", 0x524E4433, test_random},                // "RND3"
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* list = Verilated::commandArgsPlusMatch("list");
  if (list && *list) {
    for (const TestCase& t : kTests) std::printf("%s:0x%llx\n", t.name, static_cast<unsigned long long>(t.seed));
    return 0;
  }
  const char* test_arg = Verilated::commandArgsPlusMatch("test=");
  if (!test_arg || !*test_arg) {
    std::printf("FAIL no +test= given\n");
    return 1;
  }
  const std::string name = std::strchr(test_arg, '=') + 1;
  for (const TestCase& t : kTests) {
    if (name != t.name) continue;
    uint64_t seed = t.seed;
    const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
    if (seed_arg && *seed_arg) seed = std::strtoull(std::strchr(seed_arg, '=') + 1, nullptr, 0);
    Bench bench(t.name, seed);
    t.run(bench);
    return bench.finish();
  }
  std::printf("FAIL unknown test %s\n", name.c_str());
  return 1;
}
