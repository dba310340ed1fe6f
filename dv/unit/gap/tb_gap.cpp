// ============================================================================
// tb_gap.cpp : adaptive gap unit against a model of the report queue
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vasl_gap.h"
#include "verilated.h"

// ---------------------------------------------------------------- sizes
static const int kLanes = 4;
static const int kLeaves = 1024;
static const int kLeafW = 10;
static const int kPayW = 9;
static const int kTsW = 12;
static const int kQueue = 4;
static const int kSat = 4095;
static const int kGapMax = 3072;
static const int kLookahead = 4;

// ---------------------------------------------------------------- inputs of one cycle
struct Inputs {
  bool reset = false;
  uint32_t rp_valid = 0;
  int rp_leaf[kLanes] = {};
  int rp_payload[kLanes] = {};
  bool win_step = false;
  bool seed_load = false;
  bool shift_change = false;
  bool adapt_en = false;
  int stamp_shift = 0;
  int skew_age = 3;
  int gap = 16;
  int gap_min = 16;
  int gap_margin = 8;
  int skew_leaf = 0;
  bool info_rd = false;
  uint32_t rd_valid = 0;
  int rd_leaf[kLanes] = {};
};

// ---------------------------------------------------------------- expected outputs
struct LaneExpect {
  bool valid = false;
  bool use = false;
  bool value_known = false;
  int value = 0;
};

struct Expect {
  bool drop_valid = false;
  int drop = 0;
  bool info_valid = false;
  int info_gap = 0;
  int info_age = 0;
  bool info_report_known = false;
  int info_report = 0;
  LaneExpect lane[kLanes];
};

// ---------------------------------------------------------------- model
// Section 12.5 and 12.6, one cycle at a time. Reads see the state at the
// start of the cycle, the queue then writes its oldest report and takes the
// new ones, and the window step and the clear act at the end of the cycle.
class GapModel {
 public:
  GapModel() { reset(); }

  void reset() {
    queue_.clear();
    for (int leaf = 0; leaf < kLeaves; ++leaf) age_[leaf] = 0;
  }

  static int clamp(int report, int shift, int gap_min, int margin) {
    int value = report << shift;
    if (value > kSat) value = kSat;
    value += margin;
    if (value < gap_min) value = gap_min;
    if (value > kSat) value = kSat;
    return value;
  }

  // Fills the expectations of the lane reads (two cycles on), the info read
  // and the drop count (one cycle on) of one cycle's inputs.
  void step(const Inputs& in, Expect& next1, Expect& next2) {
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!((in.rd_valid >> lane) & 1)) continue;
      int leaf = in.rd_leaf[lane];
      LaneExpect& e = next2.lane[lane];
      e.valid = true;
      e.use = in.adapt_en && age_[leaf] != 0;
      e.value_known = known_[leaf];
      e.value = clamp(table_[leaf], in.stamp_shift, in.gap_min, in.gap_margin);
      lane_reads++;
      if (e.use) lane_uses++;
      if (e.use && e.value < in.gap) lane_narrow++;
    }

    if (in.info_rd) {
      int leaf = in.skew_leaf;
      next1.info_valid = true;
      next1.info_age = age_[leaf];
      // The report field reads 0 while the age counter is 0.
      next1.info_report_known = known_[leaf] || age_[leaf] == 0;
      next1.info_report = age_[leaf] != 0 ? table_[leaf] : 0;
      bool use = in.adapt_en && age_[leaf] != 0;
      int value = clamp(table_[leaf], in.stamp_shift, in.gap_min, in.gap_margin);
      next1.info_gap = use && value < in.gap ? value : in.gap;
      info_reads++;
    }

    bool clear = in.seed_load || in.shift_change;
    int set_leaf = -1;
    int drops = 0;
    if (!clear) {
      if (!queue_.empty()) {
        Report head = queue_.front();
        queue_.pop_front();
        table_[head.leaf] = head.value;
        known_[head.leaf] = true;
        age_[head.leaf] = in.skew_age;
        set_leaf = head.leaf;
        writes++;
      }
      for (int lane = 0; lane < kLanes; ++lane) {
        if (!((in.rp_valid >> lane) & 1)) continue;
        int value = in.rp_payload[lane] > 255 ? 255 : in.rp_payload[lane];
        if (in.rp_payload[lane] > 255) saturated++;
        reports++;
        bool merged = false;
        for (Report& r : queue_) {
          if (r.leaf == in.rp_leaf[lane]) {
            r.value = value;
            merged = true;
          }
        }
        if (merged) {
          merges++;
        } else if (static_cast<int>(queue_.size()) < kQueue) {
          queue_.push_back({in.rp_leaf[lane], value});
        } else {
          drops++;
        }
      }
    }
    next1.drop_valid = true;
    next1.drop = drops;
    dropped += drops;

    if (in.win_step && !clear) {
      for (int leaf = 0; leaf < kLeaves; ++leaf) {
        if (leaf != set_leaf && age_[leaf] != 0) age_[leaf]--;
      }
    }
    if (clear) {
      reset();
      clears++;
    }
  }

  int age(int leaf) const { return age_[leaf]; }
  int queued() const { return static_cast<int>(queue_.size()); }

  long lane_reads = 0, lane_uses = 0, lane_narrow = 0, info_reads = 0;
  long reports = 0, merges = 0, dropped = 0, writes = 0, saturated = 0, clears = 0;

 private:
  struct Report {
    int leaf;
    int value;
  };
  std::deque<Report> queue_;
  int age_[kLeaves] = {};
  int table_[kLeaves] = {};
  bool known_[kLeaves] = {};
};

// ---------------------------------------------------------------- bench
class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : context_(context), top_(new Vasl_gap(context)), rng_(seed) {}

  ~Bench() { top_->final(); }

  // One cycle: drive, check the outputs of this cycle, model, clock.
  void cycle(const Inputs& in) {
    drive(in);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    if (!in.reset) check(expect_[0]);

    for (int k = 0; k + 1 < kLookahead; ++k) expect_[k] = expect_[k + 1];
    expect_[kLookahead - 1] = Expect();
    if (in.reset) {
      model_.reset();
      for (Expect& e : expect_) e = Expect();
    } else {
      model_.step(in, expect_[0], expect_[1]);
    }

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycles++;
    last_ = in;
  }

  // The configuration stays as set, and the events of a cycle are cleared.
  Inputs idle() const {
    Inputs in = last_;
    in.reset = false;
    in.rp_valid = 0;
    in.win_step = false;
    in.seed_load = false;
    in.shift_change = false;
    in.info_rd = false;
    in.rd_valid = 0;
    return in;
  }

  // A STAMP_SHIFT change pulses in its write cycle, and the register holds
  // the new value from the next cycle.
  void shift_write(Inputs& in, int shift) {
    in.shift_change = shift != in.stamp_shift;
    pending_shift_ = shift;
  }

  Inputs next_base() {
    Inputs in = idle();
    if (pending_shift_ >= 0) {
      in.stamp_shift = pending_shift_;
      pending_shift_ = -1;
    }
    return in;
  }

  // Reads a lane's gap two cycles after the request and returns it.
  LaneExpect read_lane(int lane, int leaf) {
    Inputs in = next_base();
    in.rd_valid = 1u << lane;
    in.rd_leaf[lane] = leaf;
    cycle(in);
    cycle(next_base());
    LaneExpect got;
    top_->clk = 0;
    top_->eval();
    got.valid = true;
    got.use = (top_->gap_use_s3 >> lane) & 1;
    got.value = static_cast<int>((top_->gap_value_s3 >> (lane * kTsW)) & 0xfff);
    cycle(next_base());
    return got;
  }

  uint32_t read_info(int leaf) {
    Inputs in = next_base();
    in.skew_leaf = leaf;
    in.info_rd = true;
    cycle(in);
    top_->clk = 0;
    top_->eval();
    uint32_t info = top_->gap_info;
    cycle(next_base());
    return info;
  }

  void expect_true(bool ok, const char* what) {
    directed_checks++;
    if (!ok) {
      if (errors < 30) printf("cycle %ld: directed check failed: %s\n", cycles, what);
      errors++;
    }
  }

  GapModel& model() { return model_; }
  std::mt19937_64& rng() { return rng_; }
  int last_drop() const { return last_drop_; }

  long cycles = 0, errors = 0, checks = 0, directed_checks = 0;

 private:
  void drive(const Inputs& in) {
    top_->rst_n = in.reset ? 0 : 1;
    top_->fbrx_rp_valid = in.rp_valid;
    uint64_t leaf_bus = 0, pay_bus = 0, rd_bus = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      leaf_bus |= static_cast<uint64_t>(in.rp_leaf[lane]) << (lane * kLeafW);
      pay_bus |= static_cast<uint64_t>(in.rp_payload[lane]) << (lane * kPayW);
      rd_bus |= static_cast<uint64_t>(in.rd_leaf[lane]) << (lane * kLeafW);
    }
    top_->fbrx_tl_leaf = leaf_bus;
    top_->fbrx_payload = pay_bus;
    top_->age_win_step = in.win_step;
    top_->age_seed_load = in.seed_load;
    top_->csr_adapt_en = in.adapt_en;
    top_->csr_stamp_shift = in.stamp_shift;
    top_->csr_shift_change = in.shift_change;
    top_->csr_skew_age = in.skew_age;
    top_->csr_gap = in.gap;
    top_->csr_gap_min = in.gap_min;
    top_->csr_gap_margin = in.gap_margin;
    top_->csr_skew_leaf = in.skew_leaf;
    top_->csr_info_rd = in.info_rd;
    top_->lane_valid_s1 = in.rd_valid;
    top_->lane_leaf_s1 = rd_bus;
  }

  void mismatch(const std::string& what) {
    if (errors < 30) printf("cycle %ld: %s\n", cycles, what.c_str());
    errors++;
  }

  void check(const Expect& e) {
    char text[200];
    if (e.drop_valid) {
      checks++;
      last_drop_ = top_->gap_ev_drop;
      if (static_cast<int>(top_->gap_ev_drop) != e.drop) {
        snprintf(text, sizeof text, "gap_ev_drop %d, expected %d", top_->gap_ev_drop, e.drop);
        mismatch(text);
      }
    }
    if (e.info_valid) {
      checks++;
      uint32_t info = top_->gap_info;
      int g = (info >> 12) & 0xfff;
      int age = (info >> 8) & 7;
      int report = info & 0xff;
      bool ok = (info >> 24) == 0 && ((info >> 11) & 1) == 0 && g == e.info_gap &&
                age == e.info_age && (!e.info_report_known || report == e.info_report);
      if (!ok) {
        snprintf(text, sizeof text, "gap_info %08x, expected G %d age %d R %d%s", info,
                 e.info_gap, e.info_age, e.info_report, e.info_report_known ? "" : " (unknown)");
        mismatch(text);
      }
    }
    for (int lane = 0; lane < kLanes; ++lane) {
      const LaneExpect& l = e.lane[lane];
      if (!l.valid) continue;
      checks++;
      bool use = (top_->gap_use_s3 >> lane) & 1;
      int value = static_cast<int>((top_->gap_value_s3 >> (lane * kTsW)) & 0xfff);
      if (use != l.use || (l.value_known && value != l.value)) {
        snprintf(text, sizeof text, "lane %d use %d value %d, expected use %d value %d%s", lane,
                 use, value, l.use, l.value, l.value_known ? "" : " (unknown)");
        mismatch(text);
      }
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vasl_gap> top_;
  std::mt19937_64 rng_;
  GapModel model_;
  Expect expect_[kLookahead];
  Inputs last_;
  int pending_shift_ = -1;
  int last_drop_ = 0;
};

// ---------------------------------------------------------------- stimulus helpers
static const int kSmallLeaves[] = {0, 1, 7, 8, 9, 63, 64, 511, 512, 1016, 1022, 1023};
static const int kSmallCount = sizeof(kSmallLeaves) / sizeof(kSmallLeaves[0]);

static int small_leaf(std::mt19937_64& rng) { return kSmallLeaves[rng() % kSmallCount]; }

static bool coin(std::mt19937_64& rng, int per_thousand) {
  return static_cast<int>(rng() % 1000) < per_thousand;
}

static void reset_cycles(Bench& bench, int count) {
  Inputs in = bench.idle();
  in.reset = true;
  for (int k = 0; k < count; ++k) bench.cycle(in);
}

// ---------------------------------------------------------------- random traffic
static void run_random(Bench& bench, long cycles) {
  std::mt19937_64& rng = bench.rng();
  Inputs cfg = bench.idle();
  cfg.adapt_en = true;
  cfg.skew_age = 3;
  cfg.gap = 200;
  cfg.gap_min = 4;
  cfg.gap_margin = 8;
  for (long c = 0; c < cycles; ++c) {
    Inputs in = bench.next_base();
    in.adapt_en = cfg.adapt_en;
    in.skew_age = cfg.skew_age;
    in.gap = cfg.gap;
    in.gap_min = cfg.gap_min;
    in.gap_margin = cfg.gap_margin;

    // bursts of reports fill the queue, quiet stretches drain it
    int rate = (c / 500) % 3 == 0 ? 700 : 150;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (coin(rng, rate)) {
        in.rp_valid |= 1u << lane;
        in.rp_leaf[lane] = coin(rng, 900) ? small_leaf(rng) : static_cast<int>(rng() % kLeaves);
        in.rp_payload[lane] = coin(rng, 100) ? 256 + static_cast<int>(rng() % 256)
                                             : static_cast<int>(rng() % 256);
      }
      if (coin(rng, 600)) {
        in.rd_valid |= 1u << lane;
        in.rd_leaf[lane] = coin(rng, 900) ? small_leaf(rng) : static_cast<int>(rng() % kLeaves);
      }
    }
    in.win_step = coin(rng, 15);
    in.seed_load = coin(rng, 1);
    if (coin(rng, 2)) bench.shift_write(in, static_cast<int>(rng() % 8));
    if (coin(rng, 100)) {
      in.info_rd = true;
      in.skew_leaf = small_leaf(rng);
    }

    // configuration moves now and then, within its register ranges
    if (coin(rng, 2)) cfg.adapt_en = coin(rng, 800);
    if (coin(rng, 3)) cfg.skew_age = 1 + static_cast<int>(rng() % 7);
    if (coin(rng, 5)) cfg.gap = 1 + static_cast<int>(rng() % kGapMax);
    if (coin(rng, 5)) cfg.gap_min = 1 + static_cast<int>(rng() % kGapMax);
    if (coin(rng, 5)) cfg.gap_margin = static_cast<int>(rng() % (kGapMax + 1));
    if (coin(rng, 5)) cfg.gap = 1 + static_cast<int>(rng() % 64);

    if (c == cycles / 2) {
      Inputs rst = in;
      rst.reset = true;
      bench.cycle(rst);
      bench.cycle(rst);
      continue;
    }
    bench.cycle(in);
  }
}

// ---------------------------------------------------------------- directed cases
static void settle(Bench& bench, int count) {
  for (int k = 0; k < count; ++k) bench.cycle(bench.next_base());
}

static Inputs reports(Bench& bench, std::vector<int> leaves, std::vector<int> values) {
  Inputs in = bench.next_base();
  for (size_t lane = 0; lane < leaves.size(); ++lane) {
    in.rp_valid |= 1u << lane;
    in.rp_leaf[lane] = leaves[lane];
    in.rp_payload[lane] = values[lane];
  }
  return in;
}

static void run_directed(Bench& bench) {
  Inputs cfg = bench.next_base();
  cfg.adapt_en = true;
  cfg.skew_age = 3;
  cfg.gap = 3072;
  cfg.gap_min = 16;
  cfg.gap_margin = 8;
  bench.cycle(cfg);
  settle(bench, 4);

  // Four reports in one cycle fill the empty queue. In the next cycle the
  // oldest is written, one new report merges, one takes the freed slot and
  // two are dropped, and in the one after four new reports meet a full
  // queue again and three are dropped.
  bench.cycle(reports(bench, {100, 101, 102, 103}, {1, 2, 3, 4}));
  bench.expect_true(bench.model().queued() == 4, "queue full after four reports");
  bench.cycle(reports(bench, {200, 102, 201, 202}, {5, 6, 7, 8}));
  bench.cycle(reports(bench, {300, 301, 302, 303}, {9, 9, 9, 9}));
  bench.expect_true(bench.last_drop() == 2, "two drops of four reports at a full queue");
  bench.cycle(bench.next_base());
  bench.expect_true(bench.last_drop() == 3, "three drops when one slot frees");
  settle(bench, 8);
  uint32_t info = bench.read_info(102);
  bench.expect_true((info & 0xff) == 6, "merged report holds the later value");
  bench.expect_true(((info >> 8) & 7) == 3, "written report has age SKEW_AGE");

  // Largest skew at the largest shift saturates at 4095, and GAP below it
  // gives G = GAP.
  Inputs in = bench.next_base();
  bench.shift_write(in, 7);
  bench.cycle(in);
  bench.cycle(reports(bench, {400}, {511}));
  settle(bench, 3);
  LaneExpect lane = bench.read_lane(2, 400);
  bench.expect_true(lane.use && lane.value == 4095, "skew 255 at shift 7 saturates to 4095");
  info = bench.read_info(400);
  bench.expect_true(((info >> 12) & 0xfff) == 3072, "GAP below the adaptive value gives GAP");
  bench.expect_true((info & 0xff) == 255, "payload above 255 is stored as 255");

  // A small skew gives a gap below GAP, and GAP below it wins.
  in = bench.next_base();
  bench.shift_write(in, 2);
  bench.cycle(in);
  bench.cycle(reports(bench, {401}, {10}));
  settle(bench, 3);
  lane = bench.read_lane(0, 401);
  bench.expect_true(lane.use && lane.value == 48, "skew 10 at shift 2 with margin 8 is 48");
  info = bench.read_info(401);
  bench.expect_true(((info >> 12) & 0xfff) == 48, "G = 48 below GAP 3072");
  in = bench.next_base();
  in.gap = 20;
  bench.cycle(in);
  info = bench.read_info(401);
  bench.expect_true(((info >> 12) & 0xfff) == 20, "GAP 20 below the adaptive value 48");
  in = bench.next_base();
  in.gap = 3072;
  in.gap_min = 100;
  bench.cycle(in);
  info = bench.read_info(401);
  bench.expect_true(((info >> 12) & 0xfff) == 100, "GAP_MIN raises the adaptive value");
  in = bench.next_base();
  in.gap_min = 16;
  bench.cycle(in);

  // Freshness runs out at the SKEW_AGE-th window boundary after the write.
  in = bench.next_base();
  in.skew_age = 3;
  bench.cycle(in);
  bench.cycle(reports(bench, {402}, {5}));
  settle(bench, 3);
  for (int boundary = 1; boundary <= 3; ++boundary) {
    in = bench.next_base();
    in.win_step = true;
    bench.cycle(in);
    settle(bench, 2);
    lane = bench.read_lane(1, 402);
    bench.expect_true(lane.use == (boundary < 3), "fresh until the SKEW_AGE-th boundary");
    info = bench.read_info(402);
    bench.expect_true(static_cast<int>((info >> 8) & 7) == 3 - boundary, "age counts down");
  }
  info = bench.read_info(402);
  bench.expect_true(((info >> 12) & 0xfff) == 3072, "stale report gives GAP");

  // A report written in a boundary cycle takes SKEW_AGE and skips the step,
  // here for a leaf whose report is already fresh.
  bench.cycle(reports(bench, {403}, {5}));
  settle(bench, 2);
  bench.cycle(reports(bench, {403}, {6}));
  in = bench.next_base();
  in.win_step = true;
  bench.cycle(in);
  settle(bench, 2);
  info = bench.read_info(403);
  bench.expect_true(((info >> 8) & 7) == 3, "counter set in a boundary cycle is not stepped");

  // A shift change under traffic empties the queue and clears freshness.
  bench.cycle(reports(bench, {500, 501, 502, 503}, {7, 7, 7, 7}));
  bench.cycle(reports(bench, {504}, {7}));
  in = reports(bench, {505, 506}, {7, 7});
  bench.shift_write(in, 3);
  bench.cycle(in);
  bench.expect_true(bench.model().queued() == 0, "shift change empties the queue");
  settle(bench, 4);
  lane = bench.read_lane(3, 500);
  bench.expect_true(!lane.use, "report written before the change is no longer fresh");
  lane = bench.read_lane(3, 505);
  bench.expect_true(!lane.use, "report of the change cycle is not taken");
  info = bench.read_info(504);
  bench.expect_true(((info >> 8) & 7) == 0, "waiting report is discarded by the change");

  // An init start clears in the same way.
  bench.cycle(reports(bench, {600}, {9}));
  settle(bench, 2);
  in = bench.next_base();
  in.seed_load = true;
  bench.cycle(in);
  settle(bench, 2);
  lane = bench.read_lane(0, 600);
  bench.expect_true(!lane.use, "init start clears freshness");

  // With ADAPT_EN clear nothing is used.
  bench.cycle(reports(bench, {601}, {9}));
  settle(bench, 2);
  in = bench.next_base();
  in.adapt_en = false;
  bench.cycle(in);
  lane = bench.read_lane(0, 601);
  bench.expect_true(!lane.use, "ADAPT_EN clear gives no adaptive gap");
  info = bench.read_info(601);
  bench.expect_true(((info >> 12) & 0xfff) == 3072 && ((info >> 8) & 7) == 3,
                    "ADAPT_EN clear reads GAP with the age kept");
  settle(bench, 4);
}

// ---------------------------------------------------------------- test
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  int seed = 1;
  long cycles = 200000;
  std::string mode = "random";
  const char* arg = context->commandArgsPlusMatch("seed=");
  if (arg[0]) seed = atoi(arg + 6);
  arg = context->commandArgsPlusMatch("cycles=");
  if (arg[0]) cycles = atol(arg + 8);
  arg = context->commandArgsPlusMatch("mode=");
  if (arg[0]) mode = arg + 6;

  Bench bench(context.get(), static_cast<uint64_t>(seed));
  reset_cycles(bench, 4);
  if (mode == "directed") {
    run_directed(bench);
  } else {
    run_random(bench, cycles);
  }

  GapModel& m = bench.model();
  printf("mode %s cycles %ld checks %ld directed %ld errors %ld\n", mode.c_str(), bench.cycles,
         bench.checks, bench.directed_checks, bench.errors);
  printf("reports %ld merges %ld drops %ld writes %ld saturated %ld clears %ld\n", m.reports,
         m.merges, m.dropped, m.writes, m.saturated, m.clears);
  printf("lane reads %ld used %ld below GAP %ld, info reads %ld\n", m.lane_reads, m.lane_uses,
         m.lane_narrow, m.info_reads);
  bool covered = m.reports > 0 && m.merges > 0 && m.dropped > 0 && m.lane_uses > 0 &&
                 m.lane_narrow > 0 && m.info_reads > 0 && m.clears > 0 && m.saturated > 0;
  if (bench.errors == 0 && covered) {
    printf("TEST PASS gap_%s\n", mode.c_str());
    return 0;
  }
  if (!covered) printf("coverage of merges, drops, uses, clears or saturation missing\n");
  printf("TEST FAIL gap_%s\n", mode.c_str());
  return 1;
}
