#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <utility>

#include "tb_power.h"
#include "tb_tests.h"

namespace tb {

static uint32_t read_stat(Env& env, int index) { return env.read_reg(stat_reg(index)); }

static void expect_reg(Env& env, uint16_t address, uint32_t want, const char* name) {
  const uint32_t seen = env.read_reg(address);
  if (seen != want) {
    char text[120];
    std::snprintf(text, sizeof text, "%s (0x%04x) reads 0x%08x, expected 0x%08x", name, address, seen, want);
    env.fail(text);
  }
}

// No engine may be clocked; the message reads "<engine> enable on <when>".
static void expect_enables_off(Env& env, const std::string& when) {
  for (int engine = 0; engine < kEngines; ++engine)
    if (clock_enable(*env.top, engine)) env.fail(std::string(engine_name(engine)) + " enable on " + when);
}

// Q-CHANNEL RULES
// Follows every request from the edge at which QREQn is first sampled low to its answer, and
// checks the answer against what the command port did in between.
class QRules {
 public:
  explicit QRules(Env& env) : env_(env) {}

  void sample() {
    const Vbgn_top& top = *env_.top;
    const uint64_t now = env_.cycle();
    if (env_.in_reset() || env_.edges_since_release() < 2) {
      open_ = false;
      return;
    }
    if (top.qreq_n) {
      open_ = false;
      return;
    }
    if (!open_) {
      open_ = true;
      answered_ = false;
      low_edge_ = now;
      header_closing_ = header_waiting_ = data_waiting_ = false;
      ++requests;
    }
    // A release into Q_STOPPED still clocks the engines at E2, so the enables are checked from E3
    if (!top.qaccept_n && env_.edges_since_release() > 2) expect_enables_off(env_, "while stopped");
    if (answered_) return;

    // An answer seen at this edge was registered at the one before, so this edge's port activity
    // is counted only after the answer is judged
    if (!top.qaccept_n) {
      answered_ = true;
      accepted = true;
      if (enables_before_) env_.cover("stop_cut_an_enable");
      denied = false;
      answer_edge = now;
      if (header_closing_) env_.fail("Q-channel accepted although a header was taken in the closing cycle");
      if (header_waiting_) env_.fail("Q-channel accepted although a header was offered while it waited");
      if (env_.sb.active_count()) env_.fail("Q-channel accepted with a tag active");
      if (!env_.dram.quiet()) env_.fail("Q-channel accepted with AXI transfers outstanding");
      if (top.m_cpl_tvalid) env_.fail("Q-channel accepted with a completion queued");
      if (top.tok_req || top.tok_gnt) env_.fail("Q-channel accepted with the token requested or held");
    } else if (top.qdeny) {
      answered_ = true;
      accepted = false;
      denied = true;
      answer_edge = now;
      if (!header_closing_ && !header_waiting_ && !data_waiting_)
        env_.fail("Q-channel denied with no header in the closing cycle and nothing offered");
    }
    if (answered_) return;
    enables_before_ = false;
    for (int engine = 0; engine < kEngines; ++engine) enables_before_ = enables_before_ || clock_enable(top, engine);

    const bool header_now = env_.cmd.last_header_cycle == now && env_.cmd.beats_accepted > 0;
    if (header_now && now > low_edge_) {
      char text[120];
      std::snprintf(text, sizeof text, "header accepted %llu edges after QREQn fell",
                    static_cast<unsigned long long>(now - low_edge_));
      env_.fail(text);
    }
    if (header_now) header_closing_ = true;
    if (env_.cmd.offering()) (env_.cmd.beat_in_frame() == 0 ? header_waiting_ : data_waiting_) = true;
    if (top.s_cmd_tvalid && !env_.cmd.offering()) data_waiting_ = true;
  }

  bool header_in_closing() const { return header_closing_; }
  bool header_offered() const { return header_waiting_; }
  uint64_t low_edge() const { return low_edge_; }

  uint64_t requests = 0;
  bool accepted = false;
  bool denied = false;
  uint64_t answer_edge = 0;

 private:
  Env& env_;
  bool open_ = false;
  bool answered_ = false;
  uint64_t low_edge_ = 0;
  bool header_closing_ = false;
  bool header_waiting_ = false;
  bool data_waiting_ = false;
  bool enables_before_ = false;  // an enable was on at the edge before the answer
};

static std::shared_ptr<QRules> watch_qchannel(Env& env) {
  auto rules = std::make_shared<QRules>(env);
  env.monitors.push_back([rules] { rules->sample(); });
  return rules;
}

static void wait_answer(Env& env, uint64_t limit) {
  env.run_until([&] { return env.qchannel.accepted() || env.qchannel.denied(); }, limit, "a Q-channel answer");
}

// Holds the instance stopped for a while and checks that it stays quiet: no header is taken, the
// soft enable stays off and the registers still answer.
static void hold_stopped(Env& env, int cycles) {
  const uint32_t soft_before = read_stat(env, kStatSoftCycles);
  const uint32_t status = env.read_reg(kRegStatus);
  if (!((status >> 16) & 1)) env.fail("STATUS does not show the Q-channel stop");
  if (status & 63) env.fail("STATUS shows active tags while stopped");
  env.run(cycles);
  if (read_stat(env, kStatSoftCycles) != soft_before) env.fail("soft engine enabled while stopped");
}

static void resume(Env& env) {
  env.qchannel.request_run();
  env.run_until([&] { return !env.qchannel.accepted() && !env.qchannel.denied(); }, 200,
                "the Q-channel to return to run");
}

// QREQN AGAINST A HEADER
// QREQn falls at a set offset from the cycle a header is first offered (negative: QREQn first).
static void test_qchannel_races(Env& env) {
  setup_default(env, false);
  auto rules = watch_qchannel(env);
  const auto& code = setup_code(env);
  const int offsets[] = {-3, -2, -1, 0, 0, 1, 2, 3, 8, 300};
  for (int offset : offsets) {
    env.wait_idle();
    env.run(env.uniform(20, 40));
    env.cmd.hold = true;
    const int id = env.decodable_job(0, env.take_tag(), 3);
    const int offer_step = std::max(0, -offset);
    const int stop_step = std::max(0, offset);
    for (int step = 0; step <= std::max(offer_step, stop_step); ++step) {
      if (step == offer_step) env.cmd.hold = false;
      if (step == stop_step) env.qchannel.request_stop();
      env.tick();
    }
    wait_answer(env, 40000);

    char text[160];
    std::snprintf(text, sizeof text, "offset %d: %s, header %s", offset,
                  env.qchannel.accepted() ? "accepted" : "denied",
                  rules->header_in_closing() ? "taken in the closing cycle"
                  : rules->header_offered()  ? "offered while waiting"
                                             : "taken before QREQn fell");
    env.note(text);
    if (offset == 0 && !env.qchannel.denied()) env.fail("QREQn falling as the header was offered was not denied");
    if (offset >= 300 && !env.qchannel.accepted()) env.fail("QREQn after the whole frame was taken was not accepted");

    // A header that came after the accept waits for the resume
    if (env.qchannel.accepted()) {
      if (env.sb.job(id).state == Job::kActive) env.fail("accepted while the job was active");
      hold_stopped(env, 40);
      const int waiting = env.sb.job(id).state == Job::kBuilt ? id : env.decodable_job(0, env.take_tag(), 2);
      env.run(60);
      if (env.sb.job(waiting).state != Job::kBuilt) env.fail("header accepted while stopped");
      resume(env);
      env.wait_job(waiting);
    } else {
      env.run(env.uniform(0, 30));
      resume(env);
    }
    env.wait_job(id);
  }

  // Work pending at the request: a stalled completion, then write responses held back
  env.wait_idle();
  env.cpl.stall = true;
  const int stalled = env.decodable_job(0, env.take_tag(), 3);
  env.run_until([&] { return env.top->m_cpl_tvalid != 0; }, 20000, "a queued completion");
  env.qchannel.request_stop();
  env.run(200);
  if (env.qchannel.accepted() || env.qchannel.denied()) env.fail("Q-channel answered with a completion queued");
  env.cpl.stall = false;
  wait_answer(env, 200);
  if (!env.qchannel.accepted()) env.fail("denied after the queued completion left");
  if (env.sb.job(stalled).state != Job::kDone) env.fail("accepted before the completion left");
  resume(env);

  env.dram.config.b_latency_max = 400;
  const int slow = env.decodable_job(0, env.take_tag(), 3);
  env.run_until([&] { return env.dram.writes_outstanding() > 0 && env.cmd.idle() && !env.cmd.offering(); }, 20000,
                "write bursts in flight");
  env.qchannel.request_stop();
  wait_answer(env, 40000);
  if (!env.qchannel.accepted()) env.fail("denied while only write responses were outstanding");
  if (env.sb.job(slow).state != Job::kDone) env.fail("accepted before the write responses returned");
  hold_stopped(env, 20);
  resume(env);
  env.dram.config.b_latency_max = 0;

  env.decode_job(0, env.take_tag(), false, light_channel(code, 4));
  env.finish();
  env.check_statistics();
}

// RESET AND THE FIRST ACCESS AFTER IT
// Registers, codes and statistics after a reset. The scoreboard's counts restart at the reset, so
// the statistics hold only what completed since.
static void expect_reset_state(Env& env) {
  expect_reg(env, kRegCtrl, kCtrlReset, "CTRL");
  expect_reg(env, kRegHddIter, 16, "HDD_ITER");
  expect_reg(env, kRegEmsIter, 8, "EMS_ITER");
  expect_reg(env, kRegCycleLimit, 0, "CYCLE_LIMIT");
  env.check_statistics();
  for (int c = 0; c < kCodes; ++c) expect_reg(env, code_reg(c, kRegCodeCtrl), 0, "CODE_CTRL");
  const uint32_t status = env.read_reg(kRegStatus);
  if ((status & 63) || ((status >> 8) & 15) != kPages || ((status >> 16) & 1))
    env.fail("STATUS after reset is not idle with 8 free pages");
}

static void expect_q_low(Env& env, const std::string& when) {
  if (env.top->qaccept_n) env.fail("QACCEPTn high " + when);
  if (env.top->qdeny) env.fail("QDENY high " + when);
}

// Reset held for a few cycles; the first accesses are placed relative to its release.
static void reset_with_first_access(Env& env, bool header_through_reset) {
  env.assert_reset();
  expect_q_low(env, "at the fall of rst_n");
  env.run(env.uniform(1, 3));
  const int header = header_through_reset ? env.raw_header(kOpDecodeHard, env.take_tag(), 0, 288) : -1;
  env.run(1);
  if (!header_through_reset) env.qchannel.request_stop();
  env.run(1);
  env.release_reset();
  const uint64_t e0 = env.cycle();

  // APB setup phase at E1, so the access completes at E3
  env.apb_master.idle_max = 0;
  env.apb_master.start(false, kRegId, 0);
  env.run_until([&] { return env.edges_since_release() == 1; }, 2, "edge E1");
  if (!env.top->qactive) env.fail("QACTIVE low at E1 with an APB access in its setup phase");
  env.run_until([&] { return env.edges_since_release() == 3; }, 3, "edge E3");
  const bool run = env.qchannel.qreq_n();
  if (env.top->qaccept_n != run)
    env.fail(run ? "QACCEPTn low at E3 after a release with QREQn high"
                 : "QACCEPTn high at E3 after a release with QREQn low");
  env.run_until([&] { return !env.apb_master.busy(); }, 100, "the first APB access");
  env.apb_master.idle_max = 3;
  if (env.apb_master.result().done_cycle != e0 + 3) env.fail("APB access with its setup phase at E1 did not end at E3");
  if (env.apb_master.result().data != kIdValue) env.fail("first APB read after reset returned the wrong ID");

  if (header_through_reset) {
    env.run_until([&] { return env.sb.job(header).state != Job::kBuilt; }, 100, "the first header");
    if (env.cmd.last_header_cycle != e0 + 3) env.fail("header offered through reset not accepted at E3");
    env.wait_job(header);
    if (env.sb.job(header).status_seen != bgn::kStCodeError) env.fail("header before any code load not CODE_ERROR");
  } else {
    // QREQn low through the release leaves the instance in Q_STOPPED
    expect_q_low(env, "after E3 with QREQn held low through the release");
    if (env.top->s_cmd_tready) env.fail("s_cmd_tready high after E3 with QREQn held low through the release");
    hold_stopped(env, 20);
    resume(env);
  }
  expect_reset_state(env);
}

static void test_reset_ports(Env& env) {
  auto rules = watch_qchannel(env);
  const auto& code = setup_code(env);
  env.monitors.push_back([&env] {
    if (env.in_reset() && env.top->tok_req) env.fail("tok_req high while rst_n is low");
  });

  // Reset while a frame is loading
  setup_default(env, false);
  env.cmd.gap = 0.3;
  env.decodable_job(0, env.take_tag(), 4);
  env.run_until([&] { return env.cmd.beat_in_frame() > 100; }, 4000, "a frame half loaded");
  env.cmd.gap = 0.0;
  reset_with_first_access(env, true);

  // Reset while the fast path decodes
  setup_default(env, true);
  const int decoding = env.decodable_job(0, env.take_tag(), 4);
  env.run_until([&] { return env.sb.job(decoding).loaded; }, 4000, "a frame loaded");
  env.run(env.uniform(50, 400));
  reset_with_first_access(env, false);

  // Reset with write bursts open and their responses held back
  setup_default(env, false);
  env.dram.config.b_latency_max = 300;
  env.dram.config.w_ready = 0.5;
  for (int i = 0; i < 3; ++i) env.decodable_job(0, env.take_tag(), 3);
  env.run_until([&] { return env.dram.writes_outstanding() >= 2; }, 20000, "write bursts outstanding");
  reset_with_first_access(env, true);
  env.dram.config.b_latency_max = 0;
  env.dram.config.w_ready = 1.0;

  // Reset with a completion waiting at the port
  setup_default(env, false);
  env.cpl.stall = true;
  env.decodable_job(0, env.take_tag(), 2);
  env.run_until([&] { return env.top->m_cpl_tvalid != 0; }, 20000, "a queued completion");
  env.run(10);
  env.cpl.stall = false;
  reset_with_first_access(env, false);

  // Reset while stopped by the Q-channel
  setup_default(env, false);
  env.run(20);
  env.qchannel.request_stop();
  wait_answer(env, 200);
  if (!env.qchannel.accepted()) env.fail("idle instance denied the Q-channel request");
  env.qchannel.request_run();
  reset_with_first_access(env, true);

  // Reset while a deny is held
  setup_default(env, false);
  env.cmd.hold = true;
  env.decodable_job(0, env.take_tag(), 2);
  env.cmd.hold = false;
  env.qchannel.request_stop();
  wait_answer(env, 2000);
  if (!env.qchannel.denied()) env.fail("request with a header offered was not denied");
  env.run(5);
  env.qchannel.request_run();
  reset_with_first_access(env, false);

  // Clean traffic after the last reset
  setup_default(env, false);
  for (int i = 0; i < 4; ++i) env.decode_job(0, env.take_tag(), false, light_channel(code, 5));
  env.finish();
  env.check_statistics();
  if (rules->requests < 3) env.fail("fewer Q-channel requests than planned");
}

// Encode traffic: reset with read bursts outstanding and a frame half sent on the encoder stream.
static void test_reset_encode(Env& env) {
  need_encoder(env);
  setup_default(env, false);
  env.dram.config.r_latency_max = 200;
  env.enc.ready_chance = 0.3;
  for (int i = 0; i < 3; ++i) env.encode_job(0, env.take_tag());
  env.run_until([&] { return env.dram.reads_outstanding() >= 2 && env.top->m_enc_tvalid; }, 20000,
                "read bursts outstanding and a frame on the encoder stream");
  reset_with_first_access(env, true);

  setup_default(env, false);
  for (int i = 0; i < 3; ++i) env.encode_job(0, env.take_tag());
  env.run_until([&] { return env.dram.reads_outstanding() >= 1; }, 20000, "read bursts outstanding");
  env.run(env.uniform(0, 40));
  reset_with_first_access(env, false);

  // Encode jobs right after the reset are compared with the model
  setup_default(env, false);
  env.encode_job(0, env.take_tag());
  env.decodable_job(0, env.take_tag(), 3);
  env.encode_job(0, env.take_tag());
  env.finish();
  env.check_statistics();
}

// CLOCK STOPPED BY THE CONTROLLER
// A clock controller may stop clk once QACCEPTn is low. The testbench then holds clk low and only
// settles the model, so whatever the outputs show there comes without a clock edge.
static void stop_idle(Env& env) {
  env.wait_idle();
  env.run(env.uniform(4 * kIdleEnableCycles, 6 * kIdleEnableCycles));
  env.qchannel.request_stop();
  wait_answer(env, 200);
  if (!env.qchannel.accepted()) env.fail("idle instance denied the Q-channel request");
  env.run(env.uniform(1, 4));
  if (env.top->qactive) env.fail("QACTIVE high on an idle instance in Q_STOPPED");
}

// Settles the model with clk held low, once at the start of the stop and once the given clock
// periods later, and checks the outputs each time.
static void hold_clock(Env& env, int periods, const std::string& offer) {
  Vbgn_top& top = *env.top;
  for (int elapsed : {0, periods}) {
    env.context->timeInc(2 * elapsed);
    top.eval();
    const std::string when = offer + " and clk stopped for " + std::to_string(elapsed) + " periods";
    if (!top.qactive) env.fail("QACTIVE low with " + when);
    if (top.qaccept_n || top.qdeny) env.fail("Q-channel left Q_STOPPED with " + when);
    if (top.s_cmd_tready) env.fail("s_cmd_tready high with " + when);
    expect_enables_off(env, "with " + when);
  }
}

// A header offered while clk is stopped: an encode header, then a hard decode header.
static void test_stopped_clock_header(Env& env) {
  need_encoder(env);
  setup_default(env, false);
  auto rules = watch_qchannel(env);
  for (int round = 0; round < 2; ++round) {
    stop_idle(env);
    const bool encode = round == 0;
    const int id = encode ? env.encode_job(0, env.take_tag()) : env.decodable_job(0, env.take_tag(), 3);
    env.cmd.drive(*env.top);
    if (!env.top->s_cmd_tvalid) env.fail("the header is not on the command port");
    hold_clock(env, 100, encode ? "an encode header offered" : "a decode header offered");

    // The controller restores clk first and raises QREQn a few edges later
    env.run(env.uniform(1, 4));
    if (env.sb.job(id).state != Job::kBuilt) env.fail("header accepted while QREQn was low");
    env.qchannel.request_run();
    env.run_until([&] { return !env.qchannel.accepted(); }, 200, "QACCEPTn to rise");
    env.wait_job(id);
  }
  env.finish();
  env.check_statistics();
  if (rules->requests != 2) env.fail("Q-channel requests not all seen");
}

// An APB access whose setup phase starts while clk is stopped: a read of ID, then a write of
// CYCLE_LIMIT that is read back.
static void test_stopped_clock_apb(Env& env) {
  setup_default(env, false);
  watch_qchannel(env);
  const uint32_t limit = 48879;
  env.apb_master.idle_max = 0;
  for (int round = 0; round < 2; ++round) {
    stop_idle(env);
    const bool write = round == 1;
    const uint16_t address = write ? kRegCycleLimit : kRegId;
    env.apb_master.start(write, address, write ? limit : 0);
    env.apb_master.drive(*env.top);
    if (!env.top->s_apb_psel || env.top->s_apb_penable) env.fail("the APB setup phase is not on the pins");
    hold_clock(env, 100, write ? "an APB write in its setup phase" : "an APB read in its setup phase");

    const uint64_t restart = env.cycle();
    env.run_until([&] { return !env.apb_master.busy(); }, 100, "the APB access");
    const ApbMaster::Result result = env.apb_master.result();
    char text[160];
    std::snprintf(text, sizeof text, "APB %s of 0x%04x started while clk was stopped", write ? "write" : "read",
                  address);
    if (result.setup_cycle != restart) env.fail(std::string(text) + ": setup phase not sampled at the first edge");
    if (result.error) env.fail(std::string(text) + " was refused");
    env.check_apb(write, address, result);
    if (!write && result.data != kIdValue) env.fail(std::string(text) + " returned the wrong ID");
    resume(env);
    if (write) {
      env.regs.cycle_limit = limit;
      if (env.read_reg(kRegCycleLimit) != limit) env.fail(std::string(text) + " did not land");
      env.set_cycle_limit(0);
    }
  }
  env.apb_master.idle_max = 3;
  env.decodable_job(0, env.take_tag(), 3);
  env.finish();
  env.check_statistics();
}

// Q-CHANNEL THROUGH RESET
// QACCEPTn and QDENY fall with rst_n. An instance released with QREQn low stays in Q_STOPPED until
// QREQn rises, and one released with QREQn high shows QACCEPTn high first at E3.
static std::string edge_name(Env& env) { return "E" + std::to_string(env.edges_since_release()); }

// rst_n falls between two edges, stays low for three edges and rises between two edges.
static void reset_three_edges(Env& env, const char* state) {
  env.assert_reset();
  expect_q_low(env, std::string("at the fall of rst_n ") + state);
  env.run(3);
  env.release_reset();
}

static void test_reset_while_stopped(Env& env) {
  for (int round = 0; round < 3; ++round) {
    setup_default(env, false);
    env.decodable_job(0, env.take_tag(), 3);
    stop_idle(env);
    reset_three_edges(env, "in Q_STOPPED");

    // Offered from E1 on, with QREQn held low well past E3
    const int header = env.raw_header(kOpEncode, env.take_tag(), 0, 0);
    env.run_until([&] { return env.edges_since_release() == 1; }, 2, "edge E1");
    if (!env.top->s_cmd_tvalid) env.fail("the header is not offered at E1 after a reset in Q_STOPPED");
    if (!env.top->qactive) env.fail("QACTIVE low at E1 with a header offered after a reset in Q_STOPPED");
    env.run(2);
    const int held = round == 0 ? 5 : env.uniform(20, 300);
    while (env.edges_since_release() < 3 + held) {
      const std::string when = "at " + edge_name(env) + " with QREQn low after a reset in Q_STOPPED";
      expect_q_low(env, when);
      expect_enables_off(env, when);
      env.tick();
    }
    if (env.sb.job(header).state != Job::kBuilt) env.fail("header taken before QREQn rose");

    // The first edge that samples QREQn high ends the stop
    env.qchannel.request_run();
    env.tick();
    expect_q_low(env, "at the first edge with QREQn high");
    if (env.top->s_cmd_tready) env.fail("s_cmd_tready high at the first edge with QREQn high");
    env.tick();
    if (!env.top->qaccept_n) env.fail("QACCEPTn still low after the first edge with QREQn high");
    env.wait_job(header);
    if (env.sb.job(header).status_seen != bgn::kStCodeError) env.fail("header before any code load not CODE_ERROR");
    expect_reset_state(env);
  }

  setup_default(env, false);
  env.encode_job(0, env.take_tag());
  env.decodable_job(0, env.take_tag(), 3);
  env.finish();
  env.check_statistics();
}

static void test_reset_accept_low(Env& env) {
  // Idle
  setup_default(env, false);
  env.decodable_job(0, env.take_tag(), 3);
  env.wait_idle();
  env.run(env.uniform(20, 40));
  reset_with_first_access(env, true);

  // A frame loading and write bursts open
  setup_default(env, false);
  env.dram.config.b_latency_max = 300;
  env.cmd.gap = 0.5;
  for (int i = 0; i < 4; ++i) env.decodable_job(0, env.take_tag(), 3);
  env.run_until([&] { return env.dram.writes_outstanding() >= 1 && env.cmd.beat_in_frame() > 0; }, 20000,
                "write bursts outstanding and a frame loading");
  env.cmd.gap = 0.0;
  reset_with_first_access(env, true);
  env.dram.config.b_latency_max = 0;

  // Read bursts outstanding and a frame on the encoder stream
  if (env.encoder) {
    setup_default(env, false);
    env.dram.config.r_latency_max = 200;
    env.enc.ready_chance = 0.3;
    for (int i = 0; i < 3; ++i) env.encode_job(0, env.take_tag());
    env.run_until([&] { return env.dram.reads_outstanding() >= 1 && env.top->m_enc_tvalid; }, 20000,
                  "read bursts outstanding and a frame on the encoder stream");
    reset_with_first_access(env, true);
    env.dram.config.r_latency_max = 0;
    env.enc.ready_chance = 1.0;
  }

  // After a stop and its release
  setup_default(env, false);
  stop_idle(env);
  resume(env);
  reset_with_first_access(env, true);

  setup_default(env, false);
  if (env.encoder) env.encode_job(0, env.take_tag());
  for (int i = 0; i < 2; ++i) env.decodable_job(0, env.take_tag(), 4);
  env.finish();
  env.check_statistics();
}

// STATISTICS CLEARED IN THE CYCLE OF A COUNT
// A completion waits at the port while a counter is cleared through APB. TREADY is raised for a
// single edge placed at the clear's edge plus an offset, so the count lands before, with or after
// the clear.
static void test_statistics_clear(Env& env) {
  setup_default(env, false);
  const auto& code = setup_code(env);
  const int cleared[] = {kStatCpl + bgn::kStOkFast, kStatFastIter, kStatFlip01, kStatFlip10};

  // APB write latency, measured on the idle bus
  env.apb_master.idle_max = 0;
  uint64_t start = env.cycle();
  env.write_reg(stat_reg(kStatDupTag), 0);
  const uint64_t latency = env.apb_master.result().done_cycle - start;
  char text[160];
  std::snprintf(text, sizeof text, "statistics write takes %d wait states",
                static_cast<int>(env.apb_master.result().wait_states));
  env.note(text);

  static const char* const kNames[] = {"CPL[OK_FAST]", "FAST_ITER", "FLIP01", "FLIP10"};
  std::string wrong;
  int round = 0;
  for (int which = 0; which < 4; ++which)
    for (int offset : {-2, -1, 0, 1, 2}) {
      const int index = cleared[which];
      env.wait_idle();
      env.cpl.stall = true;
      const int id = env.decodable_job(0, env.take_tag(), 6 + round % 5);
      env.run_until([&] { return env.top->m_cpl_tvalid != 0; }, 20000, "a queued completion");
      env.run(3);

      start = env.cycle() + 6;
      const uint64_t clear_edge = start + latency;
      const uint64_t count_edge = clear_edge + offset;
      while (env.cycle() <= std::max(clear_edge, count_edge) || env.apb_master.busy()) {
        if (env.cycle() == start) env.apb_master.start(true, stat_reg(index), 0x1234);
        env.cpl.stall = env.cycle() + 1 != count_edge;
        env.tick();
      }
      env.cpl.stall = false;
      if (env.apb_master.result().error) env.fail("statistics clear refused");
      if (env.apb_master.result().done_cycle != clear_edge) env.fail("the clear did not land at the planned edge");
      if (env.sb.job(id).done_cycle != count_edge) env.fail("the completion did not leave at the planned edge");

      // Only a count after the clear survives it
      const Job& job = env.sb.job(id);
      const int iterations = (job.completion >> 16) & 31;
      const uint32_t flips01 = (job.completion >> 24) & 0xFFFF;
      const uint32_t flips10 = (job.completion >> 40) & 0xFFFF;
      uint64_t own = 1;
      if (index == kStatFastIter) own = iterations;
      if (index == kStatFlip01) own = flips01;
      if (index == kStatFlip10) own = flips10;
      const uint64_t want = offset > 0 ? own : 0;
      const uint32_t seen = read_stat(env, index);
      std::snprintf(text, sizeof text, "%s cleared with the count at %+d cycles: reads %u, expected %llu",
                    kNames[which], offset, seen, static_cast<unsigned long long>(want));
      env.note(text);
      if (own == 0) env.note("the completion carries a zero count for the cleared counter");
      if (seen != want) wrong += std::string(wrong.empty() ? "" : "; ") + text;

      // Carry on from what the counter holds, so the other counters are still compared
      if (index == kStatCpl + bgn::kStOkFast) env.sb.cpl_count[bgn::kStOkFast] = seen;
      if (index == kStatFastIter) env.sb.fast_iter = seen;
      if (index == kStatFlip01) env.sb.flip01 = seen;
      if (index == kStatFlip10) env.sb.flip10 = seen;
      env.check_statistics();
      ++round;
    }
  env.apb_master.idle_max = 3;
  if (!wrong.empty()) env.fail(wrong);

  env.decode_job(0, env.take_tag(), false, light_channel(code, 4));
  env.finish();
  env.check_statistics();
}

// BUDGET WRITTEN DURING TRAFFIC
// With early stop off every job runs its whole budget, so the iteration count shows which value
// the job was dispatched with. The write lands while the first job decodes and the second is
// still loading, so the second and third are dispatched after it.
static void refresh_expect(Env& env, int id) {
  Job& job = env.sb.job(id);
  job.expect = bgn::decode_job(env.code(job.code), env.regs, job.op == kOpDecodeSoft, job.hard,
                               job.op == kOpDecodeSoft ? &job.soft_a : nullptr,
                               job.op == kOpDecodeSoft ? &job.soft_b : nullptr, env.soft_engine, job.die);
}

static int iterations_of(Env& env, int id) { return (env.sb.job(id).completion >> 16) & 31; }

static void test_budget_live(Env& env) {
  setup_default(env, true);
  env.set_ctrl(true, false);
  const auto& code = setup_code(env);
  const int budgets[] = {5, 12, 1, 16};
  int previous = 16;
  for (int budget : budgets) {
    env.wait_idle();
    const int first = env.decode_job(0, env.take_tag(), false, light_channel(code, 3));
    const int second = env.decode_job(0, env.take_tag(), false, light_channel(code, 3));
    const int third = env.decode_job(0, env.take_tag(), false, light_channel(code, 3));
    env.run_until([&] { return env.sb.job(first).loaded && env.cmd.beat_in_frame() > 60; }, 4000,
                  "the second frame loading");
    if (env.sb.job(first).state == Job::kDone) env.fail("first job completed before the budget write");
    env.live_budget = true;
    env.write_refused(kRegHddIter, 0);
    env.write_refused(kRegHddIter, 17);
    env.set_hdd_iter(budget);
    env.live_budget = false;
    if (env.sb.job(second).loaded) env.fail("second frame loaded before the budget write landed");
    refresh_expect(env, second);
    refresh_expect(env, third);
    env.wait_job(first);
    env.wait_job(second);
    env.wait_job(third);
    if (iterations_of(env, first) != previous) env.fail("the running job saw the new budget");
    if (iterations_of(env, second) != budget || iterations_of(env, third) != budget)
      env.fail("jobs dispatched after the write did not use the new budget");
    previous = budget;
  }
  env.finish();
  env.check_statistics();
}

// SOFT ENGINE
static const int8_t kGradedTable[10] = {24, 12, 6, 2, -24, -12, -6, -2, 10, -10};

static void soft_setup(Env& env) {
  need_soft_engine(env);
  setup_default(env, false);
  env.load_llr_table(2, kGradedTable);
}

// Polls SOFT_CYCLES until it stops rising and returns the edge at which the enable fell. While the
// enable is on the counter rises by one an edge, so the read before the last rise dates the fall.
static uint64_t soft_enable_fall(Env& env, uint64_t limit) {
  const uint64_t start = env.cycle();
  uint32_t last = read_stat(env, kStatSoftCycles);
  uint64_t last_edge = env.apb_master.result().done_cycle;
  uint64_t fall = last_edge;
  int still = 0;
  while (still < 4) {
    if (env.cycle() - start > limit) env.fail("soft enable still on long after the engine went idle");
    const uint32_t now = read_stat(env, kStatSoftCycles);
    const uint64_t edge = env.apb_master.result().done_cycle;
    if (now != last) {
      if (now - last > edge - last_edge) env.fail("SOFT_CYCLES rose faster than one a cycle");
      fall = last_edge + (now - last);
      still = 0;
    } else {
      ++still;
    }
    last = now;
    last_edge = edge;
  }
  return fall;
}

static void test_soft_idle_enable(Env& env) {
  soft_setup(env);
  const auto& code = setup_code(env);
  env.apb_master.idle_max = 0;

  // The monitor outlives this function, so its state is shared rather than on the stack
  auto request = std::make_shared<std::pair<bool, uint64_t>>(false, 0);
  uint64_t& request_fall = request->second;
  env.monitors.push_back([&env, request] {
    if (request->first && !env.top->tok_req) request->second = env.cycle();
    request->first = env.top->tok_req;
  });

  // Fast-path and encode traffic never turn the soft engine on
  env.write_reg(stat_reg(kStatSoftCycles), 0);
  for (int i = 0; i < 4; ++i) env.decodable_job(0, env.take_tag(), 3);
  if (env.encoder) env.encode_job(0, env.take_tag());
  env.wait_idle();
  env.run(kIdleEnableCycles + 4);
  if (read_stat(env, kStatSoftCycles) != 0) env.fail("soft enable on during fast-path and encode traffic");

  // One fallback job and one soft job, each followed by silence
  for (int kind = 0; kind < 2; ++kind) {
    request_fall = 0;
    const int id = kind == 0 ? fallback_word(env, env.take_tag())
                             : env.decode_job(0, env.take_tag(), true, light_channel(code, 60), 2);
    env.run_until([&] { return request_fall != 0; }, 200000, "the token request to fall");
    const uint64_t fall = soft_enable_fall(env, 20000);
    char text[160];
    std::snprintf(text, sizeof text, "%s job: soft enable fell %lld cycles after tok_req fell",
                  kind == 0 ? "fallback" : "soft", static_cast<long long>(fall) - static_cast<long long>(request_fall));
    env.note(text);
    if (fall > request_fall + 2 * kIdleEnableCycles)
      env.fail("soft enable stayed on more than 32 cycles after the last write of the codeword");
    env.wait_job(id);
    const uint32_t settled = read_stat(env, kStatSoftCycles);
    env.run(200);
    if (read_stat(env, kStatSoftCycles) != settled) env.fail("soft enable came back on with nothing queued");
  }
  env.apb_master.idle_max = 3;
  env.finish();
  env.check_statistics();
}

// Q-channel requests while the soft engine waits for or holds the token.
static void test_qchannel_token(Env& env) {
  soft_setup(env);
  auto rules = watch_qchannel(env);

  // Request withheld: the accept waits for the codeword, and nothing is offered, so no deny
  env.token.withhold = true;
  const int waiting = fallback_word(env, env.take_tag());
  env.run_until([&] { return env.top->tok_req != 0; }, 20000, "a token request");
  env.qchannel.request_stop();
  env.run(500);
  if (env.qchannel.accepted() || env.qchannel.denied()) env.fail("Q-channel answered while the token was requested");
  env.token.withhold = false;
  env.token.grant_delay_max = 20;
  wait_answer(env, 200000);
  if (!env.qchannel.accepted()) env.fail("request after the soft codeword was denied");
  if (env.sb.job(waiting).state != Job::kDone) env.fail("accepted before the soft codeword completed");
  hold_stopped(env, 40);
  resume(env);

  // Token held: the request lands in mid-decode
  env.token.release_delay_max = 40;
  const int holding = env.decode_job(0, env.take_tag(), true, light_channel(setup_code(env), 80), 2);
  env.run_until([&] { return env.token.granted(); }, 20000, "the token");
  env.run(100);
  env.qchannel.request_stop();
  wait_answer(env, 200000);
  if (!env.qchannel.accepted()) env.fail("request during a soft decode was denied");
  if (env.sb.job(holding).state != Job::kDone) env.fail("accepted before the soft codeword completed");
  resume(env);

  // Soft header offered while a fallback codeword waits for the grant
  env.token.withhold = true;
  const int blocked = fallback_word(env, env.take_tag());
  env.run_until([&] { return env.top->tok_req != 0; }, 20000, "a token request");
  env.cmd.hold = true;
  const int offered = env.decode_job(0, env.take_tag(), true, light_channel(setup_code(env), 20), 2);
  env.cmd.hold = false;
  env.qchannel.request_stop();
  wait_answer(env, 2000);
  if (!env.qchannel.denied()) env.fail("request with a header offered was not denied");
  env.run(20);
  resume(env);
  env.token.withhold = false;
  env.wait_job(blocked);
  env.wait_job(offered);
  env.finish();
  env.check_statistics();
  if (rules->requests != 3) env.fail("Q-channel requests not all seen");
}

// Resets with the token requested, held, and a soft frame loading; each is followed by a soft
// job at once, which must match the model (first touch after reset).
static void test_reset_soft(Env& env) {
  need_soft_engine(env);
  env.monitors.push_back([&env] {
    if (env.in_reset() && env.top->tok_req) env.fail("tok_req high while rst_n is low");
  });
  const auto& code = setup_code(env);
  soft_setup(env);
  for (int round = 0; round < 3; ++round) {
    env.token.withhold = round == 0;
    if (round == 2) {
      env.decode_job(0, env.take_tag(), true, light_channel(code, 40), 2);
      env.run_until([&] { return env.cmd.beat_in_frame() > 400; }, 4000, "a soft frame half loaded");
    } else {
      env.decode_job(0, env.take_tag(), true, light_channel(code, 60), 2);
      if (round == 0)
        env.run_until([&] { return env.top->tok_req != 0; }, 20000, "a token request");
      else
        env.run_until([&] { return env.token.granted(); }, 20000, "the token");
      env.run(env.uniform(1, 300));
    }
    reset_with_first_access(env, round != 1);
    env.token.withhold = false;
    if (env.top->tok_req) env.fail("tok_req high after reset");

    soft_setup(env);
    env.decode_job(0, env.take_tag(), true, light_channel(code, 50), 2);
    fallback_word(env, env.take_tag());
    env.finish();
    env.check_statistics();
  }
}

// EMS_ITER written while one soft codeword decodes and the next is loading.
static void test_ems_budget_live(Env& env) {
  soft_setup(env);
  env.set_ctrl(true, true);
  const auto& code = setup_code(env);
  const int budgets[] = {3, 10};
  int previous = 8;
  for (int budget : budgets) {
    env.wait_idle();
    const int first = env.decode_job(0, env.take_tag(), true, light_channel(code, 40), 2);
    const int second = env.decode_job(0, env.take_tag(), true, light_channel(code, 40), 2);
    env.run_until([&] { return env.token.granted(); }, 20000, "the token");
    if (env.sb.job(second).loaded) env.fail("second frame loaded before the budget write");
    env.live_budget = true;
    env.set_ems_iter(budget);
    env.live_budget = false;
    if (env.sb.job(second).loaded) env.fail("second frame loaded before the budget write landed");
    refresh_expect(env, second);
    env.wait_job(first);
    env.wait_job(second);
    if (iterations_of(env, first) != previous) env.fail("the running soft job saw the new budget");
    if (iterations_of(env, second) != budget) env.fail("the next soft job did not use the new budget");
    previous = budget;
  }
  env.finish();
  env.check_statistics();
}

// ENABLE DROP PER ENGINE
// Each engine gets its own traffic and then silence. Its enable must have been on while it worked
// and must be off no more than 16 edges after the port event that ends the engine's work:
//  - encoder: the TLAST beat of the last frame on the encoder stream
//  - fast path: the completion of a hard job that the fast path fails with fallback off (REREAD,
//    nothing written), offered on the completion port
//  - soft engine: the edge from which tok_req and tok_gnt are both low after the last codeword
//  - output path: the last write response
// Every time below is the edge at which the testbench samples the ports.
struct PowerWatch {
  bool on[kEngines] = {};
  uint64_t on_edges[kEngines] = {};  // since the last mark
  uint64_t fall[kEngines] = {};      // first edge with the enable off after it was on
  uint64_t enc_last_beat = 0;
  uint64_t write_response = 0;
  uint64_t token_free = 0;
  bool token_last = false;
  uint64_t cpl_offer[kTags] = {};    // first edge at which each tag's latest completion is offered
  bool cpl_open = false;
  uint64_t mark_edge = 0;

  void mark(uint64_t now) {
    for (auto& edges : on_edges) edges = 0;
    mark_edge = now;
  }
};

static std::shared_ptr<PowerWatch> watch_power(Env& env) {
  auto watch = std::make_shared<PowerWatch>();
  env.monitors.push_back([&env, watch] {
    if (env.in_reset()) return;
    const Vbgn_top& top = *env.top;
    const uint64_t now = env.cycle();
    for (int engine = 0; engine < kEngines; ++engine) {
      const bool on = clock_enable(top, engine);
      if (on) ++watch->on_edges[engine];
      if (!on && watch->on[engine]) watch->fall[engine] = now;
      watch->on[engine] = on;
    }
    if (top.m_enc_tvalid && top.m_enc_tready && top.m_enc_tlast) watch->enc_last_beat = now;
    if (top.m_axi_bvalid && top.m_axi_bready) watch->write_response = now;
    const bool token = top.tok_req || top.tok_gnt;
    if (watch->token_last && !token) watch->token_free = now;
    watch->token_last = token;
    if (top.m_cpl_tvalid && !watch->cpl_open) watch->cpl_offer[top.m_cpl_tdata & 31] = now;
    watch->cpl_open = top.m_cpl_tvalid && !top.m_cpl_tready;
  });
  return watch;
}

// Runs on well past the limit, then checks that the enable fell in time and stays off.
static void expect_drop(Env& env, const PowerWatch& watch, int engine, uint64_t event, const char* event_name) {
  char text[200];
  if (event <= watch.mark_edge) env.fail(std::string(event_name) + " not seen since the traffic started");
  if (watch.on_edges[engine] == 0) {
    std::snprintf(text, sizeof text, "%s enable never rose while the engine worked", engine_name(engine));
    env.fail(text);
  }
  if (env.cycle() < event + 4 * kIdleEnableCycles) env.run(event + 4 * kIdleEnableCycles - env.cycle());
  if (watch.on[engine]) {
    std::snprintf(text, sizeof text, "%s enable still on %llu edges after %s", engine_name(engine),
                  static_cast<unsigned long long>(env.cycle() - event), event_name);
    env.fail(text);
  }
  const long long drop = static_cast<long long>(watch.fall[engine]) - static_cast<long long>(event);
  std::snprintf(text, sizeof text, "%s enable fell %lld edges after %s", engine_name(engine), drop, event_name);
  env.note(text);
  if (drop > kIdleEnableCycles) env.fail(std::string(text) + ", more than 16");

  // Nothing is queued, so it must stay off
  const uint64_t fall = watch.fall[engine];
  env.run(200);
  if (watch.on[engine] || watch.fall[engine] != fall) {
    std::snprintf(text, sizeof text, "%s enable came back on with nothing queued", engine_name(engine));
    env.fail(text);
  }
}

static void expect_dark(Env& env, const PowerWatch& watch, int engine, const char* traffic) {
  if (watch.on_edges[engine] == 0) return;
  char text[160];
  std::snprintf(text, sizeof text, "%s enable on for %llu edges during %s", engine_name(engine),
                static_cast<unsigned long long>(watch.on_edges[engine]), traffic);
  env.fail(text);
}

// Stops the instance as soon as the event has been seen, so that an enable still inside its idle
// delay is cut by the accept. The Q-channel monitor checks every enable while stopped.
static void stop_after(Env& env, const PowerWatch& watch, int engine, const std::function<bool()>& event) {
  env.run_until(event, 400000, "the end of the engine's work");
  env.qchannel.request_stop();
  bool was_on = false;
  env.run_until(
      [&] {
        if (env.qchannel.accepted() || env.qchannel.denied()) return true;
        was_on = watch.on[engine];
        return false;
      },
      40000, "a Q-channel answer");
  if (!env.qchannel.accepted()) env.fail("idle instance denied the Q-channel request");
  char text[160];
  std::snprintf(text, sizeof text, "%s enable was %s at the edge before the accept", engine_name(engine),
                was_on ? "on" : "already off");
  env.note(text);
  if (was_on) env.cover("stop_cut_engine_enable");
  hold_stopped(env, 40);
  resume(env);
}

// A hard word that the fast path fails, so with fallback off it completes REREAD on the fast path.
static int reread_word(Env& env, int tag) {
  const auto& code = setup_code(env);
  for (int attempt = 0; attempt < 200; ++attempt) {
    const auto sector = env.random_sector(0);
    auto hard = env.codeword_plane(0, sector);
    env.apply_channel(0, hard, light_channel(code, env.uniform(40, 120)));
    const auto result = bgn::decode_job(code, env.regs, false, hard, nullptr, nullptr, env.soft_engine, 0);
    if (result.status == bgn::kStReread)
      return env.decode_job_from(0, tag, false, std::move(hard), {}, {}, 0, ~0ull, Shape());
  }
  env.fail("no word found that the fast path fails");
}

static void test_fast_enable_drop(Env& env) {
  setup_default(env, false);
  env.set_ctrl(false, false);
  auto watch = watch_power(env);
  watch_qchannel(env);
  for (int round = 0; round < 2; ++round) {
    env.wait_idle();
    env.run(4 * kIdleEnableCycles);
    watch->mark(env.cycle());
    for (int i = 0; i < 3; ++i) env.decodable_job(0, env.take_tag(), env.uniform(2, 8));
    const int last = reread_word(env, env.take_tag());
    env.wait_job(last);
    if (env.sb.job(last).status_seen != bgn::kStReread) env.fail("the last job did not complete REREAD");
    expect_drop(env, *watch, kEngineFast, watch->cpl_offer[env.sb.job(last).tag], "the REREAD completion");
    expect_dark(env, *watch, kEngineEncoder, "fast-path traffic");
    expect_dark(env, *watch, kEngineSoft, "fast-path traffic with fallback off");
  }

  // The same work, stopped as soon as the last completion leaves
  const int last = reread_word(env, env.take_tag());
  stop_after(env, *watch, kEngineFast, [&] { return env.sb.job(last).state == Job::kDone; });
  env.finish();
  env.check_statistics();
}

static void test_output_enable_drop(Env& env) {
  setup_default(env, false);
  auto watch = watch_power(env);
  watch_qchannel(env);
  env.dram.config.b_latency_max = 80;
  env.dram.config.w_ready = 0.7;
  for (int round = 0; round < 2; ++round) {
    env.wait_idle();
    env.run(4 * kIdleEnableCycles);
    watch->mark(env.cycle());
    for (int i = 0; i < 4; ++i) env.decodable_job(0, env.take_tag(), env.uniform(0, 6));
    env.wait_idle();
    expect_drop(env, *watch, kEngineOutput, watch->write_response, "the last write response");
    expect_dark(env, *watch, kEngineEncoder, "decode traffic");
    expect_dark(env, *watch, kEngineSoft, "fast-path decode traffic");
  }

  const int last = env.decodable_job(0, env.take_tag(), 3);
  stop_after(env, *watch, kEngineOutput, [&] { return env.sb.job(last).state == Job::kDone; });
  env.finish();
  env.check_statistics();
}

static void test_encoder_enable_drop(Env& env) {
  need_encoder(env);
  setup_default(env, false);
  auto watch = watch_power(env);
  watch_qchannel(env);
  env.dram.config.r_latency_max = 60;
  for (int round = 0; round < 2; ++round) {
    env.wait_idle();
    env.run(4 * kIdleEnableCycles);
    watch->mark(env.cycle());
    env.enc.ready_chance = round == 0 ? 1.0 : 0.6;
    for (int i = 0; i < 3; ++i) env.encode_job(0, env.take_tag());
    env.wait_idle();
    expect_drop(env, *watch, kEngineEncoder, watch->enc_last_beat, "the last beat on the encoder stream");
    expect_dark(env, *watch, kEngineFast, "encode traffic");
    expect_dark(env, *watch, kEngineSoft, "encode traffic");
  }
  env.enc.ready_chance = 1.0;

  const int last = env.encode_job(0, env.take_tag());
  stop_after(env, *watch, kEngineEncoder, [&] { return env.sb.job(last).state == Job::kDone; });
  env.finish();
  env.check_statistics();
}

static void test_soft_enable_drop(Env& env) {
  soft_setup(env);
  const auto& code = setup_code(env);
  auto watch = watch_power(env);
  env.token.grant_delay_max = 10;
  for (int round = 0; round < 4; ++round) {
    env.wait_idle();
    env.run(4 * kIdleEnableCycles);
    watch->mark(env.cycle());
    env.token.release_delay_max = round < 2 ? 0 : 30;
    const bool soft = round % 2 == 0;
    const int id = soft ? env.decode_job(0, env.take_tag(), true, light_channel(code, 60), 2)
                        : fallback_word(env, env.take_tag());
    env.wait_job(id);

    // No rule orders the completion and the token release, and the arbiter may hold tok_gnt for
    // up to 30 cycles after tok_req falls, so the release can come after the completion.
    if (watch->token_free <= watch->mark_edge) {
      const uint64_t completion = env.cycle();
      env.run_until([&] { return watch->token_free > watch->mark_edge; }, 2000, "the token release");
      env.note("token released " + std::to_string(watch->token_free - completion) + " cycles after the completion");
    }
    expect_drop(env, *watch, kEngineSoft, watch->token_free, soft ? "the token release of a soft job"
                                                                  : "the token release of a fallback");
    expect_dark(env, *watch, kEngineEncoder, "soft traffic");
    if (soft) expect_dark(env, *watch, kEngineFast, "a soft job");
  }
  env.finish();
  env.check_statistics();
}

// ENABLE SHARE AT THE RATED STREAM
// Counts the edges at which each enable is on over the same stream as the soft share, so the
// output path's figure sits beside the soft engine's. The output path has no target. A handshake
// on the DRAM port with the output path's enable off would be lost, so every one is checked.
struct ShareWatch {
  bool counting = false;
  uint64_t on_edges[kEngines] = {};
  uint64_t handshakes = 0;
};

static void measure_shares(Env& env, const std::shared_ptr<ShareWatch>& watch, int words, int spacing,
                           const char* label) {
  env.write_reg(stat_reg(kStatSoftCycles), 0);
  for (auto& edges : watch->on_edges) edges = 0;
  watch->counting = true;
  const uint64_t start = env.cycle();
  rated_stream(env, words, spacing, start);
  watch->counting = false;
  const uint64_t cycles = env.cycle() - start;
  const uint32_t soft = read_stat(env, kStatSoftCycles);

  char text[240];
  const auto share = [cycles](uint64_t edges) { return 100.0 * static_cast<double>(edges) / cycles; };
  std::snprintf(text, sizeof text,
                "%s: output path enabled %llu of %llu cycles (%.2f%%), soft engine %u (%.2f%%), fast path %.2f%%",
                label, static_cast<unsigned long long>(watch->on_edges[kEngineOutput]),
                static_cast<unsigned long long>(cycles), share(watch->on_edges[kEngineOutput]), soft, share(soft),
                share(watch->on_edges[kEngineFast]));
  env.note(text);

  // The soft figure from the register and from the enable itself must agree
  if (soft != watch->on_edges[kEngineSoft]) {
    std::snprintf(text, sizeof text, "SOFT_CYCLES reads %u, the soft enable was on at %llu edges", soft,
                  static_cast<unsigned long long>(watch->on_edges[kEngineSoft]));
    env.fail(text);
  }
  if (watch->on_edges[kEngineEncoder] != 0) env.fail("encoder enable on during decode traffic");
}

static void test_output_share(Env& env) {
  soft_setup(env);
  env.dram.config.b_latency_max = 100;
  env.token.grant_delay_max = 10;
  auto watch = std::make_shared<ShareWatch>();
  env.monitors.push_back([&env, watch] {
    if (env.in_reset()) return;
    const Vbgn_top& top = *env.top;
    const bool handshake = (top.m_axi_awvalid && top.m_axi_awready) || (top.m_axi_wvalid && top.m_axi_wready)
        || (top.m_axi_bvalid && top.m_axi_bready) || (top.m_axi_arvalid && top.m_axi_arready)
        || (top.m_axi_rvalid && top.m_axi_rready);
    if (handshake) {
      ++watch->handshakes;
      if (!clock_enable(top, kEngineOutput)) env.fail("DRAM port handshake with the output path's enable off");
    }
    if (!watch->counting) return;
    for (int engine = 0; engine < kEngines; ++engine)
      if (clock_enable(top, engine)) ++watch->on_edges[engine];
  });
  measure_shares(env, watch, 300, 819, "one codeword per 819 cycles");
  measure_shares(env, watch, 200, 0, "full command rate");
  if (watch->handshakes == 0) env.fail("no DRAM port handshake seen");
  env.finish();
  env.check_statistics();
}

void register_power(std::vector<TestInfo>& tests) {
  tests.push_back({"qchannel_races", "directed", {"seed_qreq_offsets"}, test_qchannel_races});
  tests.push_back({"reset_ports", "directed", {"seed_reset_first_access"}, test_reset_ports});
  tests.push_back({"stopped_clock_header", "directed", {"seed_header_on_stopped_clock"}, test_stopped_clock_header});
  tests.push_back({"stopped_clock_apb", "directed", {"seed_apb_on_stopped_clock"}, test_stopped_clock_apb});
  tests.push_back({"reset_while_stopped", "directed", {"seed_reset_in_stop"}, test_reset_while_stopped});
  tests.push_back({"reset_accept_low", "directed", {"seed_reset_in_run"}, test_reset_accept_low});
  tests.push_back({"statistics_clear", "directed", {"seed_clear_on_count"}, test_statistics_clear});
  tests.push_back({"budget_live", "directed", {"seed_budget_in_traffic"}, test_budget_live});
  tests.push_back({"reset_encode", "encode", {"seed_reset_reads"}, test_reset_encode});
  tests.push_back({"soft_idle_enable", "power", {"seed_soft_then_silence"}, test_soft_idle_enable});
  tests.push_back({"qchannel_token", "power", {"seed_qreq_token"}, test_qchannel_token});
  tests.push_back({"reset_soft", "power", {"seed_reset_token"}, test_reset_soft});
  tests.push_back({"ems_budget_live", "power", {"seed_ems_budget_in_traffic"}, test_ems_budget_live});
  tests.push_back({"fast_enable_drop", "power", {"seed_fast_then_silence"}, test_fast_enable_drop});
  tests.push_back({"output_enable_drop", "power", {"seed_writes_then_silence"}, test_output_enable_drop});
  tests.push_back({"encoder_enable_drop", "power", {"seed_encode_then_silence"}, test_encoder_enable_drop});
  tests.push_back({"soft_enable_drop", "power", {"seed_token_then_silence"}, test_soft_enable_drop});
  tests.push_back({"output_share", "power", {"seed_rated_output"}, test_output_share});
}

}  // namespace tb
