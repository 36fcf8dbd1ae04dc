#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <numeric>
#include <string>
#include <vector>

#include "../../sw/bgn_regs.h"
#include "gf64.h"
#include "tb_tests.h"

namespace tb {

// COMMON SETUP
// A reduced build holds no circulant of 192, so +code_table=<file> loads code 0 from a code table
// (the model's plain format, '#' to the end of a line ignored) in place of the default code. The
// table is read once, and tests keep references to it as they would to the default code.
const bgn::Code& setup_code(Env& env) {
  const std::string arg = env.context->commandArgsPlusMatch("code_table=");
  if (arg.empty()) return bgn::default_code();
  static const bgn::Code table = [&] {
    const std::string path = arg.substr(std::strlen("+code_table="));
    std::ifstream file(path);
    if (!file) env.fail("cannot read the code table " + path);
    std::string text, line;
    while (std::getline(file, line)) text += line.substr(0, line.find('#')) + '\n';
    bgn::Code code;
    if (!bgn::parse_code_table(text, code)) env.fail("code table " + path + " does not parse");
    env.note("code 0 from " + path + ", Z = " + std::to_string(code.z));
    return code;
  }();
  return table;
}

void setup_default(Env& env, bool early_stop_disable) {
  env.load_code(0, setup_code(env));
  env.set_ctrl(early_stop_disable, env.soft_engine);
}

bgn::Code random_code(Env& env, int nb, int z, bool full) {
  for (;;) {
    bgn::Code code;
    code.nb = nb;
    code.z = z;
    for (int i = 0; i < 2; ++i)
      for (int j = 0; j < nb; ++j) {
        bgn::Entry& e = code.e[i][j];
        e.nz = j < nb - 2 ? env.chance(0.85) : true;
        e.shift = static_cast<uint16_t>(env.uniform(0, z - 1));
        e.coef = static_cast<uint8_t>(env.uniform(1, 63));
      }
    if (!full) code.e[0][nb - 1].nz = false;
    for (int j = 0; j < nb - 2; ++j)
      if (!code.e[0][j].nz && !code.e[1][j].nz) code.e[env.uniform(0, 1)][j].nz = true;
    code.start_group[0] = env.uniform(0, code.groups() - 1);
    code.start_group[1] = env.uniform(0, code.groups() - 1);
    if (bgn::check_code_reason(code) == bgn::kLoadOk) return code;
  }
}

void need_encoder(Env& env) {
  if (!env.encoder) env.fail("the encoder is not in this build");
}

void need_soft_engine(Env& env) {
  if (!env.soft_engine) env.fail("the soft engine is not in this build");
}

// Channel that leaves most words correctable on the fast path.
Channel light_channel(const bgn::Code& code, int errors) {
  Channel channel;
  channel.ber = static_cast<double>(errors) / (6.0 * code.n());
  return channel;
}

static void expect_reg(Env& env, uint16_t address, uint32_t want, const char* name) {
  const uint32_t seen = env.read_reg(address);
  if (seen != want) {
    char text[120];
    std::snprintf(text, sizeof text, "%s (0x%04x) reads 0x%08x, expected 0x%08x", name, address, seen, want);
    env.fail(text);
  }
}

static void expect_status(Env& env, int id, int status) {
  const Job& job = env.sb.job(id);
  if (job.status_seen != status) {
    char text[120];
    std::snprintf(text, sizeof text, "job %d completed %s, the test expects %s", id, status_name(job.status_seen),
                  status_name(status));
    env.fail(text);
  }
}

static void expect_dropped(Env& env, int id) {
  if (env.sb.job(id).state != Job::kDuplicate) env.fail("duplicate header was not dropped");
}

// The software header gives the offsets and values of the interface specification
static_assert(BGN_REG_ID == kRegId && BGN_ID_VALUE == kIdValue, "sw/bgn_regs.h: ID");
static_assert(BGN_REG_VERSION == kRegVersion && BGN_VERSION_VALUE == kVersionValue, "sw/bgn_regs.h: VERSION");
static_assert(((BGN_VERSION_VALUE & BGN_VERSION_MAJOR_MASK) >> BGN_VERSION_MAJOR_SHIFT) == 1 &&
                  ((BGN_VERSION_VALUE & BGN_VERSION_MINOR_MASK) >> BGN_VERSION_MINOR_SHIFT) == 0,
              "sw/bgn_regs.h: VERSION fields");
static_assert(BGN_REG_IRQ_ENABLE == kRegIrqEnable && BGN_REG_STATUS == kRegStatus, "sw/bgn_regs.h: offsets");

// REGISTERS
static void test_registers(Env& env) {
  expect_reg(env, kRegId, kIdValue, "ID");
  expect_reg(env, kRegVersion, kVersionValue, "VERSION");
  expect_reg(env, kRegCtrl, kCtrlReset, "CTRL");
  expect_reg(env, kRegHddIter, 16, "HDD_ITER");
  expect_reg(env, kRegEmsIter, 8, "EMS_ITER");
  expect_reg(env, kRegCycleLimit, 0, "CYCLE_LIMIT");
  expect_reg(env, kRegErasedThr, 64, "ERASED_THR");
  expect_reg(env, kRegAbort, 0, "ABORT");
  expect_reg(env, kRegIrqStatus, 0, "IRQ_STATUS");
  expect_reg(env, kRegIrqEnable, 1, "IRQ_ENABLE");
  const uint32_t status = env.read_reg(kRegStatus);
  if ((status & 63) != 0 || ((status >> 8) & 15) != 8 || ((status >> 16) & 1))
    env.fail("STATUS after reset is not idle with 8 free pages");
  for (int i = 0; i < kStats; ++i)
    if (i < 12 || i >= 16) expect_reg(env, stat_reg(i), 0, "STAT");
  for (int die : {0, 7, 15})
    for (int k = 0; k < 10; ++k) expect_reg(env, llr_reg(die, k), (k < 4 || k == 8) ? 12 : (64 - 12), "LLR");
  for (int code : {0, 5, 7}) {
    expect_reg(env, code_reg(code, kRegCodeCtrl), 0, "CODE_CTRL");
    expect_reg(env, code_reg(code, kRegCodeGeom), 0, "CODE_GEOM");
    expect_reg(env, entry_reg(code, 0, 0), 0, "entry");
    expect_reg(env, entry_reg(code, 1, 35), 0, "entry");
  }

  // Refused accesses change nothing
  env.write_refused(kRegId, 0);
  env.write_refused(kRegVersion, 0);
  env.write_refused(kRegVersion, kVersionValue + 1);
  env.write_refused(kRegStatus, 0);
  env.write_refused(kRegCtrl, 3, 0x1);
  env.write_refused(kRegHddIter, 0);
  env.write_refused(kRegHddIter, 17);
  env.write_refused(kRegEmsIter, 0);
  env.write_refused(kRegEmsIter, 31);
  env.write_refused(0x002C, 1);
  env.write_refused(0x0100 + 4 * 12, 1);
  env.write_refused(0x01FC, 1);
  env.write_refused(0x3FFC, 1);
  env.write_refused(kRegCtrl | 1, 1);
  env.write_refused(kRegHddIter | 2, 4);
  env.write_refused(code_reg(0, kRegCodeGeom) | 3, 0x0820);
  for (uint16_t address : {0x0001, 0x0006, 0x002A, 0x002C, 0x0130, 0x01FC, 0x0800, 0x3000, 0x5000, 0xFFFC}) {
    const auto read = env.apb(false, address);
    if (!read.error || read.data) env.fail("unmapped read not refused with zero data");
  }
  expect_reg(env, kRegHddIter, 16, "HDD_ITER");
  expect_reg(env, kRegEmsIter, 8, "EMS_ITER");
  expect_reg(env, kRegCtrl, kCtrlReset, "CTRL");
  expect_reg(env, kRegVersion, kVersionValue, "VERSION");

  // Read back of writable fields, bits outside them ignored
  env.set_hdd_iter(1);
  expect_reg(env, kRegHddIter, 1, "HDD_ITER");
  env.write_reg(kRegHddIter, 0xFFFFFFE0u | 12);
  env.regs.hdd_max_iter = 12;
  expect_reg(env, kRegHddIter, 12, "HDD_ITER");
  env.write_reg(kRegCtrl, 0xFFFFFFFCu | kCtrlReset);
  expect_reg(env, kRegCtrl, kCtrlReset, "CTRL");
  env.write_reg(kRegIrqEnable, 0xFFFFFFF1u);
  expect_reg(env, kRegIrqEnable, 1, "IRQ_ENABLE");
  env.write_reg(llr_reg(9, 4), 0xFFFFFFC5u);
  expect_reg(env, llr_reg(9, 4), 0x05, "LLR");
  env.set_hdd_iter(16);
  env.set_ems_iter(16);
  expect_reg(env, kRegEmsIter, 16, "EMS_ITER");
  env.set_cycle_limit(0xDEADBEEF);
  expect_reg(env, kRegCycleLimit, 0xDEADBEEF, "CYCLE_LIMIT");
  env.set_cycle_limit(0);
  env.set_erased_threshold(0xFFFF);
  expect_reg(env, kRegErasedThr, 0xFFFF, "ERASED_THR");
  env.write_reg(llr_reg(3, 2), 0x20);  // -32 is stored as -31
  expect_reg(env, llr_reg(3, 2), 0x21, "LLR saturation");
  env.write_reg(llr_reg(3, 2), 0x1F);
  expect_reg(env, llr_reg(3, 2), 0x1F, "LLR");
}

// LOADER
static void test_code_loader(Env& env) {
  const bgn::Code good = random_code(env, 10, 64, false);
  struct Broken {
    int reason;
    std::function<void(bgn::Code&)> edit;
  };
  const std::vector<Broken> cases = {
      {bgn::kLoadZ, [](bgn::Code& c) { c.z = 31; }},
      {bgn::kLoadZ, [](bgn::Code& c) { c.z = 193; }},
      {bgn::kLoadNb, [](bgn::Code& c) { c.nb = 37; }},
      {bgn::kLoadParityForm, [](bgn::Code& c) { c.e[1][c.nb - 2].nz = false; }},
      {bgn::kLoadShift,
       [](bgn::Code& c) {
         c.e[1][3].nz = true;
         c.e[1][3].shift = 64;
       }},
      {bgn::kLoadCoef,
       [](bgn::Code& c) {
         c.e[0][2].nz = true;
         c.e[0][2].coef = 0;
       }},
      {bgn::kLoadDataColumn,
       [](bgn::Code& c) {
         c.e[0][4].nz = false;
         c.e[1][4].nz = false;
       }},
      {bgn::kLoadStartGroup, [](bgn::Code& c) { c.start_group[1] = 4; }},
      {bgn::kLoadNotInvertible,
       [](bgn::Code& c) {
         for (int i = 0; i < 2; ++i)
           for (int j = c.nb - 2; j < c.nb; ++j) c.e[i][j] = bgn::Entry{true, 5, 1};
       }},
  };
  env.write_reg(kRegIrqEnable, 0xF);
  for (const auto& broken : cases) {
    bgn::Code code = good;
    broken.edit(code);
    if (bgn::check_code_reason(code) != broken.reason) env.fail("test code does not break the intended rule");
    const int reason = env.load_code(2, code);
    if (reason != broken.reason) env.fail("loader reported the wrong reason");
    if (!((env.read_reg(kRegIrqStatus) >> kIrqLoad) & 1) || !env.top->irq) env.fail("IRQ LOAD not raised");
    env.write_reg(kRegIrqStatus, 1u << kIrqLoad);
    if ((env.read_reg(kRegIrqStatus) >> kIrqLoad) & 1) env.fail("IRQ LOAD not cleared by W1C");
  }

  // Layer weight below two needs a three-column code
  bgn::Code thin = random_code(env, 3, 40, false);
  thin.e[0][0].nz = false;
  thin.e[1][0].nz = true;
  if (bgn::check_code_reason(thin) != bgn::kLoadLayerWeight) env.fail("thin code does not break the weight rule");
  if (env.load_code(3, thin) != bgn::kLoadLayerWeight) env.fail("loader reported the wrong reason");

  // Legal codes then load and decode
  env.load_code(2, good);
  env.load_code(3, random_code(env, 3, 32, true));
  env.set_ctrl(false, env.soft_engine);
  for (int code : {2, 3}) env.decode_job(code, env.take_tag(), false, light_channel(env.code(code), 3));

  bgn::Code small = random_code(env, 5, 48, false);
  env.load_code(4, small);
  env.decode_job(4, env.take_tag(), false, light_channel(small, 2));
  env.finish();
}

// CLEAN, CORRECTABLE AND UNCORRECTABLE WORDS
static void test_clean_codeword(Env& env) {
  setup_default(env, false);
  const int id = env.decode_job(0, 3, false, Channel());
  env.wait_job(id);
  if (env.sb.job(id).expect.iterations != 0) env.fail("model gives a clean word iterations");
  expect_status(env, id, bgn::kStOkFast);

  // Early stop disabled runs the whole budget even on a codeword
  env.set_ctrl(true, env.soft_engine);
  const int full = env.decode_job(0, 3, false, Channel());
  env.wait_job(full);
  if (((env.sb.job(full).completion >> 16) & 31) != 16) env.fail("early-stop disable did not run 16 iterations");
  env.finish();
  env.check_statistics();
}

static void test_correctable(Env& env) {
  setup_default(env, false);
  for (int errors : {1, 2, 3, 4, 6, 8, 12, 16}) env.decode_job(0, env.take_tag(), false, light_channel(env.code(0), errors));
  env.finish();
  int ok = 0;
  for (const Job& job : env.sb.jobs()) ok += job.status_seen == bgn::kStOkFast && job.expect.iterations > 0;
  if (ok < 3) env.fail("fewer than three words needed iterations and decoded: the channel is mis-set");
  env.check_statistics();
}

static void test_uncorrectable(Env& env) {
  env.load_code(0, setup_code(env));
  env.set_ctrl(false, false);
  Channel heavy;
  heavy.ber = 0.03;
  const int first = env.decode_job(0, 1, false, heavy);
  env.set_hdd_iter(4);
  const int second = env.decode_job(0, 2, false, light_channel(setup_code(env), 10));
  env.set_hdd_iter(16);
  const int third = env.decode_job(0, 3, false, Channel());
  env.finish();
  expect_status(env, first, bgn::kStReread);
  if (env.sb.job(second).expect.status == bgn::kStOkFast) env.note("moderate word decoded within 4 iterations");
  expect_status(env, third, bgn::kStOkFast);
  env.check_statistics();
}

static void test_erased_page(Env& env) {
  setup_default(env, false);
  const auto& code = setup_code(env);
  Channel erased;
  erased.erased = true;
  const int all_ones = env.decode_job(0, 4, false, erased);
  erased.erased_zeros = 64;
  const int at_threshold = env.decode_job(0, 5, false, erased);
  env.set_erased_threshold(10);
  erased.erased_zeros = 40;
  const int above = env.decode_job(0, 6, false, erased);
  env.finish();
  char text[96];
  std::snprintf(text, sizeof text, "zero bits: %d, %d (threshold 64), %d (threshold 10)",
                bgn::zero_bits(code, env.sb.job(all_ones).hard), bgn::zero_bits(code, env.sb.job(at_threshold).hard),
                bgn::zero_bits(code, env.sb.job(above).hard));
  env.note(text);
  expect_status(env, all_ones, bgn::kStErased);
  expect_status(env, at_threshold, bgn::kStErased);
  if (env.sb.job(above).status_seen == bgn::kStErased) env.fail("page above the threshold reported erased");
  env.check_statistics();
}

// A codeword of a different sector whose CRC does not match: the decode converges and the CRC catches it.
int crc_mismatch_job(Env& env, int code, int tag, int errors) {
  const bgn::Code& c = env.code(code);
  std::vector<uint8_t> data = env.random_sector(code);
  const uint32_t crc = bgn::crc32c(data);
  for (int b = 0; b < 4; ++b) data.push_back(static_cast<uint8_t>(crc >> (8 * b)));
  data[env.uniform(0, static_cast<int>(data.size()) - 5)] ^= static_cast<uint8_t>(1 << env.uniform(0, 7));
  const auto word = bgn::encode_symbols(c, bgn::data_to_symbols(c, data));
  auto hard = bgn::symbols_to_plane(word);
  env.apply_channel(code, hard, light_channel(c, errors));
  return env.decode_job_from(code, tag, false, std::move(hard), {}, {}, 0, ~0ull, Shape());
}

static void test_crc_mismatch(Env& env) {
  env.load_code(0, setup_code(env));
  env.set_ctrl(false, false);
  const int clean = crc_mismatch_job(env, 0, 9, 0);
  const int noisy = crc_mismatch_job(env, 0, 10, 3);
  env.finish();
  for (int id : {clean, noisy}) {
    const Job& job = env.sb.job(id);
    if (!job.expect.crc_flag || job.expect.status != bgn::kStUncorrectable) env.fail("model did not flag the CRC");
    expect_status(env, id, bgn::kStUncorrectable);
  }
  env.check_statistics();
}

// MALFORMED HEADERS
static void test_malformed(Env& env) {
  setup_default(env, false);
  const int beats = (setup_code(env).n() * 6 + 127) / 128;
  std::vector<int> ids;
  ids.push_back(env.raw_header(0, 1, 0, 0));
  ids.push_back(env.raw_header(5, 2, 0, 3));
  ids.push_back(env.raw_header(15, 3, 0, beats));
  ids.push_back(env.raw_header(kOpDecodeHard, 4, 6, beats));  // code 6 not valid
  ids.push_back(env.raw_header(kOpDecodeHard, 5, 7, 0));
  ids.push_back(env.raw_header(kOpDecodeHard, 6, 0, beats + 1));
  ids.push_back(env.raw_header(kOpDecodeHard, 7, 0, 0));      // TLAST on the header
  Shape early;
  early.data_beats = beats - 1;
  early.tlast_early = true;
  ids.push_back(env.decode_job(0, 8, false, Channel(), 0, ~0ull, early));
  Shape missing;
  missing.tlast_missing = true;
  missing.extra_beats = 5;
  ids.push_back(env.decode_job(0, 9, false, Channel(), 0, ~0ull, missing));
  Shape one;
  one.tlast_missing = true;
  one.extra_beats = 1;
  ids.push_back(env.decode_job(0, 10, false, Channel(), 0, ~0ull, one));

  // The parser must be back in step after each of them
  const int after = env.decode_job(0, 11, false, light_channel(setup_code(env), 5));
  env.finish();
  const int want[] = {bgn::kStOpcodeError, bgn::kStOpcodeError, bgn::kStOpcodeError, bgn::kStCodeError,
                      bgn::kStCodeError,   bgn::kStLengthError, bgn::kStLengthError, bgn::kStLengthError,
                      bgn::kStLengthError, bgn::kStLengthError};
  for (size_t i = 0; i < ids.size(); ++i) expect_status(env, ids[i], want[i]);
  expect_status(env, after, env.sb.job(after).expect.status);

  // Each malformed frame in turn followed by a good job
  for (size_t i = 0; i < 4; ++i) {
    env.raw_header(i == 0 ? 9 : kOpDecodeHard, 12, 0, i == 0 ? 7 : beats + 3);
    env.decode_job(0, 13, false, light_channel(setup_code(env), 3));
    env.wait_idle();
  }
  env.finish();
  env.check_statistics();
}

// ABORT
static void test_abort_stages(Env& env) {
  setup_default(env, true);
  env.write_reg(kRegIrqEnable, 0xF);
  const auto& code = setup_code(env);

  // Still loading: the stream is held mid-frame and the abort comes over APB
  int id = env.decode_job(0, 20, false, light_channel(code, 8));
  env.run_until([&] { return env.cmd.beat_in_frame() >= 100; }, 2000, "beat 100");
  env.cmd.hold = true;
  env.run(20);
  env.apb_abort(20);
  env.sb.job(id).must_abort = true;
  env.sb.job(id).abort_path = bgn::kPathParser;
  env.run(40);
  env.cmd.hold = false;
  env.wait_job(id);
  env.wait_job(env.decode_job(0, 20, false, light_channel(code, 8)));

  // Queued behind a 16-iteration decode
  const int running = env.decode_job(0, 21, false, light_channel(code, 8));
  id = env.decode_job(0, 22, false, light_channel(code, 8));
  env.run_until([&] { return env.sb.job(id).loaded; }, 4000, "the queued job's frame");
  if (env.sb.job(running).state == Job::kDone) env.fail("first job finished before the abort: timing of the test");
  env.abort_header(22);
  env.sb.job(id).must_abort = true;
  env.wait_job(id);
  env.wait_job(running);
  env.wait_job(env.decode_job(0, 22, false, light_channel(code, 8)));

  // In the fast decoder
  id = env.decode_job(0, 23, false, light_channel(code, 8));
  env.run_until([&] { return env.sb.job(id).loaded; }, 4000, "the frame");
  env.run(150);
  env.abort_header(23);
  env.sb.job(id).must_abort = true;
  env.sb.job(id).abort_path = bgn::kPathFast;
  env.wait_job(id);
  env.wait_job(env.decode_job(0, 23, false, light_channel(code, 8)));

  // Output pass with the write address held off
  env.set_ctrl(false, env.soft_engine);
  env.dram.config.aw_ready = 0.0;
  id = env.decode_job(0, 24, false, Channel());
  env.run_until([&] { return env.top->m_axi_awvalid != 0; }, 4000, "the first write address");
  env.abort_header(24);
  env.run(60);
  env.sb.job(id).must_abort = true;
  env.dram.config.aw_ready = 1.0;
  env.wait_job(id);
  env.wait_job(env.decode_job(0, 24, false, Channel()));

  // DRAM writes started, responses slow
  env.dram.config.b_latency_max = 400;
  id = env.decodable_job(0, 25, 4);
  env.run_until([&] { return env.sb.job(id).bursts_issued > 0; }, 6000, "the first write burst");
  env.abort_header(25);
  env.sb.job(id).must_abort = true;
  env.wait_job(id);
  env.dram.config.b_latency_max = 0;
  env.wait_job(env.decodable_job(0, 25, 4));

  // Completion already queued: the abort is ignored and the completion leaves unchanged
  env.cpl.stall = true;
  id = env.decodable_job(0, 28, 3);
  env.run_until([&] { return env.top->m_cpl_tvalid != 0; }, 20000, "the stalled completion");
  env.abort_header(28);
  env.run(30);
  env.cpl.stall = false;
  env.wait_job(id);
  expect_status(env, id, bgn::kStOkFast);

  // Idle tag
  env.abort_header(26);
  env.run(20);
  if (!((env.read_reg(kRegIrqStatus) >> kIrqAbort) & 1)) env.fail("IRQ ABORT not set by an abort of an idle tag");
  env.apb_abort(27);
  env.wait_job(env.decode_job(0, 26, false, light_channel(code, 4)));
  env.wait_job(env.decode_job(0, 27, false, light_channel(code, 4)));
  env.finish();
  env.check_statistics();
}

static void test_duplicate_tag(Env& env) {
  setup_default(env, true);
  env.write_reg(kRegIrqEnable, 1u << kIrqDup);
  const auto& code = setup_code(env);
  const int first = env.decode_job(0, 7, false, light_channel(code, 6));
  const int dup = env.decode_job(0, 7, false, light_channel(code, 6));
  const int other = env.decode_job(0, 8, false, light_channel(code, 6));
  env.wait_job(dup);
  expect_dropped(env, dup);
  env.run(8);
  if (!((env.read_reg(kRegIrqStatus) >> kIrqDup) & 1) || !env.top->irq) env.fail("IRQ DUP not raised");
  env.write_reg(kRegIrqStatus, 1u << kIrqDup);
  env.run(4);
  if (env.top->irq) env.fail("irq still high after clearing DUP");
  env.wait_job(first);
  env.wait_job(other);
  const int again = env.decode_job(0, 7, false, light_channel(code, 6));
  env.wait_job(again);
  expect_status(env, again, env.sb.job(again).expect.status);

  // A header for the tag offered from the cycle after its completion is a new job
  env.cpl.stall = true;
  const int before = env.decodable_job(0, 9, 3);
  env.run_until([&] { return env.top->m_cpl_tvalid != 0; }, 20000, "the stalled completion");
  env.cmd.hold = true;
  const int reuse = env.decodable_job(0, 9, 3);
  env.monitors.push_back([&] {
    if (env.cmd.hold && env.sb.job(before).state == Job::kDone) env.cmd.hold = false;
  });
  env.cpl.stall = false;
  env.wait_job(reuse);
  env.monitors.clear();
  if (env.sb.job(reuse).accept_cycle != env.sb.job(before).done_cycle + 1)
    env.fail("header was not accepted in the cycle after the completion");
  env.finish();
  env.check_statistics();
}

// TIMEOUT
static void test_timeout(Env& env) {
  setup_default(env, true);
  const auto& code = setup_code(env);

  // Still loading at the limit
  env.set_cycle_limit(150);
  int id = env.decode_job(0, 1, false, light_channel(code, 5));
  env.sb.job(id).must_timeout = true;
  env.wait_job(id);

  // In the fast decoder at the limit
  env.set_cycle_limit(600);
  id = env.decode_job(0, 2, false, light_channel(code, 5));
  env.sb.job(id).must_timeout = true;
  env.wait_job(id);
  const Job& stopped = env.sb.job(id);
  if (stopped.done_cycle > stopped.accept_cycle + 600 + kSweepCycles + 200)
    env.fail("TIMEOUT in the decoder came more than 200 cycles after the sweep bound");

  // A limit that is never reached, then none
  env.set_cycle_limit(100000);
  env.wait_job(env.decode_job(0, 3, false, light_channel(code, 5)));
  env.set_cycle_limit(0);
  env.wait_job(env.decode_job(0, 4, false, light_channel(code, 5)));
  env.finish();
  env.check_statistics();
}

// TIMEOUT IN THE OUTPUT PASS AND THE ENCODER
// A clean word is timed once to its first write burst and sent again with the limit two edges
// later, while write data crawls. An encode job behind a slow one times out before its reads,
// and one with slow read data while reading.
static void test_timeout_stages(Env& env) {
  setup_default(env, false);
  env.dram.config.w_ready = 0.03;
  const auto sector = env.random_sector(0);
  const auto plane = env.codeword_plane(0, sector);
  int id = env.decode_job_from(0, env.take_tag(), false, plane, {}, {}, 0, ~0ull, Shape());
  env.run_until([&] { return env.sb.job(id).state == Job::kActive && env.sb.job(id).bursts_issued > 0; }, 400000,
                "the first write burst");
  const uint64_t offset = env.cycle() - env.sb.job(id).accept_cycle;
  env.finish();
  env.set_cycle_limit(static_cast<uint32_t>(offset + 2));
  id = env.decode_job_from(0, env.take_tag(), false, plane, {}, {}, 0, ~0ull, Shape());
  env.sb.job(id).must_timeout = true;
  env.wait_job(id);
  env.set_cycle_limit(0);
  env.dram.config.w_ready = 1.0;
  env.finish();
  if (env.sb.job(id).path_seen != bgn::kPathFast) env.fail("TIMEOUT in the output pass not on the fast path");
  if (!env.encoder) {
    env.check_statistics();
    return;
  }

  // Read data at 10% after up to 300 cycles of latency, so an encode job reads for over 1,000 cycles
  env.dram.config.r_latency_max = 300;
  env.dram.config.r_gap = 0.9;
  const int slow = env.encode_job(0, env.take_tag());
  env.run_until([&] { return env.sb.job(slow).state == Job::kActive; }, 20000, "the first encode header");
  env.set_cycle_limit(200);
  id = env.encode_job(0, env.take_tag());
  env.sb.job(id).must_timeout = true;
  env.wait_job(id);
  env.wait_job(slow);
  env.set_cycle_limit(400);
  id = env.encode_job(0, env.take_tag());
  env.sb.job(id).must_timeout = true;
  env.wait_job(id);
  env.set_cycle_limit(0);
  env.dram.config.r_latency_max = 0;
  env.dram.config.r_gap = 0.0;
  env.finish();
  env.check_statistics();
}

// CODE TABLE IN USE
static void test_code_reload(Env& env) {
  setup_default(env, true);
  const bgn::Code first = random_code(env, 12, 96, false);
  const bgn::Code second = random_code(env, 20, 64, true);
  env.load_code(1, first);

  env.cpl.stall = true;
  const int id = env.decode_job(1, 5, false, light_channel(first, 3));
  env.run_until([&] { return env.sb.job(id).state == Job::kActive; }, 2000, "header acceptance");
  const uint32_t loaded = env.read_reg(code_reg(1, kRegCodeCtrl));
  env.write_refused(code_reg(1, kRegCodeCtrl), 0);
  env.write_refused(code_reg(1, kRegCodeGeom), 0x1040);
  env.write_refused(entry_reg(1, 0, 0), 0x4001);
  env.write_reg(code_reg(1, kRegCodeCtrl), 1);
  env.run_until([&] { return env.top->m_cpl_tvalid != 0; }, 20000, "the stalled completion");
  env.write_refused(code_reg(1, kRegCodeCtrl), 0);
  env.cpl.stall = false;
  env.wait_job(id);

  // Setting VALID again on an idle code
  env.write_reg(code_reg(1, kRegCodeCtrl), 1);
  if (env.read_reg(code_reg(1, kRegCodeCtrl)) != loaded) env.fail("writing 1 to a VALID code changed CODE_CTRL");
  env.wait_job(env.decode_job(1, 8, false, light_channel(first, 3)));

  // Clear once idle
  env.clear_code(1);
  if (env.read_reg(code_reg(1, kRegCodeCtrl)) & 1) env.fail("VALID still set after the clear");
  const int refused = env.raw_header(kOpDecodeHard, 6, 1, 10);
  env.load_code(1, second);
  env.write_reg(code_reg(1, kRegCodeCtrl), 1);
  if (!(env.read_reg(code_reg(1, kRegCodeCtrl)) & 1)) env.fail("writing 1 to a VALID code cleared it");
  env.wait_job(env.decode_job(1, 7, false, light_channel(second, 3)));
  env.finish();
  expect_status(env, refused, bgn::kStCodeError);
  env.check_statistics();
}

// VALID CLEAR AGAINST A HEADER FOR THE CODE
// A header for code 1 is offered at a walking distance from a clear of code 1. The clear takes
// one wait state and tests the code there. It is refused exactly when the header is accepted
// no later than that wait state, and the header completes CODE_ERROR exactly when it is
// accepted in the wait state or later.
static void test_clear_race(Env& env) {
  setup_default(env, true);
  const bgn::Code code = random_code(env, 12, 96, false);
  env.load_code(1, code);
  env.apb_master.idle_max = 0;
  env.cmd.gap = 0.0;

  int before = 0, in_wait = 0, after = 0;
  for (int lead = -3; lead <= 5; ++lead) {
    env.cpl.stall = true;
    const int tag = env.take_tag();
    int id = -1;
    if (lead < 0) {
      id = env.raw_header(kOpDecodeHard, tag, 1, 2);
      env.run(-lead);
      env.apb_master.start(true, code_reg(1, kRegCodeCtrl), 0);
    } else {
      env.apb_master.start(true, code_reg(1, kRegCodeCtrl), 0);
      env.run(lead);
      id = env.raw_header(kOpDecodeHard, tag, 1, 2);
    }
    env.run_until([&] { return !env.apb_master.busy() && env.sb.job(id).state != Job::kBuilt; }, 200,
                  "the clear and the header");

    // Expected outcome from the acceptance edge against the wait state
    const ApbMaster::Result result = env.apb_master.result();
    const uint64_t wait_cycle = result.done_cycle - 1;
    const uint64_t accepted = env.sb.job(id).accept_cycle;
    const bool refused = accepted <= wait_cycle;
    const bool code_error = accepted >= wait_cycle;
    char text[160];
    if (result.wait_states != 1) {
      std::snprintf(text, sizeof text, "clear of a VALID code took %d wait states", result.wait_states);
      env.fail(text);
    }
    if (result.error != refused) {
      std::snprintf(text, sizeof text, "header accepted %lld cycles from the wait state, clear %s",
                    static_cast<long long>(accepted) - static_cast<long long>(wait_cycle),
                    result.error ? "refused" : "accepted");
      env.fail(text);
    }
    env.sb.job(id).parser_status = code_error ? bgn::kStCodeError : bgn::kStLengthError;
    if (!refused) env.sb.code_valid[1] = false;
    before += accepted < wait_cycle;
    in_wait += accepted == wait_cycle;
    after += accepted > wait_cycle;

    env.cpl.stall = false;
    env.wait_job(id);
    expect_status(env, id, code_error ? bgn::kStCodeError : bgn::kStLengthError);
    const bool valid = env.read_reg(code_reg(1, kRegCodeCtrl)) & 1;
    if (valid != refused) env.fail(refused ? "refused clear changed VALID" : "VALID still set after the clear");
    if (!refused) env.load_code(1, code);
  }
  if (!before || !in_wait || !after) env.fail("the walk missed a header before, in or after the wait state");
  env.finish();
  env.check_statistics();
}

// BUDGET CHANGE AT THE NEXT JOB
static void test_budget_change(Env& env) {
  setup_default(env, true);
  const auto& code = setup_code(env);
  const int first = env.decode_job(0, 1, false, light_channel(code, 5));
  env.run_until([&] { return env.sb.job(first).loaded; }, 2000, "the first frame");
  env.run(100);
  env.live_budget = true;
  env.set_hdd_iter(3);
  env.live_budget = false;
  const int second = env.decode_job(0, 2, false, light_channel(code, 5));
  env.wait_job(first);
  env.wait_job(second);
  if (((env.sb.job(first).completion >> 16) & 31) != 16) env.fail("running job saw the new budget");
  if (((env.sb.job(second).completion >> 16) & 31) != 3) env.fail("next job did not use the new budget");

  env.set_ctrl(false, false);
  env.set_hdd_iter(1);
  env.decode_job(0, 3, false, light_channel(code, 60));
  env.finish();
  env.check_statistics();
}

// ONE HARD JOB, THEN SILENCE
static void test_single_job_idle(Env& env) {
  setup_default(env, false);
  const auto& code = setup_code(env);
  const int id = env.decode_job(0, 9, false, light_channel(code, 6));
  env.wait_job(id, 20000);
  env.wait_idle();
  env.run(kIdleEnableCycles);
  if (env.top->qactive) env.fail("QACTIVE high with no work pending");

  env.qchannel.request_stop();
  env.run_until([&] { return env.qchannel.accepted() || env.qchannel.denied(); }, 200, "a Q-channel answer");
  if (!env.qchannel.accepted()) env.fail("idle instance denied the Q-channel request");
  if (!((env.read_reg(kRegStatus) >> 16) & 1)) env.fail("STATUS does not show the stop");

  // A header offered while stopped waits, and QACTIVE reports it
  const int waiting = env.decode_job(0, 10, false, light_channel(code, 5));
  env.run(100);
  if (env.sb.job(waiting).state != Job::kBuilt) env.fail("header accepted while stopped");
  if (!env.top->qactive) env.fail("QACTIVE low with a command offered");
  env.qchannel.request_run();
  env.run_until([&] { return !env.qchannel.accepted(); }, 200, "QACCEPTn to rise");
  env.wait_job(waiting);
  env.finish();
}

// CODE GEOMETRY
static void test_wide_then_narrow(Env& env) {
  env.set_ctrl(false, env.soft_engine);
  const bgn::Code wide = random_code(env, 36, 192, false);
  const bgn::Code narrow = random_code(env, 8, 48, true);
  env.load_code(1, wide);
  env.load_code(2, narrow);
  for (int round = 0; round < 2; ++round) {
    env.decode_job(1, env.take_tag(), false, light_channel(wide, 10));
    env.decode_job(2, env.take_tag(), false, light_channel(narrow, 3));
    env.decode_job(2, env.take_tag(), false, Channel());
    env.decode_job(1, env.take_tag(), false, Channel());
  }
  env.finish();
  env.check_statistics();
}

static void test_odd_z(Env& env) {
  env.set_ctrl(false, env.soft_engine);
  const int sizes[][2] = {{3, 33}, {7, 47}, {12, 100}, {24, 161}, {36, 191}, {5, 32}, {30, 150}};
  for (int c = 0; c < 7; ++c) {
    const bgn::Code code = random_code(env, sizes[c][0], sizes[c][1], c & 1);
    env.load_code(c + 1, code);
  }
  for (int round = 0; round < 2; ++round)
    for (int c = 1; c <= 7; ++c) env.decode_job(c, env.take_tag(), false, light_channel(env.code(c), round * 4));
  env.finish();
  env.check_statistics();
}

// FULL-PARITY LOOP ORDERS
// A loader that adds (s_B - s_E) mod Z and (s_C - s_A) mod Z must bring the sum back below Z,
// and for Z above 128 the sum can pass 255. Each code fixes the class of that sum and the order
// of g, and d is drawn until reason 9 (the order of g divides L) gives the wanted verdict. Past
// 255 the sum cut to 8 bits must give the other verdict, unless g = 1.
enum LoopSum { kSumBelow, kSumExact, kSumAbove, kSumPast255, kLoopSums };
static const char* const kLoopSumNames[kLoopSums] = {"below Z", "exactly Z", "above Z", "256 or more"};

struct LoopCase {
  int z;
  int nb;
  LoopSum sum;
  int order;  // of g, a divisor of 63
  bool refused;
};

static int gf_order(uint8_t g) {
  for (int n : {1, 3, 7, 9, 21, 63})
    if (bgn::gf_pow(g, n) == 1) return n;
  return 0;
}

static int loop_length(int d, int z) { return d ? z / std::gcd(d, z) : 1; }

static bool loop_refused(int sum, int z, int order) { return loop_length(sum % z, z) % order == 0; }

static int draw_shift_sum(Env& env, int z, LoopSum sum) {
  switch (sum) {
    case kSumBelow:
      return env.uniform(1, z - 1);
    case kSumExact:
      return z;
    case kSumAbove:
      return env.uniform(z + 1, std::min(2 * z - 2, 255));
    default:
      return env.uniform(256, 2 * z - 2);
  }
}

static bgn::Code loop_order_code(Env& env, const LoopCase& want, int& sum) {
  const int z = want.z;
  if (want.sum == kSumPast255 && 2 * z - 2 < 256) env.fail("no shift sum reaches 256 at Z = " + std::to_string(z));
  for (int tries = 0;; ++tries) {
    if (tries == 1000) env.fail("no shift sum in its class gives the wanted verdict at Z = " + std::to_string(z));
    sum = draw_shift_sum(env, z, want.sum);
    const bool cut_differs = loop_refused(sum % 256, z, want.order) != want.refused;
    if (loop_refused(sum, z, want.order) == want.refused && (want.sum != kSumPast255 || want.order == 1 || cut_differs))
      break;
  }

  // Shifts of A and E random, B and C placed for the two differences
  bgn::Code code = random_code(env, want.nb, z, true);
  const bgn::Entry& a = code.e[0][want.nb - 2];
  bgn::Entry& b = code.e[0][want.nb - 1];
  bgn::Entry& c = code.e[1][want.nb - 2];
  const bgn::Entry& e = code.e[1][want.nb - 1];
  const int difference_be = env.uniform(std::max(0, sum - (z - 1)), std::min(z - 1, sum));
  b.shift = static_cast<uint16_t>((e.shift + difference_be) % z);
  c.shift = static_cast<uint16_t>((a.shift + sum - difference_be) % z);

  // g = alpha^k of the wanted order, through h_B
  int multiple = env.uniform(1, want.order);
  while (std::gcd(multiple, want.order) != 1) multiple = env.uniform(1, want.order);
  const uint8_t g = bgn::gf_pow(2, 63 / want.order * multiple);
  b.coef = bgn::gf_div(bgn::gf_mul(g, bgn::gf_mul(e.coef, a.coef)), c.coef);
  return code;
}

static void test_parity_loop_orders(Env& env) {
  need_encoder(env);
  env.set_ctrl(false, env.soft_engine);

  // The last eight loads stay in the table for the jobs
  const LoopCase cases[] = {
      {32, 4, kSumBelow, 1, true},      {32, 6, kSumBelow, 63, false},    {32, 3, kSumExact, 1, true},
      {32, 9, kSumAbove, 21, false},    {63, 4, kSumBelow, 7, true},      {63, 6, kSumBelow, 9, false},
      {63, 9, kSumExact, 63, false},    {63, 4, kSumAbove, 63, true},     {96, 6, kSumBelow, 3, true},
      {96, 12, kSumAbove, 3, true},     {126, 4, kSumExact, 1, true},     {126, 6, kSumAbove, 21, true},
      {126, 9, kSumAbove, 9, false},    {150, 4, kSumAbove, 3, true},     {189, 6, kSumBelow, 21, true},
      {189, 4, kSumExact, 7, false},    {192, 9, kSumBelow, 3, false},    {192, 6, kSumExact, 3, false},
      {192, 4, kSumPast255, 1, true},   {189, 6, kSumPast255, 63, true},  {126, 4, kSumBelow, 9, true},
      {150, 6, kSumPast255, 3, true},   {96, 9, kSumAbove, 7, false},     {192, 4, kSumPast255, 3, true},
      {189, 9, kSumPast255, 9, false},  {63, 6, kSumAbove, 3, false},     {150, 9, kSumPast255, 3, false},
      {192, 6, kSumPast255, 3, false},
  };
  int refused_g[kLoopSums] = {}, refused_one[kLoopSums] = {}, accepted[kLoopSums] = {};
  int cut_flips[2] = {};  // accepted, refused
  const LoopCase* resident[kCodes] = {};
  int loads = 0;
  for (const LoopCase& want : cases) {
    int sum = 0;
    const bgn::Code code = loop_order_code(env, want, sum);

    // Stimulus against the model
    const int d = sum % want.z;
    const int length = loop_length(d, want.z);
    const bgn::ParityLoop loop = bgn::parity_loop(code);
    const int order = gf_order(loop.g);
    const bool refused = length % order == 0;
    const bool cut_refused = loop_refused(sum % 256, want.z, order);
    char text[200];
    std::snprintf(text, sizeof text, "Z = %d, Nb = %d, shift sum %d (%s), d = %d, L = %d, g of order %d, %s%s", want.z,
                  want.nb, sum, kLoopSumNames[want.sum], d, length, order, refused ? "refused" : "accepted",
                  sum < 256 ? "" : cut_refused ? ", refused with the sum cut to 8 bits"
                                               : ", accepted with the sum cut to 8 bits");
    if (loop.d != d || loop.length != length) env.fail(std::string("model's d or L differs: ") + text);
    if (order != want.order) env.fail(std::string("g not of the wanted order: ") + text);
    if (refused != want.refused) env.fail(std::string("verdict not the wanted one: ") + text);
    if (bgn::check_code_reason(code) != (refused ? bgn::kLoadNotInvertible : bgn::kLoadOk))
      env.fail(std::string("model's loader disagrees: ") + text);

    // Indices in turn, a VALID one cleared first
    const int index = loads++ % kCodes;
    if (env.sb.code_valid[index]) env.clear_code(index);
    env.note("code " + std::to_string(index) + ": " + text);
    env.load_code(index, code);
    resident[index] = refused ? nullptr : &want;
    if (!refused) ++accepted[want.sum];
    else if (loop.g != 1) ++refused_g[want.sum];
    else ++refused_one[want.sum];
    if (sum >= 256 && cut_refused != refused) ++cut_flips[refused];
  }

  // A sum of exactly Z gives d = 0 and L = 1, so only g = 1 is refused there
  for (int s = 0; s < kLoopSums; ++s) {
    const bool refused_seen = s == kSumExact ? refused_one[s] > 0 : refused_g[s] > 0;
    if (!refused_seen || !accepted[s])
      env.fail(std::string("shift sum class ") + kLoopSumNames[s] + " lacks a refused or an accepted code");
  }
  if (!cut_flips[0] || !cut_flips[1]) env.fail("past 255, no accepted or no refused code that an 8-bit sum would flip");

  // Jobs on the three latest accepted codes whose sum wrapped past Z
  std::vector<int> wrapped;
  bool past_255 = false;
  for (int back = 1; back <= kCodes && wrapped.size() < 3; ++back) {
    const int index = ((loads - back) % kCodes + kCodes) % kCodes;
    const LoopCase* loaded = resident[index];
    if (!loaded || loaded->sum < kSumAbove) continue;
    wrapped.push_back(index);
    past_255 = past_255 || loaded->sum == kSumPast255;
  }
  if (wrapped.size() < 2 || !past_255) env.fail("too few accepted codes with a wrapped sum left in the table");
  for (int index : wrapped) {
    env.encode_job(index, env.take_tag());
    env.decode_job(index, env.take_tag(), false, light_channel(env.code(index), 2));
  }
  env.finish();
}

// RESET IN MID-TRAFFIC
static void test_reset_mid_traffic(Env& env) {
  setup_default(env, false);
  env.dram.config.b_latency_max = 300;
  const auto& code = setup_code(env);
  for (int i = 0; i < 5; ++i) env.decodable_job(0, env.take_tag(), 4);
  env.run_until([&] { return env.dram.writes_outstanding() >= 3 && env.cmd.beat_in_frame() > 10; }, 20000,
                "write bursts outstanding and a frame half sent");

  env.assert_reset();
  env.run(2);

  // Offered from inside reset: must be taken exactly at E3
  const int header = env.raw_header(kOpDecodeHard, 3, 0, 288);
  env.run(2);
  env.release_reset();
  const uint64_t e0 = env.cycle();
  env.apb_master.idle_max = 0;
  env.apb_master.start(false, kRegId, 0);
  env.run_until([&] { return !env.apb_master.busy(); }, 100, "the first APB read");
  env.apb_master.idle_max = 3;
  if (env.apb_master.result().done_cycle != e0 + 3) env.fail("APB access with its setup phase at E1 did not complete at E3");
  if (env.apb_master.result().data != kIdValue) env.fail("first APB read after reset returned the wrong ID");
  env.run_until([&] { return env.sb.job(header).state != Job::kBuilt; }, 100, "the first header");
  if (env.cmd.last_header_cycle != e0 + 3) env.fail("header offered through reset not accepted at E3");
  env.wait_job(header);
  expect_status(env, header, bgn::kStCodeError);

  env.dram.config.b_latency_max = 50;
  setup_default(env, false);
  for (int i = 0; i < 4; ++i) env.decode_job(0, env.take_tag(), false, light_channel(code, 6));
  env.finish();
  env.check_statistics();
}

// Q-CHANNEL REQUEST WITH A HEADER OFFERED
static void test_qchannel_header(Env& env) {
  setup_default(env, false);
  const auto& code = setup_code(env);
  for (int i = 0; i < 3; ++i) env.decode_job(0, env.take_tag(), false, light_channel(code, 4));
  env.run_until([&] { return env.cmd.frames_pending() == 2 && env.cmd.beat_in_frame() > 50; }, 4000,
                "the second frame");
  env.qchannel.request_stop();
  env.run_until([&] { return env.qchannel.accepted() || env.qchannel.denied(); }, 5000, "a Q-channel answer");
  if (!env.qchannel.denied()) env.fail("request accepted with a header waiting");
  env.qchannel.request_run();
  env.run_until([&] { return !env.qchannel.denied(); }, 200, "QDENY to fall");
  env.wait_idle();

  // QREQn falls in the cycle a header is first offered
  env.run(40);
  env.decode_job(0, env.take_tag(), false, light_channel(code, 4));
  env.qchannel.request_stop();
  env.run_until([&] { return env.qchannel.accepted() || env.qchannel.denied(); }, 5000, "a Q-channel answer");
  if (!env.qchannel.denied()) env.fail("request accepted with a header offered");
  env.qchannel.request_run();
  env.wait_idle();

  // Idle request accepted, then work resumes
  env.run(40);
  env.qchannel.request_stop();
  env.run_until([&] { return env.qchannel.accepted() || env.qchannel.denied(); }, 200, "a Q-channel answer");
  if (!env.qchannel.accepted()) env.fail("idle instance denied the request");
  env.qchannel.request_run();
  env.run_until([&] { return !env.qchannel.accepted(); }, 200, "QACCEPTn to rise");
  env.decode_job(0, env.take_tag(), false, light_channel(code, 4));
  env.finish();
}

// INTERRUPT
static void test_irq(Env& env) {
  setup_default(env, false);
  const auto& code = setup_code(env);
  if (env.top->irq) env.fail("irq high after reset");

  env.cpl.stall = true;
  const int id = env.decode_job(0, 1, false, Channel());
  env.run_until([&] { return env.top->m_cpl_tvalid != 0; }, 20000, "a completion");
  env.run(2);
  if (!env.top->irq) env.fail("irq low with a completion queued");
  if (!(env.read_reg(kRegIrqStatus) & 1)) env.fail("IRQ_STATUS CPL low with a completion queued");
  env.write_reg(kRegIrqStatus, 0xF);
  if (!(env.read_reg(kRegIrqStatus) & 1)) env.fail("IRQ_STATUS CPL cleared by a write");
  env.write_reg(kRegIrqEnable, 0);
  env.run(2);
  if (env.top->irq) env.fail("irq high with every enable off");
  env.write_reg(kRegIrqEnable, 1);
  env.cpl.stall = false;
  env.wait_job(id);
  env.run(4);
  if (env.top->irq) env.fail("irq high after the completion queue drained");

  env.write_reg(kRegIrqEnable, 0xE);
  env.abort_header(30);
  env.run(20);
  if (!env.top->irq) env.fail("irq low after an ignored abort");
  if (env.read_reg(kRegIrqStatus) != (1u << kIrqAbort)) env.fail("IRQ_STATUS does not show only ABORT");
  env.write_reg(kRegIrqStatus, 1u << kIrqDup);
  if (!env.top->irq) env.fail("clearing DUP cleared ABORT");
  env.write_reg(kRegIrqStatus, 1u << kIrqAbort);
  env.run(2);
  if (env.top->irq) env.fail("irq high after W1C");
  env.decode_job(0, 2, false, light_channel(code, 3));
  env.finish();
}

// STATISTICS
static void test_statistics(Env& env) {
  setup_default(env, false);
  env.set_ctrl(false, false);
  const auto& code = setup_code(env);
  Channel heavy;
  heavy.ber = 0.03;
  Channel erased;
  erased.erased = true;
  for (int i = 0; i < 3; ++i) env.decode_job(0, env.take_tag(), false, light_channel(code, 2 + 3 * i));
  env.decode_job(0, env.take_tag(), false, heavy);
  env.decode_job(0, env.take_tag(), false, erased);
  crc_mismatch_job(env, 0, env.take_tag(), 3);
  env.raw_header(9, env.take_tag(), 0, 0);
  env.raw_header(kOpDecodeHard, env.take_tag(), 5, 1);
  env.raw_header(kOpDecodeHard, env.take_tag(), 0, 17);
  env.wait_idle();
  const int dma = env.decodable_job(0, 11, 4);
  env.dram.inject_write_error(env.sb.job(dma).buffer + 1000, 2);
  env.abort_header(12);
  env.set_ctrl(true, false);
  env.decode_job(0, 13, false, light_channel(code, 4));
  env.decode_job(0, 13, false, light_channel(code, 4));
  env.finish();
  env.check_statistics();

  for (int i = 0; i < kStats; ++i)
    if (i < 12 || i >= 16) env.write_reg(stat_reg(i), 0x55);
  for (int i = 0; i < kStats; ++i)
    if ((i < 12 || i >= 16) && i != kStatSoftCycles && env.read_reg(stat_reg(i)) != 0)
      env.fail("statistics counter not cleared by a write");
  env.sb.clear_statistics();
  env.decode_job(0, 14, false, light_channel(code, 7));
  env.finish();
  env.check_statistics();
}

// CLEAR THEN READ WITH NO IDLE CYCLE
// A clear takes effect at the edge that completes its write, and a read returns the value in its
// setup phase, so a read that follows the clear at once sees zero. A read of another counter in
// the same place sees that counter unchanged.
static uint64_t expected_count(Env& env, int index) {
  if (index < 12) return env.sb.cpl_count[index];
  switch (index) {
    case kStatFastIter: return env.sb.fast_iter;
    case kStatFlip01: return env.sb.flip01;
    case kStatFlip10: return env.sb.flip10;
    case kStatDupTag: return env.sb.dup_tag;
    case kStatAbortIgn:
      if (env.sb.abort_ign_min != env.sb.abort_ign_max) env.fail("ABORT_IGN is not known exactly");
      return env.sb.abort_ign_min;
    default: env.fail("no exact expectation for statistics counter " + std::to_string(index));
  }
}

static void forget_count(Env& env, int index) {
  if (index < 12) env.sb.cpl_count[index] = 0;
  if (index == kStatFastIter) env.sb.fast_iter = 0;
  if (index == kStatFlip01) env.sb.flip01 = 0;
  if (index == kStatFlip10) env.sb.flip10 = 0;
  if (index == kStatDupTag) env.sb.dup_tag = 0;
  if (index == kStatAbortIgn) env.sb.abort_ign_min = env.sb.abort_ign_max = 0;
}

static void test_clear_then_read(Env& env) {
  setup_default(env, false);
  env.set_ctrl(false, false);
  const auto& code = setup_code(env);
  for (int i = 0; i < 3; ++i) env.decode_job(0, 1 + i, false, light_channel(code, 4 + 3 * i));
  env.decodable_job(0, 9, 4);
  const int duplicate = env.decodable_job(0, 9, 4);
  env.finish();
  expect_dropped(env, duplicate);
  for (int tag : {20, 21, 22, 23, 24}) env.abort_header(tag);
  env.finish();
  env.check_statistics();

  std::vector<int> counters;
  for (int index : {kStatCpl + bgn::kStOkFast, kStatFastIter, kStatFlip01, kStatFlip10, kStatDupTag, kStatAbortIgn})
    if (expected_count(env, index)) counters.push_back(index);
  if (counters.size() < 4 || expected_count(env, kStatAbortIgn) != 5)
    env.fail("the traffic left fewer than four counters above zero or ABORT_IGN not at 5");

  char text[160];
  for (size_t k = 0; k < counters.size(); ++k) {
    const int index = counters[k];
    auto pair = env.apb_back_to_back(true, stat_reg(index), 0x55, false, stat_reg(index));
    if (pair.first.error || pair.second.error) env.fail("clear or read of a statistics counter refused");
    if (pair.second.data != 0) {
      std::snprintf(text, sizeof text, "statistics counter %d reads %u right after its clear, expected 0", index,
                    pair.second.data);
      env.fail(text);
    }
    forget_count(env, index);

    // Clear the same counter again and read the next one, which keeps its count
    if (k + 1 == counters.size()) break;
    const int next = counters[k + 1];
    pair = env.apb_back_to_back(true, stat_reg(index), 0, false, stat_reg(next));
    if (pair.second.data != expected_count(env, next)) {
      std::snprintf(text, sizeof text, "statistics counter %d reads %u right after a clear of counter %d, expected %llu",
                    next, pair.second.data, index, static_cast<unsigned long long>(expected_count(env, next)));
      env.fail(text);
    }
  }
  env.check_statistics();
}

// DRAM ERROR RESPONSES
static void test_dma_error(Env& env) {
  setup_default(env, false);
  env.dram.config.b_latency_max = 60;
  const auto& code = setup_code(env);
  const int slverr = env.decodable_job(0, 1, 4);
  env.dram.inject_write_error(env.sb.job(slverr).buffer + 2000, 2);
  const int decerr = env.decode_job(0, 2, false, Channel());
  env.dram.inject_write_error(env.sb.job(decerr).buffer + 4300, 3);
  const int good = env.decodable_job(0, 3, 4);
  env.finish();
  expect_status(env, slverr, bgn::kStDmaError);
  expect_status(env, decerr, bgn::kStDmaError);
  expect_status(env, good, bgn::kStOkFast);
  env.check_statistics();
}

// REGISTRY
void register_directed(std::vector<TestInfo>& tests) {
  tests.push_back({"registers", "directed", {"seed_register_walk"}, test_registers});
  tests.push_back({"code_loader", "directed", {"seed_loader_rules"}, test_code_loader});
  tests.push_back({"clean_codeword", "directed", {"seed_quiet_channel"}, test_clean_codeword});
  tests.push_back({"correctable", "directed", {"seed_light_errors"}, test_correctable});
  tests.push_back({"uncorrectable", "directed", {"seed_heavy_errors"}, test_uncorrectable});
  tests.push_back({"erased_page", "directed", {"seed_erased_page"}, test_erased_page});
  tests.push_back({"crc_mismatch", "directed", {"seed_wrong_codeword"}, test_crc_mismatch});
  tests.push_back({"malformed_headers", "directed", {"seed_bad_frames"}, test_malformed});
  tests.push_back({"abort_stages", "directed", {"seed_abort_walk"}, test_abort_stages});
  tests.push_back({"duplicate_tag", "directed", {"seed_duplicate"}, test_duplicate_tag});
  tests.push_back({"timeout", "directed", {"seed_cycle_limit"}, test_timeout});
  tests.push_back({"code_reload", "directed", {"seed_code_in_use"}, test_code_reload});
  tests.push_back({"clear_race", "directed", {"seed_clear_header_race"}, test_clear_race});
  tests.push_back({"budget_change", "directed", {"seed_budget_step"}, test_budget_change});
  tests.push_back({"single_job_idle", "directed", {"seed_one_then_silence"}, test_single_job_idle});
  tests.push_back({"wide_then_narrow", "directed", {"seed_wide_narrow"}, test_wide_then_narrow});
  tests.push_back({"odd_z", "directed", {"seed_odd_circulants"}, test_odd_z});
  tests.push_back({"reset_mid_traffic", "directed", {"seed_reset_writes"}, test_reset_mid_traffic});
  tests.push_back({"qchannel_header", "directed", {"seed_qchannel_close"}, test_qchannel_header});
  tests.push_back({"irq", "directed", {"seed_irq_bits"}, test_irq});
  tests.push_back({"statistics", "directed", {"seed_counters"}, test_statistics});
  tests.push_back({"clear_then_read", "directed", {"seed_no_idle_cycle"}, test_clear_then_read});
  tests.push_back({"dma_error", "directed", {"seed_bad_responses"}, test_dma_error});
  tests.push_back({"timeout_stages", "directed", {"seed_limit_walk"}, test_timeout_stages});
  tests.push_back({"parity_loop_orders", "directed", {"seed_loop_orders"}, test_parity_loop_orders});
}

}  // namespace tb
