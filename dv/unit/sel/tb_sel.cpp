// ============================================================================
// tb_sel.cpp : tile arbitration and selector testbench against a model
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vasl_sel.h"
#include "verilated.h"

// ---------------------------------------------------------------- sizes
static const int kLanes = 4;
static const int kTiles = 2;
static const int kUplinks = 64;
static const int kLeaves = 1024;
static const int kLeafW = 10;
static const int kUplinkW = 6;
static const int kMetricW = 3;
static const int kRowW = kUplinks * kMetricW;
static const int kResultDelay = 6;  // grant in t+9, result on the pins in t+15
static const int kBanks = 8;        // from-leaf banks, leaf bits 2:0
static const int kReserveRun = 5;   // both-tile cycles on a bank before a reserved cycle

using Row = std::array<uint8_t, kUplinks>;

// ---------------------------------------------------------------- wide fields
template <class W>
static void put_field(W& wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int pos = lsb + bit;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1) {
      wide[pos / 32] |= mask;
    } else {
      wide[pos / 32] &= ~mask;
    }
  }
}

// ---------------------------------------------------------------- stimulus of one cycle
struct Cycle {
  uint8_t request = 0;
  uint16_t leaf[kLanes] = {};
  uint64_t live[kLanes] = {};
  Row local = {};
  Row row[kTiles] = {};
};

// ---------------------------------------------------------------- model
struct Job {
  bool valid = false;
  int lane = 0;
  int leaf = 0;
  Row value = {};
};

struct Result {
  bool valid = false;
  bool found = false;
  int path = 0;
};

class Model {
 public:
  int rotate = 0;
  int pointer[kTiles] = {};
  Job stage10[kTiles];
  Row prev_local = {};
  Result pending[16][kLanes];

  // cycles in a row with both tiles on each bank, up to the previous cycle
  int run[kBanks] = {};

  // outputs of the current cycle
  uint8_t grant = 0;
  uint8_t tile_enable = 0;
  bool refused = false;
  int tile_lane[kTiles] = {};

  // coverage
  uint64_t grants[kTiles] = {};
  uint64_t overflow_cycles = 0;
  uint64_t empty_results = 0;
  uint64_t pointer_ties = 0;
  uint64_t pointer_wraps = 0;
  uint64_t lane_results[kLanes] = {};
  uint64_t refusals = 0;
  uint64_t reserved_other_bank = 0;
  uint64_t reserved_one_request = 0;
  uint64_t run_lengths[kReserveRun + 2] = {};

  Model() { reset(); }

  void reset() {
    rotate = 0;
    for (int bank = 0; bank < kBanks; ++bank) run[bank] = 0;
    for (int tile = 0; tile < kTiles; ++tile) {
      pointer[tile] = 0;
      stage10[tile] = Job();
    }
    prev_local = Row();
    for (auto& slot : pending) {
      for (auto& result : slot) result = Result();
    }
  }

  // Arbitration of the cycle, from the requests on the pins. A bank is
  // reserved when both tiles read it in the last kReserveRun cycles, and the
  // second request then gets no tile if its leaf lies in that bank; nor does
  // any later request.
  void arbitrate(const Cycle& in) {
    grant = 0;
    tile_enable = 0;
    refused = false;
    int count = 0;
    int last = -1;
    int requests = 0;
    bool any_reserved = false;
    for (int bank = 0; bank < kBanks; ++bank) any_reserved |= run[bank] >= kReserveRun;
    for (int lane = 0; lane < kLanes; ++lane) requests += (in.request >> lane) & 1;
    if (requests > kTiles) ++overflow_cycles;
    for (int position = 0; position < kLanes; ++position) {
      int lane = (rotate + position) % kLanes;
      if (!((in.request >> lane) & 1) || count >= kTiles || refused) continue;
      if (count == 1 && run[in.leaf[lane] % kBanks] >= kReserveRun) {
        refused = true;
        ++refusals;
        continue;
      }
      grant |= 1 << lane;
      tile_enable |= 1 << count;
      tile_lane[count] = lane;
      ++grants[count];
      ++count;
      last = lane;
    }
    if (last >= 0) rotate = (last + 1) % kLanes;
    if (any_reserved && count == 2) ++reserved_other_bank;
    if (any_reserved && requests == 1) ++reserved_one_request;

    // run counts for the next cycle
    for (int bank = 0; bank < kBanks; ++bank) {
      bool both = count == 2 && in.leaf[tile_lane[0]] % kBanks == bank &&
                  in.leaf[tile_lane[1]] % kBanks == bank;
      if (!both && run[bank] > 0) ++run_lengths[std::min(run[bank], kReserveRun + 1)];
      run[bank] = both ? run[bank] + 1 : 0;
    }
  }

  // Tile choice for one job, in the order of the tile's grants.
  Result choose(int tile, const Job& job, uint64_t live) {
    Result result;
    result.valid = true;
    int best = 8;
    for (int m = 0; m < kUplinks; ++m) {
      if (((live >> m) & 1) && job.value[m] < best) best = job.value[m];
    }
    if (best == 8) {
      ++empty_results;
      return result;
    }
    int ties = 0;
    int lowest = -1;
    for (int m = 0; m < kUplinks; ++m) {
      if (((live >> m) & 1) && job.value[m] == best) {
        ++ties;
        if (lowest < 0) lowest = m;
      }
    }
    for (int step = 0; step < kUplinks; ++step) {
      int m = (pointer[tile] + step) % kUplinks;
      if (((live >> m) & 1) && job.value[m] == best) {
        result.found = true;
        result.path = m;
        break;
      }
    }
    if (ties > 1 && result.path != lowest) ++pointer_ties;
    if (result.path < pointer[tile]) ++pointer_wraps;
    pointer[tile] = (result.path + 1) % kUplinks;
    return result;
  }

  // Everything that happens in cycle c after arbitration. A job granted in
  // the previous cycle merges the row that returns now with the local metrics
  // of its grant cycle, and takes the live vector of this cycle.
  void advance(uint64_t cycle, const Cycle& in) {
    for (int tile = 0; tile < kTiles; ++tile) {
      if (stage10[tile].valid) {
        Job& job = stage10[tile];
        for (int m = 0; m < kUplinks; ++m) {
          job.value[m] = std::max(prev_local[m], in.row[tile][m]);
        }
        Result result = choose(tile, job, in.live[job.lane]);
        pending[(cycle + kResultDelay - 1) % 16][job.lane] = result;
        ++lane_results[job.lane];
      }
      stage10[tile] = Job();
      if ((tile_enable >> tile) & 1) {
        stage10[tile].valid = true;
        stage10[tile].lane = tile_lane[tile];
        stage10[tile].leaf = in.leaf[tile_lane[tile]];
      }
    }
    prev_local = in.local;
  }
};

// ---------------------------------------------------------------- stimulus modes
enum class Metrics { kRandom, kAllEqual, kTwoValues, kSkewed };
enum class Live { kMixed, kAll, kEmpty, kSparse };

struct Knobs {
  unsigned request_percent = 50;
  unsigned hot_percent = 0;  // leaves drawn from one bank, as under incast
  int hot_bank = 0;
  Metrics metrics = Metrics::kRandom;
  Live live = Live::kMixed;
};

// ---------------------------------------------------------------- harness
class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed)
      : dut_(new Vasl_sel(context)), rng_(seed), table_(kLeaves) {
    randomize_table(Metrics::kRandom);
  }

  ~Bench() { dut_->final(); }

  uint64_t errors() const { return errors_; }
  uint8_t last_grant() const { return last_grant_; }
  uint8_t last_enable() const { return last_enable_; }
  bool last_rsv() const { return last_rsv_ != 0; }
  uint64_t cycles() const { return cycle_; }
  Model& model() { return model_; }

  uint64_t rand_below(uint64_t limit) { return rng_() % limit; }

  void randomize_table(Metrics metrics) {
    for (auto& row : table_) {
      for (auto& metric : row) metric = draw_metric(metrics, 0);
    }
  }

  uint8_t draw_metric(Metrics metrics, uint8_t level) {
    switch (metrics) {
      case Metrics::kRandom:
        return rand_below(8);
      case Metrics::kAllEqual:
        return level;
      case Metrics::kTwoValues:
        return level + rand_below(2);
      case Metrics::kSkewed:
        return rand_below(10) == 0 ? rand_below(3) : 7;
    }
    return 0;
  }

  uint64_t draw_live(Live live) {
    Live kind = live;
    if (kind == Live::kMixed) {
      static const Live kinds[] = {Live::kAll, Live::kEmpty, Live::kSparse, Live::kMixed,
                                   Live::kMixed};
      kind = kinds[rand_below(5)];
    }
    switch (kind) {
      case Live::kAll:
        return ~0ull;
      case Live::kEmpty:
        return 0;
      case Live::kSparse: {
        uint64_t bits = 0;
        int count = 1 + rand_below(3);
        for (int i = 0; i < count; ++i) bits |= 1ull << rand_below(kUplinks);
        return bits;
      }
      case Live::kMixed:
        switch (rand_below(3)) {
          case 0:
            return rng_() & rng_();
          case 1:
            return rng_() | rng_();
          default:
            return rng_();
        }
    }
    return 0;
  }

  Cycle make_cycle(const Knobs& knobs) {
    Cycle in;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (rand_below(100) < knobs.request_percent) in.request |= 1 << lane;
      in.leaf[lane] = rand_below(4) == 0 ? rand_below(8) : rand_below(kLeaves);
      if (rand_below(100) < knobs.hot_percent) {
        in.leaf[lane] = rand_below(kLeaves / kBanks) * kBanks + knobs.hot_bank;
      }
      in.live[lane] = draw_live(knobs.live);
    }
    uint8_t level = rand_below(knobs.metrics == Metrics::kTwoValues ? 7 : 8);
    for (int m = 0; m < kUplinks; ++m) in.local[m] = draw_metric(knobs.metrics, level);
    // The row read by a tile in the previous cycle comes back now, and an
    // idle tile sees noise on its row.
    for (int tile = 0; tile < kTiles; ++tile) {
      if ((last_enable_ >> tile) & 1) {
        in.row[tile] = table_[last_leaf_[tile]];
      } else {
        for (auto& metric : in.row[tile]) metric = rand_below(8);
      }
    }
    return in;
  }

  void drive(const Cycle& in) {
    dut_->lane_tile_req_s9 = in.request;
    uint64_t leaves = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      leaves |= static_cast<uint64_t>(in.leaf[lane]) << (lane * kLeafW);
      put_field(dut_->chg_live_s10, lane * kUplinks, kUplinks, in.live[lane]);
    }
    dut_->lane_leaf_s9 = leaves;
    for (int m = 0; m < kUplinks; ++m) {
      put_field(dut_->dre_metric, m * kMetricW, kMetricW, in.local[m]);
      for (int tile = 0; tile < kTiles; ++tile) {
        put_field(dut_->ctb_row_s10, tile * kRowW + m * kMetricW, kMetricW, in.row[tile][m]);
      }
    }
  }

  void reset(int cycles) {
    dut_->rst_n = 0;
    dut_->clk = 0;
    Knobs noisy;
    noisy.request_percent = 70;
    for (int i = 0; i < cycles; ++i) {
      drive(make_cycle(noisy));
      dut_->eval();
      tick();
    }
    dut_->rst_n = 1;
    dut_->eval();
    model_.reset();
    last_enable_ = 0;
  }

  void expect(bool ok, const char* what, int step) {
    if (ok) return;
    if (errors_ < 12) {
      printf("ERROR cycle %llu %s, step %d\n", static_cast<unsigned long long>(cycle_), what,
             step);
    }
    ++errors_;
  }

  void error(const char* what, int index, uint64_t got, uint64_t expected) {
    if (errors_ < 12) {
      printf("ERROR cycle %llu %s[%d] got %llu expected %llu\n",
             static_cast<unsigned long long>(cycle_), what, index,
             static_cast<unsigned long long>(got), static_cast<unsigned long long>(expected));
    }
    ++errors_;
  }

  void cycle(const Cycle& in) {
    drive(in);
    dut_->eval();

    // grants, read enables and read leaves of this cycle
    model_.arbitrate(in);
    if (dut_->sel_grant_s9 != model_.grant) error("grant", 0, dut_->sel_grant_s9, model_.grant);
    if (dut_->sel_rd_en_s9 != model_.tile_enable) {
      error("rd_en", 0, dut_->sel_rd_en_s9, model_.tile_enable);
    }
    if (dut_->sel_tile_use != model_.tile_enable) {
      error("tile_use", 0, dut_->sel_tile_use, model_.tile_enable);
    }
    if (dut_->sel_tile_rsv != model_.refused) {
      error("tile_rsv", 0, dut_->sel_tile_rsv, model_.refused);
    }
    last_grant_ = dut_->sel_grant_s9;
    last_rsv_ = dut_->sel_tile_rsv;
    for (int tile = 0; tile < kTiles; ++tile) {
      if ((model_.tile_enable >> tile) & 1) {
        unsigned got = (dut_->sel_rd_leaf_s9 >> (tile * kLeafW)) & (kLeaves - 1);
        unsigned expected = in.leaf[model_.tile_lane[tile]];
        if (got != expected) error("rd_leaf", tile, got, expected);
        last_leaf_[tile] = expected;
      }
    }
    last_enable_ = model_.tile_enable;

    // results on the pins in this cycle
    Result* expected = model_.pending[cycle_ % 16];
    for (int lane = 0; lane < kLanes; ++lane) {
      bool found = (dut_->sel_found_s15 >> lane) & 1;
      unsigned path = (dut_->sel_path_s15 >> (lane * kUplinkW)) & (kUplinks - 1);
      bool want = expected[lane].valid && expected[lane].found;
      if (found != want) error("found", lane, found, want);
      if (want && path != static_cast<unsigned>(expected[lane].path)) {
        error("path", lane, path, expected[lane].path);
      }
      expected[lane] = Result();
    }

    model_.advance(cycle_, in);
    tick();
    ++cycle_;
  }

 private:
  void tick() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
  }

  std::unique_ptr<Vasl_sel> dut_;
  std::mt19937_64 rng_;
  std::vector<Row> table_;
  Model model_;
  uint8_t last_enable_ = 0;
  uint8_t last_grant_ = 0;
  uint8_t last_rsv_ = 0;
  unsigned last_leaf_[kTiles] = {};
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
};

// ---------------------------------------------------------------- phases
static void run_phase(Bench& bench, const Knobs& knobs, int cycles) {
  for (int i = 0; i < cycles; ++i) bench.cycle(bench.make_cycle(knobs));
}

static void run_directed(Bench& bench) {
  bench.reset(4);
  Knobs knobs;

  // every lane requesting in every cycle, random metrics
  knobs.request_percent = 100;
  run_phase(bench, knobs, 3000);

  // all metrics equal, every uplink live: the pointers walk the whole ring
  bench.randomize_table(Metrics::kAllEqual);
  knobs.metrics = Metrics::kAllEqual;
  knobs.live = Live::kAll;
  run_phase(bench, knobs, 3000);

  // all metrics equal with mixed live vectors, including empty ones
  knobs.live = Live::kMixed;
  for (unsigned percent : {100u, 60u, 30u, 10u}) {
    knobs.request_percent = percent;
    run_phase(bench, knobs, 2500);
  }

  // empty live vectors only: nothing found and the pointers stay
  knobs.live = Live::kEmpty;
  knobs.request_percent = 80;
  run_phase(bench, knobs, 1000);

  // sparse live vectors and two metric values
  bench.randomize_table(Metrics::kTwoValues);
  knobs.metrics = Metrics::kTwoValues;
  knobs.live = Live::kSparse;
  run_phase(bench, knobs, 3000);

  // few low metrics in a congested fabric
  bench.randomize_table(Metrics::kSkewed);
  knobs.metrics = Metrics::kSkewed;
  knobs.live = Live::kMixed;
  for (unsigned percent : {90u, 50u, 20u}) {
    knobs.request_percent = percent;
    run_phase(bench, knobs, 2500);
  }

  // reset with grants in flight, then traffic again
  knobs.request_percent = 100;
  run_phase(bench, knobs, 5);
  bench.reset(2);
  bench.randomize_table(Metrics::kRandom);
  knobs.metrics = Metrics::kRandom;
  run_phase(bench, knobs, 3000);
}

// ---------------------------------------------------------------- reservation cases
// Requests are placed by position in the rotating order, so that the first
// request of a cycle takes the first leaf given, whatever the pointer.
struct Outcome {
  uint8_t grant = 0;
  uint8_t enable = 0;
  bool reserved = false;
  int pointer = 0;
};

static Outcome order_cycle(Bench& bench, const Knobs& knobs, std::vector<int> leaves) {
  Cycle in = bench.make_cycle(knobs);
  Outcome out;
  out.pointer = bench.model().rotate;
  in.request = 0;
  for (size_t position = 0; position < leaves.size(); ++position) {
    int lane = (out.pointer + static_cast<int>(position)) % kLanes;
    in.request |= 1 << lane;
    in.leaf[lane] = leaves[position];
  }
  bench.cycle(in);
  out.grant = bench.last_grant();
  out.enable = bench.last_enable();
  out.reserved = bench.last_rsv();
  return out;
}

static int leaf_in(Bench& bench, int bank) {
  return static_cast<int>(bench.rand_below(kLeaves / kBanks)) * kBanks + bank;
}

// cycles with two or more requests, all in one bank; returns the refusals
static int bank_run(Bench& bench, const Knobs& knobs, int bank, int cycles, int requests) {
  int refusals = 0;
  for (int i = 0; i < cycles; ++i) {
    std::vector<int> leaves;
    for (int r = 0; r < requests; ++r) leaves.push_back(leaf_in(bench, bank));
    Outcome out = order_cycle(bench, knobs, leaves);
    refusals += out.reserved ? 1 : 0;
  }
  return refusals;
}

static void idle(Bench& bench, const Knobs& knobs) { order_cycle(bench, knobs, {}); }

static void run_reservation(Bench& bench) {
  bench.reset(2);
  Knobs knobs;
  const int bank = 3;

  // runs of 4 and 5 cycles: no refusal
  bench.expect(bank_run(bench, knobs, bank, 4, 4) == 0, "run of 4 refused", 0);
  idle(bench, knobs);
  bench.expect(bank_run(bench, knobs, bank, 5, 4) == 0, "run of 5 refused", 1);
  idle(bench, knobs);

  // run of 6: the sixth cycle is refused, tile 0 alone is granted and the
  // pointer moves past its lane
  bank_run(bench, knobs, bank, 5, 2);
  Outcome out = order_cycle(bench, knobs, {leaf_in(bench, bank), leaf_in(bench, bank)});
  bench.expect(out.reserved, "sixth cycle not refused", 2);
  bench.expect(out.grant == (1 << out.pointer) && out.enable == 1, "refused cycle grants", 2);
  out = order_cycle(bench, knobs,
                    {leaf_in(bench, bank), leaf_in(bench, bank), leaf_in(bench, bank)});
  bench.expect(!out.reserved && out.enable == 3, "cycle after a refusal", 3);
  idle(bench, knobs);

  // long run with every lane requesting: one refusal in six cycles, and the
  // later requests of a refused cycle get no tile either
  int pointer = bench.model().rotate;
  for (int i = 0; i < 30; ++i) {
    Outcome step = order_cycle(bench, knobs,
                               {leaf_in(bench, bank), leaf_in(bench, bank),
                                leaf_in(bench, 6), leaf_in(bench, 6)});
    bool want = i % (kReserveRun + 1) == kReserveRun;
    bench.expect(step.reserved == want, "long run refusal", 4);
    bench.expect(step.pointer == pointer, "pointer in a long run", 4);
    bench.expect(step.enable == (want ? 1 : 3), "long run enables", 4);
    pointer = (pointer + (want ? 1 : 2)) % kLanes;
  }
  idle(bench, knobs);

  // two leaves of one bank, alternating between the tiles
  for (int i = 0; i < 12; ++i) {
    Outcome step = order_cycle(bench, knobs, i % 2 ? std::vector<int>{11, 3}
                                                   : std::vector<int>{3, 11});
    bench.expect(step.reserved == (i % 6 == 5), "alternating leaves", 5);
  }
  idle(bench, knobs);

  // reserved cycle whose second request lies in another bank: granted, and
  // the run on the reserved bank ends
  bank_run(bench, knobs, bank, 5, 2);
  out = order_cycle(bench, knobs, {leaf_in(bench, bank), leaf_in(bench, 5)});
  bench.expect(!out.reserved && out.enable == 3, "other bank refused", 6);
  bench.expect(bank_run(bench, knobs, bank, 5, 2) == 0, "run after another bank", 6);

  // the first request on another bank does not lift the reservation
  out = order_cycle(bench, knobs, {leaf_in(bench, 5), leaf_in(bench, bank)});
  bench.expect(out.reserved && out.enable == 1, "second request not refused", 7);
  idle(bench, knobs);

  // reserved cycle with one request: tile 0 reads the bank, nothing counted
  bank_run(bench, knobs, bank, 5, 3);
  out = order_cycle(bench, knobs, {leaf_in(bench, bank)});
  bench.expect(!out.reserved && out.enable == 1, "single request refused", 8);
  bench.expect(bank_run(bench, knobs, bank, 5, 2) == 0, "run after a single request", 8);

  // a run on one bank does not reserve another
  out = order_cycle(bench, knobs, {leaf_in(bench, 2), leaf_in(bench, 2)});
  bench.expect(!out.reserved, "other bank reserved", 9);
  idle(bench, knobs);

  // reset clears the run counts, and a run that starts in the first cycle
  // after reset is refused in its sixth
  bank_run(bench, knobs, bank, 4, 2);
  bench.reset(1);
  bench.expect(bank_run(bench, knobs, bank, 5, 2) == 0, "run across reset", 10);
  out = order_cycle(bench, knobs, {leaf_in(bench, bank), leaf_in(bench, bank)});
  bench.expect(out.reserved, "sixth cycle after reset", 10);
  idle(bench, knobs);
}

static void run_random(Bench& bench, uint64_t cycles) {
  bench.reset(3);
  Knobs knobs;
  static const Metrics metric_modes[] = {Metrics::kRandom, Metrics::kAllEqual,
                                         Metrics::kTwoValues, Metrics::kSkewed};
  static const Live live_modes[] = {Live::kMixed, Live::kAll, Live::kEmpty, Live::kSparse};
  for (uint64_t i = 0; i < cycles; ++i) {
    if (bench.rand_below(2000) == 0) {
      static const unsigned hot_modes[] = {0, 0, 50, 90, 100};
      knobs.request_percent = bench.rand_below(101);
      knobs.hot_percent = hot_modes[bench.rand_below(5)];
      knobs.hot_bank = bench.rand_below(kBanks);
      knobs.metrics = metric_modes[bench.rand_below(4)];
      knobs.live = bench.rand_below(4) == 0 ? live_modes[bench.rand_below(4)] : Live::kMixed;
      bench.randomize_table(knobs.metrics);
    }
    if (bench.rand_below(50000) == 0) bench.reset(1 + bench.rand_below(3));
    bench.cycle(bench.make_cycle(knobs));
  }
}

// ---------------------------------------------------------------- coverage
static bool report_coverage(Bench& bench) {
  Model& model = bench.model();
  bool ok = true;
  auto need = [&ok](const char* name, uint64_t count) {
    printf("%-16s %llu\n", name, static_cast<unsigned long long>(count));
    if (count == 0) {
      printf("ERROR coverage goal missed: %s\n", name);
      ok = false;
    }
  };
  need("tile0_grants", model.grants[0]);
  need("tile1_grants", model.grants[1]);
  need("overflow_cycles", model.overflow_cycles);
  need("empty_results", model.empty_results);
  need("pointer_ties", model.pointer_ties);
  need("pointer_wraps", model.pointer_wraps);
  for (int lane = 0; lane < kLanes; ++lane) need("lane_results", model.lane_results[lane]);
  need("tile1_refusals", model.refusals);
  need("reserved_granted", model.reserved_other_bank);
  need("reserved_single", model.reserved_one_request);
  need("run_4", model.run_lengths[kReserveRun - 1]);
  need("run_5", model.run_lengths[kReserveRun]);
  printf("%-16s %llu\n", "run_over_limit",
         static_cast<unsigned long long>(model.run_lengths[kReserveRun + 1]));
  if (model.run_lengths[kReserveRun + 1] != 0) {
    printf("ERROR a bank was read by both tiles in more than %d cycles in a row\n", kReserveRun);
    ok = false;
  }
  return ok;
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::string mode = "directed";
  uint32_t seed = 1;
  uint64_t cycles = 100000;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+mode=", 0) == 0) mode = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoul(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+cycles=", 0) == 0) cycles = std::strtoull(arg.c_str() + 8, nullptr, 0);
  }

  Bench bench(context.get(), seed);
  if (mode == "directed") {
    run_directed(bench);
    run_reservation(bench);
  } else {
    run_random(bench, cycles);
  }

  bool covered = report_coverage(bench);
  printf("cycles %llu errors %llu\n", static_cast<unsigned long long>(bench.cycles()),
         static_cast<unsigned long long>(bench.errors()));
  if (bench.errors() != 0 || !covered) {
    printf("TEST FAIL sel %s\n", mode.c_str());
    return 1;
  }
  printf("TEST PASS sel %s\n", mode.c_str());
  return 0;
}
