#include <algorithm>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vtb_ramtile.h"
#include "Vtb_ramtile__Dpi.h"
#include "verilated.h"

namespace {

constexpr int kFlopBitsMax = 4096;  // larger arrays go to macros
constexpr int kFailuresShown = 8;   // per shape
constexpr int kRecentAddresses = 8;

using Word = std::vector<uint32_t>;

struct Shape {
  int index = 0;
  bool two_port = false;
  bool buffered = true;
  int width = 0;
  int depth = 0;

  long bits() const { return static_cast<long>(width) * depth; }
  int word_count() const { return (width + 31) / 32; }
  std::string name() const {
    return std::string(two_port ? (buffered ? "1r1w " : "1r1w-nb ") : "1p ") + std::to_string(depth) + "x" + std::to_string(width);
  }
};

struct Macro {
  std::string path;
  int shape = -1;
  bool two_port = false;
  int words = 0;
  int bits = 0;

  std::string name() const {
    return std::string(two_port ? "fakeregfile_" : "fakeram7_") + std::to_string(words) + "x" + std::to_string(bits);
  }
};

struct Stats {
  long reads = 0;
  long writes = 0;
  long checked = 0;
  long collisions = 0;
  long macro_reads = 0;
  long macro_writes = 0;
  int failures = 0;
};

// What the wrapper of the shape under test was asked for at the current edge
struct EdgeRequest {
  int shape = -1;
  bool read = false;
  bool write = false;
};

std::vector<Macro> g_macros;
std::vector<Stats> g_stats;
std::vector<Shape> g_shapes;
EdgeRequest g_edge;
long g_cycle = 0;
uint64_t g_seed = 1;
std::mt19937 g_noise(1);

void fail(int shape, const std::string& detail) {
  Stats& stats = g_stats[shape];
  if (++stats.failures <= kFailuresShown)
    std::printf("FAIL shape %d (%s) seed %llu cycle %ld: %s\n", shape, g_shapes[shape].name().c_str(),
                static_cast<unsigned long long>(g_seed), g_cycle, detail.c_str());
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

// MACRO MODEL HOOKS
// A macro finds its shape from the generate scope in its instance path.
int ramtile_macro_register(const char* path, int two_port, int words, int bits) {
  Macro macro;
  macro.path = path;
  macro.two_port = two_port != 0;
  macro.words = words;
  macro.bits = bits;
  const char* scope = std::strstr(path, "g_shape[");
  if (scope) macro.shape = std::atoi(scope + std::strlen("g_shape["));
  g_macros.push_back(macro);
  return static_cast<int>(g_macros.size()) - 1;
}

void ramtile_macro_access(int id, int is_read, int is_write) {
  const Macro& macro = g_macros.at(static_cast<size_t>(id));
  if (g_edge.shape < 0) return;
  if (macro.shape != g_edge.shape) {
    fail(g_edge.shape, macro.name() + " of another shape accessed (" + macro.path + ")");
    return;
  }
  Stats& stats = g_stats[g_edge.shape];
  stats.macro_reads += is_read;
  stats.macro_writes += is_write;
  if (!g_edge.read && !g_edge.write)
    fail(g_edge.shape, macro.name() + " accessed while the wrapper is idle (" + macro.path + ")");
  else if (is_write && !g_edge.write)
    fail(g_edge.shape, macro.name() + " written without a wrapper write (" + macro.path + ")");
}

int ramtile_noise() { return static_cast<int>(g_noise()); }

namespace {

// HARNESS
struct Request {
  bool read = false;
  int read_addr = 0;
  bool write = false;
  int write_addr = 0;
  Word data;
};

class ShapeTest {
 public:
  ShapeTest(Vtb_ramtile& dut, VerilatedContext& context, const Shape& shape)
      : dut_(dut), context_(context), shape_(shape), stats_(g_stats[shape.index]),
        rng_(g_seed * 1000003u + static_cast<uint64_t>(shape.index)),
        memory_(static_cast<size_t>(shape.depth), Word(static_cast<size_t>(shape.word_count()), 0)),
        known_(static_cast<size_t>(shape.depth), false) {
    for (int step = 16; step <= 4096; step *= 2)
      for (int base = step; base <= shape_.depth; base += step) {
        boundaries_.push_back(base - 1);
        if (base < shape_.depth) boundaries_.push_back(base);
      }
    boundaries_.push_back(0);
    boundaries_.push_back(shape_.depth - 1);
  }

  void run() {
    dut_.shape_sel = static_cast<uint8_t>(shape_.index);
    for (int c = 0; c < 2; ++c) cycle(Request());
    fill();
    mix(std::max(12000, 3 * shape_.depth));
    if (shape_.two_port) stream();
    read_back();
    for (int c = 0; c < 2; ++c) cycle(Request());
  }

 private:
  int below(int n) { return static_cast<int>(rng_() % static_cast<uint64_t>(n)); }
  bool chance(int percent) { return below(100) < percent; }

  Word random_word() {
    Word word(static_cast<size_t>(shape_.word_count()));
    for (uint32_t& part : word) part = static_cast<uint32_t>(rng_());
    // Sparse and dense words now and then, so stuck bits show
    if (chance(5)) std::fill(word.begin(), word.end(), chance(50) ? 0u : ~0u);
    mask_top(word);
    return word;
  }

  void mask_top(Word& word) const {
    const int spare = shape_.word_count() * 32 - shape_.width;
    if (spare) word.back() &= ~0u >> spare;
  }

  int address() {
    const int pick = below(100);
    if (pick < 20 && !recent_.empty()) return recent_[static_cast<size_t>(below(static_cast<int>(recent_.size())))];
    if (pick < 35) return boundaries_[static_cast<size_t>(below(static_cast<int>(boundaries_.size())))];
    return below(shape_.depth);
  }

  void remember(int addr) {
    recent_.push_back(addr);
    if (recent_.size() > kRecentAddresses) recent_.pop_front();
  }

  // One clock edge with the request, then the read data of a read at that edge.
  // A RAM without the collision buffer is never given a read and a write of one
  // word, as its users guarantee, so such a read is dropped.
  void cycle(const Request& asked) {
    Request request = asked;
    if (!shape_.buffered && request.read && request.write && request.read_addr == request.write_addr)
      request.read = false;
    // Disabled ports and unused bits carry random values that must be ignored
    const bool one_port = !shape_.two_port;
    dut_.ram_ce = one_port && (request.read || request.write);
    dut_.ram_we = one_port ? (request.write ? 1 : (request.read ? 0 : chance(50))) : chance(50);
    dut_.ram_addr = static_cast<uint16_t>(
        one_port && request.write ? request.write_addr : (one_port && request.read ? request.read_addr : below(65536)));
    dut_.ram_wr_en = !one_port && request.write;
    dut_.ram_wr_addr = static_cast<uint16_t>(!one_port && request.write ? request.write_addr : below(65536));
    dut_.ram_rd_en = !one_port && request.read;
    dut_.ram_rd_addr = static_cast<uint16_t>(!one_port && request.read ? request.read_addr : below(65536));
    uint32_t* wdata = dut_.ram_wdata.data();
    for (size_t part = 0; part < dut_.ram_wdata.size(); ++part) wdata[part] = static_cast<uint32_t>(rng_());
    if (request.write)
      for (size_t part = 0; part < request.data.size(); ++part) {
        const uint32_t keep = (part + 1 == request.data.size() && shape_.width % 32) ? ~0u << (shape_.width % 32) : 0;
        wdata[part] = (wdata[part] & keep) | request.data[part];
      }

    // The expected word is taken before the write, so a collision expects the old word
    const bool check = request.read && known_[static_cast<size_t>(request.read_addr)];
    Word expected;
    if (check) expected = memory_[static_cast<size_t>(request.read_addr)];
    if (request.read && request.write && request.read_addr == request.write_addr) ++stats_.collisions;

    dut_.clk = 0;
    dut_.eval();
    g_edge.shape = shape_.index;
    g_edge.read = request.read;
    g_edge.write = request.write;
    dut_.clk = 1;
    dut_.eval();
    g_edge = EdgeRequest();
    g_edge.shape = shape_.index;
    context_.timeInc(1);
    ++g_cycle;

    if (request.write) {
      memory_[static_cast<size_t>(request.write_addr)] = request.data;
      known_[static_cast<size_t>(request.write_addr)] = true;
      remember(request.write_addr);
      ++stats_.writes;
    }
    if (request.read) {
      ++stats_.reads;
      remember(request.read_addr);
    }
    if (check)
      compare(request.read_addr, expected, request.write && request.read_addr == request.write_addr);
  }

  void compare(int addr, const Word& expected, bool collision) {
    ++stats_.checked;
    const uint32_t* seen = dut_.ram_rdata.data();
    for (size_t part = 0; part < expected.size(); ++part) {
      uint32_t seen_part = seen[part];
      if (part + 1 == expected.size() && shape_.width % 32) seen_part &= ~0u >> (32 - shape_.width % 32);
      if (seen_part == expected[part]) continue;
      int differ = 0;
      for (size_t rest = part; rest < expected.size(); ++rest) {
        uint32_t other = seen[rest];
        if (rest + 1 == expected.size() && shape_.width % 32) other &= ~0u >> (32 - shape_.width % 32);
        differ += __builtin_popcount(other ^ expected[rest]);
      }
      const int low = static_cast<int>(part) * 32;
      const int high = std::min(low + 31, shape_.width - 1);
      char where[32];
      std::snprintf(where, sizeof where, "0x%x", addr);
      fail(shape_.index, std::string(collision ? "read beside a write of " : "read ") + where + " bits " +
                             std::to_string(high) + ":" + std::to_string(low) + " expected " + hex(expected[part]) +
                             " seen " + hex(seen_part) + " (" + std::to_string(differ) + " bits differ)");
      return;
    }
  }

  Request read_of(int addr) {
    Request request;
    request.read = true;
    request.read_addr = addr;
    return request;
  }

  Request write_of(int addr) {
    Request request;
    request.write = true;
    request.write_addr = addr;
    request.data = random_word();
    return request;
  }

  // Every word is written once in address order, beside reads of random words
  void fill() {
    for (int addr = 0; addr < shape_.depth; ++addr) {
      if (shape_.two_port) {
        Request request = write_of(addr);
        if (chance(50)) {
          request.read = true;
          request.read_addr = chance(30) && addr > 0 ? addr - 1 : address();
        }
        cycle(request);
      } else {
        if (chance(10)) cycle(read_of(address()));
        cycle(write_of(addr));
      }
    }
  }

  void mix(int count) {
    for (int c = 0; c < count; ++c) {
      if (!shape_.two_port) {
        const int pick = below(100);
        if (pick < 10)
          cycle(Request());
        else if (pick < 55)
          cycle(read_of(address()));
        else
          cycle(write_of(address()));
        continue;
      }
      Request request;
      if (chance(60)) request = write_of(address());
      if (chance(65)) {
        request.read = true;
        request.read_addr = request.write && chance(15) ? request.write_addr : address();
      }
      cycle(request);
    }
  }

  // Column-order traffic, writes trailing reads by a fixed distance as the units use it
  void stream() {
    for (int pass = 0; pass < 4; ++pass) {
      const int lag = pass == 0 ? 0 : below(std::min(shape_.depth, 12));
      for (int step = 0; step < shape_.depth + lag; ++step) {
        Request request;
        if (step >= lag) request = write_of(step - lag);
        if (step < shape_.depth) {
          request.read = true;
          request.read_addr = step;
        }
        cycle(request);
      }
    }
  }

  // Every word read back, from the top, beside writes of other words
  void read_back() {
    for (int addr = shape_.depth - 1; addr >= 0; --addr) {
      Request request = read_of(addr);
      if (shape_.two_port && chance(30) && shape_.depth > 1) {
        const int other = (addr + 1 + below(shape_.depth - 1)) % shape_.depth;
        Request write = write_of(other);
        request.write = true;
        request.write_addr = other;
        request.data = write.data;
      }
      cycle(request);
    }
  }

  Vtb_ramtile& dut_;
  VerilatedContext& context_;
  Shape shape_;
  Stats& stats_;
  std::mt19937_64 rng_;
  std::vector<Word> memory_;
  std::vector<bool> known_;
  std::deque<int> recent_;
  std::vector<int> boundaries_;
};

// TILING CHECKS
// Outlines of the platform macros, from their LEF files, in um
struct MacroOutline {
  bool two_port;
  int words;
  int bits;
  double width;
  double height;
};

constexpr MacroOutline kOutlines[] = {
    {false, 128, 64, 16.720, 21.600}, {false, 2048, 39, 20.330, 166.600}, {false, 256, 256, 33.250, 84.000},
    {false, 256, 32, 8.360, 42.000},  {false, 256, 34, 8.930, 42.000},    {false, 64, 21, 5.510, 11.200},
    {false, 64, 25, 13.110, 6.000},   {false, 64, 256, 33.250, 46.800},   {false, 64, 28, 14.630, 6.000},
    {true, 128, 64, 8.360, 33.600},   {true, 32, 46, 6.080, 16.800},      {true, 64, 64, 8.360, 28.000},
};
constexpr double kHalo = 2.0;  // on every side

// The macro whose tiles take the least area with their halos, the fewest tiles on a tie
std::pair<std::string, int> expected_tiling(const Shape& shape) {
  std::string best_name;
  int best_tiles = 0;
  double best_area = 0.0;
  for (const MacroOutline& outline : kOutlines) {
    if (outline.two_port != shape.two_port) continue;
    const int columns = (shape.width + outline.bits - 1) / outline.bits;
    const int rows = (shape.depth + outline.words - 1) / outline.words;
    const int tiles = columns * rows;
    const double area = tiles * (outline.width + 2 * kHalo) * (outline.height + 2 * kHalo);
    const bool better = best_name.empty() || area < best_area - 1e-6 || (area < best_area + 1e-6 && tiles < best_tiles);
    if (!better) continue;
    Macro macro;
    macro.two_port = outline.two_port;
    macro.words = outline.words;
    macro.bits = outline.bits;
    best_name = macro.name();
    best_tiles = tiles;
    best_area = area;
  }
  return {best_name, best_tiles};
}

// Arrays over the flip-flop limit sit in macros of the wrapper's kind, chosen by the footprint rule
void check_tiling(const Shape& shape, const std::map<std::string, int>& used, long capacity, bool wrong_kind) {
  const bool tiled = !used.empty();
  if (shape.bits() > kFlopBitsMax && !tiled)
    fail(shape.index, std::to_string(shape.bits()) + " bits but no macro");
  if (shape.bits() <= kFlopBitsMax && tiled)
    fail(shape.index, std::to_string(shape.bits()) + " bits but placed in macros");
  if (tiled && capacity < shape.bits())
    fail(shape.index, "macros hold " + std::to_string(capacity) + " bits, fewer than the array");
  if (wrong_kind) fail(shape.index, std::string("macro of the wrong kind for a ") + (shape.two_port ? "1r1w" : "1p"));
  if (!tiled || shape.bits() <= kFlopBitsMax) return;
  const auto [name, tiles] = expected_tiling(shape);
  const auto found = used.find(name);
  if (used.size() != 1 || found == used.end() || found->second != tiles) {
    std::string seen;
    for (const auto& [kind, number] : used) seen += (seen.empty() ? "" : " + ") + std::to_string(number) + " " + kind;
    fail(shape.index, "tiling expected " + std::to_string(tiles) + " " + name + ", seen " + seen);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) g_seed = std::strtoull(seed_arg + std::strlen("+seed="), nullptr, 10);
  const char* shape_arg = context->commandArgsPlusMatch("shape=");
  const int only = shape_arg && *shape_arg ? std::atoi(shape_arg + std::strlen("+shape=")) : -1;
  g_noise.seed(static_cast<uint32_t>(g_seed));

  auto dut = std::make_unique<Vtb_ramtile>(context.get());
  const auto start = std::chrono::steady_clock::now();

  // Shape table from the harness, macros registered by their models
  dut->clk = 0;
  dut->shape_sel = 0;
  dut->eval();
  const int count = dut->shape_count;
  for (int index = 0; index < count; ++index) {
    dut->shape_sel = static_cast<uint8_t>(index);
    dut->eval();
    Shape shape;
    shape.index = index;
    shape.two_port = dut->shape_two_port;
    shape.buffered = dut->shape_buffered;
    shape.width = dut->shape_width;
    shape.depth = dut->shape_depth;
    g_shapes.push_back(shape);
  }
  g_stats.assign(static_cast<size_t>(count), Stats());
  if (count == 0 || only >= count) {
    std::printf("FAIL no shape to test\n");
    return 1;
  }

  int stray = 0;
  for (const Macro& macro : g_macros)
    if (macro.shape < 0 || macro.shape >= count) {
      std::printf("FAIL macro outside every shape: %s\n", macro.path.c_str());
      ++stray;
    }

  for (const Shape& shape : g_shapes) {
    if (only >= 0 && shape.index != only) continue;
    std::map<std::string, int> used;
    long capacity = 0;
    bool wrong_kind = false;
    for (const Macro& macro : g_macros) {
      if (macro.shape != shape.index) continue;
      ++used[macro.name()];
      capacity += static_cast<long>(macro.words) * macro.bits;
      wrong_kind = wrong_kind || macro.two_port != shape.two_port;
    }
    check_tiling(shape, used, capacity, wrong_kind);

    ShapeTest test(*dut, *context, shape);
    test.run();

    const Stats& stats = g_stats[static_cast<size_t>(shape.index)];
    if (stats.checked == 0) fail(shape.index, "no read was checked");
    std::string macros;
    for (const auto& [name, number] : used)
      macros += (macros.empty() ? "" : " + ") + std::to_string(number) + " " + name;
    if (macros.empty()) macros = "flip-flops";
    const double per_read = stats.reads ? static_cast<double>(stats.macro_reads) / stats.reads : 0.0;
    const double per_write = stats.writes ? static_cast<double>(stats.macro_writes) / stats.writes : 0.0;
    std::printf("%2d %-14s %-26s %7ld reads checked %7ld writes %6ld collisions, macro accesses %.1f per read "
                "%.1f per write  %s\n",
                shape.index, shape.name().c_str(), macros.c_str(), stats.checked, stats.writes, stats.collisions,
                per_read, per_write, stats.failures ? "FAILED" : "ok");
  }
  dut->final();

  int failed = stray;
  long checked = 0;
  for (const Stats& stats : g_stats) {
    failed += stats.failures ? 1 : 0;
    checked += stats.checked;
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("test-ramtile: %s, seed %llu, %d shapes, %ld reads checked, %ld cycles, %.1f s, %d shapes failed\n",
              failed ? "FAILED" : "passed", static_cast<unsigned long long>(g_seed), only >= 0 ? 1 : count, checked,
              g_cycle, seconds, failed);
  return failed ? 1 : 0;
}
