#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbgn_hdd.h"
#include "channel.h"
#include "code.h"
#include "gf64.h"
#include "hdd.h"
#include "job.h"
#include "tb_unit.h"
#include "verilated.h"

using namespace bgn;

namespace {

// BUILD SIZE
// The reduced build holds circulants up to 32 only, so its codes are drawn at Z = 32 and the
// reduced code takes the place of the default code.
#ifdef BGN_REDUCED
constexpr int kZLargest = 32;
#else
constexpr int kZLargest = 192;
#endif
constexpr const char* kReducedCodeFile = "dv/tests/cases/reduced_code.txt";

constexpr int kPages = 8;
constexpr int kPageRows = kPages * kNbMax;
constexpr int kColWords = kZLargest * 6 / 32;
constexpr int kSlots = 2;
constexpr long kWatchdogCycles = 30000;  // no result for this long fails the run
constexpr int kFieldCoef = 0, kFieldShift = 6, kFieldNz = 14;

using Column = std::array<uint32_t, kColWords>;
static_assert(sizeof(Vbgn_hdd::cmd_pg_rd_data) == sizeof(Column) && sizeof(Vbgn_hdd::hdd_slot_wr_data) == sizeof(Column),
              "column ports do not match the build size");

int failures = 0;
int checks = 0;

long cycle = 0;

int fit_z(int z) { return std::min(z, kZLargest); }

// Default code, or the reduced code when the build cannot hold the default code
Code reference_code() {
  if (default_code().z <= kZLargest) return default_code();
  Code code;
  const bool read = read_code_table(kReducedCodeFile, code);
  EXPECT(read && check_code(code).empty() && code.z <= kZLargest, "cannot read or use %s", kReducedCodeFile);
  return code;
}

Column column_word(const std::vector<uint8_t>& symbols, int col, int z) {
  Column word{};
  for (int c = 0; c < z; ++c) {
    const unsigned value = symbols[col * z + c];
    for (int b = 0; b < 6; ++b)
      if ((value >> b) & 1) word[(6 * c + b) / 32] |= 1u << ((6 * c + b) % 32);
  }
  return word;
}

uint64_t bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int k = 0; k < width; ++k) value |= static_cast<uint64_t>((words[(lsb + k) / 32] >> ((lsb + k) % 32)) & 1) << k;
  return value;
}

uint32_t entry_bits(const Entry& e) {
  return e.nz ? (1u << kFieldNz) | (static_cast<uint32_t>(e.shift) << kFieldShift) | (e.coef << kFieldCoef) : 0;
}

struct Job {
  int tag = 0;
  int code = 0;
  uint64_t addr = 0;
  bool erased = false;
  std::vector<uint8_t> hard;  // N symbols
  std::string name;
  // filled at dispatch
  int page = -1;
  int budget = 16;
  bool esd = false;
  HddResult expect;
  bool killed = false;
  bool timeout = false;
};

struct SlotState {
  bool free = true;
  long release_at = -1;
  std::map<int, Column> columns;
};

class Bench {
 public:
  explicit Bench(std::mt19937_64& rng) : rng_(rng), top_(new Vbgn_hdd) {
    for (auto& row : page_ram_) row.fill(0);
  }

  void set_code(int index, const Code& code) { codes_[index] = code; }

  void add_job(Job job) { pending_.push_back(std::move(job)); }

  void set_registers(int budget, bool esd) {
    budget_ = budget;
    esd_ = esd;
  }

  void set_traffic(int offer_percent, int ready_percent, int kill_per_mille) {
    offer_percent_ = offer_percent;
    ready_percent_ = ready_percent;
    kill_per_mille_ = kill_per_mille;
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    for (int k = 0; k < cycles; ++k) step();
    top_->rst_n = 1;
    for (auto& s : slots_) s = SlotState();
    claims_.clear();
    inflight_.clear();
    for (auto& held : page_held_) held = false;
    offering_ = false;
    kill_mask_ = kill_timeout_ = 0;
    last_progress_ = cycle;
  }

  // Runs until every pending job has its result, or the watchdog fires.
  bool drain() {
    last_progress_ = cycle;
    while (!pending_.empty() || !inflight_.empty() || offering_) {
      step();
      if (cycle - last_progress_ > kWatchdogCycles) {
        EXPECT(false, "watchdog: no result for %ld cycles, %zu in flight, %zu pending", kWatchdogCycles,
               inflight_.size(), pending_.size());
        return false;
      }
    }
    // idle within 64 cycles once all results are out
    for (int k = 0; k < 64 && !top_->hdd_idle; ++k) step();
    EXPECT(top_->hdd_idle, "hdd_idle low after the last result");
    for (int p = 0; p < kPages; ++p) EXPECT(!page_held_[p], "page %d never freed", p);
    return true;
  }

  // Abandons the traffic in flight: reset with jobs outstanding.
  void reset_in_traffic(int after_cycles) {
    for (int k = 0; k < after_cycles; ++k) step();
    const size_t dropped = inflight_.size() + (offering_ ? 1 : 0);
    pending_.clear();
    reset(3);
    std::printf("reset with %zu jobs outstanding\n", dropped);
  }

  int results() const { return results_; }
  void print_outcomes() const {
    for (const auto& kv : outcomes_) std::printf("  %-14s %d\n", kv.first.c_str(), kv.second);
  }
  Vbgn_hdd& top() { return *top_; }

 private:
  void drive() {
    // job offer
    if (!offering_ && !pending_.empty() && rng_() % 100 < static_cast<unsigned>(offer_percent_)) {
      int page = -1;
      for (int p = 0; p < kPages; ++p)
        if (!page_held_[p]) {
          page = p;
          break;
        }
      if (page >= 0 && !tag_active(pending_.front().tag)) {
        offer_ = pending_.front();
        pending_.pop_front();
        offer_.page = page;
        const Code& code = codes_[offer_.code];
        for (int j = 0; j < code.nb; ++j) page_ram_[page * kNbMax + j] = column_word(offer_.hard, j, code.z);
        page_held_[page] = true;
        offering_ = true;
      }
    }
    top_->cmd_hdd_valid = offering_;
    const uint64_t job_word = static_cast<uint64_t>(offer_.tag) | static_cast<uint64_t>(kKindHard) << 5 |
                              static_cast<uint64_t>(offer_.code) << 7 | static_cast<uint64_t>(offer_.addr) << 14 |
                              static_cast<uint64_t>(offer_.page) << 49;
    top_->cmd_hdd_job = offering_ ? job_word : (rng_() & ((1ull << 52) - 1));
    top_->cmd_hdd_erased = offering_ ? offer_.erased : (rng_() & 1);
    top_->reg_hdd_max_iter = budget_;
    top_->reg_esd = esd_;

    uint64_t z_field = 0, nb_field = 0;
    for (int c = 0; c < 8; ++c) {
      z_field |= static_cast<uint64_t>(codes_[c].z & 0xFF) << (8 * c);
      nb_field |= static_cast<uint64_t>(codes_[c].nb & 0x3F) << (6 * c);
    }
    top_->reg_code_z = z_field;
    top_->reg_code_nb = nb_field;

    // kills of accepted jobs
    if (kill_per_mille_ && !inflight_.empty() && rng_() % 1000 < static_cast<unsigned>(kill_per_mille_)) {
      Job& victim = inflight_[rng_() % inflight_.size()];
      if (!victim.killed) {
        victim.killed = true;
        victim.timeout = rng_() & 1;
        kill_mask_ |= 1u << victim.tag;
        if (victim.timeout) kill_timeout_ |= 1u << victim.tag;
      }
    }
    top_->cmd_kill_mask = kill_mask_;
    top_->cmd_kill_timeout = kill_timeout_;

    uint32_t free_bits = 0;
    for (int s = 0; s < kSlots; ++s) {
      if (!slots_[s].free && slots_[s].release_at >= 0 && cycle >= slots_[s].release_at) {
        slots_[s] = SlotState();
      }
      free_bits |= slots_[s].free << s;
    }
    top_->dma_slot_free = free_bits;
    top_->dma_res_ready = rng_() % 100 < static_cast<unsigned>(ready_percent_);
  }

  bool tag_active(int tag) const {
    for (const Job& j : inflight_)
      if (j.tag == tag) return true;
    return false;
  }

  // Outputs are not looked at while reset is asserted: until the first edge
  // of reset they still hold their random initial values.
  void observe() {
    if (!top_->rst_n) return;

    // job handshake
    if (offering_ && top_->hdd_cmd_ready) {
      Job job = offer_;
      job.budget = budget_;
      job.esd = esd_;
      if (!job.erased) job.expect = hdd_decode(codes_[job.code], job.hard, budget_, !esd_);
      inflight_.push_back(std::move(job));
      offering_ = false;
    }

    // column descriptor lookup, registered
    const int code_index = top_->hdd_col_code & 7;
    const int col = top_->hdd_col_idx & 63;
    const Code& code = codes_[code_index];
    desc_next_ = col < kNbMax ? entry_bits(code.e[1][col]) << 15 | entry_bits(code.e[0][col]) : 0;

    // page read, two cycles from request to data
    page_read_ = top_->hdd_pg_rd_en;
    if (page_read_) {
      page_row_ = top_->hdd_pg_rd_addr;
      EXPECT(page_row_ < kPageRows && page_held_[page_row_ / kNbMax], "read of row %d of a page not held",
             page_row_);
    }

    if (top_->hdd_pg_free_valid) {
      const int page = top_->hdd_pg_free_idx & 7;
      EXPECT(page_held_[page], "free of page %d that is not held", page);
      page_held_[page] = false;
    }

    // slots
    for (int s = 0; s < kSlots; ++s)
      if ((top_->hdd_slot_claim >> s) & 1) {
        EXPECT(slots_[s].free, "claim of busy slot %d", s);
        slots_[s] = SlotState();
        slots_[s].free = false;
        claims_.push_back(s);
      }
    if (top_->hdd_slot_wr_en) {
      const int s = top_->hdd_slot_wr_slot & 1;
      const int wcol = top_->hdd_slot_wr_col & 63;
      EXPECT(!slots_[s].free, "write to unclaimed slot %d", s);
      Column data;
      for (int w = 0; w < kColWords; ++w) data[w] = top_->hdd_slot_wr_data[w];
      slots_[s].columns[wcol] = data;
    }

    // result
    if (top_->hdd_res_valid && top_->dma_res_ready) check_result();
  }

  void check_result() {
    uint32_t words[3];
    for (int w = 0; w < 3; ++w) words[w] = top_->hdd_res_data[w];
    const int tag = static_cast<int>(bits(words, 0, 5));
    const int code_index = static_cast<int>(bits(words, 5, 3));
    const uint64_t addr = bits(words, 8, 35);
    const int slot = static_cast<int>(bits(words, 43, 1));
    const bool has_data = bits(words, 44, 1);
    const int status = static_cast<int>(bits(words, 45, 4));
    const int iterations = static_cast<int>(bits(words, 49, 5));
    const uint32_t flips01 = static_cast<uint32_t>(bits(words, 54, 16));
    const uint32_t flips10 = static_cast<uint32_t>(bits(words, 70, 16));

    ++results_;
    last_progress_ = cycle;
    if (inflight_.empty()) {
      EXPECT(false, "result for tag %d with no job in flight", tag);
      return;
    }
    Job job = inflight_.front();
    inflight_.pop_front();
    const char* name = job.name.c_str();
    EXPECT(tag == job.tag && code_index == job.code && addr == job.addr, "%s: result for tag %d, expected %d", name,
           tag, job.tag);
    kill_mask_ &= ~(1u << job.tag);
    kill_timeout_ &= ~(1u << job.tag);

    const int kill_status = job.timeout ? kStTimeout : kStAborted;
    if (job.killed && !has_data && status == kill_status) {
      ++outcomes_["killed"];
      EXPECT(iterations == 0 && flips01 == 0 && flips10 == 0, "%s: killed result carries counts", name);
      return;
    }
    if (job.erased) {
      ++outcomes_["erased"];
      EXPECT(status == kStErased && !has_data && iterations == 0 && flips01 == 0 && flips10 == 0,
             "%s: erased page gave status %d data %d", name, status, has_data);
      return;
    }

    const Code& code = codes_[job.code];
    const HddResult& e = job.expect;
    ++outcomes_[e.converged ? "converged" : "not converged"];
    if (!e.converged) {
      EXPECT(status == kStReread && !has_data && iterations == e.iterations && flips01 == 0 && flips10 == 0,
             "%s: expected REREAD after %d, got status %d data %d iterations %d", name, e.iterations, status, has_data,
             iterations);
      return;
    }

    uint32_t exp01 = 0, exp10 = 0;
    for (int n = 0; n < code.n(); ++n)
      for (int b = 0; b < 6; ++b) {
        const int read = (job.hard[n] >> b) & 1, decoded = (e.decisions[n] >> b) & 1;
        exp01 += !read && decoded;
        exp10 += read && !decoded;
      }
    EXPECT(status == kStOkFast && has_data && iterations == e.iterations,
           "%s: expected success after %d, got status %d data %d iterations %d", name, e.iterations, status, has_data,
           iterations);
    EXPECT(flips01 == exp01 && flips10 == exp10, "%s: flips %u/%u, expected %u/%u", name, flips01, flips10, exp01,
           exp10);
    if (!has_data) return;

    EXPECT(!claims_.empty() && claims_.front() == slot, "%s: result names slot %d, not the oldest claim", name, slot);
    if (!claims_.empty()) claims_.pop_front();
    int wrong = 0;
    for (int j = 0; j < code.nb - 2; ++j) {
      auto it = slots_[slot].columns.find(j);
      wrong += it == slots_[slot].columns.end() || it->second != column_word(e.decisions, j, code.z);
    }
    EXPECT(wrong == 0, "%s: %d of %d slot columns differ from the model", name, wrong, code.nb - 2);
    slots_[slot].release_at = cycle + static_cast<long>(rng_() % 40);
  }

  void step() {
    drive();
    top_->clk = 0;
    top_->eval();
    observe();
    top_->clk = 1;
    top_->eval();
    ++cycle;
    top_->reg_hdd_col_desc = desc_next_;
    // the command unit registers the page address, then reads its RAM
    if (page_read_staged_)
      for (int w = 0; w < kColWords; ++w) top_->cmd_pg_rd_data[w] = page_ram_[page_row_staged_][w];
    page_read_staged_ = page_read_;
    page_row_staged_ = page_row_;
  }

  std::mt19937_64& rng_;
  std::unique_ptr<Vbgn_hdd> top_;
  Code codes_[8];
  std::vector<Column> page_ram_ = std::vector<Column>(kPageRows);
  bool page_held_[kPages] = {};
  std::deque<Job> pending_;
  std::deque<Job> inflight_;
  std::deque<int> claims_;
  SlotState slots_[kSlots];
  Job offer_;
  bool offering_ = false;
  int budget_ = 16;
  bool esd_ = false;
  int offer_percent_ = 100;
  int ready_percent_ = 100;
  int kill_per_mille_ = 0;
  uint32_t kill_mask_ = 0;
  uint32_t kill_timeout_ = 0;
  uint32_t desc_next_ = 0;
  bool page_read_ = false;
  int page_row_ = 0;
  bool page_read_staged_ = false;
  int page_row_staged_ = 0;
  int results_ = 0;
  std::map<std::string, int> outcomes_;
  long last_progress_ = 0;
  static constexpr int kKindHard = 0;
};

Code weight_one_staircase() {
  Code c;
  c.nb = 3;
  c.z = 32;
  c.e[0][0] = Entry{true, 4, 6};
  c.e[0][1] = Entry{true, 11, 9};
  c.e[1][1] = Entry{true, 2, 13};
  c.e[1][2] = Entry{true, 20, 17};
  return c;
}

Code random_code(std::mt19937_64& rng, int nb, int z, bool full) {
  for (;;) {
    Code c;
    c.nb = nb;
    c.z = z;
    for (int i = 0; i < kLayers; ++i)
      for (int j = 0; j < nb - 2; ++j) c.e[i][j].nz = rng() & 1;
    for (int j = 0; j < nb - 2; ++j)
      if (!c.e[0][j].nz && !c.e[1][j].nz) c.e[rng() & 1][j].nz = true;
    c.e[0][nb - 2].nz = c.e[1][nb - 2].nz = c.e[1][nb - 1].nz = true;
    c.e[0][nb - 1].nz = full;
    for (int i = 0; i < kLayers; ++i)
      for (int j = 0; j < nb; ++j)
        if (c.e[i][j].nz) c.e[i][j] = Entry{true, static_cast<uint16_t>(rng() % z), static_cast<uint8_t>(1 + rng() % 63)};
    if (check_code(c).empty()) return c;
  }
}

// Three errors on this code reach the row a = 0, v_0 = v_1, r_n >= 2 three
// times. Dropping the reliability by two lets the decode reach the sent word
// after 9 iterations. A drop of one keeps it from converging, and the job ends
// REREAD after 16.
Code two_step_drop_code() {
  Code c;
  c.nb = 3;
  c.z = 32;
  c.e[0][0] = Entry{true, 6, 56};
  c.e[0][1] = Entry{true, 17, 31};
  c.e[0][2] = Entry{true, 5, 22};
  c.e[1][0] = Entry{true, 3, 61};
  c.e[1][1] = Entry{true, 4, 50};
  c.e[1][2] = Entry{true, 1, 8};
  return c;
}

const std::pair<int, uint8_t> kTwoStepDropErrors[] = {{0, 26}, {72, 4}, {43, 31}};

// Symbol updates in the row a = 0, v_0 = v_1, r_n >= 2, replayed on the model's own iterations
int two_step_drops(const Code& code, const std::vector<uint8_t>& hard, int budget) {
  std::vector<uint8_t> decisions = hard;
  std::vector<uint8_t> reliability(code.n(), kHddRelInit);
  std::vector<uint8_t> counts(kLayers * code.z, 0);
  std::vector<uint8_t> s = syndrome(code, decisions);
  int drops = 0;
  for (int t = 1; t <= budget && std::any_of(s.begin(), s.end(), [](uint8_t v) { return v != 0; }); ++t) {
    for (int j = 0; j < code.nb; ++j)
      for (int c = 0; c < code.z; ++c) {
        const int n = j * code.z + c;
        if (reliability[n] < 2 || !code.e[0][j].nz || !code.e[1][j].nz) continue;
        uint8_t vote[kLayers];
        for (int i = 0; i < kLayers; ++i) {
          const Entry& entry = code.e[i][j];
          const int q = ((c - entry.shift) % code.z + code.z) % code.z;
          vote[i] = decisions[n] ^ gf_mul(gf_inv(entry.coef), s[i * code.z + q]);
        }
        drops += vote[0] == vote[1] && vote[0] != decisions[n];
      }
    hdd_iteration(code, s, counts, decisions, reliability);
    s = syndrome(code, decisions);
  }
  return drops;
}

std::vector<uint8_t> codeword(std::mt19937_64& rng, const Code& code) {
  std::vector<uint8_t> sector(code.data_bytes() - 4);
  for (auto& b : sector) b = static_cast<uint8_t>(rng());
  return encode(code, sector);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(0x54424844u);  // "TBHD"
  Bench bench(rng);

  // CODE TABLE
  Code codes[8];
  codes[0] = reference_code();
  if (codes[0].nb == 0) {
    std::printf("%d passed, %d failed: no reference code\n", checks - failures, failures);
    return 1;
  }
  codes[1] = weight_one_staircase();
  codes[2] = random_code(rng, 36, fit_z(192), true);
  codes[3] = random_code(rng, 8, fit_z(33), false);
  codes[4] = random_code(rng, 12, fit_z(100), true);
  codes[5] = random_code(rng, 20, fit_z(191), false);
  codes[6] = random_code(rng, 3, 32, true);
  codes[7] = random_code(rng, 16, fit_z(64), false);
  for (int c = 0; c < 8; ++c) bench.set_code(c, codes[c]);

  bench.reset(5);
  uint64_t next_addr = 0x1000;
  int next_tag = 0;
  auto make_job = [&](int code_index, std::vector<uint8_t> hard, const std::string& name, bool erased = false) {
    Job job;
    job.tag = next_tag;
    next_tag = (next_tag + 1) % 32;
    job.code = code_index;
    job.addr = (next_addr += 0x123) & ((1ull << 35) - 1);
    job.hard = std::move(hard);
    job.erased = erased;
    job.name = name;
    return job;
  };

  // DIRECTED, DEFAULT CODE
  const Code& dc = codes[0];
  const auto sent = codeword(rng, dc);
  bench.set_registers(16, false);
  bench.add_job(make_job(0, sent, "clean word"));
  auto one = sent;
  one[700] ^= 0x21;
  bench.add_job(make_job(0, one, "one error"));
  auto two = sent;
  two[3 * dc.z + 17] ^= 0x3F;
  two[20 * dc.z + 150 % dc.z] ^= 0x20;
  bench.add_job(make_job(0, two, "two errors"));
  auto many = sent;
  for (int k = 0; k < 400; ++k) many[rng() % dc.n()] ^= static_cast<uint8_t>(1 + rng() % 63);
  bench.add_job(make_job(0, many, "400 errors"));
  bench.add_job(make_job(0, std::vector<uint8_t>(dc.n(), 63), "erased page", true));
  bench.add_job(make_job(1, [&] {
                  auto w = codeword(rng, codes[1]);
                  w[7] ^= 0x2B;
                  return w;
                }(),
                "weight-1 oscillation"));
  bench.drain();

  bench.set_registers(5, true);
  bench.add_job(make_job(0, sent, "clean word, early stop disabled"));
  bench.add_job(make_job(0, one, "one error, early stop disabled"));
  bench.drain();
  bench.set_registers(1, false);
  bench.add_job(make_job(0, two, "two errors, budget 1"));
  bench.add_job(make_job(1, codeword(rng, codes[1]), "small clean word, budget 1"));
  bench.drain();
  const int directed = bench.results();
  std::printf("directed: %d results\n", directed);

  // RANDOM TRAFFIC
  const int budgets[] = {16, 8, 3, 16};
  const bool esd_phase[] = {false, false, false, true};
  for (int phase = 0; phase < 4; ++phase) {
    bench.set_registers(budgets[phase], esd_phase[phase]);
    bench.set_traffic(phase == 1 ? 40 : 100, phase == 2 ? 30 : 80, phase == 3 ? 0 : 1);
    for (int k = 0; k < 40; ++k) {
      const int c = static_cast<int>(rng() % 8);
      const auto word = codeword(rng, codes[c]);
      const double errors = static_cast<double>(rng() % 10);
      auto received = flip_bits(word, errors / (6.0 * codes[c].n()), rng);
      const bool erased = rng() % 20 == 0;
      bench.add_job(make_job(c, received, "random code " + std::to_string(c) + " phase " + std::to_string(phase), erased));
    }
    bench.drain();
  }
  std::printf("random: %d results\n", bench.results() - directed);

  // RESET IN TRAFFIC, THEN CLEAN JOBS
  bench.set_registers(16, false);
  bench.set_traffic(100, 50, 0);
  for (int k = 0; k < 12; ++k) bench.add_job(make_job(0, flip_bits(sent, 3e-4, rng), "before reset"));
  bench.reset_in_traffic(900);
  for (int k = 0; k < 8; ++k) {
    const int c = static_cast<int>(rng() % 8);
    bench.add_job(make_job(c, flip_bits(codeword(rng, codes[c]), 1e-4, rng), "after reset"));
  }
  bench.drain();

  // TWO ERRORS IN ONE CHECK, ONE ERROR PER COLUMN
  // Pairs whose errors cancel in the shared check are left out, because the
  // decoder cannot place them.
  bench.set_registers(16, false);
  bench.set_traffic(100, 90, 0);
  std::mt19937_64 pair_rng(0x50414952u);  // "PAIR"
  int pairs = 0, pairs_decoded = 0;
  while (pairs < 40) {
    const int layer = static_cast<int>(pair_rng() % kLayers);
    const int row = static_cast<int>(pair_rng() % dc.z);
    const int first_col = static_cast<int>(pair_rng() % dc.nb);
    const int second_col = (first_col + 1 + static_cast<int>(pair_rng() % (dc.nb - 1))) % dc.nb;
    const uint8_t first_error = static_cast<uint8_t>(1 + pair_rng() % 63);
    const uint8_t second_error = static_cast<uint8_t>(1 + pair_rng() % 63);
    if (gf_mul(dc.e[layer][first_col].coef, first_error) == gf_mul(dc.e[layer][second_col].coef, second_error))
      continue;
    auto word = sent;
    word[dc.symbol(layer, first_col, row)] ^= first_error;
    word[dc.symbol(layer, second_col, row)] ^= second_error;
    const HddResult expect = hdd_decode(dc, word, 16, true);
    pairs_decoded += expect.converged && expect.decisions == sent;
    bench.add_job(make_job(0, word, "pair in layer " + std::to_string(layer) + " check " + std::to_string(row)));
    ++pairs;
  }
  EXPECT(pairs_decoded == pairs, "model decodes %d of %d shared-check pairs", pairs_decoded, pairs);
  for (int j = 0; j < dc.nb; ++j) {
    auto word = sent;
    word[j * dc.z + static_cast<int>(pair_rng() % dc.z)] ^= static_cast<uint8_t>(1 + pair_rng() % 63);
    bench.add_job(make_job(0, word, "one error in column " + std::to_string(j)));
  }
  bench.drain();
  std::printf("shared-check pairs and single errors: %d jobs\n", pairs + dc.nb);

  // TWO-STEP RELIABILITY DROP
  const Code drop_code = two_step_drop_code();
  std::mt19937_64 drop_rng(0x52554C45u);  // "RULE"
  const auto drop_sent = codeword(drop_rng, drop_code);
  auto drop_hard = drop_sent;
  for (const auto& error : kTwoStepDropErrors) drop_hard[error.first] ^= error.second;
  const HddResult drop_model = hdd_decode(drop_code, drop_hard, 16, true);
  EXPECT(check_code(drop_code).empty(), "two-step drop code refused: %s", check_code(drop_code).c_str());
  const int drops = two_step_drops(drop_code, drop_hard, 16);
  EXPECT(drops >= 2, "two-step drop case no longer reaches its row");
  EXPECT(drop_model.converged && drop_model.iterations == 9 && drop_model.decisions == drop_sent,
         "two-step drop case: model gives converged %d after %d", drop_model.converged, drop_model.iterations);
  bench.set_code(1, drop_code);
  bench.set_registers(16, false);
  bench.set_traffic(100, 100, 0);
  bench.add_job(make_job(1, drop_hard, "two-step reliability drop"));
  bench.drain();
  bench.set_code(1, codes[1]);
  std::printf("two-step reliability drop: %d updates in the row, model success after %d iterations\n", drops,
              drop_model.iterations);

  bench.print_outcomes();
  std::printf("%d passed, %d failed (%d results, %ld cycles)\n", checks - failures, failures, bench.results(), cycle);
  bench.top().final();
  return (failures || checks == 0) ? 1 : 0;
}
