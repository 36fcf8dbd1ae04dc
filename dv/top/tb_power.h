#pragma once
#include <utility>

#include "Vbgn_top.h"
#include "Vbgn_top___024root.h"
#include "tb_tests.h"

namespace tb {

// CLOCK ENABLES
// The four enables are not ports. bgn_pwr marks their wires public for reading, so Verilator keeps
// them as members of the model's root under their flattened names.
enum Engine { kEngineFast, kEngineOutput, kEngineSoft, kEngineEncoder, kEngines };

inline bool clock_enable(const Vbgn_top& top, int engine) {
  const Vbgn_top___024root& root = *top.rootp;
  switch (engine) {
    case kEngineFast: return root.bgn_top__DOT__u_pwr__DOT__pwr_hdd_en;
    case kEngineOutput: return root.bgn_top__DOT__u_pwr__DOT__pwr_out_en;
    case kEngineSoft: return root.bgn_top__DOT__u_pwr__DOT__pwr_soft_en;
    default: return root.bgn_top__DOT__u_pwr__DOT__pwr_enc_en;
  }
}

inline const char* engine_name(int engine) {
  static const char* const kNames[kEngines] = {"fast path", "output path", "soft engine", "encoder"};
  return kNames[engine];
}

// FALLBACK WORDS
// A hard word that the fast path fails and the hard-input EMS decode corrects.
inline int fallback_word(Env& env, int tag) {
  const auto& code = setup_code(env);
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

// RATED STREAM
// One word in 100 needs the fallback, the rest decode on the fast path. A word starts every
// spacing cycles from start, or as fast as the command port takes them with spacing 0.
inline void rated_stream(Env& env, int words, int spacing, uint64_t start) {
  for (int i = 0; i < words; ++i) {
    if (i % 100 == 50)
      fallback_word(env, env.take_tag());
    else
      env.decodable_job(0, env.take_tag(), env.uniform(0, 4));
    if (spacing)
      env.run_until([&] { return env.cycle() >= start + static_cast<uint64_t>(spacing) * (i + 1); },
                    2 * spacing + 1000, "the next slot of the stream");
  }
  env.wait_idle();
  env.run(kIdleEnableCycles + 4);
}

}  // namespace tb
