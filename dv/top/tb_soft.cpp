#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <functional>
#include <fstream>
#include <memory>
#include <string>

#include "ems.h"
#include "gf64.h"
#include "tb_power.h"
#include "tb_tests.h"

namespace tb {

// Graded table: strong, medium, weak and almost erased levels per hard value.
static const int8_t kGraded[10] = {24, 12, 6, 2, -24, -12, -6, -2, 10, -10};
static const int kGradedDie = 2;

// Two magnitudes only, so most demapped vectors tie at the 16th and 17th entries.
static const int8_t kTied[10] = {12, 12, 6, 6, -12, -12, -6, -6, 12, -12};
static const int kTiedDie = 3;

static void soft_setup(Env& env) {
  setup_default(env, false);
  need_soft_engine(env);
  env.load_llr_table(kGradedDie, kGraded);
}

// TOKEN WATCH
struct TokenWatch {
  uint64_t grant_rise = 0;
  uint64_t request_rise = 0;
  uint64_t request_fall = 0;
  int grants = 0;
  bool grant_last = false;
  bool request_last = false;
};

static void watch_token(Env& env, TokenWatch& watch) {
  env.monitors.push_back([&env, &watch] {
    const bool grant = env.top->tok_gnt;
    const bool request = env.top->tok_req;
    if (grant && !watch.grant_last) {
      watch.grant_rise = env.cycle();
      ++watch.grants;
    }
    if (request && !watch.request_last) watch.request_rise = env.cycle();
    if (!request && watch.request_last) watch.request_fall = env.cycle();
    watch.grant_last = grant;
    watch.request_last = request;
  });
}

// STIMULUS
struct Draw {
  bool soft = false;
  std::vector<uint8_t> hard, soft_a, soft_b;
};

struct Recipe {
  bool soft = false;
  bool wrong = false;       // a codeword whose data fails its CRC
  double ber_low = 0.0;
  double ber_high = 0.0;
  double weak = 0.1;
  bool erased = false;
};

static double log_uniform(Env& env, double low, double high) {
  if (low <= 0.0 || high <= low) return low;
  return std::exp(std::uniform_real_distribution<double>(std::log(low), std::log(high))(env.rng));
}

static std::vector<uint8_t> sent_plane(Env& env, int code, bool wrong) {
  const bgn::Code& c = env.code(code);
  if (!wrong) return env.codeword_plane(code, env.random_sector(code));
  std::vector<uint8_t> data = env.random_sector(code);
  const uint32_t crc = bgn::crc32c(data);
  for (int b = 0; b < 4; ++b) data.push_back(static_cast<uint8_t>(crc >> (8 * b)));
  data[env.uniform(0, static_cast<int>(data.size()) - 5)] ^= static_cast<uint8_t>(1 << env.uniform(0, 7));
  return bgn::symbols_to_plane(bgn::encode_symbols(c, bgn::data_to_symbols(c, data)));
}

static Draw draw(Env& env, int code, const Recipe& recipe) {
  Draw frame;
  frame.soft = recipe.soft;
  const auto sent = sent_plane(env, code, recipe.wrong);
  frame.hard = sent;
  Channel channel;
  channel.ber = log_uniform(env, recipe.ber_low, recipe.ber_high);
  channel.erased = recipe.erased;
  channel.erased_zeros = recipe.erased ? env.uniform(0, env.regs.erased_threshold) : 0;
  env.apply_channel(code, frame.hard, channel);
  if (frame.soft) env.make_soft_planes(code, sent, frame.hard, recipe.weak, frame.soft_a, frame.soft_b);
  return frame;
}

static bgn::Result model_of(Env& env, int code, const Draw& frame, int die) {
  return bgn::decode_job(env.code(code), env.regs, frame.soft, frame.hard, frame.soft ? &frame.soft_a : nullptr,
                         frame.soft ? &frame.soft_b : nullptr, env.soft_engine, die);
}

static int queue_draw(Env& env, int code, Draw frame, int die, bgn::Result expect) {
  return env.decode_job_known(code, env.take_tag(), frame.soft, std::move(frame.hard), std::move(frame.soft_a),
                              std::move(frame.soft_b), die, std::move(expect));
}

// OUTCOMES
enum Outcome {
  kSoftClean,           // OK_SOFT in zero iterations
  kSoftOk,
  kSoftFail,            // UNCORRECTABLE, no convergence
  kSoftWrong,           // converged to a wrong codeword, UNCORRECTABLE with the CRC flag
  kSoftWrongClean,      // the hard plane is a wrong codeword
  kSoftErased,
  kFastOk,
  kFallbackOk,
  kFallbackFail,        // REREAD on the soft path
  kFallbackWrong,
  kFallbackWrongClean,
  kFastErased,
  kFastFail,            // fallback disabled
  kOutcomes
};

static const char* const kOutcomeNames[kOutcomes] = {
    "soft clean",       "soft OK",          "soft no convergence", "soft wrong codeword", "soft wrong clean word",
    "soft erased",      "fast OK",          "fallback OK",         "fallback REREAD",     "fallback wrong codeword",
    "fallback wrong clean word", "fast erased", "fast failure"};

static int outcome_of(bool soft, const bgn::Result& r) {
  if (r.status == bgn::kStErased) return soft ? kSoftErased : kFastErased;
  if (soft) {
    if (r.status == bgn::kStOkSoft) return r.iterations ? kSoftOk : kSoftClean;
    if (r.crc_flag) return r.iterations ? kSoftWrong : kSoftWrongClean;
    return kSoftFail;
  }
  if (r.path == bgn::kPathFast) return r.status == bgn::kStOkFast ? kFastOk : kFastFail;
  if (r.status == bgn::kStOkSoft) return kFallbackOk;
  if (r.crc_flag) return r.iterations ? kFallbackWrong : kFallbackWrongClean;
  return kFallbackFail;
}

static Recipe recipe_for(int outcome) {
  switch (outcome) {
    case kSoftClean: return {true, false, 0, 0, 0.1, false};
    case kSoftOk: return {true, false, 0.0003, 0.006, 0.1, false};
    case kSoftFail: return {true, false, 0.06, 0.1, 0.4, false};
    case kSoftWrong: return {true, true, 0.0003, 0.006, 0.1, false};
    case kSoftWrongClean: return {true, true, 0, 0, 0.1, false};
    case kSoftErased: return {true, false, 0, 0, 0.1, true};
    case kFastOk: return {false, false, 0.0001, 0.0005, 0, false};
    case kFallbackOk: return {false, false, 0.0005, 0.01, 0, false};
    case kFallbackFail: return {false, false, 0.04, 0.08, 0, false};
    case kFallbackWrong: return {false, true, 0.0005, 0.01, 0, false};
    case kFallbackWrongClean: return {false, true, 0, 0, 0, false};
    case kFastErased: return {false, false, 0, 0, 0, true};
    default: return {false, false, 0.02, 0.08, 0, false};
  }
}

// Draws words for an outcome until the model agrees, then queues the word.
static int targeted_job(Env& env, int code, int die, int outcome) {
  const Recipe recipe = recipe_for(outcome);
  for (int attempt = 0; attempt < 400; ++attempt) {
    Draw frame = draw(env, code, recipe);
    bgn::Result expect = model_of(env, code, frame, die);
    if (outcome_of(frame.soft, expect) == outcome)
      return queue_draw(env, code, std::move(frame), die, std::move(expect));
  }
  env.fail(std::string("no word found for the outcome ") + kOutcomeNames[outcome] + " on code " +
           std::to_string(code));
}

// A word at a random error rate, soft or hard, sometimes a wrong codeword.
static int random_job(Env& env, int code, int die, double soft_share) {
  Recipe recipe;
  recipe.soft = env.chance(soft_share);
  recipe.wrong = env.chance(0.1);
  recipe.ber_low = recipe.ber_high = log_uniform(env, 1e-4, 0.08);
  recipe.weak = log_uniform(env, 0.03, 0.4);
  Draw frame = draw(env, code, recipe);
  bgn::Result expect = model_of(env, code, frame, die);
  return queue_draw(env, code, std::move(frame), die, std::move(expect));
}

// Targeted and random words in a shuffled order, all queued back to back.
static void outcome_sweep(Env& env, int code, int die, const std::vector<int>& outcomes, int extras,
                          double soft_share) {
  std::vector<int> plan = outcomes;
  plan.insert(plan.end(), extras, -1);
  std::shuffle(plan.begin(), plan.end(), env.rng);
  for (int outcome : plan) {
    if (outcome < 0)
      random_job(env, code, die, soft_share);
    else
      targeted_job(env, code, die, outcome);
  }
}

// Every listed outcome must have completed at least once on the code.
static void expect_outcomes(Env& env, int code, const std::vector<int>& outcomes) {
  std::vector<int> seen(kOutcomes, 0);
  for (const Job& job : env.sb.jobs())
    if (job.code == code && job.decode() && job.has_expect && job.state == Job::kDone && job.parser_status < 0)
      ++seen[outcome_of(job.op == kOpDecodeSoft, job.expect)];
  for (int outcome : outcomes)
    if (!seen[outcome])
      env.fail(std::string("outcome ") + kOutcomeNames[outcome] + " never completed on code " + std::to_string(code));
}

static int iterations_of(const Job& job) { return (job.completion >> 16) & 31; }

static const std::vector<int> kSoftOutcomes = {kSoftClean, kSoftOk,       kSoftFail,
                                               kSoftWrong, kSoftWrongClean, kSoftErased};
static const std::vector<int> kFallbackOutcomes = {kFastOk,       kFallbackOk,        kFallbackFail,
                                                   kFallbackWrongClean, kFastErased};

// SOFT DECODE ON THE DEFAULT CODE
static void test_soft_decode(Env& env) {
  soft_setup(env);
  const auto& code = setup_code(env);
  const int beats = (code.n() * 6 + 127) / 128;
  const int no_code = env.raw_header(kOpDecodeSoft, env.take_tag(), 6, 3);
  const int one_plane = env.raw_header(kOpDecodeSoft, env.take_tag(), 0, beats);

  // Jobs that end without decoding never raise the token request
  const uint64_t requests = env.sb.token_requests;
  for (int outcome : {kSoftClean, kSoftErased, kSoftWrongClean, kFallbackWrongClean})
    targeted_job(env, 0, kGradedDie, outcome);
  env.finish();
  if (env.sb.token_requests != requests) env.fail("a job that ends without decoding raised tok_req");

  outcome_sweep(env, 0, kGradedDie, kSoftOutcomes, 6, 1.0);
  env.finish();
  if (env.sb.job(no_code).status_seen != bgn::kStCodeError) env.fail("soft job on an invalid code not CODE_ERROR");
  if (env.sb.job(one_plane).status_seen != bgn::kStLengthError) env.fail("soft job with one plane not LENGTH_ERROR");
  expect_outcomes(env, 0, kSoftOutcomes);
  env.check_statistics();
}

// HARD JOBS THAT FALL BACK
static void test_fallback(Env& env) {
  soft_setup(env);
  outcome_sweep(env, 0, kGradedDie, kFallbackOutcomes, 4, 0.0);
  env.finish();
  expect_outcomes(env, 0, kFallbackOutcomes);

  // Fallback off, then a short fast budget with early stop disabled: both decoders run their budgets
  env.set_ctrl(false, false);
  targeted_job(env, 0, kGradedDie, kFastFail);
  env.finish();
  env.set_ctrl(true, true);
  env.set_hdd_iter(2);
  env.set_ems_iter(3);
  for (int i = 0; i < 3; ++i) random_job(env, 0, kGradedDie, 0.3);
  env.finish();
  env.check_statistics();
}

// ODD CODES
// Z of 100 and 37 (not multiples of 16) at a few columns and at 36 columns, so the last group is
// partial and windows that wrap at Z hit a bank twice.
static void test_soft_odd_codes(Env& env) {
  soft_setup(env);
  const int shapes[][3] = {{4, 100, 0}, {36, 100, 1}, {5, 37, 1}, {36, 37, 0}};
  for (int c = 0; c < 4; ++c) env.load_code(c + 1, random_code(env, shapes[c][0], shapes[c][1], shapes[c][2] != 0));
  const std::vector<int> outcomes = {kSoftClean, kSoftOk,      kSoftFail,    kSoftWrong,
                                     kSoftWrongClean, kFallbackOk, kFallbackFail};
  for (int c = 1; c <= 4; ++c) outcome_sweep(env, c, kGradedDie, outcomes, 2, 0.5);
  env.finish();
  for (int c = 1; c <= 4; ++c) expect_outcomes(env, c, outcomes);
  env.check_statistics();
}

// FIRST TOUCH
// The first soft job after reset and codewords back to back on one code must not read posterior
// memory that their own codeword has not written.
static void test_first_touch(Env& env) {
  soft_setup(env);
  const int first = targeted_job(env, 0, kGradedDie, kSoftOk);
  env.wait_job(first);
  for (int i = 0; i < 4; ++i) targeted_job(env, 0, kGradedDie, kSoftOk);
  env.finish();

  // Reset in the middle of a decode, then a soft job first again, on a code with Z = 100
  TokenWatch watch;
  watch_token(env, watch);
  const int grants = watch.grants;
  targeted_job(env, 0, kGradedDie, kSoftFail);
  env.run_until([&] { return watch.grants > grants; }, 40000, "the token");
  env.run(env.uniform(200, 2000));
  env.assert_reset();
  env.run(3);
  env.release_reset();
  env.run(2);
  env.monitors.clear();

  soft_setup(env);
  env.load_code(1, random_code(env, 12, 100, true));
  env.wait_job(targeted_job(env, 1, kGradedDie, kSoftOk));
  for (int i = 0; i < 3; ++i) targeted_job(env, 1, kGradedDie, kSoftOk);
  targeted_job(env, 0, kGradedDie, kSoftOk);
  targeted_job(env, 1, kGradedDie, kSoftOk);
  env.finish();
  env.check_statistics();
}

// ABORT MID-LAYER, THEN ANOTHER CIRCULANT SIZE
static void test_soft_abort(Env& env) {
  soft_setup(env);
  env.load_code(1, random_code(env, 9, 40, false));
  env.load_code(2, random_code(env, 12, 100, true));
  env.set_ems_iter(16);
  TokenWatch watch;
  watch_token(env, watch);
  for (int round = 0; round < 6; ++round) {
    const int grants = watch.grants;
    const int id = targeted_job(env, 0, kGradedDie, kSoftFail);
    env.run_until([&] { return watch.grants > grants; }, 40000, "the token");
    env.run(env.uniform(20, 6000));
    const int tag = env.sb.job(id).tag;
    if (round % 2)
      env.apb_abort(tag);
    else
      env.abort_header(tag);
    env.sb.job(id).must_abort = true;
    env.sb.job(id).abort_path = bgn::kPathSoft;
    targeted_job(env, 1 + round % 2, kGradedDie, kSoftOk);
    targeted_job(env, 0, kGradedDie, kSoftOk);
    env.finish();
  }
  env.monitors.clear();
  env.check_statistics();
}

// ABORTS WHILE TWO CODEWORDS MEET
// The next codeword is aborted while the previous one's last write-backs are in flight, and the
// previous one is aborted in its output pass while the next decodes.
static void test_abort_overlap(Env& env) {
  soft_setup(env);
  env.set_ctrl(true, true);
  env.set_ems_iter(2);
  env.token.release_delay_max = 4;
  TokenWatch watch;
  watch_token(env, watch);

  env.wait_job(targeted_job(env, 0, kGradedDie, kSoftOk));
  const uint64_t hold = watch.request_fall - watch.grant_rise;
  char text[96];
  std::snprintf(text, sizeof text, "two iterations hold the token for %llu cycles",
                static_cast<unsigned long long>(hold));
  env.note(text);

  for (int lead : {300, 120, 60, 30, 12, 4, 1, 0}) {
    const int grants = watch.grants;
    targeted_job(env, 0, kGradedDie, kSoftOk);
    const int next = random_job(env, 0, kGradedDie, 1.0);
    targeted_job(env, 0, kGradedDie, kSoftOk);
    env.run_until([&] { return watch.grants > grants; }, 40000, "the previous codeword's token");
    const uint64_t at = watch.grant_rise + hold - std::min<uint64_t>(hold, lead);
    env.run_until([&] { return env.cycle() >= at; }, hold + 1000, "the abort point");
    env.apb_abort(env.sb.job(next).tag);
    env.sb.job(next).must_abort = true;
    env.finish();
  }

  env.dram.config.aw_ready = 0.1;
  env.dram.config.b_latency_max = 400;
  for (int round = 0; round < 4; ++round) {
    const int grants = watch.grants;
    const int previous = targeted_job(env, 0, kGradedDie, kSoftOk);
    targeted_job(env, 0, kGradedDie, kSoftOk);
    env.run_until([&] { return watch.grants > grants; }, 40000, "the previous codeword's token");
    const uint64_t granted = watch.grant_rise;
    env.run_until([&] { return watch.request_fall > granted; }, 40000, "the previous codeword's last write");
    env.run(env.uniform(0, 60));
    env.apb_abort(env.sb.job(previous).tag);
    env.finish();
  }
  env.monitors.clear();
  env.check_statistics();
}

// TIMEOUT OF A SOFT JOB
static void test_soft_timeout(Env& env) {
  soft_setup(env);
  env.set_ems_iter(16);
  TokenWatch watch;
  watch_token(env, watch);
  const int probe = targeted_job(env, 0, kGradedDie, kSoftFail);
  env.wait_job(probe);
  const uint64_t to_grant = watch.grant_rise - env.sb.job(probe).accept_cycle;
  const uint64_t hold = watch.request_fall - watch.grant_rise;

  // Limit inside the decode, then clean jobs on the default code and on Z = 100
  env.load_code(1, random_code(env, 10, 100, false));
  for (int round = 1; round <= 3; ++round) {
    env.set_cycle_limit(static_cast<uint32_t>(to_grant + hold * round / 4));
    const int id = targeted_job(env, 0, kGradedDie, kSoftFail);
    env.sb.job(id).must_timeout = true;
    env.run_until([&] { return env.sb.job(id).state != Job::kBuilt; }, 20000, "the header");
    env.set_cycle_limit(0);
    env.wait_job(id);
    targeted_job(env, round % 2, kGradedDie, kSoftOk);
    env.finish();
  }

  // Limit reached while the token request waits for a grant that is withheld
  env.token.withhold = true;
  env.set_cycle_limit(4000);
  const int waiting = targeted_job(env, 0, kGradedDie, kSoftOk);
  env.sb.job(waiting).must_timeout = true;
  env.run_until([&] { return env.sb.job(waiting).state != Job::kBuilt; }, 20000, "the header");
  env.set_cycle_limit(0);
  env.wait_job(waiting, 40000);
  env.run(500);
  env.token.withhold = false;
  env.wait_job(targeted_job(env, 0, kGradedDie, kSoftOk));
  env.finish();
  env.monitors.clear();
  env.check_statistics();
}

// TOKEN WITHHELD UNDER HARD TRAFFIC
static void test_token_withheld(Env& env) {
  soft_setup(env);
  env.token.withhold = true;
  const int fallback = targeted_job(env, 0, kGradedDie, kFallbackOk);
  const int soft = targeted_job(env, 0, kGradedDie, kSoftOk);
  env.run_until([&] { return env.top->tok_req != 0; }, 40000, "a token request");

  // The fast path keeps its pages and its rate while the soft queue waits
  const uint64_t until = env.cycle() + 60000;
  const uint64_t before = env.sb.completions;
  while (env.cycle() < until) {
    env.run_until([&] { return env.cmd.frames_pending() < 2; }, env.watchdog, "room in the sequencer");
    env.decodable_job(0, env.take_tag(), env.uniform(0, 4));
  }
  env.run_until([&] { return env.sb.active_count() == 2 && env.cmd.idle(); }, 40000, "the hard jobs");
  if (env.sb.completions - before < 40) env.fail("fast path starved while the token was withheld");
  if (env.sb.job(fallback).state == Job::kDone || env.sb.job(soft).state == Job::kDone)
    env.fail("soft engine finished a job without the token");
  if (!env.top->tok_req) env.fail("token request dropped while waiting");

  env.token.withhold = false;
  env.token.grant_delay_max = 30;
  env.wait_job(fallback);
  env.wait_job(soft);
  env.finish();
  env.check_statistics();
}

// EARLY STOP AT A LAYER BOUNDARY
// Layer 0 ends on a codeword and layer 1 would change a decision. Neither the CRC, the flips nor
// DRAM may see the change.
static std::vector<uint8_t> early_stop_case(Env& env) {
  const char* path = "dv/tests/cases/early_stop_layer0.txt";
  std::ifstream file(path);
  if (!file) env.fail(std::string(path) + " not found");
  uint64_t seed = 0;
  std::vector<size_t> flips;
  for (std::string key; file >> key;) {
    if (key == "sector_seed") file >> seed;
    if (key == "flips")
      for (size_t k; file >> k;) flips.push_back(k);
  }
  if (!seed || flips.empty()) env.fail(std::string(path) + " holds no case");

  const bgn::Code& code = env.code(0);
  std::mt19937_64 sectors(seed);
  std::vector<uint8_t> sector(code.data_bytes() - 4);
  for (auto& byte : sector) byte = static_cast<uint8_t>(sectors());
  auto hard = env.codeword_plane(0, sector);
  for (size_t k : flips) bgn::set_bit(hard, k, !bgn::get_bit(hard, k));

  const auto llrs = bgn::job_bit_llrs(code, env.regs, 0, false, hard, nullptr, nullptr);
  const bgn::EmsResult stop = bgn::ems_decode(code, llrs, env.regs.ems_max_iter, true);
  const bgn::EmsResult whole = bgn::ems_decode(code, llrs, stop.iterations, false);
  if (!stop.converged || stop.iterations < 2 || whole.decisions == stop.decisions)
    env.fail("the stored case no longer stops at layer 0 with a later change in the model");
  return hard;
}

static void test_early_stop_layer0(Env& env) {
  soft_setup(env);
  const auto hard = early_stop_case(env);
  const std::vector<uint8_t> none(hard.size(), 0);
  const int alone = env.decode_job_from(0, env.take_tag(), true, hard, none, none, 0, ~0ull, Shape());
  env.wait_job(alone);
  targeted_job(env, 0, kGradedDie, kSoftOk);
  const int behind = env.decode_job_from(0, env.take_tag(), true, hard, none, none, 0, ~0ull, Shape());
  const int hard_job = env.decode_job_from(0, env.take_tag(), false, hard, {}, {}, 0, ~0ull, Shape());
  env.finish();
  for (int id : {alone, behind})
    if (env.sb.job(id).status_seen != bgn::kStOkSoft) env.fail("layer 0 stop case did not complete OK_SOFT");
  char text[96];
  std::snprintf(text, sizeof text, "layer 0 stop after %d iterations; as a hard job: %s on path %d",
                env.sb.job(alone).expect.iterations, status_name(env.sb.job(hard_job).expect.status),
                env.sb.job(hard_job).expect.path);
  env.note(text);
  env.check_statistics();
}

// EARLY STOP AT EVERY LAYER
// Soft jobs and fallbacks whose decodes stop at many layer boundaries, queued back to back, with
// aborts and cycle limits aimed at layer boundaries and Q-channel requests between the batches.
// The scoreboard checks every completion, its data and its flips against the model.

// The model's layered decode from its own steps, layer by layer, so that the test knows the layer
// at which a decode stops and how many decisions the next layer would change. The decisions at
// the stop are checked against the model's result before a word is used. A decode that has not
// stopped by the last layer asked for is given up as one without a stop.
struct LayerStop {
  int layer = -1;        // layer of the stop counted over the decode from 0, -1 without one
  int next_changes = 0;  // decisions that the layer after the stop changes
  std::vector<uint8_t> decisions;
};

static LayerStop trace_stop(const bgn::Code& code, const std::vector<std::array<int8_t, 6>>& llrs, int max_iter,
                            int last_layer) {
  const int n = code.n();
  LayerStop stop;
  std::vector<bgn::Posterior> posterior(n);
  std::vector<uint8_t> decisions(n);
  for (int s = 0; s < n; ++s) {
    posterior[s] = bgn::ems_demap(llrs[s]);
    decisions[s] = posterior[s].msg[0].sym;
  }
  std::vector<int> columns[bgn::kLayers];
  std::vector<bgn::C2vWord> stored[bgn::kLayers];
  std::vector<uint8_t> written[bgn::kLayers];
  for (int layer = 0; layer < bgn::kLayers; ++layer) {
    columns[layer] = bgn::layer_columns(code, layer);
    stored[layer].resize(columns[layer].size() * code.z);
    written[layer].assign(columns[layer].size() * code.z, 0);
  }

  std::vector<bgn::Message> v2c_var;
  std::vector<bgn::Message> v2c_check;
  const int layers = std::min(bgn::kLayers * max_iter, last_layer + 2);
  for (int index = 0; index < layers; ++index) {
    const int layer = index % bgn::kLayers;
    const std::vector<int>& cols = columns[layer];
    const int degree = static_cast<int>(cols.size());
    v2c_var.resize(degree);
    v2c_check.resize(degree);
    for (int r = 0; r < code.z; ++r) {
      for (int k = 0; k < degree; ++k) {
        const int s = code.symbol(layer, cols[k], r);
        const size_t edge = static_cast<size_t>(r) * degree + k;
        const bgn::Message old = written[layer][edge] ? bgn::decompress(stored[layer][edge]) : bgn::zero_message();
        v2c_var[k] = bgn::vn_v2c(posterior[s].msg, old);
        v2c_check[k] = bgn::msg_scale(v2c_var[k], code.e[layer][cols[k]].coef);
      }
      const std::vector<bgn::Message> c2v = bgn::cnu_check(v2c_check);
      for (int k = 0; k < degree; ++k) {
        const int s = code.symbol(layer, cols[k], r);
        const size_t edge = static_cast<size_t>(r) * degree + k;
        stored[layer][edge] = bgn::compress(bgn::msg_scale(c2v[k], bgn::gf_inv(code.e[layer][cols[k]].coef)));
        written[layer][edge] = 1;
        posterior[s] = bgn::vn_update(v2c_var[k], bgn::decompress(stored[layer][edge]));
        decisions[s] = posterior[s].msg[0].sym;
      }
    }

    // One more layer after the stop, run only to count its changes
    if (stop.layer >= 0) {
      for (int s = 0; s < n; ++s) stop.next_changes += decisions[s] != stop.decisions[s];
      return stop;
    }
    if (index >= 1 && index <= last_layer && bgn::ems_is_codeword(code, decisions)) {
      stop.layer = index;
      stop.decisions = decisions;
    }
  }
  return stop;
}

// Stop layers reached on one code, and the error rate that the search steers for each input
struct StopLadder {
  int code = 0;
  int top = 1;                  // highest layer wanted
  std::vector<int> words;       // words queued per stop layer
  double log_ber[2] = {0, 0};   // hard-input, soft
  int draws = 0;
};

struct StopWord {
  Draw frame;
  bgn::Result expect;
  LayerStop stop;
};

static StopLadder stop_ladder(int code, int top, double ber) {
  StopLadder ladder;
  ladder.code = code;
  ladder.top = top;
  ladder.words.assign(top + 1, 0);
  ladder.log_ber[0] = ladder.log_ber[1] = std::log(ber);
  return ladder;
}

// Draws words until one stops at a layer that has at most one word more than the fewest. The error
// rate moves up after a stop below the aimed layer and down after a later stop or none. Past a
// patience that shrinks with the code length any layer up to the top is taken, since a draw costs
// a decode of the model.
static StopWord stop_word(Env& env, StopLadder& ladder, bool soft) {
  const bgn::Code& code = env.code(ladder.code);
  double& log_ber = ladder.log_ber[soft];
  const int patience = std::max(12, 60000 / code.n());
  for (int attempt = 0; attempt < patience + 30; ++attempt) {
    int fewest = 1 << 30;
    for (int layer = 1; layer <= ladder.top; ++layer) fewest = std::min(fewest, ladder.words[layer]);
    std::vector<int> aims;
    for (int layer = 1; layer <= ladder.top; ++layer)
      if (ladder.words[layer] == fewest) aims.push_back(layer);
    const int aim = aims[env.uniform(0, static_cast<int>(aims.size()) - 1)];

    Recipe recipe;
    recipe.soft = soft;
    recipe.ber_low = recipe.ber_high = std::exp(log_ber + std::uniform_real_distribution<double>(-0.25, 0.25)(env.rng));
    recipe.weak = 0.1;
    StopWord word{draw(env, ladder.code, recipe), {}, {}};
    ++ladder.draws;
    const auto llrs = bgn::job_bit_llrs(code, env.regs, kGradedDie, soft, word.frame.hard,
                                        soft ? &word.frame.soft_a : nullptr, soft ? &word.frame.soft_b : nullptr);
    word.stop = trace_stop(code, llrs, env.regs.ems_max_iter, ladder.top);
    const int layer = word.stop.layer;
    const double step = 0.15;
    if (layer < 0 || layer > aim) log_ber -= step;
    if (layer >= 0 && layer < aim) log_ber += step;
    log_ber = std::min(std::log(0.05), std::max(std::log(1e-4), log_ber));
    const int slack = attempt >= patience ? 1 << 30 : 1;
    if (layer < 1 || layer > ladder.top || ladder.words[layer] > fewest + slack) continue;

    word.expect = model_of(env, ladder.code, word.frame, kGradedDie);
    if (word.expect.path != bgn::kPathSoft || word.expect.iterations == 0) continue;
    if (word.expect.iterations != layer / 2 + 1 || word.expect.decisions != word.stop.decisions)
      env.fail("the layer trace disagrees with the model on a word of code " + std::to_string(ladder.code));
    ++ladder.words[layer];
    return word;
  }
  env.fail("no word found for the next stop layer of code " + std::to_string(ladder.code));
}

// A stop point in edges after the grant: the layer boundary, plus or minus a few edges
struct HoldFit {
  double base = 0;
  double per_layer = 0;
  uint64_t to_grant = 0;  // header acceptance to grant for a word sent alone
};

static uint64_t boundary_offset(Env& env, const HoldFit& fit, int layer) {
  const double at = fit.base + fit.per_layer * (layer + 1) + env.uniform(-24, 24);
  return static_cast<uint64_t>(std::max(1.0, at));
}

struct StopRecord {
  int id = -1;
  int code = 0;
  int layer = -1;
  int next_changes = 0;
  bool killed = false;  // an abort or a cycle limit was aimed at it
};

// An aimed kill and the lead word's token hold. The kill acts at one edge from first to last: an
// abort header at its acceptance, an APB abort one edge after its write completes, and a cycle
// limit within 32 edges after it is reached.
struct AimedKill {
  size_t record = 0;
  int status = bgn::kStAborted;
  bool granted = false;
  uint64_t grant = 0;
  uint64_t release = 0;  // first edge with tok_req low after the grant
  int command = -1;      // abort header, whose acceptance gives the edge
  uint64_t first = 0;
  uint64_t last = 0;
};

static void test_early_stop_each_layer(Env& env) {
  soft_setup(env);
  env.set_ems_iter(16);
  env.token.grant_delay_max = 8;
  env.token.release_delay_max = 4;

  // Default code to layer 11 (6 iterations) and a small code with Z not a multiple of 16 to the
  // last layer of the budget, so that windows that wrap at Z take two slot writes. The reduced
  // build gives the small code 24 columns at Z = 32, because 256 symbols seldom stop past layer 10.
  const int small_columns = kZLargest < 100 ? 24 : 8;
  env.load_code(1, random_code(env, small_columns, std::min(100, kZLargest), true));
  StopLadder ladders[2] = {stop_ladder(0, 11, 0.0012), stop_ladder(1, 2 * 16 - 1, 0.006)};
  TokenWatch watch;
  watch_token(env, watch);
  std::vector<StopRecord> records;

  auto send = [&](StopLadder& ladder, bool soft, bool killed) {
    StopWord word = stop_word(env, ladder, soft);
    StopRecord record;
    record.code = ladder.code;
    record.layer = word.stop.layer;
    record.next_changes = word.stop.next_changes;
    record.killed = killed;
    record.id = queue_draw(env, ladder.code, std::move(word.frame), kGradedDie, std::move(word.expect));
    records.push_back(record);
    return record;
  };

  // Hold time against stop layer, from words sent alone until two stop layers differ
  HoldFit fits[2];
  for (StopLadder& ladder : ladders) {
    std::vector<std::pair<int, uint64_t>> points;
    while (points.size() < 2 || points.front().first == points.back().first) {
      if (points.size() >= 4) env.fail("the hold time fit found no second stop layer");
      const int grants = watch.grants;
      const StopRecord record = send(ladder, true, false);
      env.wait_job(record.id);
      if (watch.grants == grants) env.fail("a soft word decoded without a grant");
      points.emplace_back(record.layer, watch.request_fall - watch.grant_rise);
      fits[ladder.code].to_grant = watch.grant_rise - env.sb.job(record.id).accept_cycle;
      env.finish();
    }
    const auto& first = points.front();
    const auto& last = points.back();
    HoldFit& fit = fits[ladder.code];
    fit.per_layer = (static_cast<double>(last.second) - first.second) / (last.first - first.first);
    fit.base = first.second - fit.per_layer * (first.first + 1);
    char text[120];
    std::snprintf(text, sizeof text, "code %d: %.1f edges per layer, %.0f more per codeword, %llu to the grant",
                  ladder.code, fit.per_layer, fit.base, static_cast<unsigned long long>(fit.to_grant));
    env.note(text);
  }

  // Batches back to back, each with one disturbance
  int accepts = 0;
  int denies = 0;
  std::vector<AimedKill> kills;

  // Q-channel stop request, then run again after an accept or a deny. With every frame in and
  // nothing offered, no cause for a deny exists, so the request must be accepted.
  auto stop_and_resume = [&](bool nothing_offered) {
    env.qchannel.request_stop();
    env.run_until([&] { return env.qchannel.accepted() || env.qchannel.denied(); }, 400000, "a Q-channel answer");
    if (env.qchannel.accepted()) {
      ++accepts;
      if (env.sb.active_count() || !env.dram.quiet() || env.token.granted() || env.top->tok_req)
        env.fail("Q-channel accepted with a soft decode in flight");
      env.run(env.uniform(1, 100));
      env.qchannel.request_run();
      env.run_until([&] { return !env.qchannel.accepted(); }, 200, "QACCEPTn to rise");
    } else {
      ++denies;
      if (nothing_offered) env.fail("Q-channel request denied with no header offered or taken");
      env.qchannel.request_run();
      env.run_until([&] { return !env.qchannel.denied(); }, 200, "QDENY to fall");
    }
  };

  // The lead word is the first of its batch bound for the soft engine, so the first grant of the
  // batch is its own unless it was stopped before one
  auto hold_of = [&](AimedKill& kill, int grants) {
    const int id = records[kill.record].id;
    env.run_until([&] { return watch.grants > grants || env.sb.job(id).state == Job::kDone; }, 400000,
                  "the lead word's grant");
    if (watch.grants == grants) return;
    kill.granted = true;
    kill.grant = watch.grant_rise;
    env.run_until([&] { return watch.request_fall > kill.grant; }, 400000, "the lead word's token release");
    kill.release = watch.request_fall;
  };

  const int rounds = std::max(6, 18 * env.length_percent / 100);
  for (int round = 0; round < rounds; ++round) {
    const int kind = round % 6;
    StopLadder& lead_ladder = ladders[env.chance(0.6)];
    const HoldFit& fit = fits[lead_ladder.code];
    const int grants = watch.grants;
    const int followers = env.uniform(1, 2);
    auto follow = [&] {
      for (int k = 0; k < followers; ++k) send(ladders[env.chance(0.8)], env.chance(0.7), false);
    };

    if (kind == 0 || kind == 1) {
      // APB abort or abort header at a layer boundary up to the stop
      const StopRecord lead = send(lead_ladder, true, true);
      AimedKill kill;
      kill.record = records.size() - 1;
      if (kind == 0) follow();
      env.run_until([&] { return watch.grants > grants; }, 400000, "the lead word's grant");
      const int boundary = std::max(0, lead.layer - env.uniform(0, 2));
      const uint64_t at = watch.grant_rise + boundary_offset(env, fit, boundary);
      env.run_until([&] { return env.cycle() >= at; }, 400000, "the abort point");
      if (kind == 0) {
        env.apb_abort(env.sb.job(lead.id).tag);
        kill.first = kill.last = env.apb_master.result().done_cycle + 1;
      } else {
        kill.command = env.abort_header(env.sb.job(lead.id).tag);
        follow();
      }
      hold_of(kill, grants);
      kills.push_back(kill);
    } else if (kind == 2) {
      // Cycle limit at a layer boundary up to the stop, cleared once the header is taken
      StopWord word = stop_word(env, lead_ladder, true);
      const int boundary = std::max(0, word.stop.layer - env.uniform(0, 2));
      env.set_cycle_limit(static_cast<uint32_t>(fit.to_grant + boundary_offset(env, fit, boundary)));
      StopRecord record;
      record.code = lead_ladder.code;
      record.layer = word.stop.layer;
      record.next_changes = word.stop.next_changes;
      record.killed = true;
      record.id = queue_draw(env, lead_ladder.code, std::move(word.frame), kGradedDie, std::move(word.expect));
      records.push_back(record);
      env.run_until([&] { return env.sb.job(record.id).state != Job::kBuilt; }, 40000, "the header");
      env.set_cycle_limit(0);
      AimedKill kill;
      kill.record = records.size() - 1;
      kill.status = bgn::kStTimeout;
      kill.first = env.sb.job(record.id).accept_cycle + env.sb.job(record.id).cycle_limit;
      kill.last = kill.first + 32;
      follow();
      hold_of(kill, grants);
      kills.push_back(kill);
    } else if (kind == 3) {
      // Stop request once every frame is in, answered only after the decodes
      send(lead_ladder, true, false);
      follow();
      env.run_until([&] { return env.cmd.idle(); }, 400000, "the frames to load");
      env.run(env.uniform(0, 400));
      stop_and_resume(true);
    } else if (kind == 4) {
      // Stop request while the next frame is offered
      send(lead_ladder, true, false);
      follow();
      env.run_until([&] { return watch.grants > grants; }, 400000, "the lead word's grant");
      env.run(env.uniform(0, 600));
      stop_and_resume(false);
    } else {
      // Back to back only
      send(lead_ladder, env.chance(0.5), false);
      follow();
    }
    env.finish();
  }

  // A kill that acts while the lead word holds the token after its grant finds it in the soft
  // engine, or in its output pass if the decode ends on that edge, and both end it on the soft path
  int landed = 0;
  for (AimedKill& kill : kills) {
    if (kill.command >= 0) kill.first = kill.last = env.sb.job(kill.command).accept_cycle;
    if (!kill.granted || kill.grant > kill.first || kill.last >= kill.release) continue;
    ++landed;
    env.cover("layer_stop.kill_in_decode");
    const Job& job = env.sb.job(records[kill.record].id);
    if (job.status_seen != kill.status || job.path_seen != bgn::kPathSoft) {
      char text[240];
      std::snprintf(text, sizeof text,
                    "a kill at edges %llu to %llu, inside the token hold from %llu to %llu, ended its word %s on "
                    "path %d, expected %s on the soft path",
                    static_cast<unsigned long long>(kill.first), static_cast<unsigned long long>(kill.last),
                    static_cast<unsigned long long>(kill.grant), static_cast<unsigned long long>(kill.release),
                    status_name(job.status_seen), job.path_seen, status_name(kill.status));
      env.fail(text);
    }
  }

  // Stop layers that completed on the soft path, and kills that stopped a decode
  int distinct[2] = {0, 0};
  int changed = 0;
  int stopped = 0;
  std::vector<int> seen[2];
  auto tally = [&] {
    changed = stopped = 0;
    for (int c = 0; c < 2; ++c) {
      distinct[c] = 0;
      seen[c].assign(ladders[c].top + 1, 0);
    }
    for (const StopRecord& record : records) {
      const Job& job = env.sb.job(record.id);
      if (job.status_seen == bgn::kStAborted || job.status_seen == bgn::kStTimeout) {
        if (!record.killed)
          env.fail("a word that no kill was aimed at ended " + std::string(status_name(job.status_seen)));
        stopped += job.path_seen == bgn::kPathSoft;
        continue;
      }
      if (job.path_seen != bgn::kPathSoft) continue;
      if (!seen[record.code][record.layer]++) ++distinct[record.code];
      changed += record.next_changes > 0;
    }
  };

  // Pairs of words back to back on a code whose kills left too few stop layers completed
  const int want = std::max(6, 12 * env.length_percent / 100);
  const int needed[2] = {want / 2, want};
  tally();
  for (int pair = 0; pair < 6; ++pair) {
    const int c = distinct[0] < needed[0] ? 0 : distinct[1] < needed[1] ? 1 : -1;
    if (c < 0) break;
    send(ladders[c], true, false);
    send(ladders[c], env.chance(0.5), false);
    env.finish();
    tally();
  }
  env.monitors.clear();

  // Spread and reach, as cover bins
  if (distinct[0] >= needed[0]) env.cover("layer_stop.spread_default_code");
  if (distinct[1] >= needed[1]) env.cover("layer_stop.spread_small_code");
  for (int k = 0; k < changed; ++k) env.cover("layer_stop.next_layer_change");

  char text[240];
  std::snprintf(text, sizeof text,
                "%zu words: %d stop layers on code 0 and %d on code 1 (aimed at %d and %d), %d with a change in the "
                "next layer, %d of %zu kills landed in a token hold, %d kills on the soft path, %d accepts and %d "
                "denies, %d and %d draws",
                records.size(), distinct[0], distinct[1], needed[0], needed[1], changed, landed, kills.size(), stopped,
                accepts, denies, ladders[0].draws, ladders[1].draws);
  env.note(text);
  for (int c = 0; c < 2; ++c) {
    std::string layers = "code " + std::to_string(c) + " stop layers completed (layer:words):";
    for (int layer = 1; layer <= ladders[c].top; ++layer)
      if (seen[c][layer]) layers += " " + std::to_string(layer) + ":" + std::to_string(seen[c][layer]);
    env.note(layers);
  }
  env.check_statistics();
}

// TIES AT THE 16TH DEMAPPER ENTRY
static void test_demap_ties(Env& env) {
  soft_setup(env);
  env.load_llr_table(kTiedDie, kTied);
  Recipe sample_recipe;
  sample_recipe.soft = true;
  sample_recipe.ber_low = sample_recipe.ber_high = 0.01;
  sample_recipe.weak = 0.3;
  const Draw sample = draw(env, 0, sample_recipe);
  const auto llrs = bgn::job_bit_llrs(env.code(0), env.regs, kTiedDie, true, sample.hard, &sample.soft_a,
                                      &sample.soft_b);
  int tied = 0;
  for (const auto& llr : llrs) {
    const bgn::Posterior vector = bgn::ems_demap(llr);
    tied += vector.floor == vector.msg[bgn::kMsgLen - 1].cost;
  }
  char text[96];
  std::snprintf(text, sizeof text, "%d of %zu symbols tie at the 16th entry", tied, llrs.size());
  env.note(text);
  if (2 * tied < static_cast<int>(llrs.size())) env.fail("the tie table leaves most symbols untied");

  outcome_sweep(env, 0, kTiedDie, {kSoftOk, kSoftOk, kSoftOk, kSoftFail, kSoftWrong}, 4, 1.0);
  outcome_sweep(env, 0, 0, {kFallbackOk, kFallbackOk, kFallbackFail}, 2, 0.0);
  env.finish();
  env.check_statistics();
}

// SOFT THROUGHPUT
static void perf_soft(Env& env) {
  soft_setup(env);
  env.set_ctrl(true, true);
  env.set_ems_iter(8);
  env.dram.config.b_latency_max = 200;
  env.dram.config.aw_ready = 0.9;
  env.dram.config.w_ready = 0.9;
  env.token.grant_delay_max = 0;
  env.watchdog = 20000;
  const auto& code = setup_code(env);
  const int words = 16;
  const int warmup = 4;
  for (int i = 0; i < words; ++i) {
    env.run_until([&] { return env.cmd.frames_pending() < 3; }, env.watchdog, "room in the sequencer");
    env.decode_job(0, env.take_tag(), true, light_channel(code, env.uniform(0, 60)), kGradedDie);
  }
  env.finish();

  std::vector<uint64_t> done;
  for (const Job& job : env.sb.jobs()) {
    done.push_back(job.done_cycle);
    if (iterations_of(job) != 8) env.fail("a codeword ran other than 8 iterations");
  }
  std::sort(done.begin(), done.end());
  const double cycles = static_cast<double>(done.back() - done[warmup - 1]) / (words - warmup);
  const double rate = 4096.0 * 400e6 / cycles / 1e6;
  char text[160];
  std::snprintf(text, sizeof text, "soft path: %.1f cycles per codeword, %.1f MB/s of 4,096-byte sectors at 400 MHz",
                cycles, rate);
  env.note(text);
  if (cycles > 6553.0) env.fail("soft path slower than 6,553 cycles per codeword");
  env.check_statistics();
}

// ENCODER
static void test_encode(Env& env) {
  setup_default(env, false);
  const bgn::Code odd = random_code(env, 7, std::min(37, kZLargest), true);
  env.load_code(1, odd);
  env.enc.ready_chance = 0.5;
  env.dram.config.r_latency_max = 150;
  env.dram.config.ar_ready = 0.5;
  const int stray = env.raw_header(kOpEncode, env.take_tag(), 0, 2);
  const int no_code = env.raw_header(kOpEncode, env.take_tag(), 6, 0);
  for (int i = 0; i < 3; ++i) env.encode_job(0, env.take_tag());
  env.encode_job(1, env.take_tag());
  const int bad = env.encode_job(0, env.take_tag());
  env.dram.inject_read_error(env.sb.job(bad).buffer + std::min(1024, env.sb.job(bad).data_bytes / 2 / 32 * 32), 2);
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
static void measure_soft_share(Env& env, int words, int spacing, const char* label) {
  env.write_reg(stat_reg(kStatSoftCycles), 0);
  const uint64_t start = env.cycle();
  rated_stream(env, words, spacing, start);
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


// DIE TABLE WRITTEN AFTER DISPATCH
// The table is sampled when the job is dispatched, so a job that waits for its token keeps the
// old table for its first touch, and the next job takes the new one. The new table inverts every
// sign, so a decode that used it could not reach the sent codeword.
static void test_table_rewrite(Env& env) {
  soft_setup(env);
  const auto& code = setup_code(env);
  static const int8_t kInverted[10] = {-24, -12, -6, -2, 24, 12, 6, 2, -10, 10};
  env.token.withhold = true;
  const int waiting = targeted_job(env, 0, kGradedDie, kSoftOk);
  env.run_until([&] { return env.top->tok_req != 0; }, 20000, "a token request");
  env.live_budget = true;
  env.load_llr_table(kGradedDie, kInverted);
  env.live_budget = false;
  const int next = env.decode_job(0, env.take_tag(), true, light_channel(code, 60), kGradedDie);
  env.token.withhold = false;
  env.wait_job(waiting);
  env.wait_job(next);
  env.finish();
  env.check_statistics();
}

// KEPT WORDS
// A word drawn for an outcome is kept, so that it can be sent once to time a stage and again to be
// stopped in that stage. An idle instance with the grant given at once runs both copies alike.
struct Kept {
  int code = 0;
  int die = 0;
  Draw frame;
  bgn::Result expect;
};

static Kept keep_word(Env& env, int code, int die, int outcome) {
  const Recipe recipe = recipe_for(outcome);
  for (int attempt = 0; attempt < 400; ++attempt) {
    Kept word{code, die, draw(env, code, recipe), {}};
    word.expect = model_of(env, code, word.frame, die);
    if (outcome_of(word.frame.soft, word.expect) == outcome) return word;
  }
  env.fail(std::string("no word found for the outcome ") + kOutcomeNames[outcome]);
}

static int send_kept(Env& env, const Kept& word) {
  return env.decode_job_known(word.code, env.take_tag(), word.frame.soft, word.frame.hard, word.frame.soft_a,
                              word.frame.soft_b, word.die, word.expect);
}

// Edges from header acceptance to the first edge at which the stage has begun
static uint64_t stage_offset(Env& env, const Kept& word, const std::function<bool(const Job&)>& begun) {
  const int id = send_kept(env, word);
  env.run_until([&] { return env.sb.job(id).state == Job::kActive && begun(env.sb.job(id)); }, 400000,
                "the stage to begin");
  const uint64_t offset = env.cycle() - env.sb.job(id).accept_cycle;
  env.finish();
  return offset;
}

// The same word again, stopped by its cycle limit or an APB abort at the given offset
static void stop_kept(Env& env, const Kept& word, uint64_t offset, bool abort) {
  env.set_cycle_limit(abort ? 0 : static_cast<uint32_t>(offset));
  const int id = send_kept(env, word);
  if (abort) {
    env.sb.job(id).must_abort = true;
    env.run_until([&] { return env.sb.job(id).state == Job::kActive && env.cycle() >= env.sb.job(id).accept_cycle + offset; },
                  400000, "the abort point");
    env.apb_abort(env.sb.job(id).tag);
  } else {
    env.sb.job(id).must_timeout = true;
  }
  env.wait_job(id);
  env.set_cycle_limit(0);
  env.finish();
  if (env.sb.job(id).path_seen != bgn::kPathSoft) env.fail("the stop was not reported by the soft path");
}

// SMALL CODES AND SOFT STAGES
// Soft, fallback and encode jobs on three-column codes at Z = 32 and Z = 48, then soft and
// fallback words on the default code stopped while waiting for the token, while decoding and
// after their first write burst.
static void test_small_codes(Env& env) {
  soft_setup(env);
  env.load_code(1, random_code(env, 3, 32, false));
  env.load_code(2, random_code(env, 3, 48, true));
  const std::vector<int> outcomes = {kSoftClean, kSoftOk, kFastOk};
  for (int c = 1; c <= 2; ++c) {
    outcome_sweep(env, c, kGradedDie, outcomes, 2, 0.5);
    if (env.encoder) env.encode_job(c, env.take_tag());
  }
  env.finish();
  for (int c = 1; c <= 2; ++c) expect_outcomes(env, c, outcomes);

  // Write data at 3% keeps the 135 beats of a default codeword going long after the first burst
  env.dram.config.w_ready = 0.03;
  const auto writing = [](const Job& job) { return job.bursts_issued > 0; };
  const Kept fallback = keep_word(env, 0, kGradedDie, kFallbackOk);
  uint64_t offset = stage_offset(env, fallback, writing);
  stop_kept(env, fallback, offset + 2, false);
  const Kept soft = keep_word(env, 0, kGradedDie, kSoftOk);
  offset = stage_offset(env, soft, writing);
  stop_kept(env, soft, offset + 2, false);
  stop_kept(env, soft, offset + 2, true);
  env.dram.config.w_ready = 1.0;

  // Decoding, some hundred edges after the grant
  const auto granted = [&env](const Job&) { return env.top->tok_gnt != 0; };
  const Kept failing = keep_word(env, 0, kGradedDie, kFallbackFail);
  offset = stage_offset(env, failing, granted);
  stop_kept(env, failing, offset + 300, false);
  stop_kept(env, failing, offset + 300, true);

  // Waiting for a withheld grant
  env.token.withhold = true;
  const auto requested = [&env](const Job&) { return env.top->tok_req != 0; };
  env.set_cycle_limit(0);
  const int first = send_kept(env, failing);
  env.run_until([&] { return env.sb.job(first).state == Job::kActive && requested(env.sb.job(first)); }, 400000,
                "the token request");
  offset = env.cycle() - env.sb.job(first).accept_cycle;
  env.sb.job(first).must_abort = true;
  env.apb_abort(env.sb.job(first).tag);
  env.wait_job(first);
  env.token.withhold = false;
  env.finish();
  env.token.withhold = true;
  env.set_cycle_limit(static_cast<uint32_t>(offset + 100));
  const int second = send_kept(env, failing);
  env.sb.job(second).must_timeout = true;
  env.wait_job(second);
  env.set_cycle_limit(0);
  env.token.withhold = false;
  env.finish();
  env.check_statistics();
}

// WRITE QUEUE FULL AT THE END OF A CRC PASS
// With AWREADY low, a zero-iteration soft word holds the DRAM stage. A fast word with data then
// waits for it in the two-entry write queue, with a fast failure behind it, so the queue is full
// when the next fast word with data ends its CRC pass. The output path holds that word until
// AWREADY returns. The test reads the case from the probe bound into bgn_top, since no port shows it.
static void test_write_queue_full(Env& env) {
  soft_setup(env);
  env.set_ctrl(false, false);
  auto held = std::make_shared<uint64_t>(0);
  env.monitors.push_back([&env, held] {
    *held += env.top->rootp->bgn_top__DOT__u_tb_top_probe__DOT__crc_held_seen;
  });

  env.dram.config.aw_ready = 0.0;
  targeted_job(env, 0, kGradedDie, kSoftClean);
  env.run_until([&] { return env.top->m_axi_awvalid != 0; }, 20000, "the soft word's first write address");
  targeted_job(env, 0, kGradedDie, kFastOk);
  targeted_job(env, 0, kGradedDie, kFastFail);
  const int last = targeted_job(env, 0, kGradedDie, kFastOk);
  env.run_until([&] { return *held != 0; }, 40000, "a word held at the end of its CRC pass");
  env.run(100);
  if (env.sb.job(last).state == Job::kDone) env.fail("the held word completed while AWREADY was low");
  env.dram.config.aw_ready = 1.0;
  env.finish();

  char text[80];
  std::snprintf(text, sizeof text, "word held at the end of its CRC pass for %llu cycles",
                static_cast<unsigned long long>(*held));
  env.note(text);
  env.check_statistics();
}

// FALLBACKS BEHIND A SOFT WORD TURNING READY
// The fast results of the fallbacks wait behind the CRC pass of a default-code word, and the
// output path then hands them to the soft queue one after the other. The soft word's last beat is
// held and let go at an edge swept around the first hand-over, so that the soft word turns ready
// in the cycle of one hand-over with the next one a cycle later. The fallbacks and the soft word
// use a small code, so that their frames and decodes are short.
struct HeldBeat {
  int job = -1;        // soft word whose last beat is held
  bool held = false;
  uint64_t taken = 0;  // edge at which the last beat was taken
};

static void hold_last_beat(Env& env, const std::shared_ptr<HeldBeat>& beat) {
  env.monitors.push_back([&env, beat] {
    if (beat->job < 0) return;
    const Job& job = env.sb.job(beat->job);
    if (!beat->held && job.state == Job::kActive && !job.loaded &&
        env.cmd.beat_in_frame() == static_cast<size_t>(job.data_beats)) {
      env.cmd.hold = true;
      beat->held = true;
    }
    if (beat->held && job.loaded && !beat->taken) beat->taken = env.cycle();
  });
}

// The soft engine's enable rises in the cycle the soft queue first offers a job to the idle engine
static void watch_soft_enable(Env& env, const std::shared_ptr<uint64_t>& rise) {
  auto last = std::make_shared<bool>(false);
  env.monitors.push_back([&env, rise, last] {
    const bool on = clock_enable(*env.top, kEngineSoft);
    if (on && !*last) *rise = env.cycle();
    *last = on;
  });
}

struct OrderWords {
  Kept fast_word;  // default code, decodes on the fast path and writes its data
  std::vector<Kept> fallbacks;
  Kept soft;
};

static uint64_t last_beat_edge(Env& env, int id) {
  env.run_until([&] { return env.sb.job(id).loaded; }, 20000, "the last beat of a frame");
  return env.cycle() - 1;
}

// Lets the held last beat go, so that it is taken at the given edge
static void release_at(Env& env, const HeldBeat& beat, uint64_t last_beat) {
  env.run_until([&] { return beat.held; }, 20000, "the soft word's last beat");
  if (env.cycle() >= last_beat) env.fail("the soft word reached its last beat after the planned edge");
  while (env.cycle() < last_beat) {
    if (env.cycle() + 1 == last_beat) env.cmd.hold = false;
    env.tick();
  }
}

// Edges from the fast word's last beat to the soft engine's enable, with one fallback behind it
static int handover_delay(Env& env, const OrderWords& words, const uint64_t& enable_rise) {
  const int fast_word = send_kept(env, words.fast_word);
  send_kept(env, words.fallbacks[0]);
  const uint64_t loaded = last_beat_edge(env, fast_word);
  env.run_until([&] { return enable_rise > loaded; }, 20000, "the fallback's hand-over");
  env.finish();
  return static_cast<int>(enable_rise - loaded);
}

// Edges from the last beat of the soft word, sent alone, to the soft engine's enable
static int ready_delay(Env& env, const OrderWords& words, const uint64_t& enable_rise, HeldBeat& beat) {
  beat = HeldBeat();
  beat.job = send_kept(env, words.soft);
  env.run_until([&] { return beat.held; }, 20000, "the soft word's last beat");
  const uint64_t last_beat = env.cycle() + 60;
  release_at(env, beat, last_beat);
  env.run_until([&] { return enable_rise >= last_beat; }, 20000, "the soft word's entry into the soft queue");
  env.finish();
  if (beat.taken != last_beat) env.fail("the soft word's last beat was not taken at the planned edge");
  beat.job = -1;
  return static_cast<int>(enable_rise - last_beat);
}

// One round: the fast word, the fallbacks and the soft word, whose last beat is taken at the given
// edge after the fast word's last beat. Returns the fallbacks that completed ahead of the soft word.
//
// With permuted pages a blocker soft word holds three pages, waiting for a withheld grant, while
// the fast word and the first fallback take theirs. It is then aborted, and the later fallbacks and
// the soft word take the pages it freed, so that the pages of the fallbacks are not in the order
// of their headers when two of them wait for the soft queue in one cycle.
static int order_round(Env& env, const OrderWords& words, int fallbacks, bool permuted, int edge, HeldBeat& beat,
                       int& on_soft_path) {
  beat = HeldBeat();
  int blocker = -1;
  if (permuted) {
    env.token.withhold = true;
    blocker = send_kept(env, words.soft);
    env.run_until([&] { return env.top->tok_req != 0; }, 20000, "the blocker's token request");
  }
  const int fast_word = send_kept(env, words.fast_word);
  std::vector<int> ids = {send_kept(env, words.fallbacks[0])};
  const uint64_t loaded = last_beat_edge(env, fast_word);
  if (permuted) {
    env.run_until([&] { return env.sb.job(ids[0]).state == Job::kActive; }, 20000, "the first fallback's header");
    env.sb.job(blocker).must_abort = true;
    env.sb.job(blocker).abort_path = bgn::kPathSoft;
    env.apb_abort(env.sb.job(blocker).tag);
    env.wait_job(blocker);
    env.token.withhold = false;
  }
  for (int f = 1; f < fallbacks; ++f) ids.push_back(send_kept(env, words.fallbacks[f]));
  beat.job = send_kept(env, words.soft);

  const uint64_t last_beat = loaded + edge;
  release_at(env, beat, last_beat);
  env.finish();
  if (beat.taken != last_beat) env.fail("the soft word's last beat was not taken at the planned edge");

  const Job& soft = env.sb.job(beat.job);
  int ahead = 0;
  for (int id : ids) {
    const Job& job = env.sb.job(id);
    on_soft_path += job.path_seen == bgn::kPathSoft;
    ahead += job.done_cycle < soft.done_cycle;
  }
  beat.job = -1;
  return ahead;
}

static void test_fallback_order(Env& env) {
  soft_setup(env);
  env.load_code(1, random_code(env, 8, 32, false));
  env.set_hdd_iter(1);
  env.set_ems_iter(1);
  auto beat = std::make_shared<HeldBeat>();
  hold_last_beat(env, beat);
  auto enable_rise = std::make_shared<uint64_t>(0);
  watch_soft_enable(env, enable_rise);

  // The fallbacks and the soft word write nothing, so the soft path returns them in decode order
  OrderWords words{keep_word(env, 0, kGradedDie, kFastOk), {}, keep_word(env, 1, kGradedDie, kSoftFail)};
  for (int f = 0; f < 3; ++f) words.fallbacks.push_back(keep_word(env, 1, kGradedDie, kFallbackFail));

  // The first hand-over and the soft word's entry meet where either would start the soft engine
  const int to_handover = handover_delay(env, words, *enable_rise);
  const int to_entry = ready_delay(env, words, *enable_rise, *beat);
  const int center = to_handover - to_entry;
  char text[200];
  std::snprintf(text, sizeof text,
                "a fallback starts the soft engine %d edges after the fast word's last beat and the soft word %d "
                "after its own, so the sweep centres on the soft word's last beat %d edges after the fast word's",
                to_handover, to_entry, center);
  env.note(text);

  // The sweep runs on past its window until the soft word falls behind every fallback
  const int window = 10;
  const int reach = 64;
  const struct {
    bool permuted;
    int fallbacks;
  } passes[] = {{true, 2}, {true, 3}, {false, 3}};
  int offsets = 0;
  int sent = 0;
  int on_soft_path = 0;
  for (const auto& pass : passes) {
    const char all = static_cast<char>('0' + pass.fallbacks);
    std::string order;
    int offset = -window;
    for (; offset <= window || (offset <= reach && order.back() != all); ++offset) {
      order += static_cast<char>(
          '0' + order_round(env, words, pass.fallbacks, pass.permuted, center + offset, *beat, on_soft_path));
      sent += pass.fallbacks;
      ++offsets;
    }
    std::snprintf(text, sizeof text, "%s pages, %d fallbacks, those ahead of the soft word at offsets %+d to %+d: %s",
                  pass.permuted ? "permuted" : "ordered", pass.fallbacks, -window, offset - 1, order.c_str());
    env.note(text);
    if (order.find('0') == std::string::npos) env.fail("the soft word never completed ahead of every fallback");
    if (order.back() != all) env.fail("the soft word never completed behind every fallback");
  }
  env.monitors.clear();

  std::snprintf(text, sizeof text, "%d offsets run, %d of %d fallbacks completed on the soft path", offsets,
                on_soft_path, sent);
  env.note(text);
  if (on_soft_path != sent) env.fail("a fallback did not complete on the soft path");
  env.check_statistics();
}

void register_soft(std::vector<TestInfo>& tests) {
  tests.push_back({"power_share", "power", {"seed_rated_stream"}, test_power_share});
  tests.push_back({"encode", "encode", {"seed_encode_stream"}, test_encode});
  tests.push_back({"soft_decode", "soft", {"seed_soft_reads"}, test_soft_decode});
  tests.push_back({"fallback", "soft", {"seed_fast_fails"}, test_fallback});
  tests.push_back({"soft_odd_codes", "soft", {"seed_odd_soft"}, test_soft_odd_codes});
  tests.push_back({"first_touch", "soft", {"seed_first_touch"}, test_first_touch});
  tests.push_back({"token_withheld", "soft", {"seed_no_budget"}, test_token_withheld});
  tests.push_back({"soft_abort", "soft", {"seed_abort_mid_layer"}, test_soft_abort});
  tests.push_back({"abort_overlap", "soft", {"seed_abort_overlap"}, test_abort_overlap});
  tests.push_back({"soft_timeout", "soft", {"seed_soft_limit"}, test_soft_timeout});
  tests.push_back({"early_stop_layer0", "soft", {"seed_layer_boundary"}, test_early_stop_layer0});
  tests.push_back({"early_stop_each_layer", "soft", {"seed_stop_walk", "seed_stop_mix"}, test_early_stop_each_layer});
  tests.push_back({"demap_ties", "soft", {"seed_tied_levels"}, test_demap_ties});
  tests.push_back({"table_rewrite", "soft", {"seed_table_after_dispatch"}, test_table_rewrite});
  tests.push_back({"small_codes", "soft", {"seed_small_soft"}, test_small_codes});
  tests.push_back({"write_queue_full", "soft", {"seed_held_write_address"}, test_write_queue_full});
  tests.push_back({"fallback_order", "soft", {"seed_fallback_behind_soft"}, test_fallback_order});
  tests.push_back({"perf_soft", "perf_soft", {"seed_soft_stream"}, perf_soft});
}

}  // namespace tb
