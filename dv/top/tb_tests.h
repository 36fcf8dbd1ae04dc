#pragma once
#include <functional>
#include <vector>

#include "tb_env.h"

namespace tb {

struct TestInfo {
  const char* name;
  const char* group;  // directed, random, perf, soft, encode, perf_soft, power, stress
  std::vector<const char*> seeds;
  std::function<void(Env&)> run;
};

const std::vector<TestInfo>& all_tests();
void register_directed(std::vector<TestInfo>& tests);
void register_random(std::vector<TestInfo>& tests);
void register_soft(std::vector<TestInfo>& tests);
void register_power(std::vector<TestInfo>& tests);
void register_closure(std::vector<TestInfo>& tests);
void register_stress(std::vector<TestInfo>& tests);

// SHARED STIMULUS
const bgn::Code& setup_code(Env& env);
void setup_default(Env& env, bool early_stop_disable);
bgn::Code random_code(Env& env, int nb, int z, bool full);
Channel light_channel(const bgn::Code& code, int errors);
int crc_mismatch_job(Env& env, int code, int tag, int errors);
void need_encoder(Env& env);
void need_soft_engine(Env& env);

}  // namespace tb
