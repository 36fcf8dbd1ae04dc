#include "tb_cover.h"

#include "tb_env.h"
#include "verilated_cov.h"

namespace tb {

namespace {

const char* const kStatus[] = {"OK_FAST",    "OK_SOFT",      "OK_ENCODE",   "ERASED",
                               "REREAD",     "UNCORRECTABLE", "ABORTED",    "TIMEOUT",
                               "DMA_ERROR",  "CODE_ERROR",   "LENGTH_ERROR", "OPCODE_ERROR"};
const char* const kPath[] = {"parser", "fast", "soft", "encode"};
const char* const kQState[] = {"run", "request", "stopped", "exit", "denied", "continue"};

// Outcome cross, legal cells only: kind, status (UNCORRECTABLE split by the crc bit), path
const std::vector<std::string> kOutcomes = {
    "hard.OK_FAST.fast",          "hard.OK_SOFT.soft",          "hard.ERASED.fast",
    "hard.REREAD.fast",           "hard.REREAD.soft",           "hard.UNCORRECTABLE_CRC.fast",
    "hard.UNCORRECTABLE_CRC.soft", "hard.ABORTED.parser",       "hard.ABORTED.fast",
    "hard.ABORTED.soft",          "hard.TIMEOUT.parser",        "hard.TIMEOUT.fast",
    "hard.TIMEOUT.soft",          "hard.DMA_ERROR.fast",        "hard.DMA_ERROR.soft",
    "hard.CODE_ERROR.parser",     "hard.LENGTH_ERROR.parser",   "soft.OK_SOFT.soft",
    "soft.ERASED.soft",           "soft.UNCORRECTABLE.soft",    "soft.UNCORRECTABLE_CRC.soft",
    "soft.ABORTED.parser",        "soft.ABORTED.soft",          "soft.TIMEOUT.parser",
    "soft.TIMEOUT.soft",          "soft.DMA_ERROR.soft",        "soft.CODE_ERROR.parser",
    "soft.LENGTH_ERROR.parser",   "encode.OK_ENCODE.encode",    "encode.DMA_ERROR.encode",
    "encode.ABORTED.parser",      "encode.ABORTED.encode",      "encode.TIMEOUT.parser",
    "encode.TIMEOUT.encode",      "encode.CODE_ERROR.parser",   "encode.LENGTH_ERROR.parser",
    "other.OPCODE_ERROR.parser"};

const std::vector<std::string> kZeroIterations = {"hard.OK_FAST.fast", "hard.UNCORRECTABLE_CRC.fast",
                                                  "hard.UNCORRECTABLE_CRC.soft", "soft.OK_SOFT.soft",
                                                  "soft.UNCORRECTABLE_CRC.soft"};

// Stage of a job when an abort lands or its cycle limit runs out
const std::vector<std::string> kStopStages = {"parser.loading", "parser.queued",     "fast.decoding",
                                              "fast.writing",   "soft.token_wait",   "soft.decoding",
                                              "soft.writing",   "encode.before_read", "encode.reading"};

// Carried over from the first cover list of the testbench
const std::vector<std::string> kEvents = {
    "write_data_before_address", "write_bursts_outstanding_16", "write_burst_cut_at_512",
    "write_strobe_partial",      "write_error_response",        "read_error_response",
    "completion_stalled",        "tag_reused_next_cycle",       "duplicate_dropped",
    "duplicate_at_completion",   "abort_idle_tag",              "abort_path_parser",
    "abort_path_fast",           "abort_path_soft",             "abort_path_encode",
    "abort_after_writes",        "abort_lost_to_completion",    "timeout",
    "reset_with_writes_outstanding", "reset_with_reads_outstanding", "reset_with_frame_open",
    "qchannel_accept",           "qchannel_deny",               "stop_cut_an_enable",
    "stop_cut_engine_enable",    "token_granted"};

const char* kind_of(const Job& job) {
  switch (job.op) {
    case kOpDecodeHard: return "hard";
    case kOpDecodeSoft: return "soft";
    case kOpEncode: return "encode";
    default: return "other";
  }
}

}  // namespace

Coverage::Coverage(Env& env) : env_(env) {
  for (const auto& cell : kOutcomes) declare("outcome." + cell);
  for (const auto& cell : kZeroIterations) declare("zero_iterations." + cell);
  for (const char* cause : {"abort", "timeout"})
    for (const auto& stage : kStopStages) declare(std::string("stop.") + cause + "." + stage);
  for (const char* source : {"header", "apb"})
    for (const char* result : {"idle_tag", "stopped", "lost_to_completion"})
      declare(std::string("abort.") + source + "." + result);
  for (const char* path : {"fast", "soft", "encode"})
    for (const char* shape : {"z32", "z192", "z_multiple_16", "z_not_multiple_16", "nb3", "nb36"})
      declare(std::string("code.") + path + "." + shape);
  for (const char* grant : {"at_once", "late", "withheld"}) declare(std::string("token.") + grant);
  for (const char* state : kQState) declare(std::string("qchannel.") + state);
  for (const char* direction : {"read", "write"})
    for (const char* resp : {"slverr", "decerr"}) declare(std::string("dram_error.") + direction + "." + resp);
  for (const char* port : {"cmd", "cpl", "enc", "aw", "w", "b", "ar", "r", "apb"})
    declare(std::string("backpressure.") + port);
  for (const auto& event : kEvents) declare("event." + event);
  for (const char* point : {"spread_default_code", "spread_small_code", "kill_in_decode", "next_layer_change"})
    declare(std::string("layer_stop.") + point);
}

void Coverage::declare(const std::string& bin) { bins_[bin] = 0; }

// The map nodes never move, so their counters can be handed to the coverage data
void Coverage::attach(VerilatedContext& context) {
#if VM_COVERAGE
  for (auto& bin : bins_)
    VL_COVER_INSERT(context.coveragep(), "tb", &bin.second, "page", "v_user/tb_cover", "comment",
                    bin.first.c_str());
#else
  (void)context;
#endif
}

void Coverage::hit(const std::string& bin) {
  auto found = bins_.find(bin);
  if (found == bins_.end()) found = bins_.find("event." + bin);
  if (found == bins_.end()) env_.fail("cover bin " + bin + " is not declared");
  ++found->second;
}

const char* Coverage::stage(const Env& env, const Job& job) {
  if (job.op == kOpEncode) return job.reads_issued ? "reading" : "before_read";
  if (!job.loaded) return "loading";
  if (job.bursts_issued) return "writing";

  // The token belongs to this job only when no other loaded job is bound for the soft engine
  int soft_jobs = 0;
  for (const Job& other : env.sb.jobs())
    if (other.state == Job::kActive && other.loaded && other.parser_status < 0 && other.has_expect &&
        (other.op == kOpDecodeSoft || other.expect.path == bgn::kPathSoft))
      ++soft_jobs;
  const bool soft_bound = job.op == kOpDecodeSoft || job.expect.path == bgn::kPathSoft;
  if (soft_bound && soft_jobs == 1 && env.top->tok_req && !env.token.granted()) return "token_wait";
  return "decoding";
}

// PORT BINS
void Coverage::sample(const Vbgn_top& top) {
  if (env_.in_reset()) {
    req_q_ = gnt_q_ = false;
    qstate_ = -1;
    return;
  }

  // Backpressure, from either side of each port
  if (top.s_cmd_tvalid && !top.s_cmd_tready) hit("backpressure.cmd");
  if (top.m_cpl_tvalid && !top.m_cpl_tready) hit("backpressure.cpl");
  if (top.m_enc_tvalid && !top.m_enc_tready) hit("backpressure.enc");
  if (top.m_axi_awvalid && !top.m_axi_awready) hit("backpressure.aw");
  if (top.m_axi_wvalid && !top.m_axi_wready) hit("backpressure.w");
  if (top.m_axi_bvalid && !top.m_axi_bready) hit("backpressure.b");
  if (top.m_axi_arvalid && !top.m_axi_arready) hit("backpressure.ar");
  if (top.m_axi_rvalid && !top.m_axi_rready) hit("backpressure.r");
  if (top.s_apb_psel && top.s_apb_penable && !top.s_apb_pready) hit("backpressure.apb");

  // DRAM error responses, not counting stray beats
  if (top.m_axi_bvalid && top.m_axi_bready && top.m_axi_bresp >= 2 && !env_.dram.stray_b_shown())
    hit(top.m_axi_bresp == 2 ? "dram_error.write.slverr" : "dram_error.write.decerr");
  if (top.m_axi_rvalid && top.m_axi_rready && top.m_axi_rresp >= 2 && !env_.dram.stray_r_shown())
    hit(top.m_axi_rresp == 2 ? "dram_error.read.slverr" : "dram_error.read.decerr");

  // Token grant timing. A grant at the earliest edge the arbiter can answer is seen one cycle
  // after the request.
  if (top.tok_req && !req_q_) {
    request_cycle_ = env_.cycle();
    request_withheld_ = false;
  }
  if (top.tok_req && !top.tok_gnt && env_.token.withhold && !request_withheld_) {
    request_withheld_ = true;
    hit("token.withheld");
  }
  if (top.tok_gnt && !gnt_q_ && req_q_)
    hit(env_.cycle() - request_cycle_ <= 1 && !request_withheld_ ? "token.at_once" : "token.late");
  req_q_ = top.tok_req;
  gnt_q_ = top.tok_gnt;

  // Q-channel state, entered
  int state;
  if (top.qdeny)
    state = top.qreq_n ? 5 : 4;
  else if (!top.qaccept_n)
    state = top.qreq_n ? 3 : 2;
  else
    state = top.qreq_n ? 0 : 1;
  if (state != qstate_) hit(std::string("qchannel.") + kQState[state]);
  qstate_ = state;

  // Stage at the edge where a cycle limit runs out
  for (const Job& job : env_.sb.jobs()) {
    if (job.state != Job::kActive || !job.cycle_limit) continue;
    if (env_.cycle() == job.accept_cycle + job.cycle_limit) {
      Job& running = env_.sb.job(job.id);
      running.limit_stage = stage(env_, job);
    }
  }
}

// ABORTS AND COMPLETIONS
void Coverage::on_abort(Job* job, bool by_apb) {
  if (!job) {
    hit(std::string("abort.") + (by_apb ? "apb" : "header") + ".idle_tag");
    return;
  }
  job->abort_by_apb = by_apb;
  if (!job->abort_stage) job->abort_stage = stage(env_, *job);
}

void Coverage::on_completion(const Job& job, int status, int path, bool crc, int iterations) {
  const std::string kind = kind_of(job);
  const std::string where = kPath[path & 3];
  std::string outcome = kStatus[status < 12 ? status : 11];
  if (status == bgn::kStUncorrectable && crc) outcome += "_CRC";
  const std::string cell = kind + "." + outcome + "." + where;
  if (bins_.count("outcome." + cell)) hit("outcome." + cell);
  else env_.note("completion outside the outcome cross: " + cell);
  if (iterations == 0 && bins_.count("zero_iterations." + cell)) hit("zero_iterations." + cell);

  const bool stopped = status == bgn::kStAborted || status == bgn::kStTimeout;
  if (stopped) {
    const char* at = status == bgn::kStAborted ? job.abort_stage : job.limit_stage;
    std::string stage_name = at ? at : "decoding";
    if (path == bgn::kPathParser) stage_name = stage_name == "loading" ? "loading" : "queued";
    const std::string bin =
        std::string("stop.") + (status == bgn::kStAborted ? "abort." : "timeout.") + where + "." + stage_name;
    if (bins_.count(bin)) hit(bin);
    else env_.note("stop outside the stage cross: " + bin);
  }
  if (job.aborts)
    hit(std::string("abort.") + (job.abort_by_apb ? "apb" : "header") +
        (status == bgn::kStAborted ? ".stopped" : ".lost_to_completion"));

  if (path == bgn::kPathParser || stopped) return;
  const bgn::Code& code = env_.code(job.code);
  const std::string prefix = "code." + where + ".";
  if (code.z == 32) hit(prefix + "z32");
  else if (code.z == 192) hit(prefix + "z192");
  else if (code.z % 16 == 0) hit(prefix + "z_multiple_16");
  else hit(prefix + "z_not_multiple_16");
  if (code.nb == 3) hit(prefix + "nb3");
  if (code.nb == 36) hit(prefix + "nb36");
}

}  // namespace tb
