#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <string>

#include "tb_tests.h"

namespace tb {

static void expect_status(Env& env, int id, int status, const char* what) {
  const Job& job = env.sb.job(id);
  if (job.state != Job::kDone || job.status_seen != status) {
    char text[160];
    std::snprintf(text, sizeof text, "%s: job %d completed %s, expected %s", what, id,
                  job.state == Job::kDone ? status_name(job.status_seen) : "nothing", status_name(status));
    env.fail(text);
  }
}

static void expect_cover(Env& env, const char* bin, const char* why) {
  const auto found = env.coverage.bins().find(bin);
  if (found == env.coverage.bins().end() || !found->second)
    env.fail(std::string("cover bin ") + bin + " not reached: " + why);
}

// Draws words at error rates spread evenly in log from ber_low to ber_high until the model's
// result is the wanted one, then queues the word.
static int wanted_job(Env& env, int code, bool soft, int die, double ber_low, double ber_high, double weak,
                      const std::function<bool(const bgn::Result&)>& wanted, const char* what) {
  int seen[12] = {};
  for (int attempt = 0; attempt < 300; ++attempt) {
    const auto sent = env.codeword_plane(code, env.random_sector(code));
    auto hard = sent;
    Channel channel;
    if (ber_low > 0.0)
      channel.ber = std::exp(std::uniform_real_distribution<double>(std::log(ber_low), std::log(ber_high))(env.rng));
    env.apply_channel(code, hard, channel);
    std::vector<uint8_t> soft_a, soft_b;
    if (soft) env.make_soft_planes(code, sent, hard, weak, soft_a, soft_b);
    bgn::Result expect = bgn::decode_job(env.code(code), env.regs, soft, hard, soft ? &soft_a : nullptr,
                                         soft ? &soft_b : nullptr, env.soft_engine, die);
    if (wanted(expect))
      return env.decode_job_known(code, env.take_tag(), soft, std::move(hard), std::move(soft_a), std::move(soft_b),
                                  die, std::move(expect));
    ++seen[expect.status % 12];
  }
  std::string counts;
  for (int status = 0; status < 12; ++status)
    if (seen[status]) counts += std::string(" ") + status_name(status) + " " + std::to_string(seen[status]);
  env.fail(std::string("no word found for ") + what + ", the model gave" + counts);
}

static bool decoded_soft(const bgn::Result& r) {
  return r.status == bgn::kStOkSoft && r.path == bgn::kPathSoft && r.iterations > 0;
}
static bool decoded_fast(const bgn::Result& r) { return r.status == bgn::kStOkFast && r.iterations > 0; }

// Holds the command stream in the middle of a frame and aborts its job over APB. The frame is
// still loading, so the job must end ABORTED on the parser path.
static void abort_held_frame(Env& env, int id, int cycles_before, int cycles_after) {
  env.cmd.hold = true;
  env.run(cycles_before);
  env.apb_abort(env.sb.job(id).tag);
  env.sb.job(id).must_abort = true;
  env.sb.job(id).abort_path = bgn::kPathParser;
  env.run(cycles_after);
  env.cmd.hold = false;
  env.wait_job(id);
}

// ENCODE JOBS STOPPED BEFORE THEIR READS
// The first encode job's read address is held off, so no job behind it can issue a read. One job
// of the line is stopped there, by an abort or by its cycle limit, and must complete once, with no
// read and no frame. The others encode normally once the reads flow again, and so does a job on
// another tag.
enum class Stop { kHeader, kApb, kLimit };

// Returns what the stopped job did against the rule, empty when it kept it
static std::string stop_in_line(Env& env, int length, int target, Stop how, int delay) {
  env.dram.config.ar_ready = 0.0;
  const uint64_t bursts = env.dram.read_bursts;
  std::vector<int> line;
  line.push_back(env.encode_job(0, env.take_tag()));
  env.run_until([&] { return env.sb.job(line[0]).state == Job::kActive && env.top->m_axi_arvalid; }, 4000,
                "the first encode job's read address");
  for (int k = 1; k < length; ++k) {
    if (k == target && how == Stop::kLimit) env.set_cycle_limit(static_cast<uint32_t>(delay));
    line.push_back(env.encode_job(0, env.take_tag()));
    env.run_until([&] { return env.sb.job(line[k]).state == Job::kActive; }, 4000, "the encode header");
    if (k == target && how == Stop::kLimit) env.set_cycle_limit(0);
  }
  // The scoreboard's job list grows with every frame, so the stopped job is looked up by its id
  const int id = line[target];
  const int tag = env.sb.job(id).tag;
  env.sb.job(id).must_abort = how != Stop::kLimit;
  env.sb.job(id).must_timeout = how == Stop::kLimit;
  if (how != Stop::kLimit) {
    env.run_until([&] { return env.cycle() >= env.sb.job(id).accept_cycle + delay; }, 4000, "the abort point");
    if (how == Stop::kHeader) env.abort_header(tag);
    if (how == Stop::kApb) env.apb_abort(tag);
  }
  env.run(delay + 300);
  if (env.dram.read_bursts != bursts) env.fail("a read burst was accepted while ARREADY was held low");
  env.dram.config.ar_ready = 1.0;
  for (int job_id : line) env.wait_job(job_id);

  expect_status(env, id, how == Stop::kLimit ? bgn::kStTimeout : bgn::kStAborted, "stopped encode job");
  for (int other_id : line)
    if (other_id != id) expect_status(env, other_id, bgn::kStOkEncode, "encode job beside the stopped one");
  const int reuse = env.encode_job(0, tag);
  const int other = env.encode_job(0, env.take_tag());
  env.wait_job(reuse);
  env.wait_job(other);
  expect_status(env, reuse, bgn::kStOkEncode, "encode job on the stopped tag");
  expect_status(env, other, bgn::kStOkEncode, "encode job on another tag");

  const Job& stopped = env.sb.job(id);
  if (!stopped.reads_issued && !stopped.enc_frame) return "";
  char text[160];
  std::snprintf(text, sizeof text,
                "job %d of %d stopped %d edges after its header with no read on the port: %d read bursts, %s", target + 1, length, delay, stopped.reads_issued,
                stopped.enc_frame ? (stopped.enc_bad ? "bad frame" : "good frame") : "no frame");
  return text;
}

// The last of six, beyond the jobs that the encoder takes in ahead of the held one
static void test_encode_stop_queued(Env& env) {
  need_encoder(env);
  setup_default(env, false);
  for (Stop how : {Stop::kHeader, Stop::kApb, Stop::kLimit}) {
    const std::string broken = stop_in_line(env, 6, 5, how, 64);
    if (!broken.empty()) env.fail(broken);
  }
  env.finish();
  expect_cover(env, "stop.timeout.encode.before_read", "no read issued before the limit");
  env.check_statistics();
}

// The second job, which the encoder may have taken in, stopped from 0 to 300 edges after its header
static void stop_taken_in(Env& env, Stop how) {
  need_encoder(env);
  setup_default(env, false);
  std::string broken;
  int count = 0, tries = 0;
  for (int delay = how == Stop::kLimit ? 1 : 0; delay <= 300; delay += 20, ++tries) {
    const std::string result = stop_in_line(env, 2, 1, how, delay);
    if (!result.empty()) {
      env.note(result);
      if (!count++) broken = result;
    }
  }
  env.finish();
  env.check_statistics();
  if (count)
    env.fail(std::to_string(count) + " of " + std::to_string(tries) + " stops broke the rule, first: " + broken);
}

static void test_encode_abort_taken_in(Env& env) { stop_taken_in(env, Stop::kHeader); }
static void test_encode_timeout_taken_in(Env& env) { stop_taken_in(env, Stop::kLimit); }

// ENCODE JOB STOPPED LATE, READ ERRORS AND A WIDE CODE
static void test_encode_stop_late(Env& env) {
  need_encoder(env);
  setup_default(env, false);
  const auto& code = setup_code(env);
  const int frame_beats = (code.n() * 6 + 255) / 256;

  // Aborted while reading slow read data: a full frame marked bad, then ABORTED
  env.dram.config.r_latency_max = 200;
  env.dram.config.r_gap = 0.8;
  for (int by_apb = 0; by_apb < 2; ++by_apb) {
    const int id = env.encode_job(0, env.take_tag());
    env.run_until([&] { return env.sb.job(id).reads_issued > 0; }, 4000, "the first read burst");
    env.run(env.uniform(5, 60));
    if (by_apb)
      env.apb_abort(env.sb.job(id).tag);
    else
      env.abort_header(env.sb.job(id).tag);
    env.sb.job(id).must_abort = true;
    env.wait_job(id);
    if (!env.sb.job(id).enc_frame || !env.sb.job(id).enc_bad) env.fail("aborted encode job sent no bad frame");
  }
  env.dram.config.r_latency_max = 0;
  env.dram.config.r_gap = 0.0;

  // Abort with the last beat already offered: the frame stays good and the job completes OK_ENCODE
  uint64_t beats_taken = 0;
  env.monitors.push_back([&] {
    if (env.top->m_enc_tvalid && env.top->m_enc_tready && ++beats_taken == static_cast<uint64_t>(frame_beats) - 1)
      env.enc.ready_chance = 0.0;
  });
  const int last = env.encode_job(0, env.take_tag());
  env.run_until([&] { return env.top->m_enc_tvalid && env.top->m_enc_tlast; }, 4000, "the last encoder beat");
  env.abort_header(env.sb.job(last).tag);
  env.run_until([&] { return env.cmd.idle(); }, 200, "the abort header");
  env.run(30);
  if (env.sb.job(last).state == Job::kDone) env.fail("encode job completed before its last beat was taken");
  env.enc.ready_chance = 1.0;
  env.wait_job(last);
  env.monitors.clear();
  expect_status(env, last, bgn::kStOkEncode, "abort with the last beat offered");
  if (env.sb.job(last).enc_bad) env.fail("frame marked bad by an abort that came after its last beat");

  // Encode frames with stray data beats, stopped while the beats load, end as any frame that is
  // still loading: ABORTED or TIMEOUT on the parser path
  int stray = env.raw_header(kOpEncode, env.take_tag(), 0, 300);
  env.run_until([&] { return env.sb.job(stray).state == Job::kActive && env.cmd.beat_in_frame() >= 100; }, 4000,
                "beat 100 of the stray frame");
  abort_held_frame(env, stray, 10, 20);
  env.set_cycle_limit(60);
  stray = env.raw_header(kOpEncode, env.take_tag(), 0, 300);
  env.sb.job(stray).must_timeout = true;
  env.sb.job(stray).abort_path = bgn::kPathParser;
  env.run_until([&] { return env.sb.job(stray).state != Job::kBuilt; }, 4000, "the stray header");
  env.set_cycle_limit(0);
  env.wait_job(stray);

  // DECERR on a read, then a 36-column code
  const int bad = env.encode_job(0, env.take_tag());
  env.dram.inject_read_error(env.sb.job(bad).buffer + 2048, 3);
  env.load_code(1, random_code(env, 36, 150, true));
  const int wide = env.encode_job(1, env.take_tag());
  const int clean = env.encode_job(0, env.take_tag());
  env.finish();
  expect_status(env, bad, bgn::kStDmaError, "encode job with a DECERR read");
  if (!env.sb.job(bad).enc_bad) env.fail("DECERR read did not mark the frame bad");
  expect_status(env, wide, bgn::kStOkEncode, "encode job on 36 columns");
  expect_status(env, clean, bgn::kStOkEncode, "encode job after the error");
  env.check_statistics();
}

// DIE TABLE ENTRY OF -32 IN A SOFT DECODE
// The strong-one levels are written as -32, which is stored as -31 and is the largest cost a read
// bit can give. Soft jobs read through them must match the model bit for bit.
static void test_soft_table_floor(Env& env) {
  need_soft_engine(env);
  setup_default(env, false);
  const int die = 6;
  static const int8_t kFloor[10] = {31, 12, 6, 2, -32, -32, -6, -2, 10, -10};
  env.load_llr_table(die, kFloor);
  for (int k : {4, 5}) {
    const uint32_t stored = env.read_reg(llr_reg(die, k));
    if (stored != 0x21) {
      char text[96];
      std::snprintf(text, sizeof text, "LLR entry %d written as -32 reads 0x%02x, expected 0x21", k, stored);
      env.fail(text);
    }
  }
  if (env.regs.llr[die][4] != -31) env.fail("the model table does not hold -31");

  std::vector<int> ids;
  ids.push_back(wanted_job(env, 0, true, die, 0.001, 0.003, 0.1, decoded_soft, "a soft decode with the -32 table"));
  ids.push_back(wanted_job(env, 0, true, die, 0.0012, 0.002, 0.15, decoded_soft, "a soft decode with the -32 table"));
  ids.push_back(wanted_job(env, 0, true, die, 0.0, 0.0, 0.1,
                           [](const bgn::Result& r) { return r.status == bgn::kStOkSoft && r.iterations == 0; },
                           "a clean soft word"));
  env.finish();

  // Every word must have read bits through the -31 entries
  for (int id : ids) {
    const Job& job = env.sb.job(id);
    const auto llrs = bgn::job_bit_llrs(env.code(0), env.regs, die, true, job.hard, &job.soft_a, &job.soft_b);
    int strongest = 0;
    for (const auto& symbol : llrs)
      for (int8_t bit : symbol) strongest += bit == -31;
    if (!strongest) env.fail("no bit of a soft word read through the -31 entries");
    expect_status(env, id, bgn::kStOkSoft, "soft job on the -32 table");
  }
  env.check_statistics();
}

// FULL PARITY BLOCK WITH LOOP SHIFT 0
// With d = 0 the parity loop has length 1, so the block is invertible exactly when g is not 1.
static bgn::Code loop_zero_code(Env& env, int nb, int z, bool invertible) {
  bgn::Code code = random_code(env, nb, z, true);
  bgn::Entry& a = code.e[0][nb - 2];
  bgn::Entry& b = code.e[0][nb - 1];
  const bgn::Entry& c = code.e[1][nb - 2];
  const bgn::Entry& e = code.e[1][nb - 1];
  b.shift = static_cast<uint16_t>(((a.shift + e.shift - c.shift) % z + z) % z);
  for (int coef = env.uniform(1, 63), tries = 0; tries < 63; coef = coef % 63 + 1, ++tries) {
    b.coef = static_cast<uint8_t>(coef);
    if ((bgn::parity_loop(code).g != 1) == invertible) break;
  }
  const bgn::ParityLoop loop = bgn::parity_loop(code);
  if (loop.d != 0 || loop.length != 1 || (loop.g != 1) != invertible)
    env.fail("could not build a full-parity code with d = 0");
  const int want = invertible ? bgn::kLoadOk : bgn::kLoadNotInvertible;
  if (bgn::check_code_reason(code) != want) env.fail("the model's loader rules disagree with the d = 0 code");
  return code;
}

static void test_full_parity_loop_zero(Env& env) {
  need_soft_engine(env);
  need_encoder(env);
  setup_default(env, false);
  static const int8_t kGraded[10] = {24, 12, 6, 2, -24, -12, -6, -2, 10, -10};
  const int die = 2;
  env.load_llr_table(die, kGraded);

  // The loader refuses g = 1 and accepts the others, and CODE_ERROR follows a refused code
  if (env.load_code(3, loop_zero_code(env, 6, 64, false)) != bgn::kLoadNotInvertible)
    env.fail("a d = 0 code with g = 1 was not refused as not invertible");
  const int refused = env.raw_header(kOpEncode, env.take_tag(), 3, 0);
  env.load_code(1, loop_zero_code(env, 8, 64, true));
  env.load_code(2, loop_zero_code(env, 5, 45, true));

  std::vector<int> encodes;
  for (int c = 1; c <= 2; ++c) {
    encodes.push_back(env.encode_job(c, env.take_tag()));
    encodes.push_back(env.encode_job(c, env.take_tag()));
    wanted_job(env, c, false, 0, 0.001, 0.006, 0.0, decoded_fast, "a fast decode on the d = 0 code");
    wanted_job(env, c, true, die, 0.003, 0.03, 0.1, decoded_soft, "a soft decode on the d = 0 code");
    wanted_job(env, c, false, 0, 0.002, 0.02, 0.0,
               [](const bgn::Result& r) { return r.status == bgn::kStOkSoft && r.path == bgn::kPathSoft; },
               "a fallback on the d = 0 code");
  }
  env.finish();
  expect_status(env, refused, bgn::kStCodeError, "encode job on the refused code");

  // H c = 0 on every frame, which the scoreboard found equal to the model's codeword
  for (int id : encodes) {
    const Job& job = env.sb.job(id);
    expect_status(env, id, bgn::kStOkEncode, "encode job on the d = 0 code");
    if (!job.enc_frame || job.enc_bad) env.fail("encode job on the d = 0 code sent no good frame");
    const bgn::Code& code = env.code(job.code);
    const auto symbols = bgn::plane_to_symbols(code, job.enc_plane);
    if (!bgn::is_codeword(code, symbols)) env.fail("encoded word fails H c = 0");
    auto data = bgn::symbols_to_data(code, symbols);
    if (!bgn::data_crc_ok(data) || !std::equal(job.sector.begin(), job.sector.end(), data.begin()))
      env.fail("encoded word does not carry its sector and CRC");
  }

  // Loopback of the encoded words through the fast path
  std::vector<int> loops;
  for (int id : encodes) {
    const Job job = env.sb.job(id);
    loops.push_back(env.decode_job_from(job.code, env.take_tag(), false, job.enc_plane, {}, {}, 0, ~0ull, Shape()));
  }
  env.finish();
  for (int id : loops) {
    expect_status(env, id, bgn::kStOkFast, "loopback of an encoded word");
    if (env.sb.job(id).expect.iterations) env.fail("encoded word needs iterations in the model");
  }
  env.check_statistics();
}

// SOFT FRAMES STOPPED WHILE LOADING, AND WRITE ERRORS ON THE SOFT PATH
static void test_soft_stop_loading(Env& env) {
  need_soft_engine(env);
  setup_default(env, false);
  const auto& code = setup_code(env);

  // APB abort with the stream held in plane A
  int id = env.decode_job(0, env.take_tag(), true, light_channel(code, 4));
  env.run_until([&] { return env.cmd.beat_in_frame() >= 400; }, 4000, "beat 400 of the soft frame");
  abort_held_frame(env, id, 20, 40);

  // Cycle limit of 200 against a frame of 864 beats
  env.set_cycle_limit(200);
  id = env.decode_job(0, env.take_tag(), true, light_channel(code, 4));
  env.sb.job(id).must_timeout = true;
  env.sb.job(id).abort_path = bgn::kPathParser;
  env.run_until([&] { return env.sb.job(id).state != Job::kBuilt; }, 4000, "the soft header");
  env.set_cycle_limit(0);
  env.wait_job(id);

  // Clean soft words, one written with SLVERR
  const int clean = wanted_job(env, 0, true, 0, 0.0, 0.0, 0.1,
                               [](const bgn::Result& r) { return r.status == bgn::kStOkSoft && r.iterations == 0; },
                               "a clean soft word");
  const int soft_error = wanted_job(env, 0, true, 0, 0.0, 0.0, 0.1,
                                    [](const bgn::Result& r) { return r.status == bgn::kStOkSoft; },
                                    "a clean soft word");
  env.dram.inject_write_error(env.sb.job(soft_error).buffer + 1024, 2);

  // A fallback that decodes, written with DECERR
  const int fallback_error = wanted_job(env, 0, false, 0, 0.001, 0.003, 0.0,
                                        [](const bgn::Result& r) { return r.status == bgn::kStOkSoft; },
                                        "a fallback that decodes");
  env.dram.inject_write_error(env.sb.job(fallback_error).buffer + 3000, 3);
  env.finish();
  expect_status(env, clean, bgn::kStOkSoft, "clean soft word");
  expect_status(env, soft_error, bgn::kStDmaError, "soft word written with SLVERR");
  expect_status(env, fallback_error, bgn::kStDmaError, "fallback written with DECERR");
  if (env.sb.job(soft_error).path_seen != bgn::kPathSoft || env.sb.job(fallback_error).path_seen != bgn::kPathSoft)
    env.fail("DMA_ERROR of a soft-path job not on the soft path");
  env.check_statistics();
}

// SHORT SOFT-PATH OUTCOMES
// Every soft-path outcome cell with words that end at once or after one EMS iteration.
static std::vector<uint8_t> wrong_codeword(Env& env, int code) {
  const bgn::Code& c = env.code(code);
  std::vector<uint8_t> data = env.random_sector(code);
  const uint32_t crc = bgn::crc32c(data);
  for (int b = 0; b < 4; ++b) data.push_back(static_cast<uint8_t>(crc >> (8 * b)));
  data[env.uniform(0, static_cast<int>(data.size()) - 5)] ^= static_cast<uint8_t>(1 << env.uniform(0, 7));
  return bgn::symbols_to_plane(bgn::encode_symbols(c, bgn::data_to_symbols(c, data)));
}

static void test_soft_short_outcomes(Env& env) {
  need_soft_engine(env);
  setup_default(env, false);
  env.set_ems_iter(1);
  const auto& code = setup_code(env);
  const int beats = (code.n() * 6 + 127) / 128;
  const std::vector<uint8_t> none(bgn::plane_bytes(code), 0);

  // Parser outcomes of soft frames
  const int no_code = env.raw_header(kOpDecodeSoft, env.take_tag(), 5, 3 * beats);
  const int short_frame = env.raw_header(kOpDecodeSoft, env.take_tag(), 0, 3 * beats - 1);

  // Erased, and wrong codewords read clean as soft and as hard jobs
  Channel erased;
  erased.erased = true;
  const int soft_erased = env.decode_job(0, env.take_tag(), true, erased);
  const auto wrong = wrong_codeword(env, 0);
  const int soft_wrong = env.decode_job_from(0, env.take_tag(), true, wrong, none, none, 0, ~0ull, Shape());
  const int hard_wrong = env.decode_job_from(0, env.take_tag(), false, wrong, {}, {}, 0, ~0ull, Shape());

  // One EMS iteration leaves a noisy soft word UNCORRECTABLE and a noisy fallback REREAD
  const int soft_fail = wanted_job(env, 0, true, 0, 0.004, 0.01, 0.3,
                                   [](const bgn::Result& r) {
                                     return r.status == bgn::kStUncorrectable && !r.crc_flag;
                                   },
                                   "a soft word that one iteration leaves undecoded");
  const int reread = wanted_job(env, 0, false, 0, 0.004, 0.01, 0.0,
                                [](const bgn::Result& r) {
                                  return r.status == bgn::kStReread && r.path == bgn::kPathSoft;
                                },
                                "a fallback that one iteration leaves undecoded");
  env.finish();
  env.set_ems_iter(8);

  struct Want {
    int id, status, path, crc, iterations;
    const char* what;
  };
  const Want wants[] = {{no_code, bgn::kStCodeError, bgn::kPathParser, 0, 0, "soft frame on an invalid code"},
                        {short_frame, bgn::kStLengthError, bgn::kPathParser, 0, 0, "soft frame one beat short"},
                        {soft_erased, bgn::kStErased, bgn::kPathSoft, 0, 0, "erased soft page"},
                        {soft_wrong, bgn::kStUncorrectable, bgn::kPathSoft, 1, 0, "wrong codeword as a soft job"},
                        {hard_wrong, bgn::kStUncorrectable, bgn::kPathSoft, 1, 0, "wrong codeword as a hard job"},
                        {soft_fail, bgn::kStUncorrectable, bgn::kPathSoft, 0, 1, "noisy soft word"},
                        {reread, bgn::kStReread, bgn::kPathSoft, 0, 1, "noisy fallback"}};
  for (const Want& want : wants) {
    const Job& job = env.sb.job(want.id);
    const int crc = (job.completion >> 14) & 1;
    const int iterations = (job.completion >> 16) & 31;
    expect_status(env, want.id, want.status, want.what);
    if (job.path_seen != want.path || crc != want.crc || iterations != want.iterations) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: path %d, crc %d, %d iterations, expected path %d, crc %d, %d iterations",
                    want.what, job.path_seen, crc, iterations, want.path, want.crc, want.iterations);
      env.fail(text);
    }
  }
  env.check_statistics();
}

// EVENTS THAT MEET IN ONE CYCLE, AND A DEEP WRITE QUEUE
static void test_completion_races(Env& env) {
  setup_default(env, false);
  const auto& code = setup_code(env);

  // APB abort of a tag whose completion is queued: ignored, the completion leaves unchanged
  env.cpl.stall = true;
  int id = env.decodable_job(0, env.take_tag(), 3);
  env.run_until([&] { return env.top->m_cpl_tvalid != 0; }, 20000, "the stalled completion");
  env.apb_abort(env.sb.job(id).tag);
  env.run(20);
  env.cpl.stall = false;
  env.wait_job(id);
  expect_status(env, id, bgn::kStOkFast, "job with an abort after its completion was queued");

  // A header for the tag offered in the cycle its completion is accepted is a duplicate
  env.cpl.stall = true;
  id = env.decodable_job(0, env.take_tag(), 3);
  env.run_until([&] { return env.top->m_cpl_tvalid != 0; }, 20000, "the stalled completion");
  env.cmd.hold = true;
  const int duplicate = env.decode_job(0, env.sb.job(id).tag, false, Channel());
  env.run(10);
  env.cmd.hold = false;
  env.cpl.stall = false;
  env.wait_job(id);
  env.run_until([&] { return env.sb.job(duplicate).state != Job::kBuilt; }, 200, "the header");
  if (env.sb.job(duplicate).state != Job::kDuplicate || env.cmd.last_header_cycle != env.sb.job(id).done_cycle)
    env.fail("header offered with the completion was not taken in that cycle as a duplicate");
  expect_cover(env, "event.duplicate_at_completion", "header and completion in one cycle");

  // Write responses up to 1,500 cycles late under clean words back to back
  env.dram.config.b_latency_max = 1500;
  for (int i = 0; i < 4; ++i) env.decode_job(0, env.take_tag(), false, Channel());
  env.wait_idle();
  if (env.dram.max_writes_outstanding < kAxiOutstanding) {
    char text[96];
    std::snprintf(text, sizeof text, "at most %d write bursts outstanding under late responses",
                  env.dram.max_writes_outstanding);
    env.fail(text);
  }
  env.dram.config.b_latency_max = 0;

  // Write address held off for 300 cycles with write data ready
  env.dram.config.aw_ready = 0.0;
  id = env.decodable_job(0, env.take_tag(), 3);
  env.run_until([&] { return env.top->m_axi_awvalid != 0; }, 20000, "the first write address");
  env.run(300);
  env.dram.config.aw_ready = 1.0;
  env.wait_job(id);
  env.decode_job(0, env.take_tag(), false, light_channel(code, 3));
  env.finish();
  env.check_statistics();
}

// STOPS AROUND THE LAST BEAT OF A FRAME
// A clean hard frame, sent at full rate, is aborted over APB or reaches its cycle limit at each
// edge from a few before its last beat to a few after, while the parser may still hold it.
static void test_stop_at_last_beat(Env& env) {
  setup_default(env, false);
  env.apb_master.idle_max = 0;
  const int beats = (setup_code(env).n() * 6 + 127) / 128;
  const auto plane = env.codeword_plane(0, env.random_sector(0));
  for (int offset = -6; offset <= 10; ++offset) {
    const int id = env.decode_job_from(0, env.take_tag(), false, plane, {}, {}, 0, ~0ull, Shape());
    env.run_until([&] { return env.sb.job(id).state == Job::kActive; }, 4000, "the header");
    const uint64_t last = env.sb.job(id).accept_cycle + beats;
    env.run_until([&] { return env.cycle() + 2 >= last + offset; }, 4000, "the abort point");
    env.apb_abort(env.sb.job(id).tag);

    // Three beats before the end the frame is still loading when the mark lands
    if (offset <= -3) {
      env.sb.job(id).must_abort = true;
      env.sb.job(id).abort_path = bgn::kPathParser;
    }
    env.wait_job(id);
  }
  for (int offset = -6; offset <= 40; offset += 2) {
    env.set_cycle_limit(static_cast<uint32_t>(beats + offset));
    const int id = env.decode_job_from(0, env.take_tag(), false, plane, {}, {}, 0, ~0ull, Shape());
    env.run_until([&] { return env.sb.job(id).state != Job::kBuilt; }, 4000, "the header");
    env.set_cycle_limit(0);
    env.wait_job(id);
  }
  env.apb_master.idle_max = 3;

  // Every job ended once, stopped or with the model's result, and the next one decodes
  int stopped = 0;
  for (const Job& job : env.sb.jobs())
    if (job.op == kOpDecodeHard) stopped += job.status_seen == bgn::kStAborted || job.status_seen == bgn::kStTimeout;
  if (!stopped) env.fail("no stop landed around the last beat");
  const int after = env.decode_job(0, env.take_tag(), false, light_channel(setup_code(env), 4));
  env.finish();
  expect_status(env, after, env.sb.job(after).expect.status, "job after the stops");
  env.check_statistics();
}

// TWO ABORTS OF ONE TAG
// The first abort that reaches an open tag marks it, and every later abort of the tag changes
// nothing and is counted in ABORT_IGN, also when an abort header and an APB abort of the open tag
// meet in one cycle. The target waits in the fast-path queue behind a decode of 16 iterations,
// so it stays marked and uncompleted while both aborts arrive.
static uint32_t ignored_aborts(Env& env) { return env.read_reg(stat_reg(kStatAbortIgn)); }

static int queued_target(Env& env) {
  env.decodable_job(0, env.take_tag(), 4);
  const int id = env.decodable_job(0, env.take_tag(), 4);
  env.run_until([&] { return env.sb.job(id).loaded; }, 4000, "the frame of the queued job");
  env.run(4);
  return id;
}

static void expect_one_ignored(Env& env, int id, uint32_t before, const char* what) {
  env.sb.job(id).must_abort = true;
  env.wait_job(id);
  expect_status(env, id, bgn::kStAborted, what);
  const uint32_t after = ignored_aborts(env);
  if (after != before + 1) {
    char text[160];
    std::snprintf(text, sizeof text, "%s: ABORT_IGN rose by %u, expected 1", what, after - before);
    env.fail(text);
  }
}

static void test_abort_twice(Env& env) {
  setup_default(env, true);
  env.set_ctrl(true, false);

  // Two aborts some cycles apart, from every pair of sources
  static const char* const kOrders[] = {"two abort headers", "abort header then APB abort",
                                        "APB abort then abort header", "two APB aborts"};
  for (int order = 0; order < 4; ++order) {
    const int id = queued_target(env);
    const int tag = env.sb.job(id).tag;
    const uint32_t before = ignored_aborts(env);
    for (int second = 0; second < 2; ++second) {
      if ((order >> (1 - second)) & 1) {
        env.apb_abort(tag);
      } else {
        env.wait_job(env.abort_header(tag));
      }
      env.run(6);
    }
    expect_one_ignored(env, id, before, kOrders[order]);
  }

  // An abort header and an APB abort of the same tag, the header accepted from two cycles before
  // the APB abort acts to three after it. An APB abort acts as a header accepted in the cycle
  // after its write completes, so one of the six meets the header in one cycle.
  bool met = false;
  env.apb_master.idle_max = 0;
  for (int offset = 0; offset <= 5; ++offset) {
    const int id = queued_target(env);
    const int tag = env.sb.job(id).tag;
    const uint32_t before = ignored_aborts(env);
    env.cmd.hold = true;
    const int header = env.abort_header(tag);
    env.apb_master.start(true, kRegAbort, tag);
    uint64_t apb_done = 0;
    for (int cycle = 0; !apb_done || env.sb.job(header).state == Job::kBuilt; ++cycle) {
      if (cycle == offset) env.cmd.hold = false;
      if (cycle > 200) env.fail("the abort header or the APB abort did not finish");
      env.tick();
      if (!apb_done && !env.apb_master.busy()) {
        if (env.apb_master.result().error) env.fail("APB write to ABORT refused");
        env.sb.on_abort(tag, true);
        apb_done = env.apb_master.result().done_cycle;
      }
    }
    met = met || env.sb.job(header).accept_cycle == apb_done + 1;
    env.run(4);
    expect_one_ignored(env, id, before, "abort header and APB abort close together");
  }
  env.apb_master.idle_max = 3;
  if (!met) env.fail("no abort header was accepted in the cycle in which an APB abort of its tag acts");
  env.finish();
  env.check_statistics();
}

// Two aborts of an encode job whose last beat is already offered. The outcome is fixed, so the
// frame stays good, the job completes OK_ENCODE and both aborts are counted.
static void test_encode_abort_twice(Env& env) {
  need_encoder(env);
  setup_default(env, false);
  const auto& code = setup_code(env);
  const int frame_beats = (code.n() * 6 + 255) / 256;
  uint64_t beats_taken = 0;
  env.monitors.push_back([&] {
    if (env.top->m_enc_tvalid && env.top->m_enc_tready && ++beats_taken % frame_beats == frame_beats - 1)
      env.enc.ready_chance = 0.0;
  });
  for (int by_apb = 0; by_apb < 2; ++by_apb) {
    const int id = env.encode_job(0, env.take_tag());
    const int tag = env.sb.job(id).tag;
    env.run_until([&] { return env.top->m_enc_tvalid && env.top->m_enc_tlast; }, 4000, "the last encoder beat");
    const uint32_t before = ignored_aborts(env);
    env.wait_job(env.abort_header(tag));
    env.run(10);
    if (by_apb) {
      env.apb_abort(tag);
    } else {
      env.wait_job(env.abort_header(tag));
    }
    env.run(10);
    if (env.sb.job(id).state == Job::kDone) env.fail("encode job completed before its last beat was taken");
    env.enc.ready_chance = 1.0;
    env.wait_job(id);
    expect_status(env, id, bgn::kStOkEncode, "two aborts with the last beat offered");
    if (env.sb.job(id).enc_bad) env.fail("frame marked bad by aborts that came after its last beat");
    const uint32_t after = ignored_aborts(env);
    if (after != before + 2) {
      char text[120];
      std::snprintf(text, sizeof text, "ABORT_IGN rose by %u for two aborts of a finished frame, expected 2",
                    after - before);
      env.fail(text);
    }
  }
  env.monitors.clear();
  env.finish();
  env.check_statistics();
}

// SOFT FRAMES CUT AFTER THE HARD PLANE
// TLAST lands in the first beats of plane A, sent at full rate, so the frame fails while the
// syndrome unit may still owe its answer for the hard plane and the page release has to wait
// for it. Pairs of cut frames and a hard job behind each pair would run the pool dry if a
// deferred release were lost.
static void test_soft_cut_in_plane_a(Env& env) {
  need_soft_engine(env);
  setup_default(env, false);
  const auto& code = setup_code(env);
  const int beats = (code.n() * 6 + 127) / 128;
  env.cmd.gap = 0.0;

  std::vector<int> cut, hard;
  for (int offset = 1; offset <= 4; ++offset) {
    cut.push_back(env.raw_header(kOpDecodeSoft, env.take_tag(), 0, beats + offset));
    cut.push_back(env.raw_header(kOpDecodeSoft, env.take_tag(), 0, beats + offset));
    hard.push_back(env.decodable_job(0, env.take_tag(), 3));
  }
  const int soft =
      wanted_job(env, 0, true, 0, 0.0003, 0.0008, 0.1, decoded_soft, "a soft decode after the cut frames");
  env.finish();

  for (int id : cut) {
    const Job& job = env.sb.job(id);
    expect_status(env, id, bgn::kStLengthError, "soft frame cut in plane A");
    if (job.path_seen != bgn::kPathParser || job.completion >> 14)
      env.fail("soft frame cut in plane A: LENGTH_ERROR not on the parser path with zero counts");
  }
  for (int id : hard) expect_status(env, id, bgn::kStOkFast, "hard job behind the cut frames");
  expect_status(env, soft, bgn::kStOkSoft, "soft job after the cut frames");

  const uint32_t status = env.read_reg(kRegStatus);
  if ((status & 63) || ((status >> 8) & 15) != kPages) {
    char text[96];
    std::snprintf(text, sizeof text, "STATUS 0x%08x after the cut frames, expected no active tag and %d free pages",
                  status, kPages);
    env.fail(text);
  }
  env.check_statistics();
}

// SOFT JOB KILLED WHILE IT WAITS FOR AN OUTPUT SLOT
// With AWREADY held low, a fallback and a soft job decode into the two soft output slots and
// stay there. The soft job behind them finds no slot, so it never requests the token, and is
// aborted in that wait. Two soft jobs and a fallback are the most that the eight read pages hold
// at once. The fallback goes first and is in the soft engine before the soft frames are sent, so
// the order of the two decodes is fixed.
static void test_soft_kill_slot_wait(Env& env) {
  need_soft_engine(env);
  setup_default(env, false);
  env.dram.config.aw_ready = 0.0;
  const uint64_t write_bursts = env.dram.write_bursts;
  const uint64_t requests = env.sb.token_requests;

  const int fallback = wanted_job(env, 0, false, 0, 0.001, 0.003, 0.0,
                                  [](const bgn::Result& r) {
                                    return r.status == bgn::kStOkSoft && r.path == bgn::kPathSoft && r.iterations > 0;
                                  },
                                  "a fallback that decodes");
  env.run_until([&] { return env.top->tok_req != 0; }, 20000, "the fallback's token request");
  const int first = wanted_job(env, 0, true, 0, 0.0003, 0.0008, 0.1, decoded_soft, "a soft decode");
  const int waiting = wanted_job(env, 0, true, 0, 0.0003, 0.0008, 0.1, decoded_soft, "a soft decode");

  // Both decodes done and the third job loaded, with no further request
  env.run_until(
      [&] {
        return env.sb.token_requests == requests + 2 && !env.top->tok_req && !env.top->tok_gnt &&
               env.sb.job(waiting).loaded;
      },
      40000, "the end of the second soft decode");
  env.run(300);
  if (env.sb.token_requests != requests + 2 || env.top->tok_req)
    env.fail("the third soft job requested the token with both soft output slots held");
  if (env.sb.job(waiting).state != Job::kActive) env.fail("the third soft job ended before the abort");
  env.apb_abort(env.sb.job(waiting).tag);
  env.sb.job(waiting).must_abort = true;
  env.sb.job(waiting).abort_path = bgn::kPathSoft;
  env.run(300);
  if (env.dram.write_bursts != write_bursts) env.fail("a write burst was accepted while AWREADY was held low");
  env.dram.config.aw_ready = 1.0;
  env.finish();

  expect_status(env, fallback, bgn::kStOkSoft, "fallback in the first soft slot");
  expect_status(env, first, bgn::kStOkSoft, "soft job in the second soft slot");
  expect_status(env, waiting, bgn::kStAborted, "soft job aborted while waiting for a slot");
  if (env.sb.job(waiting).path_seen != bgn::kPathSoft) env.fail("soft job aborted in the soft engine not on the soft path");
  if (env.sb.job(waiting).bursts_issued) env.fail("soft job aborted before it had a slot wrote to DRAM");
  if (env.sb.token_requests != requests + 2) env.fail("the aborted soft job raised tok_req");

  // The soft engine decodes again after the abort
  const int again = wanted_job(env, 0, true, 0, 0.0003, 0.0008, 0.1, decoded_soft, "a soft decode");
  env.finish();
  expect_status(env, again, bgn::kStOkSoft, "soft job after the abort");
  env.check_statistics();
}

// REGISTRY
void register_closure(std::vector<TestInfo>& tests) {
  tests.push_back({"encode_stop_queued", "encode", {"seed_reads_held_off"}, test_encode_stop_queued});
  tests.push_back({"encode_stop_late", "encode", {"seed_slow_read_data"}, test_encode_stop_late});
  tests.push_back({"encode_abort_taken_in", "encode", {"seed_abort_behind_held_read"}, test_encode_abort_taken_in});
  tests.push_back({"encode_timeout_taken_in", "encode", {"seed_limit_behind_held_read"}, test_encode_timeout_taken_in});
  tests.push_back({"completion_races", "directed", {"seed_same_cycle"}, test_completion_races});
  tests.push_back({"stop_at_last_beat", "directed", {"seed_last_beat_window"}, test_stop_at_last_beat});
  tests.push_back({"abort_twice", "directed", {"seed_second_abort"}, test_abort_twice});
  tests.push_back({"encode_abort_twice", "encode", {"seed_finished_frame"}, test_encode_abort_twice});
  tests.push_back({"soft_table_floor", "soft", {"seed_table_at_minus_32"}, test_soft_table_floor});
  tests.push_back({"full_parity_loop_zero", "soft", {"seed_loop_shift_zero"}, test_full_parity_loop_zero});
  tests.push_back({"soft_stop_loading", "soft", {"seed_soft_frame_cut"}, test_soft_stop_loading});
  tests.push_back({"soft_short_outcomes", "soft", {"seed_one_iteration"}, test_soft_short_outcomes});
  tests.push_back({"soft_cut_in_plane_a", "soft", {"seed_tlast_after_hard_plane"}, test_soft_cut_in_plane_a});
  tests.push_back({"soft_kill_slot_wait", "soft", {"seed_output_slots_full"}, test_soft_kill_slot_wait});
}

}  // namespace tb
