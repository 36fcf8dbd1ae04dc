#include "tb_sch_bench.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "Vtb_sch_top.h"
#include "verilated.h"

namespace schtb {

namespace {

constexpr long kWatchdogCycles = 60000;  // no dequeue or result for this long
constexpr long kKillLatency = 4;         // cycles from a kill bit to the last write it may let through
constexpr int kMaxPrinted = 40;

// SRES and SJOB fields
constexpr int kResTag = 0, kResCode = 5, kResAddr = 8, kResSlot = 43, kResSrc = 44, kResKind = 45, kResStatus = 47,
              kResIter = 51, kResPage = 56, kResPageA = 59, kResPageB = 62;
constexpr int kKindSoft = 1, kKindFallback = 2;
constexpr int kAddrBits = 35;

uint64_t field(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int k = 0; k < width; ++k) value |= static_cast<uint64_t>((words[(lsb + k) / 32] >> ((lsb + k) % 32)) & 1) << k;
  return value;
}

uint32_t entry_bits(const bgn::Entry& e) {
  return (e.nz ? 1u << 14 : 0u) | (static_cast<uint32_t>(e.shift & 0xFF) << 6) | (e.coef & 63u);
}

const char* status_name(int status) {
  static const char* const kNames[] = {"OK_FAST", "OK_SOFT", "OK_ENCODE", "ERASED", "REREAD", "UNCORRECTABLE",
                                       "ABORTED", "TIMEOUT", "DMA_ERROR", "CODE_ERROR", "LENGTH_ERROR",
                                       "OPCODE_ERROR"};
  return status >= 0 && status < 12 ? kNames[status] : "unknown";
}

}  // namespace

static_assert(sizeof(Vtb_sch_top::cmd_sch_pg_rd_data) == 3 * kColWords * sizeof(uint32_t),
              "page read port does not match the build size");

// HELPERS
// A code that cannot be read has Nb = 0, which load_code refuses
const bgn::Code& reference_code() {
  static const bgn::Code code = [] {
    bgn::Code table;
    if (bgn::default_code().z <= kZLargest) return bgn::default_code();
    if (!bgn::read_code_table("dv/tests/cases/reduced_code.txt", table)) table = bgn::Code();
    return table;
  }();
  return code;
}

std::vector<uint8_t> random_codeword(std::mt19937_64& rng, const bgn::Code& code, bool with_crc) {
  if (with_crc && code.data_bytes() > 4) {
    std::vector<uint8_t> sector(code.data_bytes() - 4);
    for (auto& b : sector) b = static_cast<uint8_t>(rng());
    return bgn::encode(code, sector);
  }
  std::vector<uint8_t> data(code.k());
  for (auto& s : data) s = static_cast<uint8_t>(rng() % 64);
  return bgn::encode_symbols(code, data);
}

bgn::Code random_code(std::mt19937_64& rng, int nb, int z, bool full, double density) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (;;) {
    bgn::Code c;
    c.nb = nb;
    c.z = z;
    for (int i = 0; i < bgn::kLayers; ++i)
      for (int j = 0; j < nb - 2; ++j) c.e[i][j].nz = unit(rng) < density;
    for (int j = 0; j < nb - 2; ++j)
      if (!c.e[0][j].nz && !c.e[1][j].nz) c.e[rng() & 1][j].nz = true;
    c.e[0][nb - 2].nz = c.e[1][nb - 2].nz = c.e[1][nb - 1].nz = true;
    c.e[0][nb - 1].nz = full;
    for (int i = 0; i < bgn::kLayers; ++i)
      for (int j = 0; j < nb; ++j)
        if (c.e[i][j].nz)
          c.e[i][j] = bgn::Entry{true, static_cast<uint16_t>(rng() % z), static_cast<uint8_t>(1 + rng() % 63)};
    c.start_group[0] = static_cast<int>(rng() % c.groups());
    c.start_group[1] = static_cast<int>(rng() % c.groups());
    if (bgn::check_code(c).empty()) return c;
  }
}

LlrTable table_from_model(const bgn::ReadModel& model) {
  const auto raw = bgn::llr_table(model);
  LlrTable table;
  for (int k = 0; k < bgn::kLlrEntries; ++k) table[k] = raw[k];
  return table;
}

// BENCH
Bench::Bench(const std::string& test, uint64_t seed)
    : test_(test), seed_(seed), rng_(seed), top_(new Vtb_sch_top) {
  for (auto& t : tables_)
    for (int k = 0; k < bgn::kLlrEntries; ++k) t[k] = (k < 4 || k == 8) ? 12 : -12;
  for (int d = 0; d < bgn::kDies; ++d) driven_tables_[d] = tables_[d];
  for (auto& owner : page_owner_) owner = -1;
  stale_ = random_code(rng_, bgn::kNbMax, kZLargest, true);
  for (int c = 0; c < 8; ++c) codes_[c] = stale_;
  for (auto& column : pages_)
    for (auto& w : column) w = static_cast<uint32_t>(rng_());
  for (int s = 0; s < kSlots; ++s) scribble_slot(s);
}

Bench::~Bench() { top_->final(); }

void Bench::fail(int job, const char* format, ...) {
  ++checks_;
  ++failures_;
  if (failures_ > kMaxPrinted) return;
  std::printf("FAIL %s seed 0x%llx cycle %ld", test_.c_str(), static_cast<unsigned long long>(seed_), cycle_);
  if (job >= 0) std::printf(" job %d \"%s\" tag %d", job, jobs_[job].spec.name.c_str(), jobs_[job].tag);
  std::printf(": ");
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}

void Bench::note(const char* format, ...) {
  std::printf("[%s] ", test_.c_str());
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

void Bench::check(bool condition, int job, const char* what) {
  if (condition)
    ++checks_;
  else
    fail(job, "%s", what);
}

int Bench::finish() {
  if (checks_ == 0) fail(-1, "no checks ran");
  if (failures_)
    std::printf("FAIL %s seed 0x%llx: %d of %d checks failed, %zu jobs, %ld cycles\n", test_.c_str(),
                static_cast<unsigned long long>(seed_), failures_, checks_, jobs_.size(), cycle_);
  else
    std::printf("PASS %s seed 0x%llx: %d checks, %zu jobs, %ld cycles\n", test_.c_str(),
                static_cast<unsigned long long>(seed_), checks_, jobs_.size(), cycle_);
  return failures_ ? 1 : 0;
}

void Bench::reset(int cycles) {
  top_->rst_n = 0;
  for (int k = 0; k < cycles; ++k) step();
  top_->rst_n = 1;
  last_progress_ = cycle_;
}

void Bench::load_code(int index, const bgn::Code& code) {
  for (const Job& job : jobs_)
    if (!job.done && job.spec.code == index) fail(job.index, "test reloads code %d while this job uses it", index);
  if (!bgn::check_code(code).empty()) fail(-1, "code %d refused by the loader: %s", index, bgn::check_code(code).c_str());
  if (code.z > kZLargest) fail(-1, "code %d has Z = %d, above the build's largest circulant %d", index, code.z, kZLargest);
  codes_[index] = code;
}

void Bench::set_die_table(int die, const LlrTable& table) { tables_[die] = table; }

int Bench::add(const JobSpec& spec) {
  Job job;
  job.spec = spec;
  job.index = static_cast<int>(jobs_.size());
  const bgn::Code& code = codes_[spec.code];
  job.erased = bgn::zero_bits(code, spec.hard) <= kErasedThreshold;
  job.zero = bgn::is_codeword(code, bgn::plane_to_symbols(code, spec.hard));
  job.table = tables_[spec.die];
  job.addr = next_addr_ & ((1ull << kAddrBits) - 1);
  next_addr_ += 0x1234567;

  // EXPECTED OUTCOME
  Expect& e = job.expect;
  if (spec.kill == Kill::kBeforeDispatch) {
    e.killed = true;
    e.status = spec.timeout ? bgn::kStTimeout : bgn::kStAborted;
  } else if (job.erased) {
    e.status = bgn::kStErased;
  } else if (job.zero && !spec.esd) {
    e.status = bgn::kStOkSoft;
    e.from_page = true;
  } else {
    bgn::Regs regs;
    for (int k = 0; k < bgn::kLlrEntries; ++k) regs.llr[spec.die][k] = tables_[spec.die][k];
    const auto llrs = bgn::job_bit_llrs(code, regs, spec.die, spec.soft, spec.hard,
                                        spec.soft ? &spec.soft_a : nullptr, spec.soft ? &spec.soft_b : nullptr);
    const bgn::EmsResult r = bgn::ems_decode(code, llrs, spec.max_iter, !spec.esd);
    if (r.converged && r.iterations == 0)
      fail(job.index, "the model stops before iteration 1 on a word that is not a codeword in the hard plane");
    e.status = r.converged ? bgn::kStOkSoft : (spec.soft ? bgn::kStUncorrectable : bgn::kStReread);
    e.iterations = r.iterations;
    e.decisions = r.decisions;
  }
  if ((spec.kill == Kill::kAfterStart || spec.kill == Kill::kWhileWaiting) && !spec.kill_may_miss) e.killed = true;
  jobs_.push_back(std::move(job));
  queue_.push_back(jobs_.back().index);
  return jobs_.back().index;
}

void Bench::run(long cycles) {
  for (long k = 0; k < cycles; ++k) step();
}

void Bench::drain() {
  last_progress_ = cycle_;
  auto outstanding = [&] {
    for (const Job& job : jobs_)
      if (!job.done) return true;
    return false;
  };
  while (outstanding()) {
    step();
    if (traffic_.withhold) last_progress_ = cycle_;
    if (cycle_ - last_progress_ > kWatchdogCycles) {
      int waiting = 0;
      for (const Job& job : jobs_) waiting += !job.done;
      fail(-1, "watchdog: no dequeue or result for %ld cycles, %d jobs without a result", kWatchdogCycles, waiting);
      for (const Job& job : jobs_)
        if (!job.done)
          fail(job.index, "no result (dequeued %d, first page read at %ld)", job.dequeued, job.first_read);
      return;
    }
  }

  // idle, token returned and every slot back with the output path
  for (int k = 0; k < 2000; ++k) {
    bool slots_free = true;
    for (const Slot& s : slots_) slots_free = slots_free && !s.busy;
    if (top_->sch_idle && !top_->sch_tok_req && !gnt_ && slots_free) break;
    step();
  }
  check(top_->sch_idle, -1, "sch_idle low after every result");
  check(!top_->sch_tok_req, -1, "tok_req still high after every result");
}

void Bench::step() {
  drive();
  top_->clk = 0;
  top_->eval();
  observe();
  const uint64_t table = die_table_word(top_->sch_llr_die & 15);
  top_->clk = 1;
  top_->eval();
  top_->reg_llr_table = table;
  ++cycle_;
  after_edge();
}

// DRIVE
void Bench::offer_next() {
  if (!top_->rst_n || offering_ >= 0 || queue_.empty() || cycle_ < offer_ready_at_ || cycle_ - last_dequeue_ < 16) return;
  Job& job = jobs_[queue_.front()];
  const bool soft = job.spec.soft;
  int free_pages[kPages];
  int count = 0;
  for (int p = 0; p < kPages; ++p)
    if (page_owner_[p] < 0) free_pages[count++] = p;
  if (count < (soft ? 3 : 1)) return;
  std::shuffle(free_pages, free_pages + count, rng_);

  // tag not held by any job in flight
  bool used[kTags] = {};
  for (const Job& other : jobs_)
    if (other.dequeued && !other.done) used[other.tag] = true;
  const int tag_limit = traffic_.idle_kill_noise ? 24 : kTags;
  int tag = -1;
  for (int k = 0; k < tag_limit && tag < 0; ++k) {
    const int t = (next_tag_ + k) % tag_limit;
    if (!used[t]) tag = t;
  }
  if (tag < 0) return;
  next_tag_ = (tag + 1) % tag_limit;
  queue_.pop_front();
  job.tag = tag;

  // pages and planes
  const bgn::Code& code = codes_[job.spec.code];
  job.page = free_pages[0];
  job.page_a = soft ? free_pages[1] : static_cast<int>(rng_() % kPages);
  job.page_b = soft ? free_pages[2] : static_cast<int>(rng_() % kPages);
  const std::vector<uint8_t>* planes[3] = {&job.spec.hard, &job.spec.soft_a, &job.spec.soft_b};
  const int owned[3] = {job.page, job.page_a, job.page_b};
  for (int p = 0; p < (soft ? 3 : 1); ++p) {
    page_owner_[owned[p]] = job.index;
    for (int j = 0; j < bgn::kNbMax; ++j) {
      auto& word = pages_[owned[p] * bgn::kNbMax + j];
      for (auto& w : word) w = j < code.nb ? 0 : static_cast<uint32_t>(rng_());
      if (j >= code.nb) continue;
      for (int bit = 0; bit < 6 * code.z; ++bit)
        if (bgn::get_bit(*planes[p], 6 * static_cast<size_t>(j) * code.z + bit)) word[bit / 32] |= 1u << (bit % 32);
    }
  }

  // registers of the job, sampled at dispatch
  reg_max_iter_ = job.spec.max_iter;
  reg_esd_ = job.spec.esd;
  driven_tables_[job.spec.die] = job.table;
  if (job.spec.kill == Kill::kBeforeDispatch) {
    kill_mask_ |= 1u << tag;
    if (job.spec.timeout) kill_timeout_ |= 1u << tag;
    job.kill_cycle = cycle_;
  }
  offering_ = job.index;
}

void Bench::drive() {
  offer_next();
  top_->cmd_sch_valid = offering_ >= 0;
  if (offering_ >= 0) {
    const Job& job = jobs_[offering_];
    uint64_t word = static_cast<uint64_t>(job.tag) | static_cast<uint64_t>(job.spec.soft ? kKindSoft : kKindFallback) << 5 |
                    static_cast<uint64_t>(job.spec.code) << 7 | static_cast<uint64_t>(job.spec.die) << 10 |
                    job.addr << 14 | static_cast<uint64_t>(job.page) << 49 | static_cast<uint64_t>(job.page_a) << 52 |
                    static_cast<uint64_t>(job.page_b) << 55 | static_cast<uint64_t>(job.zero) << 58 |
                    static_cast<uint64_t>(job.erased) << 59;
    top_->cmd_sch_job = word;
  } else {
    top_->cmd_sch_job = rng_() & ((1ull << 60) - 1);
  }

  top_->reg_esd = reg_esd_;
  top_->reg_ems_max_iter = reg_max_iter_;
  uint64_t z_field = 0, nb_field = 0, start_field = 0;
  for (int c = 0; c < 8; ++c) {
    z_field |= static_cast<uint64_t>(codes_[c].z & 0xFF) << (8 * c);
    nb_field |= static_cast<uint64_t>(codes_[c].nb & 0x3F) << (6 * c);
    start_field |= static_cast<uint64_t>((codes_[c].start_group[1] & 15) << 4 | (codes_[c].start_group[0] & 15))
                   << (8 * c);
  }
  top_->reg_code_z = z_field;
  top_->reg_code_nb = nb_field;
  top_->reg_code_start = start_field;

  // kill bits of tags that no job holds
  if (traffic_.idle_kill_noise && rng_() % 64 == 0) noise_mask_ ^= 1u << (24 + rng_() % 8);
  top_->cmd_kill_mask = kill_mask_ | noise_mask_;
  top_->cmd_kill_timeout = kill_timeout_ | (noise_mask_ & static_cast<uint32_t>(rng_()));

  // output path returns slots
  uint32_t free_bits = 0;
  for (int s = 0; s < kSlots; ++s) {
    Slot& slot = slots_[s];
    if (slot.busy && slot.result_seen && cycle_ >= slot.release_at) {
      slot.busy = false;
      slot.owner = -1;
      slot.result_seen = false;
      scribble_slot(s);
    }
    free_bits |= (slot.busy ? 0u : 1u) << s;
  }
  top_->dma_soft_slot_free = free_bits;
  top_->dma_sres_ready = static_cast<int>(rng_() % 100) < traffic_.ready_percent;
  top_->tok_gnt = gnt_;
}

// The die table port of bgn_reg is a register that takes the table of the named die at each edge
uint64_t Bench::die_table_word(int die) const {
  uint64_t table = 0;
  for (int k = 0; k < bgn::kLlrEntries; ++k) table |= static_cast<uint64_t>(driven_tables_[die][k] & 63) << (6 * k);
  return table;
}

// OBSERVE
void Bench::observe() {
  if (!top_->rst_n) return;

  if (offering_ >= 0 && top_->sch_cmd_ready) on_dequeue();
  if (top_->tb_drain_wait && active_job_ >= 0) ++jobs_[active_job_].drain_wait;

  for (int s = 0; s < kSlots; ++s) {
    if (!((top_->sch_soft_slot_claim >> s) & 1)) continue;
    if (slots_[s].busy) {
      fail(-1, "claim of slot %d, which the output path has not returned", s);
      continue;
    }
    int owner = -1;
    for (const Job& job : jobs_)
      if (job.dequeued && !job.done && job.slot < 0 && !job.erased && !(job.zero && !job.spec.esd) &&
          job.spec.kill != Kill::kBeforeDispatch) {
        owner = job.index;
        break;
      }
    if (owner < 0) {
      fail(-1, "claim of slot %d with no job that needs one", s);
      continue;
    }
    slots_[s].busy = true;
    slots_[s].owner = owner;
    std::fill(slots_[s].written.begin(), slots_[s].written.end(), 0);
    jobs_[owner].slot = s;
  }
  if (top_->sch_soft_slot_claim == 3) fail(-1, "both slots claimed in one cycle");

  watch_page_reads();
  watch_slot_writes();

  desc_next_ = column_desc(top_->sch_col_code & 7, top_->sch_col_idx & 63);

  const bool token = top_->sch_tok_req && gnt_;
  if (top_->sch_pg_rd_en && !token) fail(-1, "page read without the token");
  if (top_->tb_cnu_in_valid && !token) fail(-1, "CNU input without the token");
  if (top_->sch_slot_wr_en && !token) fail(-1, "slot write without the token");

  // result port
  uint32_t words[3] = {top_->sch_res_data[0], top_->sch_res_data[1], top_->sch_res_data[2]};
  if (res_valid_q_) {
    if (!top_->sch_res_valid)
      fail(-1, "sch_res_valid fell before dma_sres_ready");
    else if (words[0] != res_data_q_[0] || words[1] != res_data_q_[1] || (words[2] & 1) != (res_data_q_[2] & 1))
      fail(-1, "sch_res_data changed while waiting for dma_sres_ready");
  }
  res_valid_q_ = top_->sch_res_valid && !top_->dma_sres_ready;
  std::copy(words, words + 3, res_data_q_);
  if (top_->sch_res_valid && top_->dma_sres_ready) on_result();

  if (top_->sch_idle)
    for (const Job& job : jobs_)
      if (job.dequeued && !job.done && job.dequeue_cycle < cycle_) {
        fail(job.index, "sch_idle high while the scheduler holds this job");
        break;
      }

  watch_token();
  watch_kills();
}

void Bench::on_dequeue() {
  Job& job = jobs_[offering_];
  job.dequeued = true;
  job.dequeue_cycle = cycle_;
  last_dequeue_ = cycle_;
  last_progress_ = cycle_;
  offering_ = -1;
  offer_ready_at_ = cycle_ + 1 + (traffic_.offer_gap_max ? static_cast<long>(rng_() % traffic_.offer_gap_max) : 0);
}

void Bench::watch_page_reads() {
  page_read_ = top_->sch_pg_rd_en;
  if (!page_read_) return;
  const int fields = top_->sch_pg_rd_pages;
  page_fields_[0] = fields & 7;
  page_fields_[1] = (fields >> 3) & 7;
  page_fields_[2] = (fields >> 6) & 7;
  page_col_ = top_->sch_pg_rd_col & 63;
  const int owner = held_job_with_page(page_fields_[0]);
  if (owner < 0) {
    fail(-1, "page read of column %d of page %d, which no job in the scheduler holds", page_col_, page_fields_[0]);
    return;
  }
  Job& job = jobs_[owner];
  if (job.spec.soft && (page_fields_[1] != job.page_a || page_fields_[2] != job.page_b))
    fail(owner, "page read names soft pages %d and %d, the job has %d and %d", page_fields_[1], page_fields_[2],
         job.page_a, job.page_b);
  if (page_col_ >= codes_[job.spec.code].nb)
    fail(owner, "page read of column %d beyond Nb = %d", page_col_, codes_[job.spec.code].nb);
  if (job.erased || (job.zero && !job.spec.esd) || job.spec.kill == Kill::kBeforeDispatch)
    fail(owner, "page read for a job that must not touch the soft engine");
  if (job.first_read < 0) job.first_read = cycle_;
  active_job_ = owner;
}

void Bench::watch_slot_writes() {
  const uint32_t enables = top_->sch_slot_wr_en;
  if (!enables) return;
  const int s = top_->sch_slot_wr_slot & 1;
  Slot& slot = slots_[s];
  if (!slot.busy || slot.result_seen) {
    fail(-1, "write to slot %d, which is %s", s, slot.busy ? "already handed to the output path" : "not claimed");
    return;
  }
  Job& job = jobs_[slot.owner];
  const bgn::Code& code = codes_[job.spec.code];
  if (job.kill_cycle >= 0 && cycle_ > job.kill_cycle + kKillLatency)
    fail(job.index, "slot write %ld cycles after the kill bit was set", cycle_ - job.kill_cycle);
  grant_writes_slots_ |= 1 << s;
  if (grant_writes_slots_ == 3) fail(job.index, "both slots written under one token grant");
  job.last_write = cycle_;

  uint32_t addr[5], data[3];
  for (int w = 0; w < 5; ++w) addr[w] = top_->sch_slot_wr_addr[w];
  for (int w = 0; w < 3; ++w) data[w] = top_->sch_slot_wr_data[w];
  for (int b = 0; b < kBanks; ++b) {
    if (!((enables >> b) & 1)) continue;
    const int row = static_cast<int>(field(addr, 9 * b, 9));
    const int column = row / kGroupRows;
    const int symbol = 16 * (row % kGroupRows) + b;
    if (row >= kBankRows || column >= code.nb || symbol >= code.z) {
      fail(job.index, "slot write to bank %d row %d, outside the codeword (column %d, symbol %d)", b, row, column,
           symbol);
      continue;
    }
    slot.data[b * kBankRows + row] = static_cast<uint8_t>(field(data, 6 * b, 6));
    slot.written[b * kBankRows + row] = 1;
  }
}

void Bench::watch_token() {
  const bool req = top_->sch_tok_req;
  if (req && !req_seen_ && gnt_) fail(-1, "tok_req raised again before tok_gnt fell");
  if (!req && req_seen_) {
    if (!gnt_) fail(-1, "tok_req withdrawn before tok_gnt was given");
    if (active_job_ >= 0) jobs_[active_job_].codeword_ended = true;
  }
  req_seen_ = req;

  // arbiter
  const bool want = req && !traffic_.withhold;
  if (want != gnt_) {
    if (!gnt_pending_) {
      gnt_pending_ = true;
      gnt_change_at_ = cycle_ + (traffic_.grant_delay_max ? static_cast<long>(rng_() % traffic_.grant_delay_max) : 0);
    }
    if (cycle_ >= gnt_change_at_) {
      gnt_ = want;
      gnt_pending_ = false;
      if (gnt_) grant_writes_slots_ = 0;
    }
  } else {
    gnt_pending_ = false;
  }
}

void Bench::watch_kills() {
  for (Job& job : jobs_) {
    if (!job.dequeued || job.done || job.kill_cycle >= 0) continue;
    bool now = false;
    if (job.spec.kill == Kill::kAfterStart)
      now = job.first_read >= 0 && cycle_ >= job.first_read + job.spec.kill_delay;
    else if (job.spec.kill == Kill::kWhileWaiting)
      now = top_->sch_tok_req && !gnt_ && job.first_read < 0 && job.index != active_job_;
    if (!now) continue;
    kill_mask_ |= 1u << job.tag;
    if (job.spec.timeout) kill_timeout_ |= 1u << job.tag;
    job.kill_cycle = cycle_ + 1;  // seen by the design from the next cycle
    job.kill_in_progress = !job.codeword_ended;
  }
}

// RESULT
void Bench::on_result() {
  uint32_t words[3] = {top_->sch_res_data[0], top_->sch_res_data[1], top_->sch_res_data[2]};
  const int tag = static_cast<int>(field(words, kResTag, 5));
  last_progress_ = cycle_;
  result_cycles_.push_back(cycle_);

  int index = -1;
  for (const Job& job : jobs_)
    if (job.dequeued && !job.done && job.tag == tag) index = job.index;
  if (index < 0) {
    fail(-1, "result for tag %d, which the scheduler does not hold", tag);
    return;
  }
  Job& job = jobs_[index];
  job.done = true;
  const bgn::Code& code = codes_[job.spec.code];
  const int status = static_cast<int>(field(words, kResStatus, 4));
  const int iterations = static_cast<int>(field(words, kResIter, 5));
  const bool from_page = field(words, kResSrc, 1);
  const int slot = static_cast<int>(field(words, kResSlot, 1));

  // fields carried from the descriptor
  if (field(words, kResCode, 3) != static_cast<uint64_t>(job.spec.code) || field(words, kResAddr, kAddrBits) != job.addr ||
      field(words, kResKind, 2) != static_cast<uint64_t>(job.spec.soft ? kKindSoft : kKindFallback) ||
      field(words, kResPage, 3) != static_cast<uint64_t>(job.page))
    fail(index, "result code %d addr 0x%llx kind %d page %d, descriptor had %d, 0x%llx, %d, %d",
         static_cast<int>(field(words, kResCode, 3)), static_cast<unsigned long long>(field(words, kResAddr, kAddrBits)),
         static_cast<int>(field(words, kResKind, 2)), static_cast<int>(field(words, kResPage, 3)), job.spec.code,
         static_cast<unsigned long long>(job.addr), job.spec.soft ? kKindSoft : kKindFallback, job.page);
  if (job.spec.soft && (field(words, kResPageA, 3) != static_cast<uint64_t>(job.page_a) ||
                        field(words, kResPageB, 3) != static_cast<uint64_t>(job.page_b)))
    fail(index, "result soft pages %d and %d, descriptor had %d and %d", static_cast<int>(field(words, kResPageA, 3)),
         static_cast<int>(field(words, kResPageB, 3)), job.page_a, job.page_b);

  // kill bits are cleared once the completion is taken
  kill_mask_ &= ~(1u << tag);
  kill_timeout_ &= ~(1u << tag);

  const Expect& e = job.expect;
  const int kill_status = job.spec.timeout ? bgn::kStTimeout : bgn::kStAborted;
  const bool must_be_killed =
      job.spec.kill == Kill::kBeforeDispatch || (job.kill_cycle >= 0 && job.kill_in_progress);
  const bool may_be_killed = job.kill_cycle >= 0;
  bool checked = false;
  if (may_be_killed && status == kill_status) {
    check(iterations == 0, index, "killed result with a nonzero iteration count");
    checked = true;
  } else if (must_be_killed) {
    fail(index, "status %s after %d iterations, expected %s", status_name(status), iterations, status_name(kill_status));
    checked = true;
  } else if (e.killed && job.kill_cycle < 0 && !job.spec.kill_may_miss) {
    fail(index, "the test never reached the point where it kills this job");
  }

  if (!checked) {
    const bool iterations_ok = iterations == e.iterations;
    if (status != e.status || !iterations_ok)
      fail(index, "status %s after %d iterations, expected %s after %d", status_name(status), iterations,
           status_name(e.status), e.iterations);
    else
      ++checks_;
    if (e.status != bgn::kStErased && from_page != e.from_page)
      fail(index, "from-page bit %d, expected %d", from_page, e.from_page);

    if (!e.decisions.empty()) {
      if (job.slot < 0) {
        fail(index, "decoded without claiming a soft slot");
      } else if (slot != job.slot) {
        fail(index, "result names slot %d, the job claimed slot %d", slot, job.slot);
      } else {
        const Slot& s = slots_[slot];
        int differ = 0, missing = 0, first = -1;
        for (int n = 0; n < code.n(); ++n) {
          const int j = n / code.z, c = n % code.z;
          const int at = (c % 16) * kBankRows + kGroupRows * j + c / 16;
          if (!s.written[at]) {
            ++missing;
            if (first < 0) first = n;
          } else if (s.data[at] != e.decisions[n]) {
            ++differ;
            if (first < 0) first = n;
          }
        }
        if (differ || missing) {
          const int j = first / code.z, c = first % code.z;
          const int at = (c % 16) * kBankRows + kGroupRows * j + c / 16;
          fail(index, "%d decisions differ from the model and %d were never written; first symbol %d (column %d, "
                      "index %d): expected %d, seen %d%s",
               differ, missing, first, j, c, e.decisions[first], s.data[at], s.written[at] ? "" : " (not written)");
        } else {
          ++checks_;
        }
      }
    } else if (job.slot >= 0 && !may_be_killed) {
      fail(index, "claimed slot %d although the job touches no soft-engine RAM", job.slot);
    }
  }

  // output pass reads the slot, then returns it
  if (job.slot >= 0) {
    Slot& s = slots_[job.slot];
    s.result_seen = true;
    s.release_at = cycle_ + code.n() / 16 +
                   (traffic_.release_delay_max ? static_cast<long>(rng_() % traffic_.release_delay_max) : 0);
  }
  free_pages(job);
}

void Bench::free_pages(const Job& job) {
  for (int p = 0; p < kPages; ++p)
    if (page_owner_[p] == job.index) {
      page_owner_[p] = -1;
      for (int j = 0; j < bgn::kNbMax; ++j)
        for (auto& w : pages_[p * bgn::kNbMax + j]) w = static_cast<uint32_t>(rng_());
    }
}

void Bench::scribble_slot(int slot) {
  for (auto& d : slots_[slot].data) d = static_cast<uint8_t>(rng_() % 64);
}

// REGISTERED RESPONSES
void Bench::after_edge() {
  top_->reg_sch_col_desc = desc_next_;
  for (int p = 0; p < 3; ++p)
    for (int w = 0; w < kColWords; ++w)
      top_->cmd_sch_pg_rd_data[p * kColWords + w] =
          page_read_ ? pages_[page_fields_[p] * bgn::kNbMax + page_col_][w] : static_cast<uint32_t>(rng_());
  page_read_ = false;
}

uint32_t Bench::column_desc(int code_index, int column) const {
  const bgn::Code& code = codes_[code_index];
  const bgn::Code& source = column < code.nb ? code : stale_;
  if (column >= bgn::kNbMax) return 0;
  return entry_bits(source.e[1][column]) << 15 | entry_bits(source.e[0][column]);
}

int Bench::held_job_with_page(int page) const {
  for (const Job& job : jobs_)
    if (job.dequeued && !job.done && job.page == page) return job.index;
  return -1;
}

}  // namespace schtb
