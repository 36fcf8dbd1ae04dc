#pragma once
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "Vbgn_top.h"
#include "verilated.h"

namespace tb {

class Env;
struct Job;

// Functional cover bins. Every bin is declared up front, so a bin that no test reaches still shows
// with a count of zero, and a coverage build files each bin as a user point of the coverage data.
class Coverage {
 public:
  explicit Coverage(Env& env);
  void attach(VerilatedContext& context);

  void hit(const std::string& bin);
  const std::map<std::string, uint64_t>& bins() const { return bins_; }

  void sample(const Vbgn_top& top);
  void on_abort(Job* job, bool by_apb);
  void on_completion(const Job& job, int status, int path, bool crc, int iterations);

  // Stage names, also used by the bin names
  static const char* stage(const Env& env, const Job& job);

 private:
  void declare(const std::string& bin);

  Env& env_;
  std::map<std::string, uint64_t> bins_;

  // PORT HISTORY
  bool req_q_ = false;
  bool gnt_q_ = false;
  uint64_t request_cycle_ = 0;
  bool request_withheld_ = false;
  int qstate_ = -1;
};

}  // namespace tb
