// ============================================================================
// tb_skew.cpp : skew measurement testbench against a window model
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vasl_skew.h"
#include "verilated.h"
#include "verilated_vpi.h"

// ---------------------------------------------------------------- sizes
static const int kLanes = 4;
static const int kLeaves = 1024;
static const int kBanks = 8;
static const int kTags = 64;
static const int kClasses = 8;
static const int kLeafW = 10;
static const int kTagW = 6;
static const int kPayW = 9;
static const int kStampMask = 511;
static const int kNumMask = 0x7FFF;
static const int kClearLast = 135;  // the clear is high in cycles F+1 to F+135
static const int kFwdCycles = 2;    // a sample takes the state of these earlier cycles
static const int kSkewMax = 255;

// ---------------------------------------------------------------- window entry
static const int kValidBit = 0;
static const int kShiftLsb = 1;
static const int kNumLsb = 4;
static const int kBaseLsb = 19;
static const int kLoLsb = 28;
static const int kHiLsb = 37;
static const int kClassLsb = 46;
static const int kParBit = 63;

struct Window {
  bool valid = false;
  int shift = 0, num = 0, base = 0, lo = 0, hi = 0, classes = 0;
};

static int field(uint64_t word, int lsb, int width) {
  return static_cast<int>((word >> lsb) & ((1ull << width) - 1));
}

static int signed9(int value) { return (value & 0x100) ? (value & kStampMask) - 512 : value & kStampMask; }

static Window decode(uint64_t word) {
  Window w;
  w.valid = field(word, kValidBit, 1);
  w.shift = field(word, kShiftLsb, 3);
  w.num = field(word, kNumLsb, 15);
  w.base = field(word, kBaseLsb, 9);
  w.lo = signed9(field(word, kLoLsb, 9));
  w.hi = signed9(field(word, kHiLsb, 9));
  w.classes = field(word, kClassLsb, 8);
  return w;
}

static bool odd(uint64_t word) { return __builtin_popcountll(word) & 1; }

static uint64_t encode(const Window& w) {
  uint64_t word = 0;
  word |= static_cast<uint64_t>(w.valid) << kValidBit;
  word |= static_cast<uint64_t>(w.shift & 7) << kShiftLsb;
  word |= static_cast<uint64_t>(w.num & kNumMask) << kNumLsb;
  word |= static_cast<uint64_t>(w.base & kStampMask) << kBaseLsb;
  word |= static_cast<uint64_t>(w.lo & kStampMask) << kLoLsb;
  word |= static_cast<uint64_t>(w.hi & kStampMask) << kHiLsb;
  word |= static_cast<uint64_t>(w.classes & 0xFF) << kClassLsb;
  if (odd(word)) word |= 1ull << kParBit;
  return word;
}

// ---------------------------------------------------------------- inputs of one cycle
struct Inputs {
  bool skew_en = true;
  int shift = 0;
  int need = 2;
  int path_class[kTags];
  int stamp = 0;
  int num = 0;
  bool clear = false;
  bool valid[kLanes] = {};
  int leaf[kLanes] = {};
  int tag[kLanes] = {};
  int payload[kLanes] = {};

  Inputs() {
    for (int tag = 0; tag < kTags; ++tag) path_class[tag] = tag % kClasses;
  }
};

// outputs expected in one cycle
struct Expect {
  bool res_valid = false;
  int leaf = 0, value = 0, shift = 0;
  bool ev_sample = false;
  int ev_skip = 0;
  bool ev_result = false, ev_perr = false;
};

// ---------------------------------------------------------------- model
struct Counts {
  long samples = 0, skips = 0, results = 0, perrs = 0;
  long opens_empty = 0, extends = 0, finishes = 0;
  long old_windows = 0, below_need = 0, shift_changes = 0, saturated = 0;
  long fwd_near = 0, fwd_far = 0, clear_skips = 0;
};

class Model {
 public:
  uint64_t word[kLeaves] = {};
  long last[kLeaves];
  int turn = 0;
  int stamp_prev = 0;
  bool clear_prev = false;
  std::map<long, Expect> expect;
  Counts count;

  Model() { reset(); }

  void reset() {
    turn = 0;
    stamp_prev = 0;
    clear_prev = false;
    expect.clear();
    for (int leaf = 0; leaf < kLeaves; ++leaf) last[leaf] = -1000;
  }

  // A cycle m of section 12.4: lane choice, then the sample's entry update.
  void step(long m, const Inputs& in) {
    if (clear_prev && !in.clear) {
      for (int leaf = 0; leaf < kLeaves; ++leaf) word[leaf] = 0;
    }
    clear_prev = in.clear;

    if (in.skew_en) {
      int stamps = 0;
      for (int lane = 0; lane < kLanes; ++lane) stamps += in.valid[lane];
      Expect& next = expect[m + 1];
      if (in.clear) {
        next.ev_skip = stamps;
        count.clear_skips += stamps;
      } else if (stamps > 0) {
        int lane = 0;
        for (int step = 0; step < kLanes; ++step) {
          lane = (turn + step) % kLanes;
          if (in.valid[lane]) break;
        }
        turn = (lane + 1) % kLanes;
        next.ev_sample = true;
        next.ev_skip = stamps - 1;
        measure(m, in, lane);
      }
      count.skips += next.ev_skip;
    }
    stamp_prev = in.stamp;
  }

 private:
  void measure(long m, const Inputs& in, int lane) {
    ++count.samples;
    int leaf = in.leaf[lane];
    int x = (stamp_prev - in.payload[lane]) & kStampMask;
    int k = in.path_class[in.tag[lane]];

    // Only a sample that reads the stored entry can find a parity error.
    bool forwarded = m - last[leaf] <= kFwdCycles;
    if (forwarded) (m - last[leaf] == 1 ? count.fwd_near : count.fwd_far)++;
    uint64_t stored = word[leaf];
    bool perr = !forwarded && odd(stored);
    if (perr) {
      expect[m + 2].ev_perr = true;
      ++count.perrs;
    }

    Window w = decode(stored);
    bool usable = w.valid && !perr && w.shift == in.shift;
    if (w.valid && !perr && w.shift != in.shift) ++count.shift_changes;

    Window next;
    if (usable && w.num == in.num) {
      int d = signed9(x - w.base);
      next = w;
      next.lo = std::min(w.lo, d);
      next.hi = std::max(w.hi, d);
      next.classes |= 1 << k;
      ++count.extends;
    } else {
      if (usable) {
        ++count.finishes;
        bool last_window = w.num == ((in.num - 1) & kNumMask);
        bool enough = __builtin_popcount(w.classes) >= in.need;
        if (!last_window) ++count.old_windows;
        if (last_window && !enough) ++count.below_need;
        if (last_window && enough) {
          int r = std::min(kSkewMax, w.hi - w.lo);
          if (r == kSkewMax) ++count.saturated;
          Expect& res = expect[m + 2];
          res.res_valid = true;
          res.leaf = leaf;
          res.value = r;
          res.shift = w.shift;
          expect[m + 3].ev_result = true;
          ++count.results;
        }
      } else {
        ++count.opens_empty;
      }
      next.valid = true;
      next.shift = in.shift;
      next.num = in.num;
      next.base = x;
      next.lo = next.hi = 0;
      next.classes = 1 << k;
    }
    word[leaf] = encode(next);
    last[leaf] = m;
  }
};

// ---------------------------------------------------------------- macro access
// Test-only path: window words through VPI.
static vpiHandle ram_word(int leaf) {
  char name[96];
  snprintf(name, sizeof name, "TOP.asl_skew.g_win[%d].u_ram.mem_q", leaf % kBanks);
  vpiHandle mem = vpi_handle_by_name(name, nullptr);
  return mem ? vpi_handle_by_index(mem, leaf / kBanks) : nullptr;
}

static bool read_word(int leaf, uint64_t& value) {
  vpiHandle word = ram_word(leaf);
  if (!word) return false;
  s_vpi_value data;
  data.format = vpiVectorVal;
  vpi_get_value(word, &data);
  value = data.value.vector[0].aval | static_cast<uint64_t>(data.value.vector[1].aval) << 32;
  return true;
}

static bool write_word(int leaf, uint64_t value) {
  vpiHandle word = ram_word(leaf);
  if (!word) return false;
  s_vpi_vecval vec[2];
  vec[0].aval = static_cast<uint32_t>(value);
  vec[0].bval = 0;
  vec[1].aval = static_cast<uint32_t>(value >> 32);
  vec[1].bval = 0;
  s_vpi_value data;
  data.format = vpiVectorVal;
  data.value.vector = vec;
  vpi_put_value(word, &data, nullptr, vpiNoDelay);
  return true;
}

// ---------------------------------------------------------------- bench
struct Observed {
  long cycle;
  int leaf, value, shift;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vasl_skew> dut;
  Model model;
  Inputs in;
  long cycle = 0;      // cycle about to be driven
  long init_at = 0;    // cycle F of the latest init
  bool known = false;  // the model holds every macro word
  long errors = 0, checks = 0, flips = 0, word_checks = 0, inits = 0, resets = 0;
  long perr_seen = 0;
  std::vector<Observed> results;
  std::vector<long> perr_cycles;

  Bench(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vasl_skew(context.get()));
  }
  ~Bench() { dut->final(); }

  // Reset for a few edges; cycle 0 of the new run is an init start, as the
  // timebase makes it after reset.
  void reset() {
    dut->rst_n = 0;
    dut->clk = 0;
    drive();
    dut->eval();
    for (int edge = 0; edge < 3; ++edge) {
      context->timeInc(1);
      dut->clk = 1;
      dut->eval();
      context->timeInc(1);
      dut->clk = 0;
      dut->eval();
    }
    dut->rst_n = 1;
    dut->eval();
    model.reset();
    known = false;
    init_at = cycle;
    ++resets;
  }

  void start_init() {
    init_at = cycle;
    ++inits;
  }

  bool in_clear(long c) const { return c - init_at >= 1 && c - init_at <= kClearLast; }

  // The macros match the model outside the clear and its last cycle.
  bool settled(long c) const { return known && !(c - init_at >= 1 && c - init_at <= kClearLast + 1); }

  // A leaf whose words are all in the macro before cycle `cycle`.
  bool quiet(int leaf) const { return model.last[leaf] < cycle - kFwdCycles; }

  int stamp_before() const { return model.stamp_prev; }

  void arrive(int lane, int leaf, int tag, int x) {
    in.valid[lane] = true;
    in.leaf[lane] = leaf;
    in.tag[lane] = tag;
    in.payload[lane] = (stamp_before() - x) & kStampMask;
  }

  void drive() {
    dut->csr_skew_en = in.skew_en;
    dut->csr_stamp_shift = in.shift;
    dut->csr_skew_classes = in.need;
    for (int w = 0; w < 6; ++w) dut->csr_path_class[w] = 0;
    for (int tag = 0; tag < kTags; ++tag) {
      int bit = tag * 3;
      for (int b = 0; b < 3; ++b) {
        if ((in.path_class[tag] >> b) & 1) dut->csr_path_class[(bit + b) / 32] |= 1u << ((bit + b) % 32);
      }
    }
    dut->age_stamp = in.stamp;
    dut->age_win_num = in.num;
    dut->age_tbl_clear = in.clear;
    uint32_t valid = 0, tags = 0;
    uint64_t leaves = 0, payloads = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      valid |= static_cast<uint32_t>(in.valid[lane]) << lane;
      leaves |= static_cast<uint64_t>(in.leaf[lane]) << (lane * kLeafW);
      tags |= static_cast<uint32_t>(in.tag[lane]) << (lane * kTagW);
      payloads |= static_cast<uint64_t>(in.payload[lane]) << (lane * kPayW);
    }
    dut->fbrx_st_valid = valid;
    dut->fbrx_tl_leaf = leaves;
    dut->fbrx_tl_tag = tags;
    dut->fbrx_payload = payloads;
  }

  void fail(const char* what, long c, long got, long want) {
    if (errors < 20) printf("ERROR cycle %ld: %s %ld, expected %ld\n", c, what, got, want);
    ++errors;
  }

  // One clock cycle: the model takes the inputs of cycle `cycle`, and the
  // outputs seen after its edge are those of the next cycle.
  void tick() {
    in.clear = in_clear(cycle);
    drive();
    dut->eval();
    model.step(cycle, in);
    context->timeInc(1);
    dut->clk = 1;
    dut->eval();

    long c = cycle + 1;
    Expect want;
    auto it = model.expect.find(c);
    if (it != model.expect.end()) {
      want = it->second;
      model.expect.erase(it);
    }
    ++checks;
    if (dut->skew_res_valid != want.res_valid) fail("skew_res_valid", c, dut->skew_res_valid, want.res_valid);
    if (dut->skew_res_valid) {
      results.push_back({c, dut->skew_res_leaf, dut->skew_res_value, dut->skew_res_shift});
      if (want.res_valid) {
        if (dut->skew_res_leaf != want.leaf) fail("skew_res_leaf", c, dut->skew_res_leaf, want.leaf);
        if (dut->skew_res_value != want.value) fail("skew_res_value", c, dut->skew_res_value, want.value);
        if (dut->skew_res_shift != want.shift) fail("skew_res_shift", c, dut->skew_res_shift, want.shift);
      }
    }
    if (dut->skew_ev_sample != want.ev_sample) fail("skew_ev_sample", c, dut->skew_ev_sample, want.ev_sample);
    if (dut->skew_ev_skip != want.ev_skip) fail("skew_ev_skip", c, dut->skew_ev_skip, want.ev_skip);
    if (dut->skew_ev_result != want.ev_result) fail("skew_ev_result", c, dut->skew_ev_result, want.ev_result);
    if (dut->skew_ev_perr != want.ev_perr) fail("skew_ev_perr", c, dut->skew_ev_perr, want.ev_perr);
    if (dut->skew_ev_perr) {
      perr_cycles.push_back(c);
      ++perr_seen;
    }

    context->timeInc(1);
    dut->clk = 0;
    dut->eval();
    ++cycle;
    if (c - init_at == kClearLast + 1) known = true;
    for (int lane = 0; lane < kLanes; ++lane) in.valid[lane] = false;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  // Flips bits of a stored word in the macro and in the model.
  void flip(int leaf, uint64_t mask) {
    uint64_t word = 0;
    if (!read_word(leaf, word) || !write_word(leaf, word ^ mask)) {
      printf("ERROR no VPI access to the window word of leaf %d\n", leaf);
      ++errors;
      return;
    }
    model.word[leaf] ^= mask;
    ++flips;
  }

  void put(int leaf, uint64_t word) {
    if (!write_word(leaf, word)) {
      printf("ERROR no VPI access to the window word of leaf %d\n", leaf);
      ++errors;
      return;
    }
    model.word[leaf] = word;
  }

  // Every quiet word of the leaves against the model's layout.
  void compare_words(const std::vector<int>& leaves) {
    if (!settled(cycle)) return;
    for (int leaf : leaves) {
      if (!quiet(leaf)) continue;
      uint64_t word = 0;
      if (!read_word(leaf, word)) {
        printf("ERROR no VPI access to the window word of leaf %d\n", leaf);
        ++errors;
        continue;
      }
      ++word_checks;
      if (word != model.word[leaf]) {
        if (errors < 20) {
          printf("ERROR cycle %ld: window word of leaf %d is %016llx, expected %016llx\n", cycle, leaf,
                 static_cast<unsigned long long>(word), static_cast<unsigned long long>(model.word[leaf]));
        }
        ++errors;
      }
    }
  }
};

// ---------------------------------------------------------------- directed cases
// Each case states the results its inputs must give, apart from the model,
// which checks every cycle as well.
struct Directed {
  Bench& b;
  long hand_checks = 0;

  explicit Directed(Bench& bench) : b(bench) {}

  // one arrival on lane 0, measured in the cycle it is driven
  long sample(int leaf, int tag, int x) {
    long m = b.cycle;
    b.arrive(0, leaf, tag, x);
    b.tick();
    return m;
  }

  void step_window() { b.in.num = (b.in.num + 1) & kNumMask; }

  void settle() { b.idle(4); }

  // Checks wait for the run to end, because a result shows two cycles after
  // its sample.
  struct Check {
    std::string name;
    long m;
    int leaf, value, shift;
    bool result, perr;
  };
  std::vector<Check> checks;

  void expect_result(const char* name, long m, int leaf, int value, int shift) {
    checks.push_back({name, m, leaf, value, shift, true, false});
  }

  void expect_none(const char* name, long m, int leaf) { checks.push_back({name, m, leaf, 0, 0, false, false}); }

  void expect_perr(const char* name, long m, bool want) { checks.push_back({name, m, -1, 0, 0, false, want}); }

  void verify() {
    for (const Check& check : checks) {
      ++hand_checks;
      long c = check.m + 2;
      if (check.leaf < 0) {
        bool seen = false;
        for (long p : b.perr_cycles) seen |= p == c;
        if (seen != check.perr) {
          printf("ERROR %s: parity event in cycle %ld %s\n", check.name.c_str(), c, seen ? "not expected" : "missing");
          ++b.errors;
        }
        continue;
      }
      bool found = false;
      for (const Observed& r : b.results) {
        if (r.cycle != c || r.leaf != check.leaf) continue;
        found = true;
        if (!check.result) {
          printf("ERROR %s: result %d for leaf %d in cycle %ld, none expected\n", check.name.c_str(), r.value,
                 r.leaf, c);
          ++b.errors;
        } else if (r.value != check.value || r.shift != check.shift) {
          printf("ERROR %s: result %d (shift %d) for leaf %d in cycle %ld, expected %d (shift %d)\n",
                 check.name.c_str(), r.value, r.shift, r.leaf, c, check.value, check.shift);
          ++b.errors;
        }
      }
      if (check.result && !found) {
        printf("ERROR %s: no result for leaf %d in cycle %ld\n", check.name.c_str(), check.leaf, c);
        ++b.errors;
      }
    }
  }

  void run() {
    b.in.need = 3;

    // window below SKEW_CLASSES, then at it
    sample(5, 0, 100);
    sample(5, 1, 110);
    settle();
    step_window();
    long m = sample(5, 0, 100);
    expect_none("below classes", m, 5);
    sample(5, 1, 120);
    sample(5, 2, 90);
    settle();
    step_window();
    m = sample(5, 0, 50);
    expect_result("at classes", m, 5, 30, 0);

    // largest spread and the values around saturation
    b.in.need = 2;
    const int spreads[4][3] = {{200, 455, 456}, {0, 100, 512 - 155}, {0, 100, 512 - 156}, {0, 100, 512 - 154}};
    const int spread_want[4] = {255, 255, 255, 254};
    for (int i = 0; i < 4; ++i) {
      int leaf = 300 + i;
      for (int j = 0; j < 3; ++j) sample(leaf, j, spreads[i][j]);
    }
    settle();
    step_window();
    for (int i = 0; i < 4; ++i) {
      int leaf = 300 + i;
      m = sample(leaf, 3, 0);
      expect_result("spread", m, leaf, spread_want[i], 0);
    }
    settle();

    // one leaf in consecutive cycles, forwarding from one and two cycles back
    step_window();
    const int run_x[5] = {300, 310, 290, 305, 280};
    for (int i = 0; i < 5; ++i) sample(17, i, run_x[i]);
    sample(25, 0, 100);
    sample(33, 0, 50);
    sample(25, 1, 130);
    sample(33, 1, 40);
    sample(25, 2, 70);
    sample(41, 0, 10);
    sample(41, 1, 20);
    sample(41, 2, 0);
    step_window();
    m = sample(41, 3, 5);
    expect_result("finish from the cycle before", m, 41, 20, 0);
    long again = sample(41, 4, 500);
    expect_none("extend after a finish", again, 41);
    settle();
    m = sample(17, 0, 300);
    expect_result("five cycles in a row", m, 17, 30, 0);
    m = sample(25, 0, 100);
    expect_result("every second cycle", m, 25, 60, 0);
    m = sample(33, 2, 0);
    expect_result("between another leaf", m, 33, 10, 0);
    settle();

    // leaf 41 now holds window N with classes 3 and 4 from the cycles above,
    // lo -17 and hi 0
    step_window();
    m = sample(41, 5, 0);
    expect_result("window of the finish", m, 41, 17, 0);
    settle();

    // a finished window older than N - 1
    for (int i = 0; i < 4; ++i) sample(49, i, 200 + 10 * i);
    settle();
    step_window();
    step_window();
    m = sample(49, 0, 200);
    expect_none("older window", m, 49);
    settle();

    // samples into invalid entries: an empty one, and one that would report
    Window stale;
    stale.valid = false;
    stale.num = (b.in.num - 1) & kNumMask;
    stale.lo = -20;
    stale.hi = 20;
    stale.classes = 0xFF;
    b.put(65, encode(stale));
    m = sample(57, 0, 10);
    expect_none("empty entry", m, 57);
    m = sample(65, 0, 10);
    expect_none("invalid entry", m, 65);
    settle();

    // parity error in a window that would report, then forwarding past it
    for (int i = 0; i < 3; ++i) sample(73, i, 100 + 10 * i);
    settle();
    step_window();
    b.flip(73, 1ull << (kLoLsb + 2));
    m = sample(73, 0, 100);
    expect_none("parity error", m, 73);
    expect_perr("parity error", m, true);
    long next = sample(73, 1, 150);
    expect_perr("forwarded after a parity error", next, false);
    settle();
    step_window();
    m = sample(73, 2, 100);
    expect_result("window after a parity error", m, 73, 50, 0);
    expect_perr("clean read", m, false);
    settle();

    // STAMP_SHIFT change between windows
    for (int i = 0; i < 3; ++i) sample(81, i, 30 * i);
    settle();
    step_window();
    b.in.shift = 1;
    m = sample(81, 0, 0);
    expect_none("shift change", m, 81);
    sample(81, 1, 12);
    settle();
    step_window();
    m = sample(81, 2, 0);
    expect_result("new shift", m, 81, 12, 1);
    b.in.shift = 0;
    settle();

    // window number wrap
    b.in.num = kNumMask;
    sample(89, 0, 10);
    sample(89, 1, 11);
    settle();
    step_window();
    m = sample(89, 2, 0);
    expect_result("window number wrap", m, 89, 1, 0);
    settle();

    // init: stamps skipped, then every entry empty
    sample(97, 0, 0);
    sample(97, 1, 40);
    settle();
    b.start_init();
    b.idle(3);
    for (int lane = 0; lane < kLanes; ++lane) b.arrive(lane, 97, lane, 0);
    b.tick();
    b.idle(kClearLast);
    step_window();
    m = sample(97, 2, 0);
    expect_none("after init", m, 97);
    settle();

    // SKEW_EN clear and all four lanes at once
    b.in.skew_en = false;
    for (int lane = 0; lane < kLanes; ++lane) b.arrive(lane, 105, lane, 0);
    b.tick();
    b.in.skew_en = true;
    for (int round = 0; round < 8; ++round) {
      for (int lane = 0; lane < kLanes; ++lane) b.arrive(lane, 113 + 8 * lane, lane + round, 3 * round);
      b.tick();
    }
    settle();
    b.compare_words({5, 300, 301, 302, 303, 17, 25, 33, 41, 49, 57, 65, 73, 81, 89, 97, 105, 113, 121, 129, 137});
    verify();
  }
};

// ---------------------------------------------------------------- random stimulus
struct Random {
  Bench& b;
  std::mt19937_64 rng;
  std::vector<int> leaves;
  int offset[kLeaves] = {};
  int delay[kTags] = {};
  int arrive_pct = 50;
  long window_len = 100, next_window = 0;

  Random(Bench& bench, uint64_t seed) : b(bench), rng(seed) {}

  int pick(int n) { return static_cast<int>(rng() % n); }
  bool pct(int p) { return pick(100) < p; }

  void new_paths() {
    // Mostly spreads below 256 units, sometimes wide enough to saturate.
    int spread = pct(15) ? 200 + pick(300) : pick(80);
    for (int tag = 0; tag < kTags; ++tag) delay[tag] = pick(spread + 1);
  }

  // A small set of leaves, with several in one bank and several in one row.
  void new_leaves(int size) {
    leaves.clear();
    int bank = pick(kBanks), row = pick(kLeaves / kBanks);
    for (int i = 0; i < size; ++i) {
      int leaf;
      if (i % 3 == 0) leaf = pick(kLeaves / kBanks) * kBanks + bank;
      else if (i % 3 == 1) leaf = row * kBanks + pick(kBanks);
      else leaf = pick(kLeaves);
      leaves.push_back(leaf);
      offset[leaf] = pick(512);
    }
  }

  void run(long cycles, int pool, bool flips) {
    new_leaves(pool);
    new_paths();
    b.in.num = kNumMask - 3 - pick(10);
    next_window = b.cycle + window_len;
    long next_init = b.cycle + 30000 + pick(20000);
    long next_reset = b.cycle + cycles / 2 + pick(1000);
    long en_off_until = -1;

    while (b.cycle < cycles) {
      long c = b.cycle;

      // time and windows
      if (pct(40)) b.in.stamp = (b.in.stamp + 1) & kStampMask;
      if (c >= next_window) {
        b.in.num = (b.in.num + 1) & kNumMask;
        window_len = pct(10) ? 1 + pick(8) : 20 + pick(400);
        next_window = c + window_len;
      }

      // configuration
      if (pct(1) && pick(40) == 0) b.in.shift = pct(70) ? b.in.shift : pick(8);
      if (pct(1) && pick(30) == 0) b.in.need = pct(90) ? 1 + pick(8) : pick(16);
      if (pct(1) && pick(60) == 0) {
        int kinds = 1 + pick(kClasses);
        for (int tag = 0; tag < kTags; ++tag) b.in.path_class[tag] = pick(kinds);
      }
      if (pct(1) && pick(30) == 0) new_paths();
      if (pct(1) && pick(20) == 0) arrive_pct = 5 + pick(90);
      if (pct(1) && pick(100) == 0) en_off_until = c + pick(300);
      b.in.skew_en = c >= en_off_until;

      // init and reset
      if (c >= next_init) {
        b.start_init();
        next_init = c + 20000 + pick(30000);
      }
      if (c == next_reset) {
        next_reset = -1;
        b.reset();
        continue;
      }

      // parity flips of quiet entries: one bit, or two that keep the parity
      if (flips && b.settled(c) && pick(150) == 0) {
        int leaf = leaves[pick(static_cast<int>(leaves.size()))];
        if (b.quiet(leaf)) {
          // A pair never touches lo or hi, whose order no parity can guard.
          int bit = pick(64);
          uint64_t mask = 1ull << bit;
          bool range_bit = bit >= kLoLsb && bit < kClassLsb;
          if (pct(40) && bit != kParBit && !range_bit) mask |= 1ull << kParBit;
          b.flip(leaf, mask);
        }
      }

      // arrivals once the model holds the macros, and into every clear
      if (b.known || b.in_clear(c)) {
        for (int lane = 0; lane < kLanes; ++lane) {
          if (!pct(arrive_pct)) continue;
          int leaf = leaves[pick(static_cast<int>(leaves.size()))];
          int tag = pick(kTags);
          int x = pct(5) ? pick(512) : offset[leaf] + delay[tag] + pick(3);
          b.arrive(lane, leaf, tag, x & kStampMask);
        }
      }
      b.tick();
      if (b.cycle % 97 == 0) b.compare_words(leaves);
    }
    b.idle(4);
    b.compare_words(leaves);
  }
};

// ---------------------------------------------------------------- test
int main(int argc, char** argv) {
  Bench b(argc, argv);
  int seed = 1;
  long cycles = 400000;
  std::string mode = "random";
  const char* arg = b.context->commandArgsPlusMatch("seed=");
  if (arg[0]) seed = atoi(arg + 6);
  arg = b.context->commandArgsPlusMatch("mode=");
  if (arg[0]) mode = arg + 6;
  arg = b.context->commandArgsPlusMatch("cycles=");
  if (arg[0]) cycles = atol(arg + 8);

  b.reset();
  b.idle(kClearLast + 2);

  long hand_checks = 0;
  if (mode == "directed") {
    Directed directed(b);
    directed.run();
    hand_checks = directed.hand_checks;
  } else if (mode == "random" || mode == "hot") {
    Random random(b, seed);
    random.run(cycles, mode == "hot" ? 2 : 12, true);
  } else {
    printf("TEST FAIL unknown mode %s\n", mode.c_str());
    return 1;
  }
  b.idle(4);

  const Counts& n = b.model.count;
  bool ok = b.errors == 0;
  if (!b.model.expect.empty()) {
    for (const auto& e : b.model.expect) {
      const Expect& x = e.second;
      if (x.res_valid || x.ev_sample || x.ev_skip || x.ev_result || x.ev_perr) {
        printf("ERROR expected outputs of cycle %ld never checked\n", e.first);
        ok = false;
        break;
      }
    }
  }

  // Each mode must reach the cases it is there for.
  struct Need {
    const char* name;
    long have, want;
  };
  std::vector<Need> needs;
  if (mode == "directed") {
    needs = {{"hand checks", hand_checks, 24}, {"saturated results", n.saturated, 3}, {"parity errors", n.perrs, 1},
             {"word compares", b.word_checks, 21},
             {"forwarding one cycle back", n.fwd_near, 5}, {"forwarding two cycles back", n.fwd_far, 3}};
  } else {
    long scale = mode == "hot" ? 1 : 2;
    needs = {{"results", n.results, 200 * scale},     {"saturated results", n.saturated, 5},
             {"parity errors", n.perrs, 20},           {"old windows", n.old_windows, 20},
             {"windows below SKEW_CLASSES", n.below_need, 20}, {"shift changes", n.shift_changes, 5},
             {"forwarding one cycle back", n.fwd_near, 500}, {"forwarding two cycles back", n.fwd_far, 500},
             {"skips in a clear", n.clear_skips, 20},  {"word compares", b.word_checks, 100 * scale * scale}};
  }
  for (const Need& need : needs) {
    if (need.have < need.want) {
      printf("ERROR %s: %ld, at least %ld needed\n", need.name, need.have, need.want);
      ok = false;
    }
  }

  printf("cycles %ld, samples %ld, skips %ld, results %ld (%ld saturated), parity errors %ld, "
         "opened %ld, extended %ld, finished %ld (%ld older than N-1, %ld below SKEW_CLASSES), "
         "shift changes %ld, forwarded %ld and %ld, clear skips %ld, flips %ld, word compares %ld, "
         "inits %ld, resets %ld, output checks %ld, hand checks %ld\n",
         b.cycle, n.samples, n.skips, n.results, n.saturated, n.perrs, n.opens_empty, n.extends, n.finishes,
         n.old_windows, n.below_need, n.shift_changes, n.fwd_near, n.fwd_far, n.clear_skips, b.flips,
         b.word_checks, b.inits, b.resets, b.checks, hand_checks);
  if (!ok) {
    printf("TEST FAIL skew %s, %ld errors\n", mode.c_str(), b.errors);
    return 1;
  }
  printf("TEST PASS skew %s\n", mode.c_str());
  return 0;
}
