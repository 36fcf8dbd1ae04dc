#include <chrono>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>

#include "tb_env.h"
#include "tb_tests.h"

static std::string plusarg(int argc, char** argv, const char* name) {
  const std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  return "";
}

int main(int argc, char** argv) {
  const std::string list = plusarg(argc, argv, "list");
  if (!list.empty()) {
    bool any = false;
    for (const auto& test : tb::all_tests())
      if (test.group == list)
        for (const auto& seed : test.seeds) {
          std::printf("%s:%s\n", test.name, seed);
          any = true;
        }
    return any ? 0 : 1;
  }

  const std::string name = plusarg(argc, argv, "test");
  const std::string seed = plusarg(argc, argv, "seed");
  const tb::TestInfo* test = nullptr;
  for (const auto& t : tb::all_tests())
    if (name == t.name) test = &t;
  if (!test) {
    std::fprintf(stderr, "unknown test '%s'\n", name.c_str());
    return 2;
  }
  const std::string seed_name = seed.empty() ? test->seeds[0] : seed;

  const auto start = std::chrono::steady_clock::now();
  std::unique_ptr<tb::Env> env;
  bool passed = true;
  std::string reason;
  try {
    env.reset(new tb::Env(name, seed_name, argc, argv));
    env->trace = !plusarg(argc, argv, "trace").empty();
    const std::string length = plusarg(argc, argv, "length");
    if (!length.empty()) env->length_percent = std::stoi(length);
    if (env->length_percent < 1 || env->length_percent > 100) env->fail("+length must be 1 to 100");
    test->run(*env);

    // Counters against the scoreboard after every test, unless it ends stopped or in reset
    if (env->final_statistics && !env->in_reset() && env->qchannel.qreq_n()) {
      env->finish();
      env->check_statistics();
    }
  } catch (const tb::TestFailure& failure) {
    passed = false;
    reason = failure.what();
  } catch (const std::exception& error) {
    passed = false;
    reason = std::string("exception: ") + error.what();
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  const unsigned long long cycles = env ? env->cycle() : 0;
  const unsigned long long completions = env ? env->sb.completions : 0;
  std::printf("%s %s %s: %llu cycles, %llu completions, %.1f s%s%s\n", passed ? "PASS" : "FAIL", name.c_str(),
              seed_name.c_str(), cycles, completions, seconds, passed ? "" : "\n  ", reason.c_str());
  if (env)
    for (const auto& bin : env->coverage.bins())
      if (bin.second) std::printf("  cover %s %llu\n", bin.first.c_str(), static_cast<unsigned long long>(bin.second));
  return passed ? 0 : 1;
}
