#include <algorithm>
#include <cmath>
#include <cstdio>

#include "tb_tests.h"

namespace tb {

// BACKPRESSURE ON EVERY PORT
static void busy_ports(Env& env) {
  env.cmd.gap = 0.2;
  env.dram.config.aw_ready = 0.6;
  env.dram.config.w_ready = 0.7;
  env.dram.config.ar_ready = 0.6;
  env.dram.config.b_latency_max = 300;
  env.dram.config.r_latency_max = 200;
  env.dram.config.r_gap = 0.2;
  env.cpl.ready_chance = 0.6;
  env.enc.ready_chance = 0.6;
  env.apb_master.idle_max = 6;
  env.token.grant_delay_max = 40;
  env.token.release_delay_max = 10;
}

static const int kMixDie = 5;

// A reduced build draws every code at its largest circulant.
static void load_traffic_codes(Env& env, bool soft_mix) {
  env.load_code(0, setup_code(env));
  env.load_code(1, random_code(env, 12, std::min(100, kZLargest), true));
  env.load_code(2, random_code(env, 36, std::min(33, kZLargest), false));
  env.load_code(3, random_code(env, 5, std::min(192, kZLargest), false));
  env.set_ctrl(false, env.soft_engine);

  // Levels graded at random, each with the sign of its hard bit
  if (soft_mix) {
    int8_t table[10];
    for (int k = 0; k < 10; ++k) {
      const int magnitude = env.uniform(1, 31);
      table[k] = static_cast<int8_t>((k < 4 || k == 8) ? magnitude : -magnitude);
    }
    env.load_llr_table(kMixDie, table);
  }
}

static void soft_frame(Env& env, int code, int tag, const Shape& shape) {
  Channel channel;
  channel.ber = std::exp(std::uniform_real_distribution<double>(std::log(1e-4), std::log(0.06))(env.rng));
  channel.soft_weak = std::uniform_real_distribution<double>(0.02, 0.4)(env.rng);
  channel.erased = env.chance(0.04);
  const int id = env.decode_job(code, tag, true, channel, kMixDie, ~0ull, shape);
  const Job& job = env.sb.job(id);
  if (job.expect.status == bgn::kStOkSoft && env.chance(0.1))
    env.dram.inject_write_error(job.buffer + 32 * env.uniform(0, job.data_bytes / 32 - 1), env.uniform(2, 3));
}

static int random_active_tag(Env& env) {
  std::vector<int> tags;
  for (int t = 0; t < kTags; ++t)
    if (env.sb.active(t) >= 0) tags.push_back(t);
  return tags.empty() ? -1 : tags[env.uniform(0, static_cast<int>(tags.size()) - 1)];
}

// One random frame on the command stream.
static void random_frame(Env& env, bool soft_mix) {
  const int code = env.uniform(0, 9) < 5 ? 0 : env.uniform(1, 3);
  const bgn::Code& c = env.code(code);
  const int roll = env.uniform(0, 99);
  Shape shape;
  shape.reserved_noise = static_cast<uint32_t>(env.rng());

  if (roll < 3) {
    const int tag = random_active_tag(env);
    if (tag >= 0) {
      env.decode_job(code, tag, false, light_channel(c, 2), 0, ~0ull, shape);
      return;
    }
  }
  if (roll < 8) {
    const int tag = env.chance(0.8) ? random_active_tag(env) : env.uniform(0, kTags - 1);
    if (tag >= 0) {
      if (env.chance(0.5))
        env.abort_header(tag);
      else
        env.apb_abort(tag);
    }
    return;
  }

  const int tag = env.take_tag();
  if (env.encoder && env.chance(0.1)) {
    const int id = env.encode_job(code, tag);
    if (env.chance(0.15)) {
      const Job& job = env.sb.job(id);
      env.dram.inject_read_error(job.buffer + 32 * env.uniform(0, (job.data_bytes - 4) / 32 - 1), env.uniform(2, 3));
    }
    return;
  }
  if (soft_mix && roll >= 12 && env.chance(0.3)) {
    soft_frame(env, code, tag, shape);
  } else if (roll < 10) {
    env.raw_header(env.chance(0.5) ? 0 : env.uniform(5, 15), tag, code, env.uniform(0, 4));
  } else if (roll < 12) {
    Shape bad = shape;
    if (env.chance(0.5)) {
      bad.data_beats = env.uniform(0, (c.n() * 6 + 127) / 128 - 1);
      bad.tlast_early = true;
    } else {
      bad.tlast_missing = true;
      bad.extra_beats = env.uniform(1, 6);
    }
    env.decode_job(code, tag, soft_mix && env.chance(0.5), Channel(), 0, ~0ull, bad);
  } else if (roll < 25) {
    env.decode_job(code, tag, false, Channel(), 0, ~0ull, shape);
  } else if (roll < 75) {
    env.decode_job(code, tag, false, light_channel(c, env.uniform(1, 12)), 0, ~0ull, shape);
  } else if (roll < 83) {
    Channel heavy;
    heavy.ber = 0.03;
    env.decode_job(code, tag, false, heavy, 0, ~0ull, shape);
  } else if (roll < 88) {
    Channel erased;
    erased.erased = true;
    erased.erased_zeros = env.uniform(0, 64);
    env.decode_job(code, tag, false, erased, 0, ~0ull, shape);
  } else if (roll < 93) {
    crc_mismatch_job(env, code, tag, env.uniform(0, 5));
  } else {
    const int id = env.decodable_job(code, tag, 3);
    const Job& job = env.sb.job(id);
    env.dram.inject_write_error(job.buffer + 32 * env.uniform(0, job.data_bytes / 32 - 1), env.uniform(2, 3));
  }
}

// A stop request at a random point. An accept is legal only with nothing in flight.
static void random_stop(Env& env) {
  env.qchannel.request_stop();
  env.run_until([&] { return env.qchannel.accepted() || env.qchannel.denied(); }, 40000, "a Q-channel answer");
  if (env.qchannel.accepted()) {
    if (env.sb.active_count() || !env.dram.quiet() || env.token.granted())
      env.fail("Q-channel accepted with work in flight");
    env.run(env.uniform(1, 300));
    env.qchannel.request_run();
    env.run_until([&] { return !env.qchannel.accepted(); }, 200, "QACCEPTn to rise");
  } else {
    env.qchannel.request_run();
    env.run_until([&] { return !env.qchannel.denied(); }, 200, "QDENY to fall");
  }
}

static void random_traffic(Env& env, int frames, bool with_resets, bool soft_mix) {
  if (soft_mix && !env.soft_engine) env.fail("the soft engine is not in this build");
  busy_ports(env);
  load_traffic_codes(env, soft_mix);
  uint64_t stall_end = 0;
  frames = std::max(10, frames * env.length_percent / 100);
  env.monitors.push_back([&] {
    if (env.cpl.stall && env.cycle() >= stall_end) env.cpl.stall = false;
  });
  for (int sent = 0; sent < frames; ++sent) {
    env.run_until([&] { return env.cmd.frames_pending() < 3; }, env.watchdog, "room in the sequencer");
    random_frame(env, soft_mix);

    if (env.chance(0.03)) {
      env.cpl.stall = true;
      stall_end = env.cycle() + env.uniform(200, 4000);
    }
    if (env.chance(0.03)) random_stop(env);

    // Budget changes only while drained, since dispatch time is not visible
    if (sent % 25 == 24) {
      env.wait_idle();
      env.set_ctrl(env.chance(0.3), env.soft_engine);
      env.set_hdd_iter(env.uniform(2, 16));
      if (soft_mix) env.set_ems_iter(env.uniform(2, 10));
    }
    if (with_resets && sent % 15 == 14) {
      env.run(env.uniform(0, 800));
      env.assert_reset();
      env.run(env.uniform(1, 5));
      env.release_reset();
      env.run(2);
      load_traffic_codes(env, soft_mix);
    }
  }
  env.finish();
  env.monitors.clear();
  env.check_statistics();
}

// THROUGHPUT
static void perf_fast(Env& env) {
  env.load_code(0, bgn::default_code());
  env.set_ctrl(true, false);
  env.set_hdd_iter(16);
  env.dram.config.b_latency_max = 200;
  env.dram.config.aw_ready = 0.9;
  env.dram.config.w_ready = 0.9;
  env.watchdog = 20000;
  const int words = 40;
  const int warmup = 8;
  for (int i = 0; i < words; ++i) {
    env.run_until([&] { return env.cmd.frames_pending() < 3; }, env.watchdog, "room in the sequencer");
    env.decodable_job(0, env.take_tag(), env.uniform(0, 6));
  }
  env.finish();

  std::vector<uint64_t> done;
  for (const Job& job : env.sb.jobs()) done.push_back(job.done_cycle);
  std::sort(done.begin(), done.end());
  for (const Job& job : env.sb.jobs())
    if (((job.completion >> 16) & 31) != 16) env.fail("a codeword ran fewer than 16 iterations");
  const double cycles = static_cast<double>(done.back() - done[warmup - 1]) / (words - warmup);
  const double rate = 4096.0 * 400e6 / cycles / 1e9;
  char text[160];
  std::snprintf(text, sizeof text, "fast path: %.1f cycles per codeword, %.2f GB/s of 4,096-byte sectors at 400 MHz",
                cycles, rate);
  env.note(text);
  if (cycles > 819.0) env.fail("fast path slower than 819 cycles per codeword");
}

void register_random(std::vector<TestInfo>& tests) {
  tests.push_back({"random_traffic",
                   "random",
                   {"seed_busy_ports", "seed_mixed_codes", "seed_tag_churn", "seed_abort_rain"},
                   [](Env& env) { random_traffic(env, 300, false, false); }});
  tests.push_back({"random_reset",
                   "random",
                   {"seed_reset_storm", "seed_reset_drizzle"},
                   [](Env& env) { random_traffic(env, 200, true, false); }});
  tests.push_back({"perf_fast", "perf", {"seed_full_stream"}, perf_fast});

  // Soft, fallback, hard and encode jobs mixed, only with the soft engine present
  tests.push_back({"random_soft",
                   "soft",
                   {"seed_soft_mix", "seed_soft_churn"},
                   [](Env& env) { random_traffic(env, 120, false, true); }});
  tests.push_back({"random_soft_reset",
                   "soft",
                   {"seed_soft_reset_rain"},
                   [](Env& env) { random_traffic(env, 90, true, true); }});
}

static std::vector<TestInfo> build() {
  std::vector<TestInfo> tests;
  register_directed(tests);
  register_random(tests);
  register_soft(tests);
  register_power(tests);
  register_closure(tests);
  register_stress(tests);
  return tests;
}

const std::vector<TestInfo>& all_tests() {
  static const std::vector<TestInfo> tests = build();
  return tests;
}

}  // namespace tb
