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
  if (!env.soft_engine) env.fail("the soft engine is not in this build");
  if (!env.dram.config.stray_permille) env.dram.config.stray_permille = kStrayPermille;
  setup_default(env, false);
  env.load_code(1, random_code(env, 6, 64, false));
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

// REGISTRY
void register_stress(std::vector<TestInfo>& tests) {
  tests.push_back({"abort_storm", "stress", {"seed_abort_storm"}, test_abort_storm});
  tests.push_back({"stray_axi_responses", "stress", {"seed_stray_beats"}, test_stray_axi_responses});
}

}  // namespace tb
