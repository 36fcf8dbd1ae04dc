#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <filesystem>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_enc.h"
#include "code.h"
#include "gf64.h"
#include "job.h"
#include "tb_unit.h"
#include "verilated.h"

using namespace bgn;

namespace {

constexpr int kBeatBytes = 32;
constexpr int kBeatWords = 8;
constexpr int kCodes = 8;
constexpr int kTags = 32;
constexpr int kOutstandingMax = 16;
constexpr int kFieldShift = 6, kFieldNz = 14;
constexpr long kWatchdogCycles = 20000;  // no progress for this long fails the run
constexpr int kStOk = kStOkEncode;
constexpr uint64_t kKindEncode = 3;
constexpr int kRespOkay = 0, kRespSlvErr = 2, kRespDecErr = 3;

// Bursts that a faulty slave sends with RLAST out of place
enum Fault { kFaultNone, kFaultLong, kFaultShort, kFaultNoLast, kFaultKinds };

int failures = 0;
long checks = 0;
long cycle = 0;

uint32_t entry_bits(const Entry& e) {
  return e.nz ? (1u << kFieldNz) | (static_cast<uint32_t>(e.shift) << kFieldShift) | e.coef : 0;
}

// RANDOM LEGAL CODES
Code random_code(std::mt19937_64& rng, bool full, int z_min, int z_max, int nb_min, int nb_max) {
  for (;;) {
    Code c;
    c.z = z_min + static_cast<int>(rng() % (z_max - z_min + 1));
    if (c.z % 16 == 0 && c.z < z_max) ++c.z;  // keep Z off multiples of 16
    c.nb = nb_min + static_cast<int>(rng() % (nb_max - nb_min + 1));
    for (int i = 0; i < kLayers; ++i)
      for (int j = 0; j < c.nb; ++j) {
        Entry& e = c.e[i][j];
        e.nz = (j < c.nb - 2) ? (rng() % 4 != 0) : true;
        e.shift = static_cast<uint16_t>(rng() % c.z);
        e.coef = static_cast<uint8_t>(1 + rng() % 63);
        if (!e.nz) e = Entry{};
      }
    if (!full) c.e[0][c.nb - 1] = Entry{};
    if (check_code(c).empty()) return c;
  }
}

bool load_code_file(const std::string& path, Code& code) {
  std::ifstream file(path);
  if (!file) return false;
  std::stringstream text;
  text << file.rdbuf();
  return parse_code_table(text.str(), code) && check_code(code).empty();
}

// JOBS
struct EncJob {
  int tag = 0;
  int code = 0;
  uint64_t addr = 0;              // in 32-byte units
  bool read_error = false;        // some beat of the buffer answers with an error
  bool must_fail = false;         // owns a burst sent with RLAST out of place
  bool may_fail = false;          // had a burst accepted while the slave was out of line
  bool kill_queued = false;       // kill the tag while the job waits in the queue
  long kill_after = -1;           // kill this many cycles after dequeue
  bool kill_timeout = false;
  std::vector<uint8_t> expect;    // codeword bytes, frame length
  int frame_beats = 0;
  int read_beats = 0;
  // observed
  bool dequeued = false;
  bool killed_at_dequeue = false;
  long dequeue_cycle = 0;
  bool kill_set = false;
  long kill_cycle = -1;
  long first_read_cycle = -1;     // first cycle with ARVALID high for the job's first burst
  bool dropped = false;           // killed before that cycle, so no read and no frame
  bool frame_done = false;
  bool frame_bad = false;
  long first_beat_cycle = -1;
  long last_beat_cycle = -1;
};

struct Burst {
  uint64_t addr;
  int beats;
  long ready_cycle;
  int sent = 0;
  int send = 0;  // beats the slave sends, ARLEN + 1 unless faulty
  int fault = kFaultNone;
};

struct Knobs {
  int job_prob = 100;     // percent of cycles a waiting job is offered
  int ar_prob = 70;
  int r_prob = 80;
  int enc_ready_prob = 80;
  int cpl_ready_prob = 60;
  int lat_min = 20;
  int lat_max = 200;
  bool aligned = false;       // buffers start on 512-byte boundaries
  int fault_prob = 0;         // percent of bursts sent faulty while the slave is in line
  unsigned fault_kinds = 0;   // bit per Fault
  int fault_limit = 0;        // faults in the phase, 0 for any number
  bool kill_timeout = false;  // every kill is a time-out
};

class Env {
 public:
  explicit Env(uint64_t seed) : rng_(seed) {
    top_ = std::make_unique<Vtb_enc>();
    top_->clk = 0;
    top_->rst_n = 0;
    clear_inputs();
    top_->eval();
  }
  ~Env() { top_->final(); }

  Knobs knobs;
  Code codes[kCodes];
  std::vector<EncJob> jobs;
  std::vector<long> frame_starts;  // first-beat cycles, in frame order

  void set_code(int index, const Code& code) {
    codes[index] = code;
    ++code_version_[index];
    uint64_t z = top_->reg_code_z, nb = top_->reg_code_nb;
    z &= ~(0xFFull << (8 * index));
    z |= static_cast<uint64_t>(code.z) << (8 * index);
    nb &= ~(0x3Full << (6 * index));
    nb |= static_cast<uint64_t>(code.nb) << (6 * index);
    top_->reg_code_z = z;
    top_->reg_code_nb = nb;
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    clear_inputs();
    for (int k = 0; k < cycles; ++k) tick();
    top_->rst_n = 1;
    // Every transfer in flight is dropped on both sides, and the tags are free again
    bursts_.clear();
    r_presented_ = false;
    job_fired_ = r_fired_ = false;
    frame_.clear();
    cpl_order_.clear();
    frame_order_.clear();
    read_order_.clear();
    read_left_ = 0;
    read_job_ = -1;
    out_of_line_ = false;
    pause_until_ = 0;
    misplaced_cycle_ = -2;
    ar_waiting_ = false;
    queue_.clear();
    specs_.clear();
    kill_mask_ = kill_timeout_ = 0;
    outstanding_ = 0;
    for (auto& used : tag_used_) used = false;
    clear_inputs();
    tick();
  }

  // Jobs are queued as specs and take a tag once one is free
  void add_job(int code_index, bool read_error, bool kill_queued, long kill_after) {
    EncJob job;
    job.code = code_index;
    job.read_error = read_error;
    job.kill_queued = kill_queued;
    job.kill_after = kill_after;
    specs_.push_back(job);
  }

 private:
  void start_job(EncJob job) {
    const Code& code = codes[job.code];
    job.tag = take_tag();
    job.addr = next_addr_;
    job.kill_timeout = (rng_() % 2) != 0 || knobs.kill_timeout;
    const int d = code.data_bytes();
    const int read_beats = (d - 4 + kBeatBytes - 1) / kBeatBytes;
    // A random start inside a 512-byte block exercises the boundary split
    if (!knobs.aligned && rng_() % 2) job.addr += rng_() % 16;
    next_addr_ = (job.addr + read_beats + 16 + 15) & ~15ull;
    std::vector<uint8_t> sector(d - 4);
    for (int b = 0; b < read_beats; ++b) {
      auto& beat = mem_[job.addr + b];
      for (int k = 0; k < kBeatBytes; ++k) {
        beat[k] = static_cast<uint8_t>(rng_());
        if (b * kBeatBytes + k < d - 4) sector[b * kBeatBytes + k] = beat[k];
      }
    }
    if (job.read_error) {
      const uint64_t bad = job.addr + rng_() % read_beats;
      error_beats_[bad] = (rng_() % 2) ? kRespSlvErr : kRespDecErr;
    }
    const std::vector<uint8_t> word = encode(code, sector);
    job.expect = symbols_to_plane(word);
    job.frame_beats = static_cast<int>((6 * static_cast<long>(code.n()) + 255) / 256);
    job.read_beats = read_beats;
    jobs.push_back(job);
    queue_.push_back(static_cast<int>(jobs.size()) - 1);
  }

 public:

  // Runs until every job has completed; false on a watchdog expiry
  bool run() {
    long quiet = 0;
    while (!all_done()) {
      const long before = progress_;
      tick();
      quiet = (progress_ == before) ? quiet + 1 : 0;
      if (quiet > kWatchdogCycles) {
        EXPECT(false, "watchdog: no progress for %ld cycles", kWatchdogCycles);
        return false;
      }
    }
    return true;
  }

  // Runs a number of cycles whatever happens
  void run_for(long cycles) {
    for (long k = 0; k < cycles; ++k) tick();
  }

  bool idle() const { return top_->enc_idle && top_->rd_idle; }

  // Good frames go to word files for the galois check, one file for each code loaded
  bool write_words(const std::string& folder) {
    std::error_code error;
    std::filesystem::create_directories(folder, error);
    words_folder_ = folder;
    return !error;
  }

  long words_written() const { return words_written_; }
  bool rd_idle() const { return top_->rd_idle; }
  long dropped_count = 0;     // jobs killed before their first read address
  long late_kill_count = 0;   // jobs killed after it
  long fault_count[kFaultKinds] = {};
  long overrun_into_burst = 0;   // long bursts whose extra beat came with another burst accepted
  long load_with_misplaced = 0;  // addresses loaded in the cycle of a misplaced RLAST
  long skipped_requests = 0;     // requests whose rest was never addressed

  void forget_jobs() {
    jobs.clear();
    frame_starts.clear();
    error_beats_.clear();
    for (auto& count : fault_count) count = 0;
    overrun_into_burst = load_with_misplaced = skipped_requests = 0;
    faults_in_phase_ = 0;
  }

 private:
  std::unique_ptr<Vtb_enc> top_;
  std::mt19937_64 rng_;
  std::map<uint64_t, std::array<uint8_t, kBeatBytes>> mem_;
  std::map<uint64_t, int> error_beats_;
  uint64_t next_addr_ = 0x1000;
  std::deque<EncJob> specs_;     // waiting for a tag
  std::deque<int> queue_;        // not yet dequeued
  std::deque<int> cpl_order_;    // dequeued, completion outstanding
  std::deque<int> frame_order_;  // dequeued with a frame expected
  std::deque<int> read_order_;   // dequeued, first read address not yet seen
  int read_left_ = 0;            // beats of the job being read not yet addressed
  uint64_t read_next_ = 0;
  int read_job_ = -1;            // job being read
  bool out_of_line_ = false;     // a faulty burst was accepted and the slave has not settled
  int faults_in_phase_ = 0;
  long pause_until_ = 0;         // no beat before this cycle
  long misplaced_cycle_ = -2;    // handshake of the beat with RLAST out of place
  bool ar_waiting_ = false;      // an address was offered and not taken
  std::deque<Burst> bursts_;
  int outstanding_ = 0;
  bool r_presented_ = false;
  bool job_fired_ = false;
  bool r_fired_ = false;
  std::vector<uint8_t> frame_;
  uint32_t kill_mask_ = 0, kill_timeout_ = 0;
  bool tag_used_[kTags] = {};
  long progress_ = 0;
  int code_version_[kCodes] = {};
  std::string words_folder_;
  std::set<std::string> word_files_;
  long words_written_ = 0;

  bool chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  bool tag_free() const {
    for (bool used : tag_used_)
      if (!used) return true;
    return false;
  }

  int take_tag() {
    for (int k = 0; k < 4 * kTags; ++k) {
      const int tag = static_cast<int>(rng_() % kTags);
      if (!tag_used_[tag]) {
        tag_used_[tag] = true;
        return tag;
      }
    }
    for (int tag = 0; tag < kTags; ++tag)
      if (!tag_used_[tag]) {
        tag_used_[tag] = true;
        return tag;
      }
    std::printf("testbench error: more than 32 jobs in flight\n");
    std::exit(2);
  }

  bool all_done() const {
    if (!specs_.empty() || !queue_.empty() || !cpl_order_.empty()) return false;
    for (const auto& job : jobs)
      if (!job.dequeued) return false;
    return true;
  }

  void clear_inputs() {
    top_->enc_job_valid = 0;
    top_->enc_job_data = 0;
    top_->cmd_kill_mask = 0;
    top_->cmd_kill_timeout = 0;
    top_->cmd_enc_cpl_ready = 0;
    top_->reg_enc_col_desc = 0;
    top_->m_enc_tready = 0;
    top_->m_axi_arready = 0;
    top_->m_axi_rvalid = 0;
    top_->m_axi_rlast = 0;
    top_->m_axi_rresp = 0;
    top_->m_axi_rid = 0;
    for (int w = 0; w < kBeatWords; ++w) top_->m_axi_rdata[w] = 0;
  }

  uint64_t job_word(const EncJob& job) const {
    return static_cast<uint64_t>(job.tag) | (kKindEncode << 5) |
           (static_cast<uint64_t>(job.code) << 7) | (job.addr << 14);
  }

  // One clock cycle: drive inputs, settle, sample the handshakes, then the edge
  void tick() {
    if (top_->rst_n) drive();
    top_->clk = 0;
    top_->eval();
    const bool running = top_->rst_n;

    // Column descriptor port, registered like the register file's
    const int col_code = top_->enc_col_code;
    const int col_idx = top_->enc_col_idx;
    uint32_t desc = 0;
    if (col_idx < codes[col_code].nb)
      desc = entry_bits(codes[col_code].e[0][col_idx]) | (entry_bits(codes[col_code].e[1][col_idx]) << 15);

    if (running) sample();

    Verilated::threadContextp()->timeInc(1);
    top_->clk = 1;
    top_->eval();
    Verilated::threadContextp()->timeInc(1);
    top_->reg_enc_col_desc = desc;
    ++cycle;
  }

  void drive() {
    // Inputs change only here, after the edge that took them
    if (job_fired_) top_->enc_job_valid = 0;
    if (r_fired_) {
      top_->m_axi_rvalid = 0;
      r_presented_ = false;
    }
    job_fired_ = r_fired_ = false;

    while (!specs_.empty() && tag_free() && queue_.size() < 4) {
      start_job(specs_.front());
      specs_.pop_front();
    }

    // job queue
    if (!top_->enc_job_valid && !queue_.empty() && chance(knobs.job_prob)) {
      EncJob& job = jobs[queue_.front()];
      if (job.kill_queued && !job.kill_set) set_kill(job);
      top_->enc_job_valid = 1;
      top_->enc_job_data = job_word(job);
    }

    // kills after dequeue
    for (int index : cpl_order_) {
      EncJob& job = jobs[index];
      if (job.kill_after >= 0 && !job.kill_set && cycle >= job.dequeue_cycle + job.kill_after) set_kill(job);
    }
    top_->cmd_kill_mask = kill_mask_;
    top_->cmd_kill_timeout = kill_timeout_;

    top_->m_axi_arready = chance(knobs.ar_prob);
    top_->m_enc_tready = chance(knobs.enc_ready_prob);
    top_->cmd_enc_cpl_ready = chance(knobs.cpl_ready_prob);

    // read data, held until taken
    if (!r_presented_ && !bursts_.empty() && bursts_.front().ready_cycle <= cycle && cycle >= pause_until_ &&
        chance(knobs.r_prob)) {
      const Burst& burst = bursts_.front();
      const uint64_t beat_addr = burst.addr + burst.sent;
      auto found = mem_.find(beat_addr);
      for (int w = 0; w < kBeatWords; ++w) {
        uint32_t value = 0x5A5A0000u ^ static_cast<uint32_t>(beat_addr * 8 + w);
        if (found != mem_.end())
          value = found->second[4 * w] | (found->second[4 * w + 1] << 8) | (found->second[4 * w + 2] << 16) |
                  (static_cast<uint32_t>(found->second[4 * w + 3]) << 24);
        top_->m_axi_rdata[w] = value;
      }
      auto error = error_beats_.find(beat_addr);
      top_->m_axi_rresp = (error != error_beats_.end()) ? error->second : kRespOkay;
      top_->m_axi_rlast = (burst.sent + 1 == burst.send) && burst.fault != kFaultNoLast;
      top_->m_axi_rid = 0;
      top_->m_axi_rvalid = 1;
      r_presented_ = true;
    }
  }

  void set_kill(EncJob& job) {
    job.kill_set = true;
    job.kill_cycle = cycle;
    kill_mask_ |= 1u << job.tag;
    if (job.kill_timeout) kill_timeout_ |= 1u << job.tag;
  }

  void sample() {
    // job dequeue
    if (top_->enc_job_valid && top_->enc_job_ready) {
      EncJob& job = jobs[queue_.front()];
      queue_.pop_front();
      job.dequeued = true;
      job.dequeue_cycle = cycle;
      job.killed_at_dequeue = job.kill_set;
      cpl_order_.push_back(static_cast<int>(&job - jobs.data()));
      if (!job.killed_at_dequeue) {
        frame_order_.push_back(static_cast<int>(&job - jobs.data()));
        read_order_.push_back(static_cast<int>(&job - jobs.data()));
      }
      job_fired_ = true;
      ++progress_;
    }

    // The slave is back in line once it has sent every beat and nothing is offered on AR or R
    if (out_of_line_ && bursts_.empty() && !top_->m_axi_arvalid && !top_->m_axi_rvalid) out_of_line_ = false;

    // read address, first offered and then taken
    if (top_->m_axi_arvalid && !ar_waiting_) on_read_address();
    ar_waiting_ = top_->m_axi_arvalid && !top_->m_axi_arready;
    if (top_->m_axi_arvalid && top_->m_axi_arready) {
      const uint64_t addr = top_->m_axi_araddr;
      const int beats = top_->m_axi_arlen + 1;
      EXPECT(top_->m_axi_arid == 0, "ARID %d", top_->m_axi_arid);
      EXPECT(top_->m_axi_arsize == 5, "ARSIZE %d", top_->m_axi_arsize);
      EXPECT(top_->m_axi_arburst == 1, "ARBURST %d", top_->m_axi_arburst);
      EXPECT(beats <= 16, "ARLEN %d", beats - 1);
      EXPECT((addr & 31) == 0, "ARADDR %llx not beat aligned", static_cast<unsigned long long>(addr));
      EXPECT((addr / 512) == ((addr + 32 * beats - 1) / 512), "burst at %llx of %d beats crosses 512 bytes",
             static_cast<unsigned long long>(addr), beats);
      ++outstanding_;
      EXPECT(outstanding_ <= kOutstandingMax, "%d bursts outstanding", outstanding_);
      const long latency = knobs.lat_min + static_cast<long>(rng_() % (knobs.lat_max - knobs.lat_min + 1));
      Burst burst{addr / 32, beats, cycle + latency};
      burst.send = beats;
      if (knobs.fault_prob > 0) choose_fault(burst);
      if (out_of_line_ && read_job_ >= 0) jobs[read_job_].may_fail = true;
      bursts_.push_back(burst);
      ++progress_;
    }

    // read data
    if (top_->m_axi_rvalid && top_->m_axi_rready) {
      Burst& burst = bursts_.front();
      ++burst.sent;
      if (burst.fault != kFaultNone && burst.sent == std::min(burst.beats, burst.send)) misplaced_cycle_ = cycle;
      if (burst.sent == burst.send) {
        // After the extra beat of a long burst the slave idles before the next burst's beats
        if (burst.fault == kFaultLong) {
          pause_until_ = cycle + 20 + static_cast<long>(rng_() % 181);
          if (bursts_.size() > 1) ++overrun_into_burst;
        }
        bursts_.pop_front();
        --outstanding_;
      }
      r_fired_ = true;
      ++progress_;
    }

    // encoder stream
    if (top_->m_enc_tvalid && top_->m_enc_tready) on_beat();

    // completions
    if (top_->enc_cpl_valid && top_->cmd_enc_cpl_ready) on_completion();
  }

  // A job whose kill mark is set two or more cycles before its first read address is offered must
  // be dropped: it reads nothing, sends no frame and completes ABORTED or TIMEOUT in job order.
  bool drop_due(const EncJob& job) const {
    return job.first_read_cycle < 0 && job.kill_set && job.kill_cycle + 1 < cycle;
  }

  void mark_dropped(int index) {
    EncJob& job = jobs[index];
    if (job.dropped) return;
    job.dropped = true;
    ++dropped_count;
    for (auto* order : {&read_order_, &frame_order_})
      for (auto it = order->begin(); it != order->end(); ++it)
        if (*it == index) {
          order->erase(it);
          break;
        }
  }

  // One faulty burst at a time, so that each fault meets a slave that is in line
  void choose_fault(Burst& burst) {
    if (out_of_line_ || (knobs.fault_limit > 0 && faults_in_phase_ >= knobs.fault_limit) || read_job_ < 0) return;
    if (!chance(knobs.fault_prob)) return;
    int kinds[kFaultKinds], count = 0;
    for (int kind = kFaultLong; kind < kFaultKinds; ++kind)
      if (((knobs.fault_kinds >> kind) & 1) && (kind != kFaultShort || burst.beats > 1)) kinds[count++] = kind;
    if (count == 0) return;
    burst.fault = kinds[rng_() % count];
    burst.send = burst.beats + (burst.fault == kFaultLong) - (burst.fault == kFaultShort);
    jobs[read_job_].must_fail = true;
    out_of_line_ = true;
    ++faults_in_phase_;
    ++fault_count[burst.fault];
  }

  // Reads follow job order. A job's first burst starts at its buffer address and the rest follow on.
  // A resync may leave the rest of a job's request unaddressed, and the next job's reads follow.
  void on_read_address() {
    const uint64_t addr = top_->m_axi_araddr / kBeatBytes;
    const int beats = top_->m_axi_arlen + 1;
    if (cycle == misplaced_cycle_ + 1) ++load_with_misplaced;
    if (read_left_ > 0 && addr != read_next_ && read_job_ >= 0 && jobs[read_job_].may_fail) {
      read_left_ = 0;
      ++skipped_requests;
    }
    if (read_left_ == 0) {
      while (!read_order_.empty() && drop_due(jobs[read_order_.front()])) mark_dropped(read_order_.front());
      if (read_order_.empty()) {
        EXPECT(false, "read address %llx with no job left to read", static_cast<unsigned long long>(addr));
        return;
      }
      EncJob& job = jobs[read_order_.front()];
      read_job_ = read_order_.front();
      read_order_.pop_front();
      job.first_read_cycle = cycle;
      read_left_ = job.read_beats;
      read_next_ = job.addr;
    }
    EXPECT(addr == read_next_ && beats <= read_left_, "read address %llx of %d beats, expected %llx with %d left",
           static_cast<unsigned long long>(addr), beats, static_cast<unsigned long long>(read_next_), read_left_);
    read_left_ = (beats <= read_left_) ? read_left_ - beats : 0;
    read_next_ = addr + beats;
  }

  void on_beat() {
    ++progress_;
    const int tag = top_->m_enc_tuser & 31;
    // A job that has not read yet cannot be sending, so a killed one at the head was dropped
    while (!frame_order_.empty() && drop_due(jobs[frame_order_.front()])) mark_dropped(frame_order_.front());
    const bool bad = (top_->m_enc_tuser >> 5) & 1;
    const bool last = top_->m_enc_tlast;
    if (frame_order_.empty()) {
      EXPECT(false, "beat with tag %d and no frame expected", tag);
      return;
    }
    EncJob& job = jobs[frame_order_.front()];
    if (frame_.empty()) {
      job.first_beat_cycle = cycle;
      frame_starts.push_back(cycle);
    }
    EXPECT(tag == job.tag, "beat tag %d, expected frame of tag %d", tag, job.tag);
    EXPECT(last || !bad, "bad set before the last beat of tag %d", tag);
    for (int w = 0; w < kBeatWords; ++w)
      for (int b = 0; b < 4; ++b) frame_.push_back(static_cast<uint8_t>(top_->m_enc_tdata[w] >> (8 * b)));
    const int beats = static_cast<int>(frame_.size() / kBeatBytes);
    if (beats < job.frame_beats && !last) return;

    EXPECT(last && beats == job.frame_beats, "tag %d frame of %d beats (last %d), expected %d", tag, beats, last,
           job.frame_beats);
    job.frame_done = true;
    job.frame_bad = bad;
    job.last_beat_cycle = cycle;
    if (job.read_error || job.must_fail) EXPECT(bad, "tag %d read error not marked bad", tag);
    if (job.kill_set && job.kill_cycle < job.first_beat_cycle) EXPECT(bad, "tag %d killed but not marked bad", tag);
    if (!bad) {
      EXPECT(!job.read_error && !job.must_fail, "tag %d good frame after a read error", tag);
      int wrong = 0, first_wrong = -1;
      for (size_t k = 0; k < frame_.size(); ++k) {
        const uint8_t want = (k < job.expect.size()) ? job.expect[k] : 0;
        if (frame_[k] != want) {
          if (first_wrong < 0) first_wrong = static_cast<int>(k);
          ++wrong;
        }
      }
      EXPECT(wrong == 0, "tag %d code %d (Nb %d, Z %d): %d wrong bytes, first at byte %d", tag, job.code,
             codes[job.code].nb, codes[job.code].z, wrong, first_wrong);
      if (!words_folder_.empty()) save_word(job);
    }
    frame_.clear();
    frame_order_.pop_front();
  }

  // Stream bit k is bit k mod 8 of frame byte k / 8, and bit 6n + i is bit i of symbol n
  void save_word(const EncJob& job) {
    const Code& code = codes[job.code];
    const std::string path =
        words_folder_ + "/code" + std::to_string(job.code) + "_" + std::to_string(code_version_[job.code]) + ".txt";
    const bool fresh = word_files_.insert(path).second;
    std::FILE* file = std::fopen(path.c_str(), fresh ? "w" : "a");
    EXPECT(file != nullptr, "cannot write %s", path.c_str());
    if (!file) return;

    if (fresh) {
      std::fprintf(file, "code %d %d %d %d\n", code.nb, code.z, code.start_group[0], code.start_group[1]);
      for (int i = 0; i < kLayers; ++i)
        for (int j = 0; j < code.nb; ++j)
          if (code.e[i][j].nz)
            std::fprintf(file, "entry %d %d 1 %d %d\n", i, j, code.e[i][j].shift, code.e[i][j].coef);
    }

    std::fprintf(file, "word");
    for (long n = 0; n < code.n(); ++n) {
      int symbol = 0;
      for (int i = 0; i < 6; ++i) {
        const long k = 6 * n + i;
        const int bit = (k / 8 < static_cast<long>(frame_.size())) ? (frame_[k / 8] >> (k % 8)) & 1 : 0;
        symbol |= bit << i;
      }
      std::fprintf(file, " %d", symbol);
    }
    std::fprintf(file, "\n");
    EXPECT(std::fclose(file) == 0, "cannot write %s", path.c_str());
    ++words_written_;
  }

  void on_completion() {
    ++progress_;
    const uint64_t word = top_->enc_cpl_data;
    const int tag = word & 31;
    const int status = (word >> 8) & 15;
    const int path = (word >> 12) & 3;
    if (cpl_order_.empty()) {
      EXPECT(false, "completion for tag %d with no job outstanding", tag);
      return;
    }
    EncJob& job = jobs[cpl_order_.front()];
    cpl_order_.pop_front();
    EXPECT(tag == job.tag, "completion tag %d, expected %d", tag, job.tag);
    EXPECT(path == kPathEncode, "tag %d path %d", tag, path);
    EXPECT((word & ~0x3F1Full) == 0, "tag %d completion %016llx has stray bits", tag,
           static_cast<unsigned long long>(word));
    const int killed_status = job.kill_timeout ? kStTimeout : kStAborted;
    if (drop_due(job)) mark_dropped(static_cast<int>(&job - jobs.data()));
    if (job.killed_at_dequeue || job.dropped) {
      EXPECT(status == killed_status, "tag %d killed before its first read, status %d", tag, status);
      EXPECT(!job.frame_done, "tag %d killed before its first read sent a frame", tag);
    } else {
      EXPECT(job.first_read_cycle >= 0, "tag %d completed without a read", tag);
      if (job.kill_set) ++late_kill_count;
      EXPECT(job.frame_done && job.last_beat_cycle < cycle, "tag %d completed before its frame", tag);
      // A kill that lands while the frame is on the port may or may not be seen
      const bool may_kill = job.kill_set && job.kill_cycle <= job.last_beat_cycle;
      const bool must_kill = job.kill_set && job.kill_cycle < job.first_beat_cycle;
      bool ok;
      if (!job.frame_bad)
        ok = status == kStOk && !must_kill;
      else if (must_kill || !(job.read_error || job.may_fail))
        ok = status == killed_status && may_kill;
      else if (!may_kill)
        ok = status == kStDmaError;
      else
        ok = status == killed_status || status == kStDmaError;
      EXPECT(ok, "tag %d status %d (bad %d, read error %d, killed %d at %ld, frame %ld..%ld)", tag, status,
             job.frame_bad, job.read_error, job.kill_set, job.kill_cycle, job.first_beat_cycle,
             job.last_beat_cycle);
    }
    kill_mask_ &= ~(1u << tag);
    kill_timeout_ &= ~(1u << tag);
    tag_used_[tag] = false;
  }
};

// TEST PHASES
void report(const char* name, int failures_before) {
  std::printf("%-34s %s\n", name, failures == failures_before ? "pass" : "FAIL");
}

void phase_default(Env& env, int count) {
  const int before = failures;
  for (int k = 0; k < count; ++k) env.add_job(0, false, false, -1);
  env.run();
  report("default code, random timing", before);
}

// With check false the figure is only reported, for latencies past what 16 bursts cover
void phase_throughput(Env& env, int count, int lat_min, int lat_max, bool check) {
  const int before = failures;
  env.forget_jobs();
  env.knobs = Knobs{100, 100, 100, 100, 100, lat_min, lat_max, true};
  for (int k = 0; k < count; ++k) env.add_job(0, false, false, -1);
  env.run();

  // Steady state: frame starts after the first few, which wait for the first reads
  const auto& starts = env.frame_starts;
  const int skip = 4;
  double per_word = 0;
  if (static_cast<int>(starts.size()) > skip + 2)
    per_word = static_cast<double>(starts.back() - starts[skip]) / (starts.size() - 1 - skip);
  const int beats = static_cast<int>((6L * env.codes[0].n() + 255) / 256);
  std::printf("throughput: %.2f cycles per codeword on the default code (%d beats a frame), DRAM latency %d..%d\n",
              per_word, beats, lat_min, lat_max);
  EXPECT(per_word > 0, "no throughput figure");
  if (check) {
    EXPECT(per_word <= beats + 0.05, "%.2f cycles per codeword, %d beats", per_word, beats);
    report("default code, throughput", before);
  }
}

void phase_random_codes(Env& env, std::mt19937_64& rng, int rounds) {
  const int before = failures;
  env.forget_jobs();
  env.knobs = Knobs{};
  int full_codes = 0, stair_codes = 0, jobs = 0;
  for (int round = 0; round < rounds; ++round) {
    for (int index = 1; index < kCodes; ++index) {
      const bool full = (index % 2) == 0;
      const bool small = (index == 7);
      env.set_code(index, small ? random_code(rng, full, 32, 42, 3, 8) : random_code(rng, full, 32, 192, 3, 36));
      ++(full ? full_codes : stair_codes);
    }
    for (int k = 0; k < 12; ++k, ++jobs) env.add_job(1 + static_cast<int>(rng() % (kCodes - 1)), false, false, -1);
    env.run();
  }
  std::printf("random codes: %d jobs on %d full-form and %d staircase codes, Z off multiples of 16\n", jobs,
              full_codes, stair_codes);
  report("random codes, both parity forms", before);
}

void phase_errors(Env& env, std::mt19937_64& rng, int count) {
  const int before = failures;
  env.forget_jobs();
  env.knobs = Knobs{};
  for (int k = 0; k < count; ++k) {
    const int code = static_cast<int>(rng() % kCodes);
    const int kind = static_cast<int>(rng() % 5);
    const bool error = kind == 1 || kind == 4;
    const bool queued = kind == 2;
    const long after = (kind == 3 || kind == 4) ? static_cast<long>(rng() % 300) : -1;
    env.add_job(code, error, queued, after);
  }
  env.run();
  std::printf("kills: %ld jobs dropped before their first read address, %ld killed after it\n", env.dropped_count,
              env.late_kill_count);
  EXPECT(env.dropped_count > 0 && env.late_kill_count > 0, "kills did not land on both sides of the first read");
  report("read errors, aborts and timeouts", before);
}

// ARREADY is rare, so a read request often waits for the AR register while its job is killed
void phase_held_reads(Env& env, std::mt19937_64& rng, int count) {
  const int before = failures;
  const long dropped = env.dropped_count, late = env.late_kill_count;
  env.forget_jobs();
  env.knobs = Knobs{};
  env.knobs.ar_prob = 4;
  for (int k = 0; k < count; ++k) env.add_job(0, false, false, static_cast<long>(rng() % 400));
  env.run();
  std::printf("kills with ARREADY at 4%%: %ld jobs dropped before their first read address, %ld killed after it\n",
              env.dropped_count - dropped, env.late_kill_count - late);
  EXPECT(env.dropped_count > dropped && env.late_kill_count > late, "kills did not land on both sides of the first read");
  report("kills with reads held off", before);
}

// The slave sends single bursts one beat long, pausing after the extra beat, or one beat short.
// No good frame may carry another job's data, and a job outside the faults must complete OK.
void phase_rlast_faults(Env& env, std::mt19937_64& rng, int count) {
  const int before = failures;
  env.forget_jobs();
  env.knobs = Knobs{};
  env.knobs.fault_prob = 25;
  env.knobs.fault_kinds = (1u << kFaultLong) | (1u << kFaultShort);
  for (int k = 0; k < count; ++k) env.add_job(static_cast<int>(rng() % kCodes), false, false, -1);
  env.run();
  int failed = 0;
  for (const auto& job : env.jobs) failed += job.frame_bad;
  std::printf("RLAST faults: %ld long bursts and a pause (%ld with a burst behind), %ld short bursts, "
              "%ld addresses loaded with the misplaced beat, %ld requests cut short, %d of %zu jobs failed\n",
              env.fault_count[kFaultLong], env.overrun_into_burst, env.fault_count[kFaultShort],
              env.load_with_misplaced, env.skipped_requests, failed, env.jobs.size());
  EXPECT(env.overrun_into_burst > 0 && env.fault_count[kFaultShort] > 0 && env.load_with_misplaced > 0 &&
             env.skipped_requests > 0,
         "RLAST faults did not reach every case");
  report("RLAST out of place, slave pauses", before);
}

// A burst without RLAST holds reads off until reset, and the jobs behind it end by time-out
void phase_rlast_missing(Env& env, int count) {
  int before = failures;
  const long dropped_before = env.dropped_count;
  env.forget_jobs();
  env.knobs = Knobs{};
  env.knobs.fault_prob = 20;
  env.knobs.fault_kinds = 1u << kFaultNoLast;
  env.knobs.fault_limit = 1;
  env.knobs.kill_timeout = true;
  for (int k = 0; k < count; ++k) env.add_job(0, false, false, 4000);
  env.run();
  const long dropped = env.dropped_count;
  env.run_for(20);
  std::printf("RLAST missing: %ld jobs timed out before their first read address\n", dropped - dropped_before);
  EXPECT(env.fault_count[kFaultNoLast] == 1, "no burst sent without RLAST");
  EXPECT(dropped > dropped_before, "no job waited for the reads held off");
  EXPECT(!env.rd_idle(), "read engine idle with an RLAST owed");
  report("RLAST missing, jobs time out", before);

  before = failures;
  env.reset(3);
  env.forget_jobs();
  env.knobs = Knobs{};
  for (int k = 0; k < count; ++k) env.add_job(0, false, false, -1);
  env.run();
  EXPECT(env.dropped_count == dropped, "job dropped after reset");
  report("reads after a reset with RLAST owed", before);
}

void phase_reset(Env& env, int count) {
  const int before = failures;
  env.forget_jobs();
  env.knobs = Knobs{};
  for (int k = 0; k < count; ++k) env.add_job(0, false, false, -1);
  env.run_for(400);
  env.reset(3);
  env.forget_jobs();
  EXPECT(true, "reset");
  for (int k = 0; k < count; ++k) env.add_job(k % kCodes, false, false, -1);
  env.run();
  report("reset in mid-traffic", before);
}

void phase_idle(Env& env) {
  const int before = failures;
  env.run_for(20);
  EXPECT(env.idle(), "encoder or read engine not idle after the last completion");
  report("idle after the last job", before);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* words_arg = Verilated::commandArgsPlusMatch("words=");
  const std::string words_folder = (words_arg && *words_arg) ? std::string(words_arg).substr(7) : "";
  std::mt19937_64 rng(0xE5C0DE);

  Code default_code_table;
  if (!load_code_file("dv/tests/cases/default_code.txt", default_code_table)) {
    std::printf("FAIL: cannot read or check dv/tests/cases/default_code.txt\n");
    return 1;
  }

  Env env(0x5EED01);
  if (!words_folder.empty() && !env.write_words(words_folder)) {
    std::printf("FAIL: cannot create %s\n", words_folder.c_str());
    return 1;
  }
  env.set_code(0, default_code_table);
  for (int index = 1; index < kCodes; ++index)
    env.set_code(index, random_code(rng, index % 2 == 0, 32, 192, 3, 36));
  env.reset(4);

  phase_default(env, 6);
  phase_throughput(env, 24, 100, 200, true);
  phase_throughput(env, 24, 230, 240, true);
  phase_throughput(env, 24, 150, 250, false);
  phase_random_codes(env, rng, 6);
  phase_errors(env, rng, 60);
  phase_held_reads(env, rng, 30);
  phase_rlast_faults(env, rng, 80);
  phase_rlast_missing(env, 8);
  phase_reset(env, 8);
  phase_idle(env);

  if (!words_folder.empty()) {
    const std::string count_path = words_folder + "/word_count";
    std::FILE* count = std::fopen(count_path.c_str(), "w");
    EXPECT(count != nullptr, "cannot write %s", count_path.c_str());
    if (count) {
      std::fprintf(count, "%ld\n", env.words_written());
      std::fclose(count);
    }
    std::printf("good frames written as words: %ld\n", env.words_written());
  }

  std::printf("tb_enc: %ld checks, %d failures, %ld cycles\n", checks, failures, cycle);
  if (failures || checks == 0) {
    std::printf("tb_enc: FAILED\n");
    return 1;
  }
  std::printf("tb_enc: PASSED\n");
  return 0;
}
