#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <unordered_map>
#include <vector>

#include "Vbgn_top.h"

namespace tb {

class Env;

using Word128 = std::array<uint32_t, 4>;
using Word256 = std::array<uint32_t, 8>;

// FLASH SEQUENCER
struct Frame {
  std::vector<Word128> beats;
  std::vector<bool> last;
  int job = -1;  // scoreboard record, -1 for none
};

class CmdSource {
 public:
  explicit CmdSource(Env& env) : env_(env) {}
  void push(Frame frame) { frames_.push_back(std::move(frame)); }
  bool idle() const { return frames_.empty(); }
  size_t frames_pending() const { return frames_.size(); }
  size_t beat_in_frame() const { return beat_; }
  bool offering() const { return valid_; }

  void sample(const Vbgn_top& top);
  void drive(Vbgn_top& top);
  void reset();

  double gap = 0.0;        // chance of an idle cycle before each beat
  bool hold = false;       // start no further beat
  uint64_t beats_accepted = 0;
  uint64_t last_header_cycle = 0;

 private:
  Env& env_;
  std::deque<Frame> frames_;
  size_t beat_ = 0;
  bool valid_ = false;
};

// DRAM BUFFER (AXI4 SLAVE)
struct AxiConfig {
  double aw_ready = 1.0;   // chance of ready each cycle
  double w_ready = 1.0;
  double ar_ready = 1.0;
  int b_latency_max = 0;   // cycles after the last W beat
  int r_latency_max = 0;   // cycles after AR before the first beat
  double r_gap = 0.0;      // chance of an idle cycle between R beats
  int stray_permille = 0;  // chance per cycle of a B or R beat with no burst outstanding
};

// How a read burst breaks the RLAST rule
enum class RlastFault {
  kNone,
  kEarly,      // one beat short, RLAST on the last beat sent
  kMissing,    // every beat sent, RLAST low throughout
  kExtraBeat,  // one more beat than asked for, RLAST only on the extra one
};

// RLAST out of place since the last clear, and the resyncs after it, as the interface
// specification defines them on the read engine's own beat count and its count of owed RLASTs
struct RlastWatch {
  uint64_t point = 0;                  // edge at which the first such beat was taken, 0 for none yet
  uint64_t start = 0;                  // edge of the misplaced beat that opened the last resync
  uint64_t end = 0;                    // earliest edge at which the last resync can have ended, 0 while open
  uint64_t first_end = 0;              // end of the first resync
  uint64_t again = 0;                  // first misplaced beat after the first resync ended
  int outstanding = 0;                 // bursts owed at the point, the faulted one included
  int reached = 0;                     // encode jobs whose reads the first fault reached
  int owed_at_point = 0;               // RLASTs owed at the point
  int resyncs = 0;
  int beats_after = 0;                 // beats taken for a burst in a resync
  int dropped = 0;                     // beats taken in a resync with no burst owed
  int handshakes = 0;                  // AR handshakes in a resync
  std::vector<uint64_t> new_addresses; // edges at which a read address was first offered in a resync
  bool open() const { return start && !end; }
};

class AxiDram {
 public:
  explicit AxiDram(Env& env) : env_(env) {}
  AxiConfig config;

  void sample(const Vbgn_top& top);
  void drive(Vbgn_top& top);
  void reset();

  // Backing store: bytes never written read as a pattern of the address.
  void write_byte(uint64_t address, uint8_t value);
  uint8_t read_byte(uint64_t address) const;
  void fill(uint64_t address, const std::vector<uint8_t>& bytes);

  // The next burst covering address gets this response (2 SLVERR, 3 DECERR).
  void inject_write_error(uint64_t address, int resp) { write_errors_[address] = resp; }
  void inject_read_error(uint64_t address, int resp) { read_errors_[address] = resp; }

  // The next burst at or after address that is long enough for the fault gets it, and the slave
  // then pauses for the given cycles before the burst after it.
  void inject_rlast_fault(uint64_t address, RlastFault fault, int pause = 0) {
    rlast_faults_[address] = {fault, pause};
  }
  const RlastWatch& rlast() const { return rlast_; }
  void clear_rlast();
  int rlast_owed() const { return rlast_owed_; }

  // One stray R beat with RLAST, sent once no read beat is due. Unlike the random strays it
  // leaves ARREADY alone, as an interconnect would.
  void offer_stray_r(int resp);
  uint64_t stray_r_taken_at = 0;
  int stray_r_outstanding = -1;  // read bursts outstanding at the edge that took the stray

  int writes_outstanding() const { return static_cast<int>(aw_open_.size() + b_queue_.size()); }
  int reads_outstanding() const { return static_cast<int>(r_queue_.size()); }
  bool quiet() const { return aw_open_.empty() && b_queue_.empty() && r_queue_.empty() && w_early_.empty(); }
  bool stray_pending() const { return stray_b_ || stray_r_beats_; }
  bool stray_b_shown() const { return stray_b_shown_; }  // driven on the pins this cycle
  bool stray_r_shown() const { return stray_r_shown_; }
  uint64_t write_bursts = 0;
  uint64_t read_bursts = 0;
  uint64_t read_beats = 0;  // beats of bursts taken, strays not counted
  uint64_t bytes_written = 0;
  int max_writes_outstanding = 0;
  uint64_t stray_b_taken = 0;
  uint64_t stray_r_taken = 0;
  uint64_t stray_taken_busy = 0;  // of those, taken while a job was active

 private:
  struct WriteBurst {
    uint64_t address = 0;
    int beats = 0;
    int received = 0;
    int resp = 0;
  };
  struct WBeat {
    Word256 data;
    uint32_t strb;
    bool last;
  };
  struct BResp {
    uint64_t address;
    int beats;
    int resp;
    uint64_t due;
  };
  struct ReadBurst {
    uint64_t address;
    int beats;
    int sent;
    int id;
    int resp;
    uint64_t due;
    RlastFault fault;
    int pause;
    int send;  // beats the slave sends
  };
  struct FaultPlan {
    RlastFault fault;
    int pause;
  };

  void accept_w(const WBeat& beat);
  int take_error(std::map<uint64_t, int>& errors, uint64_t address, int beats);
  FaultPlan take_rlast_fault(uint64_t address, int beats);
  void track_read_engine(const Vbgn_top& top);

  Env& env_;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;  // 4 KiB pages
  std::map<uint64_t, int> write_errors_;
  std::map<uint64_t, int> read_errors_;
  std::map<uint64_t, FaultPlan> rlast_faults_;
  RlastWatch rlast_;
  struct Owed {
    uint64_t address;
    int beats;
    int left;
    bool filling;  // ended early, owed until RREADY rises again
  };
  std::deque<Owed> owed_;  // bursts the read engine counts beats for
  int rlast_owed_ = 0;     // AR handshakes less RLAST beats of RID 0, never below zero
  std::deque<WriteBurst> aw_open_;  // address accepted, data incomplete
  std::deque<WBeat> w_early_;       // data ahead of its address
  std::deque<BResp> b_queue_;
  std::deque<ReadBurst> r_queue_;
  uint64_t last_b_due_ = 0;
  uint64_t last_r_due_ = 0;

  struct Snap {
    uint64_t address;
    int len;
  };
  Snap aw_snap_{}, ar_snap_{};
  WBeat w_snap_{};
  bool aw_hold_ = false, ar_hold_ = false, w_hold_ = false;
  bool aw_ready_ = false, w_ready_ = false, ar_ready_ = false;
  bool b_valid_ = false, r_valid_ = false;
  bool r_gap_ = false;

  // STRAY RESPONSES
  void start_stray();
  bool stray_b_ = false;
  int stray_b_resp_ = 0;
  int stray_r_beats_ = 0;
  int stray_r_resp_ = 0;
  bool stray_r_valid_ = false;
  bool stray_holds_ar_ = true;
  Word256 stray_r_data_{};
  bool stray_b_shown_ = false;
  bool stray_r_shown_ = false;
};

// APB4 MASTER
class ApbMaster {
 public:
  explicit ApbMaster(Env& env) : env_(env) {}
  struct Result {
    uint32_t data = 0;
    bool error = false;
    int wait_states = 0;
    uint64_t setup_cycle = 0;
    uint64_t done_cycle = 0;
  };
  void start(bool write, uint16_t address, uint32_t data, uint32_t strobe = 0xF);
  // Queues a transfer whose setup phase follows the open one's last cycle, with no idle cycle
  void follow(bool write, uint16_t address, uint32_t data, uint32_t strobe = 0xF);
  bool busy() const { return state_ != kIdle || pending_; }
  const Result& result() const { return result_; }
  const Result& first_result() const { return first_result_; }  // of the transfer that a follower ended

  void sample(const Vbgn_top& top);
  void drive(Vbgn_top& top);
  void reset();

  int idle_max = 3;        // idle cycles drawn before each transfer
  int wait_limit = 600;    // PREADY low for longer fails the test

 private:
  enum State { kIdle, kSetup, kAccess };
  Env& env_;
  State state_ = kIdle;
  bool pending_ = false;
  int idle_left_ = 0;
  bool write_ = false;
  uint16_t address_ = 0;
  uint32_t data_ = 0;
  uint32_t strobe_ = 0xF;
  Result result_;

  // Follower transfer
  bool next_ = false;
  bool next_write_ = false;
  uint16_t next_address_ = 0;
  uint32_t next_data_ = 0;
  uint32_t next_strobe_ = 0xF;
  Result first_result_;
};

// COMPLETION AND ENCODER SINKS
class CplSink {
 public:
  explicit CplSink(Env& env) : env_(env) {}
  void sample(const Vbgn_top& top);
  void drive(Vbgn_top& top);
  void reset() { ready_ = false; held_ = false; }
  double ready_chance = 1.0;
  bool stall = false;
  uint64_t accepted = 0;

 private:
  Env& env_;
  bool ready_ = false;
  bool held_ = false;
  uint64_t held_data_ = 0;
};

class EncSink {
 public:
  explicit EncSink(Env& env) : env_(env) {}
  void sample(const Vbgn_top& top);
  void drive(Vbgn_top& top);
  void reset();
  double ready_chance = 1.0;
  uint64_t frames = 0;

 private:
  Env& env_;
  bool ready_ = false;
  bool held_ = false;
  Word256 held_data_{};
  int held_user_ = 0;
  bool held_last_ = false;
  std::vector<Word256> beats_;
  int tag_ = -1;
};

// POWER-BUDGET ARBITER (FOUR-PHASE TOKEN)
class TokenArbiter {
 public:
  explicit TokenArbiter(Env& env) : env_(env) {}
  void sample(const Vbgn_top& top);
  void drive(Vbgn_top& top);
  void reset();
  int grant_delay_max = 0;
  int release_delay_max = 0;
  bool withhold = false;   // never grant while set
  uint64_t grants = 0;
  uint64_t held_cycles = 0;
  bool granted() const { return gnt_; }

 private:
  Env& env_;
  bool gnt_ = false;
  bool req_q_ = false;
  int countdown_ = -1;
};

// Q-CHANNEL CONTROLLER
class QChannel {
 public:
  explicit QChannel(Env& env) : env_(env) {}
  void sample(const Vbgn_top& top);
  void drive(Vbgn_top& top);
  void reset();
  void request_stop() { qreq_n_ = false; }
  void request_run() { qreq_n_ = true; }
  bool accepted() const { return !qaccept_n_; }
  bool denied() const { return qdeny_; }
  bool qreq_n() const { return qreq_n_; }

 private:
  Env& env_;
  bool qreq_n_ = true;
  bool qaccept_n_ = true;
  bool qdeny_ = false;
  bool seen_ = false;
};

}  // namespace tb
