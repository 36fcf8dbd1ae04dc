#include <cstdio>

#include "tb_tests.h"

namespace tb {

// Graded table: strong, medium, weak and almost erased levels per hard value.
static const int8_t kGraded[10] = {24, 12, 6, 2, -24, -12, -6, -2, 10, -10};

static void soft_setup(Env& env) {
  setup_default(env, false);
  if (!env.soft_engine) env.fail("the soft engine is not in this build");
  env.load_llr_table(2, kGraded);
}

static void test_soft_decode(Env& env) {
  soft_setup(env);
  const auto& code = bgn::default_code();
  const int beats = (code.n() * 6 + 127) / 128;
  const int no_code = env.raw_header(kOpDecodeSoft, env.take_tag(), 6, 3);
  const int one_plane = env.raw_header(kOpDecodeSoft, env.take_tag(), 0, beats);
  Channel clean;
  const int zero = env.decode_job(0, 1, true, clean, 2);
  for (int errors : {20, 80, 160}) env.decode_job(0, env.take_tag(), true, light_channel(code, errors), 2);
  Channel heavy;
  heavy.ber = 0.06;
  heavy.soft_weak = 0.3;
  env.decode_job(0, env.take_tag(), true, heavy, 2);
  env.finish();
  if (env.sb.job(no_code).status_seen != bgn::kStCodeError) env.fail("soft job on an invalid code not CODE_ERROR");
  if (env.sb.job(one_plane).status_seen != bgn::kStLengthError) env.fail("soft job with one plane not LENGTH_ERROR");
  if (env.sb.job(zero).status_seen != bgn::kStOkSoft || ((env.sb.job(zero).completion >> 16) & 31))
    env.fail("clean soft word did not finish OK_SOFT in zero iterations");
  env.check_statistics();
}

static void test_fallback(Env& env) {
  soft_setup(env);
  const auto& code = bgn::default_code();
  env.set_hdd_iter(2);
  for (int errors : {60, 120, 200}) env.decode_job(0, env.take_tag(), false, light_channel(code, errors), 2);
  crc_mismatch_job(env, 0, env.take_tag(), 2);
  Channel heavy;
  heavy.ber = 0.05;
  env.decode_job(0, env.take_tag(), false, heavy, 2);
  env.finish();
  int soft = 0;
  for (const Job& job : env.sb.jobs()) soft += job.path_seen == bgn::kPathSoft;
  if (soft < 2) env.fail("fewer than two jobs reached the soft engine: the channel is mis-set");
  env.check_statistics();
}

static void test_token_withheld(Env& env) {
  soft_setup(env);
  const auto& code = bgn::default_code();
  env.token.withhold = true;
  env.set_hdd_iter(1);
  const int waiting = env.decode_job(0, 1, false, light_channel(code, 150), 2);
  env.run_until([&] { return env.top->tok_req != 0; }, 20000, "a token request");
  env.set_hdd_iter(16);
  const int fast = env.decode_job(0, 2, false, light_channel(code, 4), 2);
  env.wait_job(fast);
  env.run(2000);
  if (env.sb.job(waiting).state == Job::kDone) env.fail("soft job finished without a token");
  env.token.withhold = false;
  env.token.grant_delay_max = 30;
  env.wait_job(waiting);
  env.finish();
}

static void test_soft_abort(Env& env) {
  soft_setup(env);
  const auto& code = bgn::default_code();
  const bgn::Code small = random_code(env, 9, 40, false);
  env.load_code(1, small);
  env.set_ems_iter(16);
  env.set_ctrl(true, true);
  const int id = env.decode_job(0, 3, true, light_channel(code, 100), 2);
  env.run_until([&] { return env.token.granted(); }, 20000, "the token");
  env.run(300);
  env.abort_header(3);
  env.sb.job(id).must_abort = true;
  env.set_ctrl(false, true);
  env.decode_job(1, 4, true, light_channel(small, 10), 2);
  env.decode_job(0, 3, true, light_channel(code, 30), 2);
  env.finish();
  env.check_statistics();
}

// ENCODER
static void test_encode(Env& env) {
  setup_default(env, false);
  const bgn::Code odd = random_code(env, 7, 37, true);
  env.load_code(1, odd);
  env.enc.ready_chance = 0.5;
  env.dram.config.r_latency_max = 150;
  env.dram.config.ar_ready = 0.5;
  const int stray = env.raw_header(kOpEncode, env.take_tag(), 0, 2);
  const int no_code = env.raw_header(kOpEncode, env.take_tag(), 6, 0);
  for (int i = 0; i < 3; ++i) env.encode_job(0, env.take_tag());
  env.encode_job(1, env.take_tag());
  const int bad = env.encode_job(0, env.take_tag());
  env.dram.inject_read_error(env.sb.job(bad).buffer + 1024, 2);
  env.encode_job(1, env.take_tag());
  env.finish();
  if (env.sb.job(bad).status_seen != bgn::kStDmaError) env.fail("read error did not end DMA_ERROR");
  if (env.sb.job(stray).status_seen != bgn::kStLengthError) env.fail("encode frame with data not LENGTH_ERROR");
  if (env.sb.job(no_code).status_seen != bgn::kStCodeError) env.fail("encode on an invalid code not CODE_ERROR");

  // Loopback: the model's codeword decodes in zero iterations
  for (const Job& job : std::vector<Job>(env.sb.jobs()))
    if (job.op == kOpEncode && job.status_seen == bgn::kStOkEncode)
      env.decode_job_from(job.code, env.take_tag(), false, job.enc_plane, {}, {}, 0, ~0ull, Shape());
  env.finish();
  env.check_statistics();
}

// POWER: SOFT ENABLE SHARE AT THE RATED STREAM
// Draws a hard word that the fast path fails and the hard-input EMS decode corrects.
static int fallback_job(Env& env, int tag) {
  const auto& code = bgn::default_code();
  for (int attempt = 0; attempt < 200; ++attempt) {
    const auto sector = env.random_sector(0);
    auto hard = env.codeword_plane(0, sector);
    env.apply_channel(0, hard, light_channel(code, env.uniform(14, 40)));
    const auto result = bgn::decode_job(code, env.regs, false, hard, nullptr, nullptr, true, 0);
    if (result.status == bgn::kStOkSoft)
      return env.decode_job_from(0, tag, false, std::move(hard), {}, {}, 0, ~0ull, Shape());
  }
  env.fail("no word found that needs the fallback");
}

static void measure_soft_share(Env& env, int words, int spacing, const char* label) {
  env.write_reg(stat_reg(kStatSoftCycles), 0);
  const uint64_t start = env.cycle();
  for (int i = 0; i < words; ++i) {
    if (i % 100 == 50)
      fallback_job(env, env.take_tag());
    else
      env.decodable_job(0, env.take_tag(), env.uniform(0, 4));
    if (spacing) env.run_until([&] { return env.cycle() >= start + static_cast<uint64_t>(spacing) * (i + 1); },
                               2 * spacing + 1000, "the next slot of the stream");
  }
  env.wait_idle();
  env.run(kIdleEnableCycles + 4);
  const uint64_t cycles = env.cycle() - start;
  const uint32_t soft = env.read_reg(stat_reg(kStatSoftCycles));
  char text[200];
  std::snprintf(text, sizeof text, "%s: soft engine enabled %u of %llu cycles (%.2f%%), token held %llu cycles", label,
                soft, static_cast<unsigned long long>(cycles), 100.0 * soft / cycles,
                static_cast<unsigned long long>(env.token.held_cycles));
  env.note(text);
  if (spacing && soft * 100.0 >= 3.0 * cycles) env.fail("soft engine enabled in 3% of cycles or more");
}

static void test_power_share(Env& env) {
  soft_setup(env);
  env.dram.config.b_latency_max = 100;
  env.token.grant_delay_max = 10;
  measure_soft_share(env, 300, 819, "one codeword per 819 cycles");
  measure_soft_share(env, 200, 0, "full command rate");
  env.finish();
}

void register_soft(std::vector<TestInfo>& tests) {
  tests.push_back({"power_share", "power", {"seed_rated_stream"}, test_power_share});
  tests.push_back({"encode", "encode", {"seed_encode_stream"}, test_encode});
  tests.push_back({"soft_decode", "soft", {"seed_soft_reads"}, test_soft_decode});
  tests.push_back({"fallback", "soft", {"seed_fast_fails"}, test_fallback});
  tests.push_back({"token_withheld", "soft", {"seed_no_budget"}, test_token_withheld});
  tests.push_back({"soft_abort", "soft", {"seed_abort_mid_layer"}, test_soft_abort});
}

}  // namespace tb
