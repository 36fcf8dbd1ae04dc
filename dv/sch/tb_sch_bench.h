#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "channel.h"
#include "code.h"
#include "ems.h"
#include "job.h"

class Vtb_sch_top;

namespace schtb {

// BUILD SIZE
// The reduced build holds circulants up to 32 only, so its tests take the reduced code in
// place of the default code and draw their random codes at Z = 32.
#ifdef BGN_REDUCED
constexpr int kZLargest = 32;
#else
constexpr int kZLargest = 192;
#endif

constexpr int kPages = 8;
constexpr int kSlots = 2;
constexpr int kBanks = 16;
constexpr int kGroupRows = kZLargest / kBanks;
constexpr int kBankRows = bgn::kNbMax * kGroupRows;
constexpr int kColWords = kZLargest * 6 / 32;  // one plane column
constexpr int kTags = 32;
constexpr int kErasedThreshold = 64;

using LlrTable = std::array<int8_t, bgn::kLlrEntries>;

enum class Kill { kNone, kBeforeDispatch, kAfterStart, kWhileWaiting };

// What the test asks for. Planes are the 6N-bit codeword bitstream packed LSB first.
struct JobSpec {
  std::string name;
  int code = 0;
  int die = 0;
  bool soft = true;
  std::vector<uint8_t> hard;
  std::vector<uint8_t> soft_a;
  std::vector<uint8_t> soft_b;
  int max_iter = 8;
  bool esd = false;
  Kill kill = Kill::kNone;
  bool timeout = false;
  long kill_delay = 0;  // cycles after the job's first page read
  bool kill_may_miss = false;  // the job may end before the kill point
};

struct Expect {
  int status = bgn::kStOkSoft;
  int iterations = 0;
  bool from_page = false;
  bool killed = false;
  std::vector<uint8_t> decisions;  // decoded jobs only
};

struct Job {
  JobSpec spec;
  LlrTable table{};  // die table when the job was queued
  int index = 0;
  int tag = 0;
  uint64_t addr = 0;
  bool erased = false;
  bool zero = false;
  Expect expect;
  int page = -1;
  int page_a = 0;
  int page_b = 0;
  bool dequeued = false;
  bool done = false;
  long dequeue_cycle = -1;
  long first_read = -1;
  long kill_cycle = -1;
  bool kill_in_progress = false;
  bool codeword_ended = false;
  int slot = -1;
  long last_write = -1;
  long drain_wait = 0;  // cycles in the drain state with slot writes still pending
};

struct Slot {
  bool busy = false;
  int owner = -1;            // job index
  bool result_seen = false;  // the owner's result has left, writes must stop
  long release_at = -1;
  std::vector<uint8_t> data = std::vector<uint8_t>(kBanks * kBankRows);
  std::vector<uint8_t> written = std::vector<uint8_t>(kBanks * kBankRows);
};

struct Traffic {
  int ready_percent = 100;
  int grant_delay_max = 0;
  int release_delay_max = 0;
  bool withhold = false;     // the arbiter keeps tok_gnt low
  bool idle_kill_noise = false;  // kill bits of tags that the scheduler does not hold
  int offer_gap_max = 0;
};

class Bench {
 public:
  Bench(const std::string& test, uint64_t seed);
  ~Bench();

  std::mt19937_64& rng() { return rng_; }
  Traffic& traffic() { return traffic_; }
  long cycle() const { return cycle_; }
  Vtb_sch_top& top() { return *top_; }

  void reset(int cycles);
  void load_code(int index, const bgn::Code& code);
  const bgn::Code& code(int index) const { return codes_[index]; }
  void set_die_table(int die, const LlrTable& table);
  const LlrTable& die_table(int die) const { return tables_[die]; }

  // Queues a job and computes its expected outcome; returns the job index.
  int add(const JobSpec& spec);
  const Job& job(int index) const { return jobs_[index]; }

  // Runs until every queued job has its result and the engine is idle again.
  void drain();
  void run(long cycles);
  template <typename Pred>
  bool run_until(Pred pred, long limit, const char* what) {
    for (long k = 0; k < limit; ++k) {
      if (pred()) return true;
      step();
    }
    fail(-1, "%s did not happen within %ld cycles", what, limit);
    return false;
  }

  void fail(int job, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void check(bool condition, int job, const char* what);
  int finish();

  std::vector<long> result_cycles() const { return result_cycles_; }
  int failures() const { return failures_; }

 private:
  void step();
  void drive();
  uint64_t die_table_word(int die) const;
  void observe();
  void after_edge();
  void offer_next();
  void on_dequeue();
  void on_result();
  void watch_slot_writes();
  void watch_page_reads();
  void watch_token();
  void watch_kills();
  void free_pages(const Job& job);
  void scribble_slot(int slot);
  uint32_t column_desc(int code_index, int column) const;
  int held_job_with_page(int page) const;

  std::string test_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vtb_sch_top> top_;
  Traffic traffic_;
  long cycle_ = 0;
  int failures_ = 0;
  int checks_ = 0;

  // CODE TABLE AND DIE TABLES
  bgn::Code codes_[8];
  bgn::Code stale_;  // entries past Nb read back from an older code
  LlrTable tables_[bgn::kDies];
  LlrTable driven_tables_[bgn::kDies];
  int reg_max_iter_ = 8;
  bool reg_esd_ = false;

  // JOBS
  std::vector<Job> jobs_;
  std::deque<int> queue_;
  int offering_ = -1;
  long offer_ready_at_ = 0;
  long last_dequeue_ = -1000;
  int next_tag_ = 0;
  uint64_t next_addr_ = 0x2A000;

  // PAGE POOL
  std::vector<std::array<uint32_t, kColWords>> pages_ =
      std::vector<std::array<uint32_t, kColWords>>(kPages * bgn::kNbMax);
  int page_owner_[kPages];
  bool page_read_ = false;
  int page_fields_[3] = {0, 0, 0};
  int page_col_ = 0;

  // SOFT SLOTS
  Slot slots_[kSlots];

  // TOKEN ARBITER
  bool gnt_ = false;
  bool req_seen_ = false;
  long gnt_change_at_ = 0;
  bool gnt_pending_ = false;
  int grant_writes_slots_ = 0;  // slots written under the current grant, as a bit mask
  int active_job_ = -1;         // job of the most recent page read

  // KILLS
  uint32_t kill_mask_ = 0;
  uint32_t kill_timeout_ = 0;
  uint32_t noise_mask_ = 0;

  // RESULT PORT
  bool res_valid_q_ = false;
  uint32_t res_data_q_[3] = {0, 0, 0};
  std::vector<long> result_cycles_;

  // COLUMN DESCRIPTOR, ONE CYCLE
  uint32_t desc_next_ = 0;
  long last_progress_ = 0;
};

// HELPERS
inline int fit_z(int z) { return z < kZLargest ? z : kZLargest; }
const bgn::Code& reference_code();
std::vector<uint8_t> random_codeword(std::mt19937_64& rng, const bgn::Code& code, bool with_crc = true);
bgn::Code random_code(std::mt19937_64& rng, int nb, int z, bool full, double density = 0.7);
LlrTable table_from_model(const bgn::ReadModel& model);

}  // namespace schtb
