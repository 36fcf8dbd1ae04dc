#include "tb_score.h"

#include <algorithm>
#include <cstdio>

#include "tb_env.h"

namespace tb {

const char* status_name(int status) {
  static const char* const kNames[] = {"OK_FAST",       "OK_SOFT", "OK_ENCODE", "ERASED",
                                       "REREAD",        "UNCORRECTABLE", "ABORTED", "TIMEOUT",
                                       "DMA_ERROR",     "CODE_ERROR", "LENGTH_ERROR", "OPCODE_ERROR"};
  return (status >= 0 && status < 12) ? kNames[status] : "RESERVED";
}

static bool ok_status(int status) { return status == bgn::kStOkFast || status == bgn::kStOkSoft; }

bool Job::may_write() const {
  return decode() && has_expect && parser_status < 0 && ok_status(expect.status);
}

int Scoreboard::add(Job job) {
  job.id = static_cast<int>(jobs_.size());
  jobs_.push_back(std::move(job));
  return jobs_.back().id;
}

int Scoreboard::active_count() const {
  int count = 0;
  for (int id : active_) count += id >= 0;
  return count;
}

bool Scoreboard::soft_work_pending() const {
  for (int id : active_) {
    if (id < 0) continue;
    const Job& job = jobs_[id];
    if (job.loaded && job.parser_status < 0 && job.has_expect && (job.op == 2 || job.expect.path == bgn::kPathSoft))
      return true;
  }
  return false;
}

int Scoreboard::code_users(int code) const {
  int count = 0;
  for (int id : active_)
    if (id >= 0 && jobs_[id].code == code && jobs_[id].op >= 1 && jobs_[id].op <= 3) ++count;
  return count;
}

void Scoreboard::fail(const Job& job, const std::string& what) {
  char text[160];
  std::snprintf(text, sizeof text, "job %d (tag %d, op %d, code %d, buffer 0x%llx): ", job.id, job.tag, job.op,
                job.code, static_cast<unsigned long long>(job.buffer));
  env_.fail(text + what);
}

// HEADER ACCEPTANCE
void Scoreboard::on_header(int id, uint64_t cycle) {
  Job& job = jobs_.at(id);
  if (env_.trace) {
    char text[160];
    std::snprintf(text, sizeof text, "header job %d op %d tag %d code %d, %d data beats%s, model %s", id, job.op,
                  job.tag, job.code, job.data_beats, job.length_error ? " (length error)" : "",
                  job.has_expect ? status_name(job.expect.status) : "-");
    env_.note(text);
  }
  reserved_[job.tag] = false;

  if (job.op == 4) {
    job.state = Job::kCommand;
    job.accept_cycle = cycle;
    on_abort(job.tag);
    return;
  }
  if (active_[job.tag] >= 0) {
    job.state = Job::kDuplicate;
    dup_cycle_[job.tag] = cycle;
    env_.cover("duplicate_dropped");
    ++dup_tag;
    return;
  }

  if (last_done_[job.tag] && last_done_[job.tag] + 1 == cycle) env_.cover("tag_reused_next_cycle");
  job.state = Job::kActive;
  job.accept_cycle = cycle;
  job.cycle_limit = env_.regs.cycle_limit;
  active_[job.tag] = id;
  if (job.op < 1 || job.op > 4)
    job.parser_status = bgn::kStOpcodeError;
  else if (!code_valid[job.code])
    job.parser_status = bgn::kStCodeError;
  else if (job.length_error)
    job.parser_status = bgn::kStLengthError;
  else if (!job.has_expect)
    fail(job, "accepted as a well-formed job but the test gave no expected result");
}

void Scoreboard::on_abort(int tag, bool by_apb) {
  const int id = active_[tag];
  env_.coverage.on_abort(id < 0 ? nullptr : &jobs_[id], by_apb);
  if (id < 0) {
    env_.cover("abort_idle_tag");
    ++abort_ign_min;
    ++abort_ign_max;
    return;
  }
  ++jobs_[id].aborts;
  jobs_[id].abort_marked = true;
  ++abort_ign_max;
}

// COMPLETIONS
void Scoreboard::on_completion(uint64_t word, uint64_t cycle) {
  const int tag = word & 31;
  const int status = (word >> 8) & 15;
  const int path = (word >> 12) & 3;
  const bool crc = (word >> 14) & 1;
  const int iterations = (word >> 16) & 31;
  const uint32_t flips01 = (word >> 24) & 0xFFFF;
  const uint32_t flips10 = (word >> 40) & 0xFFFF;
  const uint64_t reserved = word & 0xFF00000000E080E0ull;

  char text[200];
  std::snprintf(text, sizeof text, "completion 0x%016llx (tag %d, %s, path %d, crc %d, iterations %d, flips %u/%u)",
                static_cast<unsigned long long>(word), tag, status_name(status), path, crc, iterations, flips01,
                flips10);
  const std::string seen(text);
  if (env_.trace) env_.note(seen);
  if (reserved) env_.fail(seen + ": reserved bits set");
  const int id = active_[tag];
  if (id < 0) env_.fail(seen + ": tag is not active");
  Job& job = jobs_[id];
  job.completion = word;
  job.status_seen = status;
  job.path_seen = path;

  const bool stopped = status == bgn::kStAborted || status == bgn::kStTimeout;
  if (job.must_abort && status != bgn::kStAborted) fail(job, seen + ": expected ABORTED");
  if (job.must_timeout && status != bgn::kStTimeout) fail(job, seen + ": expected TIMEOUT");
  if (job.cycle_limit && cycle >= job.accept_cycle + job.cycle_limit && status != bgn::kStTimeout)
    ++abort_ign_max;

  if (stopped) {
    if (status == bgn::kStAborted && !job.abort_marked) fail(job, seen + ": ABORTED without an abort");

    // One abort marked an ABORTED job and every other abort of it changed nothing. A TIMEOUT job
    // was marked by its limit, so each of its aborts changed nothing.
    abort_ign_min += job.aborts - (status == bgn::kStAborted ? 1 : 0);
    if (status == bgn::kStTimeout) {
      if (!job.cycle_limit) fail(job, seen + ": TIMEOUT with the cycle limit off");
      if (cycle < job.accept_cycle + job.cycle_limit) fail(job, seen + ": TIMEOUT before the limit");
    }
    if (crc || iterations || flips01 || flips10) fail(job, seen + ": ABORTED and TIMEOUT carry no counts");
    const bool path_ok = path == bgn::kPathParser || (job.op == 1 && path != bgn::kPathEncode) ||
                         (job.op == 2 && path == bgn::kPathSoft) || (job.op == 3 && path == bgn::kPathEncode);
    if (!path_ok) fail(job, seen + ": path cannot have stopped this job");
    if (job.abort_path >= 0 && path != job.abort_path) fail(job, seen + ": wrong stopping stage");
    // A stopped encode job that had started reading owes a full-length frame marked bad.
    if (job.op == 3 && job.reads_issued && !job.enc_frame)
      fail(job, seen + ": encode job stopped after its reads began but sent no frame");
  } else {
    if (job.aborts) abort_ign_min += job.aborts;
    int want_status, want_path, want_iter = 0;
    bool want_crc = false;
    uint32_t want01 = 0, want10 = 0;
    if (job.parser_status >= 0) {
      want_status = job.parser_status;
      want_path = bgn::kPathParser;
    } else if (job.op == 3) {
      want_status = job.read_error ? bgn::kStDmaError : bgn::kStOkEncode;
      want_path = bgn::kPathEncode;
      if (!job.enc_frame) fail(job, seen + ": encode completed before its frame");
      if (job.enc_bad != job.read_error && status == want_status)
        fail(job, seen + ": frame bad flag does not match the read responses");
    } else if (job.write_error) {
      want_status = bgn::kStDmaError;
      want_path = job.expect.path;
      want_iter = job.expect.iterations;
    } else {
      want_status = job.expect.status;
      want_path = job.expect.path;
      want_crc = job.expect.crc_flag;
      want_iter = job.expect.iterations;
      want01 = job.expect.flips01;
      want10 = job.expect.flips10;
    }
    if (status != want_status || path != want_path || crc != want_crc || iterations != want_iter ||
        flips01 != want01 || flips10 != want10) {
      std::snprintf(text, sizeof text, ": expected %s, path %d, crc %d, iterations %d, flips %u/%u",
                    status_name(want_status), want_path, want_crc, want_iter, want01, want10);
      fail(job, seen + text);
    }
  }

  // Order within a path follows header acceptance. A fallback joins the soft path only once its
  // fast decode has failed, so fallbacks are ordered among themselves and soft jobs among themselves.
  const int stream = (path == bgn::kPathSoft && job.op == kOpDecodeHard) ? 4 : path;
  if (job.accept_cycle < path_latest_[stream]) fail(job, seen + ": overtook a later job on the same path");
  path_latest_[stream] = std::max(path_latest_[stream], job.accept_cycle);

  // DRAM side of the job
  if (job.bursts_open) fail(job, seen + ": completion before the last write response");
  if (ok_status(status)) {
    if (job.bytes_written != job.data_bytes) {
      std::snprintf(text, sizeof text, ": %d of %d data bytes written", job.bytes_written, job.data_bytes);
      fail(job, seen + text);
    }
    for (int i = 0; i < job.data_bytes; ++i)
      if (env_.dram.read_byte(job.buffer + i) != job.expect.data[i]) {
        std::snprintf(text, sizeof text, ": DRAM byte %d differs at completion", i);
        fail(job, seen + text);
      }
  } else if (!stopped && status != bgn::kStDmaError && job.bytes_written) {
    fail(job, seen + ": bytes were written for a status that writes nothing");
  }

  // Tally for the statistics counters
  ++cpl_count[status];
  if (path == bgn::kPathFast) fast_iter += iterations;
  if (path == bgn::kPathSoft) {
    soft_iter += iterations;
    ++soft_completions;
  }
  flip01 += flips01;
  flip10 += flips10;
  ++completions;
  last_completion_cycle = cycle;

  if (stopped) {
    static const char* const kStopCover[] = {"abort_path_parser", "abort_path_fast", "abort_path_soft",
                                              "abort_path_encode"};
    env_.cover(status == bgn::kStTimeout ? "timeout" : kStopCover[path]);
    if (job.bytes_written) env_.cover("abort_after_writes");
  }
  if (job.aborts && !stopped) env_.cover("abort_lost_to_completion");
  if (dup_cycle_[tag] == cycle) env_.cover("duplicate_at_completion");
  env_.coverage.on_completion(job, status, path, crc, iterations);
  last_done_[tag] = cycle;
  job.state = Job::kDone;
  job.done_cycle = cycle;
  job.written.clear();
  job.written.shrink_to_fit();
  active_[tag] = -1;
}

// DRAM
int Scoreboard::job_at(uint64_t address, bool encode) const {
  for (int id : active_) {
    if (id < 0) continue;
    const Job& job = jobs_[id];
    if (encode != (job.op == 3)) continue;
    const uint64_t length = encode ? (job.data_bytes - 4 + 31) / 32 * 32 : job.data_bytes;
    if (address >= job.buffer && address < job.buffer + length) return id;
  }
  return -1;
}

void Scoreboard::on_aw(uint64_t address, int beats) {
  const uint64_t end = address + 32ull * beats - 1;
  const int id = job_at(address, false);
  char text[120];
  std::snprintf(text, sizeof text, "write burst 0x%llx, %d beats", static_cast<unsigned long long>(address), beats);
  if (env_.trace) env_.note(text);
  if (id < 0) env_.fail(std::string(text) + ": outside every active job's buffer");
  Job& job = jobs_[id];
  if (!job.may_write()) fail(job, std::string(text) + ": job has no data to write");
  if (end >= job.buffer + (job.data_bytes + 31) / 32 * 32) fail(job, std::string(text) + ": runs past the buffer");
  ++job.bursts_open;
  ++job.bursts_issued;
}

void Scoreboard::on_write_byte(uint64_t address, uint8_t value) {
  const int id = job_at(address, false);
  char text[120];
  std::snprintf(text, sizeof text, "write of byte 0x%llx", static_cast<unsigned long long>(address));
  if (id < 0) env_.fail(std::string(text) + ": outside every active job's buffer");
  Job& job = jobs_[id];
  if (!job.may_write()) fail(job, std::string(text) + ": job has no data to write");
  const size_t offset = address - job.buffer;
  if (value != job.expect.data[offset]) {
    std::snprintf(text, sizeof text, "data byte %zu written as 0x%02x, model 0x%02x", offset, value,
                  job.expect.data[offset]);
    fail(job, text);
  }
  if (job.written.empty()) job.written.assign(job.data_bytes, 0);
  if (!job.written[offset]) {
    job.written[offset] = 1;
    ++job.bytes_written;
  }
}

void Scoreboard::on_b(uint64_t address, int beats, int resp) {
  const int id = job_at(address, false);
  if (id < 0) env_.fail("write response for a burst of no active job");
  Job& job = jobs_[id];
  if (job.bursts_open <= 0) fail(job, "more write responses than bursts");
  (void)beats;
  --job.bursts_open;
  if (resp >= 2) job.write_error = true;
}

void Scoreboard::on_ar(uint64_t address, int beats) {
  const int id = job_at(address, true);
  char text[120];
  std::snprintf(text, sizeof text, "read burst 0x%llx, %d beats", static_cast<unsigned long long>(address), beats);
  if (id < 0) env_.fail(std::string(text) + ": outside every active encode job's sector");
  Job& job = jobs_[id];
  ++job.reads_issued;
  const uint64_t end = address + 32ull * beats;
  if (end > job.buffer + (job.data_bytes - 4 + 31) / 32 * 32) fail(job, std::string(text) + ": runs past the sector");
}

void Scoreboard::on_ar_offer(uint64_t address, uint64_t cycle) {
  const int id = job_at(address, true);
  if (id >= 0 && !jobs_[id].read_offered) jobs_[id].read_offered = cycle;
}

void Scoreboard::on_r_error(uint64_t address) {
  const int id = job_at(address, true);
  if (id >= 0) jobs_[id].read_error = true;
}

void Scoreboard::on_read_burst_end(uint64_t address, int beats) {
  const int id = job_at(address, true);
  if (id >= 0) jobs_[id].read_beats_ended += beats;
}

// An RLAST out of place reaches every encode job with a burst outstanding or on AR, or with its
// request taken or in progress. From the ports that is every job whose read has been offered and
// whose bursts have not all ended.
int Scoreboard::on_rlast_fault() {
  int reached = 0;
  for (int id : active_) {
    if (id < 0) continue;
    Job& job = jobs_[id];
    if (job.op != 3 || !job.read_offered || job.read_beats_ended >= (job.data_bytes - 4 + 31) / 32) continue;
    job.read_error = true;
    ++reached;
  }
  return reached;
}

// ENCODER STREAM
void Scoreboard::on_enc_frame(int tag, const std::vector<Word256>& beats, bool bad) {
  const int id = active_[tag];
  char text[160];
  if (id < 0 || jobs_[id].op != 3) {
    std::snprintf(text, sizeof text, "encoder frame for tag %d, which has no active encode job", tag);
    env_.fail(text);
  }
  Job& job = jobs_[id];
  if (job.enc_frame) fail(job, "second encoder frame");
  job.enc_frame = true;
  job.enc_bad = bad;
  const size_t bits = static_cast<size_t>(env_.code(job.code).n()) * 6;
  const size_t want_beats = (bits + 255) / 256;
  if (beats.size() != want_beats) {
    std::snprintf(text, sizeof text, "encoder frame of %zu beats, expected %zu", beats.size(), want_beats);
    fail(job, text);
  }
  if (bad) return;
  for (size_t k = 0; k < beats.size(); ++k)
    for (int byte = 0; byte < 32; ++byte) {
      const size_t index = 32 * k + byte;
      const uint8_t got = (beats[k][byte / 4] >> (8 * (byte % 4))) & 0xFF;
      const uint8_t model = index < job.enc_plane.size() ? job.enc_plane[index] : 0;
      if (got != model) {
        std::snprintf(text, sizeof text, "encoder beat %zu byte %d is 0x%02x, model 0x%02x", k, byte, got, model);
        fail(job, text);
      }
    }
}

// RESET
void Scoreboard::on_reset() {
  for (int& id : active_) {
    if (id >= 0) jobs_[id].state = Job::kDropped;
    id = -1;
  }
  for (Job& job : jobs_)
    if (job.state == Job::kBuilt) job.state = Job::kDropped;
  reserved_.fill(false);
  path_latest_.fill(0);
  clear_statistics();
  for (bool& valid : code_valid) valid = false;
}

void Scoreboard::clear_statistics() {
  cpl_count.fill(0);
  fast_iter = soft_iter = flip01 = flip10 = dup_tag = 0;
  abort_ign_min = abort_ign_max = 0;
  clear_soft_cycles();
}

}  // namespace tb
