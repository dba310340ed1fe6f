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
static const int kGroups = 256;
static const int kGroupW = 8;
static const int kWeightW = 4;
static const int kWeightMax = 15;
static const int kRowW = kUplinks * kMetricW;
static const int kResultDelay = 6;  // grant in t+9, result on the pins in t+15
static const int kDecideDelay = 3;  // grant in t+9, tile decision in t+12
static const int kBanks = 8;        // from-leaf banks, leaf bits 2:0
static const int kReserveRun = 5;   // both-tile cycles on a bank before a reserved cycle

using Row = std::array<uint8_t, kUplinks>;
using Weights = std::array<uint8_t, kUplinks>;
using Groups = std::array<uint8_t, kLanes>;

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
// The groups on lane_group_s8 belong to the requests of the next cycle, and
// the weights on chg_weight_s12 to the decisions of this one.
struct Cycle {
  uint8_t request = 0;
  uint16_t leaf[kLanes] = {};
  uint64_t live[kLanes] = {};
  Row local = {};
  Row row[kTiles] = {};
  Groups next_group = {};
  Weights weight = {};
};

// ---------------------------------------------------------------- model
struct Job {
  bool valid = false;
  int lane = 0;
  int leaf = 0;
  int group = 0;
  uint64_t live = 0;
  Row value = {};
};

struct Result {
  bool valid = false;
  bool found = false;
  int path = 0;
  int tile = 0;
  int group = 0;
  int ties = 0;
};

// Tie state of one group in one tile.
struct Tie {
  int pointer = 0;
  int count = 0;
};

class Model {
 public:
  int rotate = 0;
  Tie tie[kTiles][kGroups];
  Job stage10[kTiles];
  Job stage11[kTiles];
  Job stage12[kTiles];
  Groups group = {};  // groups of this cycle's requests
  Row prev_local = {};
  int last_group[kTiles] = {};
  bool last_wrote[kTiles] = {};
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
  uint64_t run_holds = 0;
  uint64_t run_ends_heavy = 0;
  uint64_t run_restarts = 0;
  uint64_t forwards = 0;
  uint64_t single_with_state = 0;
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
      for (auto& entry : tie[tile]) entry = Tie();
      stage10[tile] = Job();
      stage11[tile] = Job();
      stage12[tile] = Job();
      last_wrote[tile] = false;
    }
    group = Groups();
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

  // Tile choice for one job, in the order of the tile's grants, with the
  // tie rule of the group's state in that tile.
  Result choose(int tile, const Job& job, const Weights& weight) {
    Result result;
    result.valid = true;
    result.tile = tile;
    result.group = job.group;
    int best = 8;
    for (int m = 0; m < kUplinks; ++m) {
      if (((job.live >> m) & 1) && job.value[m] < best) best = job.value[m];
    }
    if (best == 8) {
      ++empty_results;
      last_wrote[tile] = false;
      return result;
    }
    int ties = 0;
    int lowest = -1;
    for (int m = 0; m < kUplinks; ++m) {
      if (((job.live >> m) & 1) && job.value[m] == best) {
        ++ties;
        if (lowest < 0) lowest = m;
      }
    }
    Tie& state = tie[tile][job.group];
    for (int step = 0; step < kUplinks; ++step) {
      int m = (state.pointer + step) % kUplinks;
      if (((job.live >> m) & 1) && job.value[m] == best) {
        result.found = true;
        result.path = m;
        break;
      }
    }
    result.ties = ties;
    bool same_group = last_wrote[tile] && last_group[tile] == job.group;
    last_wrote[tile] = ties > 1;
    last_group[tile] = job.group;
    if (ties < 2) {
      if (state.pointer != 0 || state.count != 0) ++single_with_state;
      return result;
    }
    if (same_group) ++forwards;
    if (result.path != lowest) ++pointer_ties;
    if (result.path < state.pointer) ++pointer_wraps;
    int run = result.path == state.pointer ? state.count + 1 : 1;
    if (run >= weight[result.path]) {
      if (weight[result.path] > 1) ++run_ends_heavy;
      state.pointer = (result.path + 1) % kUplinks;
      state.count = 0;
    } else {
      if (result.path == state.pointer) ++run_holds; else ++run_restarts;
      state.pointer = result.path;
      state.count = run;
    }
    return result;
  }

  // Everything that happens in cycle c after arbitration. A job granted in
  // the previous cycle merges the row that returns now with the local metrics
  // of its grant cycle and takes the live vector of this cycle. The job
  // granted three cycles ago decides now with this cycle's weights.
  void advance(uint64_t cycle, const Cycle& in) {
    for (int tile = 0; tile < kTiles; ++tile) {
      if (stage12[tile].valid) {
        Job& job = stage12[tile];
        Result result = choose(tile, job, in.weight);
        pending[(cycle + kResultDelay - kDecideDelay) % 16][job.lane] = result;
        ++lane_results[job.lane];
      }
      stage12[tile] = stage11[tile];
      stage11[tile] = stage10[tile];
      if (stage11[tile].valid) {
        Job& job = stage11[tile];
        for (int m = 0; m < kUplinks; ++m) {
          job.value[m] = std::max(prev_local[m], in.row[tile][m]);
        }
        job.live = in.live[job.lane];
      }
      stage10[tile] = Job();
      if ((tile_enable >> tile) & 1) {
        stage10[tile].valid = true;
        stage10[tile].lane = tile_lane[tile];
        stage10[tile].leaf = in.leaf[tile_lane[tile]];
        stage10[tile].group = group[tile_lane[tile]];
      }
    }
    prev_local = in.local;
    group = in.next_group;
  }
};

// ---------------------------------------------------------------- stimulus modes
enum class Metrics { kRandom, kAllEqual, kTwoValues, kSkewed };
enum class Live { kMixed, kAll, kEmpty, kSparse };
enum class Weighting { kOnes, kRandom, kSpeeds };

struct Knobs {
  unsigned request_percent = 50;
  unsigned hot_percent = 0;  // leaves drawn from one bank, as under incast
  int hot_bank = 0;
  Metrics metrics = Metrics::kRandom;
  Live live = Live::kMixed;
  int groups = kGroups;              // groups drawn from 0 to groups-1
  Weighting weighting = Weighting::kOnes;
  unsigned weight_write_percent = 0;  // cycles in which one weight is rewritten
};

// ---------------------------------------------------------------- harness
class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed)
      : dut_(new Vasl_sel(context)), rng_(seed), table_(kLeaves) {
    randomize_table(Metrics::kRandom);
    weight_.fill(1);
  }

  ~Bench() { dut_->final(); }

  uint64_t errors() const { return errors_; }
  uint8_t last_grant() const { return last_grant_; }
  uint8_t last_enable() const { return last_enable_; }
  bool last_rsv() const { return last_rsv_ != 0; }
  uint64_t cycles() const { return cycle_; }
  Model& model() { return model_; }

  uint64_t rand_below(uint64_t limit) { return rng_() % limit; }

  const Weights& weights() const { return weight_; }
  void set_weights(const Weights& weight) { weight_ = weight; }
  void set_tally(bool on) { tally_on_ = on; }
  void clear_tally() {
    for (auto& tile : tally_) {
      for (auto& group : tile) group.fill(0);
    }
  }
  uint64_t tally(int tile, int group, int uplink) const { return tally_[tile][group][uplink]; }
  const std::vector<Result>& seen() const { return seen_; }
  void clear_seen() { seen_.clear(); }

  uint8_t draw_weight(Weighting weighting) {
    static const uint8_t speeds[] = {1, 2, 4, 8};
    switch (weighting) {
      case Weighting::kOnes:
        return 1;
      case Weighting::kRandom:
        return 1 + rand_below(kWeightMax);
      case Weighting::kSpeeds:
        return speeds[rand_below(4)];
    }
    return 1;
  }

  void randomize_weights(Weighting weighting) {
    for (auto& weight : weight_) weight = draw_weight(weighting);
  }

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
      in.next_group[lane] = rand_below(knobs.groups);
    }
    if (rand_below(100) < knobs.weight_write_percent) {
      weight_[rand_below(kUplinks)] = draw_weight(knobs.weighting);
    }
    in.weight = weight_;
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
    uint32_t groups = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      groups |= static_cast<uint32_t>(in.next_group[lane]) << (lane * kGroupW);
    }
    dut_->lane_group_s8 = groups;
    for (int m = 0; m < kUplinks; ++m) {
      put_field(dut_->chg_weight_s12, m * kWeightW, kWeightW, in.weight[m]);
    }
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
      if (expected[lane].valid && tally_on_) {
        Result got = expected[lane];
        got.found = found;
        got.path = path;
        seen_.push_back(got);
        if (found) ++tally_[got.tile][got.group][path];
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
  Weights weight_ = {};
  bool tally_on_ = false;
  std::vector<Result> seen_;
  std::vector<std::vector<std::array<uint64_t, kUplinks>>> tally_ =
      std::vector<std::vector<std::array<uint64_t, kUplinks>>>(
          kTiles, std::vector<std::array<uint64_t, kUplinks>>(kGroups));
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

  // all metrics equal, every uplink live and four groups: the pointer of
  // each group walks the whole ring in each tile
  bench.randomize_table(Metrics::kAllEqual);
  knobs.metrics = Metrics::kAllEqual;
  knobs.live = Live::kAll;
  knobs.groups = 4;
  run_phase(bench, knobs, 3000);

  // all metrics equal with mixed live vectors, including empty ones
  knobs.live = Live::kMixed;
  for (unsigned percent : {100u, 60u, 30u, 10u}) {
    knobs.request_percent = percent;
    run_phase(bench, knobs, 2500);
  }

  // weights of link speeds, rewritten under traffic, in eight groups
  knobs.weighting = Weighting::kSpeeds;
  knobs.weight_write_percent = 20;
  knobs.groups = 8;
  knobs.request_percent = 70;
  run_phase(bench, knobs, 3000);

  // empty live vectors only: nothing found and the tie state stays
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
  knobs.groups = kGroups;
  knobs.weight_write_percent = 0;
  knobs.request_percent = 100;
  run_phase(bench, knobs, 5);
  bench.reset(2);
  bench.randomize_table(Metrics::kRandom);
  knobs.metrics = Metrics::kRandom;
  run_phase(bench, knobs, 3000);
}

// ---------------------------------------------------------------- tie rule cases
// Each step is one cycle of requests: the lanes that request, their groups,
// and for each lane the live vector and, when single is set, the one uplink
// whose local metric is below the rest. The metric table holds zeros, so
// every live uplink ties unless a single minimum is given. Live vectors are
// driven a cycle after the requests, when the tiles take them.
struct Step {
  uint8_t request = 0;
  Groups group = {};
  uint64_t live[kLanes] = {};
  int single = -1;
  bool reweigh = false;  // apply the weights below in this cycle
  Weights weight = {};
};

static void run_steps(Bench& bench, const std::vector<Step>& steps) {
  Knobs knobs;
  knobs.metrics = Metrics::kAllEqual;
  Weights weight = bench.weights();
  Cycle in = bench.make_cycle(knobs);
  in.request = 0;
  in.next_group = steps.empty() ? Groups() : steps[0].group;
  in.weight = weight;
  bench.cycle(in);
  const Step idle;
  for (size_t i = 0; i < steps.size(); ++i) {
    const Step& step = steps[i];
    const Step& previous = i > 0 ? steps[i - 1] : idle;
    if (step.reweigh) weight = step.weight;
    bench.set_weights(weight);
    in = bench.make_cycle(knobs);
    in.request = step.request;
    for (int lane = 0; lane < kLanes; ++lane) {
      in.leaf[lane] = lane;  // one bank a lane, so no bank reservation
      in.live[lane] = previous.live[lane];
    }
    in.local.fill(step.single >= 0 ? 7 : 0);
    if (step.single >= 0) in.local[step.single] = 0;
    in.next_group = i + 1 < steps.size() ? steps[i + 1].group : Groups();
    in.weight = weight;
    bench.cycle(in);
  }
  // drain with no requests
  for (int i = 0; i < kResultDelay + 2; ++i) {
    in = bench.make_cycle(knobs);
    in.request = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      in.live[lane] = i == 0 && !steps.empty() ? steps.back().live[lane] : 0;
    }
    in.weight = weight;
    bench.cycle(in);
  }
}

static Step one_request(int lane, int group, uint64_t live) {
  Step step;
  step.request = 1 << lane;
  step.group[lane] = group;
  step.live[lane] = live;
  return step;
}

static uint64_t bits_of(std::initializer_list<int> uplinks) {
  uint64_t bits = 0;
  for (int m : uplinks) bits |= 1ull << m;
  return bits;
}

// Checks the choices of one group in one tile against multiples of the
// weights, plus any single-minimum choices given.
static void expect_shares(Bench& bench, int tile, int group, uint64_t live, const Weights& weight,
                          int turns, int extra_uplink, int extra, int step) {
  for (int m = 0; m < kUplinks; ++m) {
    uint64_t want = ((live >> m) & 1) ? static_cast<uint64_t>(turns) * weight[m] : 0;
    if (m == extra_uplink) want += extra;
    uint64_t got = bench.tally(tile, group, m);
    if (got != want) {
      printf("ERROR shares tile %d group %d uplink %d got %llu expected %llu, step %d\n", tile,
             group, m, static_cast<unsigned long long>(got),
             static_cast<unsigned long long>(want), step);
      bench.expect(false, "weighted shares", step);
    }
  }
}

static void run_ties(Bench& bench) {
  bench.reset(2);
  bench.randomize_table(Metrics::kAllEqual);
  bench.set_tally(true);

  // group A ties over four uplinks of weights 1, 4, 8 and 2, one turn in 15
  // choices; group B ties over twelve uplinks of random weights
  const int group_a = 17;
  const int group_b = 200;
  const uint64_t live_a = bits_of({3, 10, 40, 63});
  uint64_t live_b = 0;
  while (__builtin_popcountll(live_b) < 12) live_b |= 1ull << bench.rand_below(kUplinks);
  Weights weight;
  for (auto& w : weight) w = 1 + bench.rand_below(kWeightMax);
  weight[3] = 1;
  weight[10] = 4;
  weight[40] = 8;
  weight[63] = 2;
  const int turn = 15;
  bench.set_weights(weight);

  // ten turns of A in tile 0, with B starts, B single minima and idle
  // cycles interleaved at random, from any lane
  bench.clear_tally();
  std::vector<Step> steps;
  int a_count = 0;
  while (a_count < 10 * turn) {
    int lane = bench.rand_below(kLanes);
    switch (bench.rand_below(5)) {
      case 0:
      case 1:
        steps.push_back(one_request(lane, group_a, live_a));
        ++a_count;
        break;
      case 2:
        steps.push_back(one_request(lane, group_b, live_b));
        break;
      case 3: {
        Step step = one_request(lane, group_b, live_b);
        step.single = 63 - __builtin_clzll(live_b);
        steps.push_back(step);
        break;
      }
      default:
        steps.push_back(Step());
        break;
    }
  }
  run_steps(bench, steps);
  expect_shares(bench, 0, group_a, live_a, weight, 10, -1, 0, 1);
  for (int m = 0; m < kUplinks; ++m) {
    bench.expect(bench.tally(1, group_a, m) == 0, "tile 1 chose for group A", 1);
  }

  // A in every cycle on one lane, then on two lanes at once so that both
  // tiles decide A back to back: four turns in tile 0, then two more in each
  // tile, tile 1 starting from reset state
  bench.clear_tally();
  steps.assign(4 * turn, one_request(1, group_a, live_a));
  run_steps(bench, steps);
  expect_shares(bench, 0, group_a, live_a, weight, 4, -1, 0, 2);
  bench.clear_tally();
  Step pair;
  pair.request = 0x5;
  pair.group[0] = group_a;
  pair.group[2] = group_a;
  pair.live[0] = live_a;
  pair.live[2] = live_a;
  steps.assign(2 * turn, pair);
  run_steps(bench, steps);
  expect_shares(bench, 0, group_a, live_a, weight, 2, -1, 0, 3);
  expect_shares(bench, 1, group_a, live_a, weight, 2, -1, 0, 3);

  // a single minimum and an empty live vector inside runs leave the state:
  // three turns of ties with singles at uplink 40 and empty vectors
  // scattered, back to back with the ties
  bench.clear_tally();
  steps.clear();
  int singles = 0;
  for (int i = 0; i < 3 * turn; ++i) {
    steps.push_back(one_request(2, group_a, live_a));
    if (i % 4 == 1) {
      Step step = one_request(2, group_a, live_a);
      step.single = 40;
      steps.push_back(step);
      ++singles;
    }
    if (i % 7 == 3) steps.push_back(one_request(2, group_a, 0));
  }
  run_steps(bench, steps);
  expect_shares(bench, 0, group_a, live_a, weight, 3, 40, singles, 4);

  // every weight 1: the tied uplinks of A are taken in turn, each choice the
  // next one up from the last
  Weights ones;
  ones.fill(1);
  bench.set_weights(ones);
  bench.clear_seen();
  steps.clear();
  for (int i = 0; i < 24; ++i) {
    steps.push_back(one_request(i % kLanes, group_a, live_a));
    if (i % 3 == 0) steps.push_back(one_request(i % kLanes, group_b, live_b));
  }
  run_steps(bench, steps);
  static const int order[] = {3, 10, 40, 63};
  int position = 0;
  for (const Result& result : bench.seen()) {
    if (result.group != group_a) continue;
    bench.expect(result.found && result.path == order[position % 4], "weight 1 order", 5);
    ++position;
  }
  bench.expect(position == 24, "weight 1 results", 5);

  // weights rewritten between decisions of one run: uplink 40 at weight 15
  // is cut to 3 in the cycle of its fifth choice, which ends its run there
  bench.set_weights(weight);
  steps.assign(turn, one_request(0, group_a, live_a));
  run_steps(bench, steps);  // A back at uplink 3, count 0
  bench.clear_seen();
  Weights heavy = weight;
  heavy[40] = 15;
  Weights cut = heavy;
  cut[40] = 3;
  steps.assign(12, one_request(3, group_a, live_a));
  steps.resize(16);
  // a decision is made kDecideDelay cycles after its request
  steps[0].reweigh = true;
  steps[0].weight = heavy;
  steps[9 + kDecideDelay].reweigh = true;
  steps[9 + kDecideDelay].weight = cut;
  run_steps(bench, steps);
  static const int expected[] = {3, 10, 10, 10, 10, 40, 40, 40, 40, 40, 63, 63};
  int index = 0;
  for (const Result& result : bench.seen()) {
    if (index < 12) bench.expect(result.path == expected[index], "weight cut run", 6 + index);
    ++index;
  }
  bench.expect(index == 12, "weight cut results", 6);

  // weights rewritten in every cycle, few groups, both tiles
  Knobs knobs;
  knobs.metrics = Metrics::kTwoValues;
  knobs.live = Live::kMixed;
  knobs.groups = 2;
  knobs.weighting = Weighting::kRandom;
  knobs.weight_write_percent = 100;
  knobs.request_percent = 60;
  bench.randomize_table(Metrics::kTwoValues);
  run_phase(bench, knobs, 4000);
  bench.set_tally(false);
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
  static const int group_modes[] = {1, 2, 4, 16, kGroups};
  static const Weighting weight_modes[] = {Weighting::kOnes, Weighting::kRandom,
                                           Weighting::kSpeeds};
  static const unsigned write_modes[] = {0, 0, 5, 100};
  for (uint64_t i = 0; i < cycles; ++i) {
    if (bench.rand_below(2000) == 0) {
      static const unsigned hot_modes[] = {0, 0, 50, 90, 100};
      knobs.request_percent = bench.rand_below(101);
      knobs.hot_percent = hot_modes[bench.rand_below(5)];
      knobs.hot_bank = bench.rand_below(kBanks);
      knobs.metrics = metric_modes[bench.rand_below(4)];
      knobs.live = bench.rand_below(4) == 0 ? live_modes[bench.rand_below(4)] : Live::kMixed;
      knobs.groups = group_modes[bench.rand_below(5)];
      knobs.weighting = weight_modes[bench.rand_below(3)];
      knobs.weight_write_percent = write_modes[bench.rand_below(4)];
      bench.randomize_table(knobs.metrics);
      if (bench.rand_below(2) == 0) bench.randomize_weights(knobs.weighting);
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
  need("run_holds", model.run_holds);
  need("run_restarts", model.run_restarts);
  need("run_ends_heavy", model.run_ends_heavy);
  need("forwards", model.forwards);
  need("single_in_run", model.single_with_state);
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
    run_ties(bench);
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
