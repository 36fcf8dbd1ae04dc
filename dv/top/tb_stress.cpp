#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>
#include <string>

#include "tb_tests.h"

namespace tb {

// ABORT STORM
// Tags below kStormJobTags carry the real jobs of the storm, every other tag is idle throughout.
static const int kStormJobTags = 8;
static const int kStormSmallCode = 1;

struct StormPlan {
  std::vector<int> hit;        // small jobs with an abort header right behind their frame
  std::vector<int> apb_hit;    // default-code jobs aborted over APB while they load
  std::vector<int> kept;       // jobs that no abort targets
  std::set<uint64_t> header_ignored;
};

static void expect_job_status(Env& env, int id, int status) {
  const Job& job = env.sb.job(id);
  if (job.state != Job::kDone || job.status_seen != status)
    env.fail("job " + std::to_string(id) + " (tag " + std::to_string(job.tag) + ") ended " +
             (job.state == Job::kDone ? status_name(job.status_seen) : "without a completion") + ", expected " +
             status_name(status));
}

static void idle_aborts(Env& env, int count) {
  for (int i = 0; i < count; ++i) env.abort_header(env.uniform(kStormJobTags, kTags - 1));
}

static void test_abort_storm(Env& env) {
  setup_default(env, false);
  env.load_code(kStormSmallCode, random_code(env, 3, 32, false));
  env.cmd.gap = 0.0;
  env.apb_master.idle_max = 0;

  // Every idle tag has run a job before the storm
  for (int tag = kStormJobTags; tag < kTags; ++tag) env.decode_job(kStormSmallCode, tag, false, Channel());
  env.finish();
  if (env.read_reg(stat_reg(kStatAbortIgn)) != 0) env.fail("ABORT_IGN is not zero before the storm");

  // Command stream: long runs of abort headers for idle tags, with the real jobs between them
  StormPlan plan;
  const size_t first_frame = env.sb.jobs().size();
  idle_aborts(env, 40);
  plan.apb_hit.push_back(env.decode_job(0, 0, false, Channel()));
  idle_aborts(env, 900);
  plan.hit.push_back(env.decode_job(kStormSmallCode, 1, false, Channel()));
  env.abort_header(1);
  idle_aborts(env, 300);
  plan.kept.push_back(env.decodable_job(kStormSmallCode, 2, 1));
  plan.hit.push_back(env.decode_job(kStormSmallCode, 3, false, Channel()));
  env.abort_header(3);
  idle_aborts(env, 300);
  plan.apb_hit.push_back(env.decode_job(0, 4, false, Channel()));
  plan.hit.push_back(env.decode_job(kStormSmallCode, 5, false, Channel()));
  env.abort_header(5);
  idle_aborts(env, 300);
  plan.hit.push_back(env.decode_job(kStormSmallCode, 6, false, Channel()));
  env.abort_header(6);
  plan.kept.push_back(env.decodable_job(0, 7, 4));
  idle_aborts(env, 100);
  for (int id : plan.hit) env.sb.job(id).must_abort = true;
  for (int id : plan.apb_hit) env.sb.job(id).must_abort = true;

  // APB aborts one after another until the command stream is empty. A default-code job that is
  // loading takes the next one, and every other one goes to an idle tag, some with the
  // ignored bits above the tag field set.
  const uint64_t start = env.cycle();
  std::set<uint64_t> apb_ignored;
  uint64_t apb_writes = 0;
  while (!env.cmd.idle()) {
    if (env.cycle() - start > env.watchdog) env.fail("watchdog: the command stream did not drain during the storm");
    int target = -1;
    for (int id : plan.apb_hit) {
      const Job& job = env.sb.job(id);
      if (job.state == Job::kActive && !job.loaded && !job.aborts) target = job.tag;
    }
    const int tag = target >= 0 ? target : env.uniform(kStormJobTags, kTags - 1);
    const uint32_t noise = env.chance(0.3) ? static_cast<uint32_t>(env.rng()) & ~31u : 0;
    const auto result = env.apb(true, kRegAbort, tag | noise);
    if (result.error) env.fail("APB write to ABORT refused");
    env.sb.on_abort(tag, true);
    ++apb_writes;
    if (target < 0) apb_ignored.insert(result.done_cycle + 1);
  }
  const uint64_t end = env.cycle();

  // Ignored aborts by the cycle in which they act. An APB abort acts one cycle after its write
  // completes, and the command unit counts one ignored abort a cycle.
  uint64_t header_aborts = 0;
  for (size_t id = first_frame; id < env.sb.jobs().size(); ++id) {
    const Job& job = env.sb.job(static_cast<int>(id));
    if (job.op != kOpAbort) continue;
    if (job.state != Job::kCommand) env.fail("an abort header of the storm was not accepted");
    ++header_aborts;
    if (job.tag >= kStormJobTags) plan.header_ignored.insert(job.accept_cycle);
  }
  uint64_t both = 0, backlog = 0, peak = 0;
  for (uint64_t cycle = start; cycle <= end + 1; ++cycle) {
    const uint64_t arrivals = plan.header_ignored.count(cycle) + apb_ignored.count(cycle);
    both += arrivals == 2;
    backlog = backlog + arrivals > 0 ? backlog + arrivals - 1 : 0;
    peak = std::max(peak, backlog);
  }
  const uint64_t expected = plan.header_ignored.size() + apb_ignored.size();

  env.wait_idle();
  env.run(peak + 64);
  for (int id : plan.hit) expect_job_status(env, id, bgn::kStAborted);
  for (int id : plan.apb_hit) expect_job_status(env, id, bgn::kStAborted);
  for (int id : plan.kept) expect_job_status(env, id, bgn::kStOkFast);
  if (env.sb.abort_ign_min != expected)
    env.fail("the scoreboard counts " + std::to_string(env.sb.abort_ign_min) + " ignored aborts, the storm " +
             std::to_string(expected));

  char text[240];
  std::snprintf(text, sizeof text,
                "%llu cycles: %llu abort headers, %llu APB aborts, %llu ignored, %llu cycles with two, "
                "peak backlog %llu",
                static_cast<unsigned long long>(end - start), static_cast<unsigned long long>(header_aborts),
                static_cast<unsigned long long>(apb_writes), static_cast<unsigned long long>(expected),
                static_cast<unsigned long long>(both), static_cast<unsigned long long>(peak));
  env.note(text);
  if (peak <= 200) env.fail("the storm left no more than 200 ignored aborts beyond one a cycle");

  const uint32_t seen = env.read_reg(stat_reg(kStatAbortIgn));
  if (seen != expected) {
    std::snprintf(text, sizeof text, "statistics ABORT_IGN reads %u, expected %llu ignored aborts", seen,
                  static_cast<unsigned long long>(expected));
    env.fail(text);
  }
  if (!((env.read_reg(kRegIrqStatus) >> kIrqAbort) & 1)) env.fail("IRQ_STATUS.ABORT not set after ignored aborts");
  env.check_statistics();
}

// STRAY AXI RESPONSES
static const int kStrayPermille = 20;
static const int kStrayDie = 2;
static const int8_t kStrayTable[10] = {24, 12, 6, 2, -24, -12, -6, -2, 10, -10};

static double log_uniform(Env& env, double low, double high) {
  return std::exp(std::uniform_real_distribution<double>(std::log(low), std::log(high))(env.rng));
}

static void test_stray_axi_responses(Env& env) {
  need_soft_engine(env);
  if (!env.dram.config.stray_permille) env.dram.config.stray_permille = kStrayPermille;
  setup_default(env, false);
  env.load_code(1, random_code(env, 6, std::min(64, kZLargest), false));
  env.load_llr_table(kStrayDie, kStrayTable);
  env.cmd.gap = 0.1;
  env.dram.config.aw_ready = 0.8;
  env.dram.config.w_ready = 0.8;
  env.dram.config.ar_ready = 0.8;
  env.dram.config.b_latency_max = 150;
  env.dram.config.r_latency_max = 120;
  env.dram.config.r_gap = 0.1;
  env.cpl.ready_chance = 0.8;
  env.enc.ready_chance = 0.8;
  env.token.grant_delay_max = 20;
  env.token.release_delay_max = 5;

  // Hard, fallback, soft and encode jobs, with idle stretches in which every engine is gated
  const int frames = 40;
  for (int sent = 0; sent < frames; ++sent) {
    env.run_until([&] { return env.cmd.frames_pending() < 3; }, env.watchdog, "room in the sequencer");
    const int code = env.chance(0.5) ? 0 : 1;
    const int tag = env.take_tag();
    const int roll = env.uniform(0, 99);
    if (roll < 35) {
      env.decode_job(code, tag, false, light_channel(env.code(code), env.uniform(0, 12)));
    } else if (roll < 45) {
      Channel heavy;
      heavy.ber = log_uniform(env, 0.003, 0.02);
      env.decode_job(code, tag, false, heavy);
    } else if (roll < 70) {
      Channel soft;
      soft.ber = log_uniform(env, 0.002, 0.02);
      soft.soft_weak = 0.1;
      env.decode_job(code, tag, true, soft, kStrayDie);
    } else {
      env.encode_job(code, tag);
    }
    if (sent % 8 == 7) {
      env.wait_idle();
      env.run(env.uniform(200, 600));
    }
  }
  env.dram.config.stray_permille = 0;
  env.run_until([&] { return !env.dram.stray_pending(); }, 2000, "the last stray beat to be taken");
  env.finish();

  char text[200];
  std::snprintf(text, sizeof text, "stray beats taken: %llu B, %llu R, %llu of them with a job active",
                static_cast<unsigned long long>(env.dram.stray_b_taken),
                static_cast<unsigned long long>(env.dram.stray_r_taken),
                static_cast<unsigned long long>(env.dram.stray_taken_busy));
  env.note(text);
  if (env.dram.stray_b_taken < 20 || env.dram.stray_r_taken < 20 || env.dram.stray_taken_busy < 10)
    env.fail("too few stray beats were taken to show anything");

  // Every kind of traffic ran
  int fast = 0, soft = 0, encode = 0;
  for (const Job& job : env.sb.jobs()) {
    if (job.state != Job::kDone) continue;
    fast += job.path_seen == bgn::kPathFast;
    soft += job.path_seen == bgn::kPathSoft;
    encode += job.path_seen == bgn::kPathEncode;
  }
  if (!fast || !soft || !encode) env.fail("a path completed no job");

  const uint32_t irq_status = env.read_reg(kRegIrqStatus);
  if (irq_status) {
    std::snprintf(text, sizeof text, "IRQ_STATUS reads 0x%x after traffic with nothing to report", irq_status);
    env.fail(text);
  }
  const uint32_t status = env.read_reg(kRegStatus);
  if ((status & 63) != 0 || ((status >> 8) & 15) != kPages) env.fail("STATUS is not idle with 8 free pages at the end");
  env.check_statistics();
}

// RLAST FAULTS
// Sector beat of a fault, counted from the end when negative
static uint64_t sector_beat(Env& env, int id, int beat) {
  const Job& job = env.sb.job(id);
  const int beats = (job.data_bytes - 4 + 31) / 32;
  return job.buffer + 32ull * (beat < 0 ? beats + beat : beat);
}

static std::string resync_text(Env& env) {
  const RlastWatch& watch = env.dram.rlast();
  char end[64] = "still open";
  if (watch.first_end)
    std::snprintf(end, sizeof end, "to edge %llu at the earliest", static_cast<unsigned long long>(watch.first_end));
  char text[360];
  std::snprintf(text, sizeof text,
                "RLAST out of place at edge %llu with %d bursts and %d RLASTs owed, %d encode jobs reached, resync %s, "
                "%d resyncs in all, %d beats taken in them and %d dropped, %d AR handshakes, %d RLASTs owed now",
                static_cast<unsigned long long>(watch.point), watch.outstanding, watch.owed_at_point, watch.reached,
                end, watch.resyncs, watch.beats_after, watch.dropped, watch.handshakes, env.dram.rlast_owed());
  return text;
}

// A finding that leaves the scoreboard's checks valid is noted and kept, so that every round runs
// and the test fails at its end.
static void keep(Env& env, std::vector<std::string>& findings, const std::string& what) {
  env.note(what);
  findings.push_back(what);
}

static void fail_kept(Env& env, const std::vector<std::string>& findings) {
  if (findings.empty()) return;
  const std::string more = " (" + std::to_string(findings.size()) + " findings, see the notes)";
  env.fail(findings.front() + (findings.size() > 1 ? more : ""));
}

static void expect_kept(Env& env, int id, int status, const std::string& round,
                        std::vector<std::string>& findings) {
  const Job& job = env.sb.job(id);
  if (job.state == Job::kDone && job.status_seen == status) return;
  keep(env, findings,
       round + ": job " + std::to_string(id) + " ended " +
           (job.state == Job::kDone ? status_name(job.status_seen) : "without a completion") + ", expected " +
           status_name(status));
}

// Once the jobs of a round are done, the fault must have been sent and its resync ended. One
// resync must have been enough, and no read address may have been first offered in it.
static void check_resync(Env& env, const std::string& round, std::vector<std::string>& findings) {
  const RlastWatch& watch = env.dram.rlast();
  if (!watch.point) env.fail(round + ": the RLAST fault was never sent");
  if (!watch.end) env.fail(round + ": the resync has not ended with every job done");
  char text[200];
  if (watch.resyncs > 1) {
    std::snprintf(text, sizeof text, ": the resync ended at edge %llu at the earliest, and RLAST came out of place "
                  "again at edge %llu", static_cast<unsigned long long>(watch.first_end),
                  static_cast<unsigned long long>(watch.again));
    keep(env, findings, round + text);
  }
  if (!watch.new_addresses.empty()) {
    std::snprintf(text, sizeof text, ": %zu read addresses first offered in a resync, the first at edge %llu",
                  watch.new_addresses.size(), static_cast<unsigned long long>(watch.new_addresses.front()));
    keep(env, findings, round + text);
  }
}

static void rlast_setup(Env& env) {
  setup_default(env, false);
  env.dram.config.ar_ready = 0.8;
  env.dram.config.r_latency_max = 40;
  env.dram.config.r_gap = 0.1;
  env.enc.ready_chance = 0.8;
  env.cpl.ready_chance = 0.8;
}

static const int kFaultBeats[] = {0, 40, 70, -2};

// An early RLAST goes to an encode job alone, at the first, a middle and the last bursts, and two
// clean jobs follow once it has completed.
static void test_rlast_early(Env& env) {
  rlast_setup(env);
  std::vector<std::string> findings;
  for (int beat : kFaultBeats) {
    const std::string round = "RLAST one beat early at sector beat " + std::to_string(beat);
    env.dram.clear_rlast();
    const int faulted = env.encode_job(0, env.take_tag());
    env.dram.inject_rlast_fault(sector_beat(env, faulted, beat), RlastFault::kEarly);
    env.wait_job(faulted);
    if (!env.dram.rlast().point) env.fail(round + ": the RLAST fault was never sent");
    expect_job_status(env, faulted, bgn::kStDmaError);

    std::vector<int> next;
    for (int k = 0; k < 2; ++k) next.push_back(env.encode_job(0, env.take_tag()));
    env.finish();
    for (int id : next) expect_job_status(env, id, bgn::kStOkEncode);
    check_resync(env, round, findings);
    env.note(round + ", job " + std::to_string(faulted) + ": " + resync_text(env));
  }
  fail_kept(env, findings);
}

// A burst without RLAST leaves one RLAST owed for good, so the resync holds until reset. The two
// jobs queued behind the faulted one must end by their cycle limit without reading or sending a
// frame, and the instance must stay active and refuse a Q-channel request with no tag active. After
// a reset two clean jobs must complete OK_ENCODE.
static const uint32_t kHeldLimit = 3000;
static const int kHeldWatch = 300;

static void test_rlast_missing(Env& env) {
  rlast_setup(env);
  std::vector<std::string> findings;
  for (int beat : kFaultBeats) {
    const std::string round = "RLAST missing at sector beat " + std::to_string(beat);
    const int faulted = env.encode_job(0, env.take_tag());
    env.dram.inject_rlast_fault(sector_beat(env, faulted, beat), RlastFault::kMissing);
    env.wait_job(faulted);
    if (!env.dram.rlast().point) env.fail(round + ": the RLAST fault was never sent");
    expect_job_status(env, faulted, bgn::kStDmaError);

    // Jobs behind the held resync
    env.set_cycle_limit(kHeldLimit);
    std::vector<int> held;
    for (int k = 0; k < 2; ++k) {
      held.push_back(env.encode_job(0, env.take_tag()));
      env.sb.job(held.back()).must_timeout = true;
    }
    for (int id : held) env.wait_job(id, 2 * kHeldLimit);
    env.set_cycle_limit(0);
    for (int id : held) {
      expect_job_status(env, id, bgn::kStTimeout);
      const Job& job = env.sb.job(id);
      if (job.read_offered || job.enc_frame)
        keep(env, findings,
             round + ": job " + std::to_string(id) + " offered a read or sent a frame in the held resync");
    }
    if (!env.dram.rlast().open()) keep(env, findings, round + ": the resync ended with an RLAST still owed");
    if (!env.dram.rlast().new_addresses.empty())
      keep(env, findings, round + ": a read address was first offered in the held resync");

    // Nothing active, read engine busy
    int quiet = 0;
    for (int k = 0; k < kHeldWatch; ++k) {
      env.tick();
      quiet += !env.top->qactive;
    }
    if (quiet) keep(env, findings, round + ": QACTIVE low for " + std::to_string(quiet) + " cycles in the held resync");
    env.qchannel.request_stop();
    env.run(kHeldWatch);
    if (env.qchannel.accepted() || env.qchannel.denied())
      keep(env, findings, round + ": a Q-channel request was " + (env.qchannel.accepted() ? "accepted" : "denied") +
                              " in the held resync");
    env.note(round + ", job " + std::to_string(faulted) + ": " + resync_text(env));

    // Reset with QREQn raised again, then clean jobs
    env.assert_reset();
    env.qchannel.request_run();
    env.run(4);
    env.release_reset();
    env.run(2);
    rlast_setup(env);
    std::vector<int> next;
    for (int k = 0; k < 2; ++k) next.push_back(env.encode_job(0, env.take_tag()));
    env.finish();
    for (int id : next) expect_job_status(env, id, bgn::kStOkEncode);
    if (env.dram.rlast().point) env.fail(round + ": RLAST out of place after the reset");
  }
  fail_kept(env, findings);
}

// The whole-burst code reads 2,048 bytes into 512-byte aligned buffers, four bursts of 16 beats a
// job, so a read engine that stayed one burst behind would find RLAST in place on every later beat
// and hand one job's data to the next.
static const int kWholeCode = 1;

static void load_whole_burst_code(Env& env) {
  env.load_code(kWholeCode, random_code(env, 21, 144, false));
  if (env.code(kWholeCode).data_bytes() - 4 != 2048) env.fail("the whole-burst code does not read 2,048 bytes");
}

// Encode jobs back to back, one burst of them with an extra beat, and one more job queued as
// soon as the resync can have ended. Returns how many of the jobs the fault reached.
static int overrun_round(Env& env, int code, int jobs, int faulted, int beat, int pause,
                         std::vector<std::string>& findings) {
  const std::string round = "code " + std::to_string(code) + ", extra beat in job " + std::to_string(faulted) +
                            " of " + std::to_string(jobs) + " at sector beat " + std::to_string(beat) +
                            (pause ? ", pause " + std::to_string(pause) : "");
  env.dram.clear_rlast();
  std::vector<int> ids;
  for (int k = 0; k < jobs; ++k) {
    const uint64_t address = env.take_buffer(env.code(code).data_bytes());
    ids.push_back(env.encode_job(code, env.take_tag(), code == kWholeCode ? address & ~511ull : address));
  }
  env.dram.inject_rlast_fault(sector_beat(env, ids[faulted], beat), RlastFault::kExtraBeat, pause);

  env.run_until([&] { return env.dram.rlast().first_end || (env.cmd.idle() && !env.sb.active_count()); }, 200000,
                "the end of the resync");
  const int after = env.encode_job(code, env.take_tag());
  env.note(round + ": job " + std::to_string(after) + " queued at the end of the resync");
  env.finish();
  env.note(round + ": " + resync_text(env));
  check_resync(env, round, findings);
  expect_job_status(env, ids[faulted], bgn::kStDmaError);
  expect_kept(env, after, bgn::kStOkEncode, round, findings);

  int failed = 0;
  std::string outcome;
  for (int id : ids) {
    const Job& job = env.sb.job(id);
    failed += job.read_error;
    outcome += " " + std::to_string(id) + (job.read_error ? " reached, " : " clean, ") +
               status_name(job.status_seen) + ";";
  }
  env.note(round + ": jobs" + outcome + " job " + std::to_string(after) + " after, " +
           status_name(env.sb.job(after).status_seen));
  return failed;
}

// Three jobs with slow read data, so that several bursts are owed at the fault
static void test_rlast_overrun(Env& env) {
  setup_default(env, false);
  load_whole_burst_code(env);
  env.dram.config.ar_ready = 1.0;
  env.dram.config.r_latency_max = 150;
  env.dram.config.r_gap = 0.05;

  struct Round {
    int code;
    int job;
    int beat;
  };
  const Round rounds[] = {{0, 0, 40},           {0, 1, 0},           {0, 1, -1},
                          {kWholeCode, 0, 16}, {kWholeCode, 1, 63}, {kWholeCode, 2, 5}};
  std::vector<std::string> findings;
  int most_jobs = 0;
  for (const Round& r : rounds)
    most_jobs = std::max(most_jobs, overrun_round(env, r.code, 3, r.job, r.beat, 0, findings));
  if (most_jobs < 2) env.fail("no round had bursts of two jobs owed at the fault");
  fail_kept(env, findings);
}

// The slave pauses after the burst with the extra beat. That beat ends the next burst early, the
// last one outstanding, and that burst's own data comes only after the pause. A resync that ended
// in the pause would hand it to the job queued then.
static void test_rlast_overrun_pause(Env& env) {
  setup_default(env, false);
  load_whole_burst_code(env);
  env.dram.config.ar_ready = 1.0;
  env.dram.config.r_latency_max = 40;
  env.dram.config.r_gap = 0.05;

  std::vector<std::string> findings;
  for (int pause : {20, 80, 200}) overrun_round(env, kWholeCode, 2, 1, 40, pause, findings);
  fail_kept(env, findings);
}

// STRAY R BEAT ON A FULL READ BUFFER
// The read engine holds the beats of bursts it has taken until the encoder uses them, so with the
// encoder stream held it stops with no burst outstanding and a full buffer only when an encode
// job reads exactly what the buffer holds. The test measures that with a default-code job, then
// loads a code that reads that many beats. Once the job's reads are done, a stray R beat is
// offered with ARREADY left open, and a second job is queued. A beat of the second job taken
// while the stream is still held shows that the buffer had room, and the next attempt reads one
// beat more. A job that stalls with beats owed reads one beat less next time.
static const int kStrayCode = 1;
static const int kStrayHold = 2000;
static const int kStallCycles = 300;

static bgn::Code code_reading(Env& env, int beats) {
  std::vector<std::pair<int, int>> fits;
  for (int nb = 3; nb <= bgn::kNbMax; ++nb)
    for (int z = 64; z <= 192; ++z) {
      const int read = 6 * z * (nb - 2) / 8 - 4;
      if ((read + 31) / 32 == beats) fits.push_back({nb, z});
    }
  if (fits.empty()) env.fail("no code reads " + std::to_string(beats) + " beats");
  const auto pick = fits[env.uniform(0, static_cast<int>(fits.size()) - 1)];
  return random_code(env, pick.first, pick.second, false);
}

// Runs until the reads of the held jobs are done (true) or stall with beats owed (false)
static bool reads_settle(Env& env) {
  uint64_t beats = env.dram.read_beats;
  int still = 0;
  for (uint64_t start = env.cycle(); env.cycle() - start < 20000;) {
    env.tick();
    if (env.dram.read_beats != beats || env.top->m_axi_arvalid || !env.cmd.idle()) {
      beats = env.dram.read_beats;
      still = 0;
    } else if (++still >= kStallCycles) {
      return env.dram.reads_outstanding() == 0;
    }
  }
  env.fail("the read channel did not settle with the encoder stream held");
}

static void release_and_drain(Env& env) {
  env.enc.ready_chance = 1.0;
  env.finish();
}

static void test_stray_r_while_stalled(Env& env) {
  setup_default(env, false);
  env.dram.config.r_latency_max = 20;

  // Buffer size in read beats
  env.enc.ready_chance = 0.0;
  const uint64_t before = env.dram.read_beats;
  const int probe = env.encode_job(0, env.take_tag());
  if (reads_settle(env)) env.fail("a default-code job fits the read data buffer, which this test does not stage");
  const int capacity = static_cast<int>(env.dram.read_beats - before);
  release_and_drain(env);
  expect_job_status(env, probe, bgn::kStOkEncode);
  env.note("the encoder took " + std::to_string(capacity) + " read beats with its stream held");

  int beats = capacity;
  for (int attempt = 0; attempt < 6; ++attempt) {
    if (attempt) env.clear_code(kStrayCode);
    env.load_code(kStrayCode, code_reading(env, beats));
    env.enc.ready_chance = 0.0;
    const int first = env.encode_job(kStrayCode, env.take_tag());
    if (!reads_settle(env)) {
      env.note(std::to_string(beats) + " beats: the job stalls with beats owed");
      release_and_drain(env);
      expect_job_status(env, first, bgn::kStOkEncode);
      --beats;
      continue;
    }

    // Stray beat with nothing outstanding, then a job behind it
    const uint64_t offered = env.cycle();
    env.dram.offer_stray_r(0);
    env.run(200);
    const uint64_t settled = env.dram.read_beats;
    const int next = env.encode_job(kStrayCode, env.take_tag());
    env.run_until([&] { return env.cycle() - offered >= kStrayHold; }, kStrayHold, "the held stretch");
    const uint64_t taken_held = env.dram.stray_r_taken_at;
    const bool room = env.dram.read_beats != settled;
    env.enc.ready_chance = 1.0;
    env.run_until([&] { return env.dram.stray_r_taken_at != 0; }, 20000, "the stray R beat to be taken");
    const int after = env.encode_job(kStrayCode, env.take_tag());
    env.finish();

    char text[240];
    std::snprintf(text, sizeof text,
                  "%d beats: buffer %s, stray R beat offered at edge %llu, taken at edge %llu (%s) with %d read "
                  "bursts outstanding",
                  beats, room ? "with room" : "full", static_cast<unsigned long long>(offered),
                  static_cast<unsigned long long>(env.dram.stray_r_taken_at),
                  taken_held ? "stream held" : "stream released", env.dram.stray_r_outstanding);
    env.note(text);
    for (int id : {first, next, after}) expect_job_status(env, id, bgn::kStOkEncode);
    if (env.dram.stray_r_outstanding) env.fail("the stray R beat was taken while a read burst was outstanding");
    if (room) {
      ++beats;
      continue;
    }
    if (!taken_held)
      env.fail("the stray R beat was not taken in 2,000 cycles with no read burst outstanding and the buffer full");
    return;
  }
  env.fail("no code filled the read data buffer exactly in six attempts");
}

// REGISTRY
void register_stress(std::vector<TestInfo>& tests) {
  tests.push_back({"abort_storm", "stress", {"seed_abort_storm"}, test_abort_storm});
  tests.push_back({"stray_axi_responses", "stress", {"seed_stray_beats"}, test_stray_axi_responses});
  tests.push_back({"rlast_early", "stress", {"seed_short_burst"}, test_rlast_early});
  tests.push_back({"rlast_missing", "stress", {"seed_open_burst"}, test_rlast_missing});
  tests.push_back({"rlast_overrun", "stress", {"seed_extra_beat"}, test_rlast_overrun});
  tests.push_back({"rlast_overrun_pause", "stress", {"seed_pause_after_extra_beat"}, test_rlast_overrun_pause});
  tests.push_back({"stray_r_while_stalled", "stress", {"seed_stray_on_full_buffer"}, test_stray_r_while_stalled});
}

}  // namespace tb
