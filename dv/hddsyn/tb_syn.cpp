#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vbgn_syn.h"
#include "code.h"
#include "job.h"
#include "verilated.h"

using namespace bgn;

// BUILD SIZE
// The reduced build holds circulants up to 32 only, so its codes are drawn at Z = 32 and the
// reduced code takes the place of the default code.
#ifdef BGN_REDUCED
static constexpr int kZLargest = 32;
#else
static constexpr int kZLargest = 192;
#endif
static constexpr int kColWords = kZLargest * 6 / 32;
static_assert(sizeof(Vbgn_syn::cmd_col_data) == kColWords * sizeof(uint32_t), "column port does not match the build size");

static int fit_z(int z) { return std::min(z, kZLargest); }

static Code random_code(std::mt19937_64& rng, int z, int nb, bool full) {
  for (;;) {
    Code c;
    c.nb = nb;
    c.z = z;
    for (int j = 0; j < nb; ++j)
      for (int i = 0; i < 2; ++i) {
        bool nz = j < nb - 2 ? (rng() % 3 != 0) || (i == 0 && rng() % 2) : (j == nb - 2 ? true : (full || i == 1));
        c.e[i][j].nz = nz;
        if (nz) {
          c.e[i][j].shift = rng() % z;
          c.e[i][j].coef = 1 + rng() % 63;
        }
      }
    if (check_code(c).empty()) return c;
  }
}

struct Page {
  int idx, code;
  std::vector<uint8_t> sym;
  int thr = -1;
  bool zero, erased_by_count;
  int zeros;
};

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::unique_ptr<Vbgn_syn> top(new Vbgn_syn);
  std::mt19937_64 rng(0x5eed0003);
  int errors = 0;
  const int kPages = 400;
  Code codes[8];
  codes[0] = default_code();
  if (codes[0].z > kZLargest && !(read_code_table("dv/tests/cases/reduced_code.txt", codes[0]) &&
                                  check_code(codes[0]).empty() && codes[0].z <= kZLargest)) {
    std::printf("FAIL: cannot read or use dv/tests/cases/reduced_code.txt\n");
    return 1;
  }
  for (int k = 1; k < 8; ++k)
    codes[k] = random_code(rng, k == 1 ? 32 : fit_z(32 + rng() % 161), k == 2 ? 3 : 3 + rng() % 34, k & 1);
  uint64_t z = 0;
  for (int k = 0; k < 8; ++k) z |= uint64_t(codes[k].z) << (8 * k);
  top->reg_code_z = z;

  // pages
  std::deque<Page> to_send, expect;
  for (int p = 0; p < kPages; ++p) {
    Page pg;
    pg.idx = rng() % 8;
    pg.code = rng() % 8;
    const Code& c = codes[pg.code];
    std::vector<uint8_t> data(c.k());
    int kind = rng() % 6;
    for (auto& s : data) s = rng() & 63;
    pg.sym = encode_symbols(c, data);
    if (kind == 1) pg.sym[rng() % c.n()] ^= 1 + rng() % 63;
    if (kind == 2) for (auto& s : pg.sym) s = rng() & 63;
    if (kind >= 3) {
      for (auto& s : pg.sym) s = 63;
      int zeros = rng() % 140;
      for (int e = 0; e < zeros; ++e) pg.sym[rng() % c.n()] &= ~(1 << (rng() % 6));
    }
    pg.zero = is_codeword(c, pg.sym);
    pg.zeros = zero_bits(c, symbols_to_plane(pg.sym));
    to_send.push_back(pg);
  }

  // crc streams
  struct Stream {
    std::vector<uint8_t> bytes;
    bool ok;
  };
  std::deque<Stream> crc_send, crc_expect;
  for (int s = 0; s < 200; ++s) {
    Stream st;
    int d = s == 0 ? 4320 : 24 + rng() % 5000;
    st.bytes.resize(d);
    for (auto& b : st.bytes) b = rng();
    uint32_t crc = crc32c(st.bytes.data(), d - 4);
    if (rng() % 2) {
      for (int b = 0; b < 4; ++b) st.bytes[d - 4 + b] = crc >> (8 * b);
    } else if (rng() % 2) {
      for (int b = 0; b < 4; ++b) st.bytes[d - 4 + b] = crc >> (8 * b);
      st.bytes[rng() % d] ^= 1 << (rng() % 8);
    }
    st.ok = data_crc_ok(st.bytes);
    crc_send.push_back(st);
  }
  int crc_ok_count = 0;
  for (auto& st : crc_send) crc_ok_count += st.ok;

  // Column and CRC payloads are don't-care while their valids are low, so they are randomized
  // during reset. A held last flag leaves a page end in the pipeline when reset is released.
  auto hold_reset = [&](bool last) {
    top->rst_n = 0;
    top->cmd_col_valid = 0;
    top->syn_crc_in_valid = 0;
    for (int i = 0; i < 3; ++i) {
      top->cmd_col_first = rng() & 1;
      top->cmd_col_last = last || (rng() & 1);
      top->cmd_col_idx = rng() % 36;
      top->cmd_col_page = rng() % 8;
      top->cmd_col_code = rng() % 8;
      for (int w = 0; w < kColWords; ++w) top->cmd_col_data[w] = rng();
      for (int w = 0; w < 8; ++w) top->syn_crc_in_data[w] = rng();
      top->syn_crc_in_bytes = 1 + rng() % 32;
      top->syn_crc_in_first = rng() & 1;
      top->syn_crc_in_last = rng() & 1;
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
    }
    top->clk = 0;
    top->eval();
    top->rst_n = 1;
  };
  hold_reset(true);

  // Reset plan. A reset hits either in mid-page or a set number of cycles after the last
  // column of a page, and the next page starts a set number of cycles after release. Only the
  // first reset also waits for a CRC stream in progress.
  struct ResetPlan {
    uint64_t not_before;
    bool mid_page;
    int gap;          // cycles after a last column
    int start_delay;  // cycles from release to the first column
  };
  std::vector<ResetPlan> plans;
  plans.push_back({7000, true, 0, 0});
  for (int k = 0; k < 16; ++k) plans.push_back({7500 + 400ull * k, k % 4 == 3, k % 4, (k / 4) % 4});
  size_t plans_done = 0;
  int since_last = -1;

  uint32_t desc_q = 0;
  int col = 0;
  size_t crc_pos = 0;
  int pages_seen = 0, streams_seen = 0, erased_seen = 0, zero_seen = 0;
  uint64_t cycle = 0;
  bool back_to_back = false;
  const uint64_t kWatchdog = 3000000;
  bool after_reset = false;
  int start_delay = -1;
  int pages_lost = 0, streams_lost = 0;
  while ((!to_send.empty() || !expect.empty() || !crc_send.empty() || !crc_expect.empty()) && cycle < kWatchdog) {
    // reset in mid-traffic: answers still owed are lost, partial pages and streams start again
    after_reset = false;
    if (plans_done < plans.size() && cycle >= plans[plans_done].not_before) {
      const ResetPlan& plan = plans[plans_done];
      const bool hit = plan.mid_page ? col > 0 && (crc_pos > 0 || plans_done > 0) : since_last == plan.gap;
      if (hit) {
        hold_reset(!plan.mid_page);
        cycle += 3;
        pages_lost += expect.size();
        streams_lost += crc_expect.size();
        expect.clear();
        crc_expect.clear();
        col = 0;
        crc_pos = 0;
        back_to_back = true;
        after_reset = true;  // a CRC beat in the first cycle after reset
        start_delay = plan.start_delay;
        ++plans_done;
      }
    }
    if (since_last >= 0) ++since_last;

    // column stream
    bool send;
    if (start_delay > 0) {
      send = false;
      --start_delay;
    } else if (start_delay == 0) {
      send = !to_send.empty();
      start_delay = -1;
    } else {
      send = !to_send.empty() && (back_to_back || rng() % 3 == 0);
    }
    top->cmd_col_valid = send;
    top->reg_erased_thr = rng() % 100;
    if (send) {
      Page& pg = to_send.front();
      const Code& c = codes[pg.code];
      top->cmd_col_first = col == 0;
      top->cmd_col_last = col == c.nb - 1;
      top->cmd_col_idx = col;
      top->cmd_col_page = pg.idx;
      top->cmd_col_code = pg.code;
      for (int w = 0; w < kColWords; ++w) top->cmd_col_data[w] = 0;
      for (int l = 0; l < c.z; ++l) {
        uint32_t v = pg.sym[col * c.z + l];
        int bit = 6 * l;
        top->cmd_col_data[bit / 32] |= v << (bit % 32);
        if (bit % 32 > 26) top->cmd_col_data[bit / 32 + 1] |= v >> (32 - bit % 32);
      }
      if (col == 0) pg.thr = top->reg_erased_thr;
    }
    top->reg_syn_col_desc = desc_q;

    // crc stream
    bool beat = !crc_send.empty() && (after_reset || rng() % 4 != 0);
    top->syn_crc_in_valid = beat;
    if (beat) {
      Stream& st = crc_send.front();
      size_t n = std::min<size_t>(32, st.bytes.size() - crc_pos);
      for (int w = 0; w < 8; ++w) top->syn_crc_in_data[w] = rng();
      for (size_t b = 0; b < n; ++b) {
        uint32_t& word = top->syn_crc_in_data[b / 4];
        word = (word & ~(0xffu << (8 * (b % 4)))) | (uint32_t(st.bytes[crc_pos + b]) << (8 * (b % 4)));
      }
      top->syn_crc_in_bytes = n;
      top->syn_crc_in_first = crc_pos == 0;
      top->syn_crc_in_last = crc_pos + n == st.bytes.size();
    }

    top->clk = 0;
    top->eval();
    // The descriptor lookup of bgn_reg sees the command unit's column code and index
    int col_code = top->cmd_col_code, col_idx = top->cmd_col_idx;
    // outputs are registered, so they are checked before the edge
    if (top->syn_page_valid) {
      if (expect.empty()) {
        std::printf("page answer with no page\n");
        ++errors;
      } else {
        Page pg = expect.front();
        expect.pop_front();
        bool erased = pg.zeros <= pg.thr;
        if (top->syn_page_idx != pg.idx || top->syn_page_zero != pg.zero || top->syn_page_erased != erased) {
          if (errors < 10)
            std::printf("page mismatch: idx %d/%d zero %d/%d erased %d/%d (zeros %d thr %d)\n", top->syn_page_idx,
                        pg.idx, top->syn_page_zero, pg.zero, top->syn_page_erased, erased, pg.zeros, pg.thr);
          ++errors;
        }
        ++pages_seen;
        erased_seen += erased;
        zero_seen += pg.zero;
      }
    }
    if (top->syn_crc_done) {
      if (crc_expect.empty()) {
        std::printf("crc answer with no stream\n");
        ++errors;
      } else {
        if (top->syn_crc_ok != crc_expect.front().ok) {
          if (errors < 10) std::printf("crc mismatch on stream of %zu bytes\n", crc_expect.front().bytes.size());
          ++errors;
        }
        crc_expect.pop_front();
        ++streams_seen;
      }
    }
    top->clk = 1;
    top->eval();
    ++cycle;
    // model side effects of the edge
    desc_q = 0;
    {
      const Code& c = codes[col_code];
      if (col_idx < c.nb)
        for (int i = 0; i < 2; ++i) {
          const Entry& e = c.e[i][col_idx];
          if (e.nz) desc_q |= ((1u << 14) | (uint32_t(e.shift) << 6) | e.coef) << (15 * i);
        }
    }
    if (send) {
      const Code& c = codes[to_send.front().code];
      if (++col == c.nb) {
        col = 0;
        expect.push_back(to_send.front());
        to_send.pop_front();
        since_last = 0;
        back_to_back = rng() % 2;
      }
    }
    if (beat) {
      Stream& st = crc_send.front();
      crc_pos += std::min<size_t>(32, st.bytes.size() - crc_pos);
      if (crc_pos == st.bytes.size()) {
        crc_expect.push_back(st);
        crc_send.pop_front();
        crc_pos = 0;
      }
    }
  }
  std::printf("syn: %d pages (%d zero, %d erased, %d lost to %zu resets), %d crc streams (%d good, %d lost to reset), "
              "%d errors, %llu cycles\n",
              pages_seen, zero_seen, erased_seen, pages_lost, plans_done, streams_seen, crc_ok_count, streams_lost, errors,
              (unsigned long long)cycle);
  if (cycle >= kWatchdog) std::printf("watchdog: run did not finish in %llu cycles\n", (unsigned long long)kWatchdog);
  if (plans_done != plans.size()) {
    std::printf("only %zu of %zu resets in traffic happened\n", plans_done, plans.size());
    ++errors;
  }
  if (pages_seen + pages_lost != kPages || streams_seen + streams_lost != 200 || erased_seen < 20 || zero_seen < 20) {
    std::printf("not every page and stream was answered, or too few erased or zero pages\n");
    ++errors;
  }
  top->final();
  std::printf(errors ? "FAIL\n" : "PASS\n");
  return errors ? 1 : 0;
}
