#pragma once
#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "job.h"
#include "tb_bus.h"

namespace tb {

class Env;

// One frame on the command stream and what it must produce.
struct Job {
  int id = -1;
  int op = 0;
  int tag = 0;
  int code = 0;
  int die = 0;
  uint64_t address = 0;        // header address field, low five bits may be set
  uint64_t buffer = 0;         // 32-byte aligned byte address
  int data_bytes = 0;          // D of the job's code
  std::vector<uint8_t> hard, soft_a, soft_b;
  std::vector<uint8_t> sector;        // encode: D - 4 bytes
  std::vector<uint8_t> enc_plane;     // encode: expected codeword bitstream
  int data_beats = 0;                 // beats sent after the header
  bool tlast_early = false;
  bool tlast_missing = false;
  bool length_error = false;
  bgn::Result expect;
  bool has_expect = false;

  enum State { kBuilt, kActive, kDuplicate, kCommand, kDone, kDropped };
  State state = kBuilt;
  uint64_t accept_cycle = 0;
  uint64_t done_cycle = 0;
  uint32_t cycle_limit = 0;
  int parser_status = -1;       // status decided at acceptance, -1 for the model's
  bool abort_marked = false;    // an abort arrived while the tag was active
  bool must_abort = false;      // the test knows the abort lands
  bool must_timeout = false;
  int abort_path = -1;          // stage that must report the abort, -1 for any
  int aborts = 0;               // aborts seen while active
  bool write_error = false;
  bool read_error = false;
  int bursts_open = 0;
  int bursts_issued = 0;
  int reads_issued = 0;
  uint64_t read_offered = 0;    // edge at which ARVALID first rose for the job's first burst
  int read_beats_ended = 0;     // beats of bursts that the read engine has ended
  bool loaded = false;          // last beat of the frame accepted
  int bytes_written = 0;
  std::vector<uint8_t> written;
  bool enc_frame = false;
  bool enc_bad = false;
  const char* abort_stage = nullptr;  // stage when the first abort landed
  const char* limit_stage = nullptr;  // stage when the cycle limit ran out
  bool abort_by_apb = false;
  uint64_t completion = 0;
  int status_seen = -1;
  int path_seen = -1;

  bool decode() const { return op == 1 || op == 2; }
  bool may_write() const;
};

class Scoreboard {
 public:
  explicit Scoreboard(Env& env) : env_(env) { active_.fill(-1); }

  int add(Job job);
  Job& job(int id) { return jobs_.at(id); }
  const std::vector<Job>& jobs() const { return jobs_; }
  int active(int tag) const { return active_[tag]; }
  int active_count() const;
  bool tag_free(int tag) const { return active_[tag] < 0 && !reserved_[tag]; }
  void reserve(int tag, bool on) { reserved_[tag] = on; }

  // Events seen at a clock edge, in this order within one edge.
  void on_header(int id, uint64_t cycle);
  void on_abort(int tag, bool by_apb = false);
  void on_completion(uint64_t word, uint64_t cycle);
  void on_aw(uint64_t address, int beats);
  void on_write_byte(uint64_t address, uint8_t value);
  void on_b(uint64_t address, int beats, int resp);
  void on_ar_offer(uint64_t address, uint64_t cycle);
  void on_ar(uint64_t address, int beats);
  void on_r_error(uint64_t address);
  void on_read_burst_end(uint64_t address, int beats);
  int on_rlast_fault();  // returns the encode jobs it reaches
  void on_enc_frame(int tag, const std::vector<Word256>& beats, bool bad);
  void on_reset();

  // Expected statistics
  std::array<uint64_t, 12> cpl_count{};
  uint64_t fast_iter = 0, soft_iter = 0, flip01 = 0, flip10 = 0;
  uint64_t dup_tag = 0;
  uint64_t abort_ign_min = 0, abort_ign_max = 0;
  uint64_t completions = 0;
  uint64_t last_completion_cycle = 0;
  void clear_statistics();

  // Soft token activity, bounds for SOFT_CYCLES
  uint64_t token_busy_cycles = 0;   // tok_req or tok_gnt high
  uint64_t token_requests = 0;      // rising edges of tok_req
  uint64_t token_grants = 0;
  uint64_t soft_pending_cycles = 0; // token busy, or a loaded job bound for the soft engine active
  uint64_t soft_completions = 0;    // completions on the soft path
  bool soft_work_pending() const;
  void clear_soft_cycles() {
    token_busy_cycles = token_requests = token_grants = soft_pending_cycles = soft_completions = 0;
  }
  bool code_valid[8] = {};
  int code_users(int code) const;

 private:
  int job_at(uint64_t address, bool encode) const;
  void fail(const Job& job, const std::string& what);

  Env& env_;
  std::vector<Job> jobs_;
  std::array<int, 32> active_{};
  std::array<bool, 32> reserved_{};
  std::array<uint64_t, 32> last_done_{};
  std::array<uint64_t, 32> dup_cycle_{};
  std::array<uint64_t, 5> path_latest_{};  // per path, and the fallbacks of the soft path
};

const char* status_name(int status);

}  // namespace tb
