// ============================================================================
// tb_ctb.cpp : from-leaf table testbench against a queue and decay model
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

#include "Vasl_ctb.h"
#include "verilated.h"
#include "verilated_vpi.h"

// ---------------------------------------------------------------- sizes
static const int kLanes = 4;
static const int kTiles = 2;
static const int kLeaves = 1024;
static const int kUplinks = 64;
static const int kBanks = 8;
static const int kRows = 128;
static const int kCols = 8;
static const int kQueue = 4;
static const int kLeafW = 10;
static const int kUplinkW = 6;
static const int kMetricW = 3;
static const int kClearFirst = 5;
static const int kInitCycles = 2048;
static const int kScrubEvery = 8;   // cycle c is a scrub cycle when c mod 8 is 7
static const int kAgedEpochs = 8;   // any metric reads as 0 from this age on
static const int kStampWrap = 16;
static const int kReserveRun = 5;   // both-tile cycles on a bank before tile 1 yields it

// ---------------------------------------------------------------- model
// The stamp is kept as an epoch count that never wraps, so the model reads
// an old entry as the specification intends once the scrub has run.
struct Entry {
  int metric = 0;
  long stamp = 0;
  bool known = false;
  bool perr[kTiles] = {false, false};
};

struct Waiting {
  int row, path, metric;
  long stamp;
};

struct Write {
  bool valid = false;
  int leaf = 0, tag = 0, metric = 0;
};

class Model {
 public:
  Entry table[kLeaves][kUplinks];
  std::deque<Waiting> queue[kBanks][kCols];

  // entries read back with a metric that has aged out, and past the stamp wrap
  long aged_reads = 0, wrapped_reads = 0;

  // Effective metrics of one row; false when the row holds an unknown entry.
  bool read(int copy, int leaf, long epoch, int metric[kUplinks], bool* perr) {
    bool known = true;
    *perr = false;
    for (int uplink = 0; uplink < kUplinks; ++uplink) {
      const Entry& e = table[leaf][uplink];
      known &= e.known;
      if (e.perr[copy]) {
        *perr = true;
        metric[uplink] = 0;
        continue;
      }
      long age = epoch - e.stamp;
      if (e.known && e.metric != 0 && age >= kAgedEpochs) {
        ++aged_reads;
        if (age >= kStampWrap) ++wrapped_reads;
      }
      if (age <= 1) {
        metric[uplink] = e.metric;
      } else {
        long left = e.metric - (age - 1);
        metric[uplink] = left > 0 ? static_cast<int>(left) : 0;
      }
    }
    return known;
  }

  // One cycle of the queues: returns the number of dropped writes. In a
  // scrub cycle no queue writes its head.
  int step(const Write writes[kLanes], long epoch, bool clear, int clear_row, bool scrub_cycle) {
    if (clear) {
      for (int bank = 0; bank < kBanks; ++bank) {
        for (int col = 0; col < kCols; ++col) queue[bank][col].clear();
        for (int uplink = 0; uplink < kUplinks; ++uplink) {
          Entry& e = table[clear_row * kBanks + bank][uplink];
          e = Entry();
          e.known = true;
        }
      }
      return 0;
    }

    std::vector<std::pair<int, Waiting>> heads;
    for (int bank = 0; bank < kBanks && !scrub_cycle; ++bank) {
      for (int col = 0; col < kCols; ++col) {
        auto& q = queue[bank][col];
        if (q.empty()) continue;
        heads.push_back({bank * kCols + col, q.front()});
        q.pop_front();
      }
    }

    int drops = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      const Write& w = writes[lane];
      if (!w.valid) continue;
      auto& q = queue[w.leaf % kBanks][w.tag / 8];
      int row = w.leaf / kBanks, path = w.tag % 8;
      bool merged = false;
      for (auto& slot : q) {
        if (slot.row == row && slot.path == path) {
          slot.metric = w.metric;
          slot.stamp = epoch;
          merged = true;
        }
      }
      if (merged) continue;
      if (static_cast<int>(q.size()) < kQueue) {
        q.push_back({row, path, w.metric, epoch});
      } else {
        ++drops;
      }
    }

    for (auto& head : heads) {
      int bank = head.first / kCols, col = head.first % kCols;
      Entry& e = table[head.second.row * kBanks + bank][col * 8 + head.second.path];
      e.metric = head.second.metric;
      e.stamp = head.second.stamp;
      e.known = true;
      e.perr[0] = e.perr[1] = false;
    }
    return drops;
  }

  // Everything that waits is lost in a reset; the macros keep their words.
  void reset() {
    for (int bank = 0; bank < kBanks; ++bank) {
      for (int col = 0; col < kCols; ++col) queue[bank][col].clear();
    }
  }
};

// ---------------------------------------------------------------- parity injection
// Test-only path: flips one stored bit of one copy through VPI.
static bool flip_bit(int copy, int leaf, int uplink, int bit) {
  char name[160];
  snprintf(name, sizeof name, "TOP.asl_ctb.g_copy[%d].g_bank[%d].g_col[%d].u_ram.mem_q", copy,
           leaf % kBanks, uplink / 8);
  vpiHandle mem = vpi_handle_by_name(name, nullptr);
  if (!mem) return false;
  vpiHandle word = vpi_handle_by_index(mem, leaf / kBanks);
  if (!word) return false;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(word, &value);
  s_vpi_vecval vec[2];
  vec[0] = value.value.vector[0];
  vec[1] = value.value.vector[1];
  int pos = (uplink % 8) * 8 + bit;
  vec[pos / 32].aval ^= 1u << (pos % 32);
  value.value.vector = vec;
  vpi_put_value(word, &value, nullptr, vpiNoDelay);
  return true;
}

// ---------------------------------------------------------------- test settings
struct Settings {
  std::string mode = "random";
  long cycles = 200000;
  int write_pct = 90;          // per lane and cycle
  int leaf_pool = 0;           // 0: every leaf
  int tag_pool = 0;            // 0: every tag
  int read_pct = 100;          // per tile and cycle
  int epoch_period = 0;        // cycles between epoch advances, 0 frozen
  int inject_every = 0;        // cycles between parity flips, 0 none
  std::vector<long> inits;     // cycles of mid-run init starts
  long reset_at = -1;          // cycle of a mid-run reset
  bool check_reads = true;
  int expect_overrun = 0;      // 0 none allowed, 1 at least one required
};

static Settings settings_for(const std::string& mode) {
  Settings s;
  s.mode = mode;
  if (mode == "random") {
    s.cycles = 200000;
    s.epoch_period = 700;
    s.inject_every = 397;
    s.inits = {60000};
    s.reset_at = 130000;
  } else if (mode == "queue") {
    // The epoch stays frozen, so the queues are checked without scrub writes.
    s.cycles = 30000;
    s.write_pct = 100;
    s.epoch_period = 0;
  } else if (mode == "scrub") {
    s.cycles = 400000;
    s.write_pct = 3;
    s.leaf_pool = 48;
    s.epoch_period = 330;
    s.inject_every = 1009;
  } else if (mode == "race") {
    s.cycles = 400000;
    s.epoch_period = 330;
  } else if (mode == "saturate") {
    // Two columns take an arrival in every cycle for about 100 epochs, so
    // only the scrub cycles can rewrite them. Three advances take 1,140
    // cycles or more, above the longest pass of 1,040 cycles.
    s.cycles = 40000;
    s.epoch_period = 400;
  } else if (mode == "read_starve") {
    // The columns of the saturate test, and both tiles aimed at their bank
    // in every cycle, so its scrub reads only in the cycles in which tile 1
    // is refused the bank and rewrites only in scrub cycles.
    s.cycles = 40000;
    s.epoch_period = 400;
  } else if (mode == "overrun") {
    s.cycles = 40000;
    s.epoch_period = 30;
    s.check_reads = false;
    s.expect_overrun = 1;
  }
  return s;
}

// ---------------------------------------------------------------- test
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vasl_ctb>(context.get());

  int seed = 1;
  std::string mode = "random";
  const char* arg = context->commandArgsPlusMatch("seed=");
  if (arg[0]) seed = atoi(arg + 6);
  arg = context->commandArgsPlusMatch("mode=");
  if (arg[0]) mode = arg + 6;
  Settings set = settings_for(mode);
  arg = context->commandArgsPlusMatch("cycles=");
  if (arg[0]) set.cycles = atol(arg + 8);
  arg = context->commandArgsPlusMatch("epoch_period=");
  if (arg[0]) set.epoch_period = atoi(arg + 14);
  std::mt19937_64 rng(seed);
  int trace_leaf = -1, trace_uplink = 0;
  arg = context->commandArgsPlusMatch("trace_leaf=");
  if (arg[0]) trace_leaf = atoi(arg + 12);
  arg = context->commandArgsPlusMatch("trace_uplink=");
  if (arg[0]) trace_uplink = atoi(arg + 14);
  auto pct = [&](int p) { return static_cast<int>(rng() % 100) < p; };

  static Model model;
  std::vector<int> leaves, tags;
  for (int i = 0; i < set.leaf_pool; ++i) leaves.push_back(rng() % kLeaves);
  for (int i = 0; i < set.tag_pool; ++i) tags.push_back(rng() % kUplinks);
  std::vector<int> recent(64, 0);

  // directed queue keys: bank 2, column 5
  const int q_bank = 2, q_col = 5;
  bool busy_columns = set.mode == "saturate" || set.mode == "read_starve";

  // The run limit can be raised for a probe of the scrub bound; the
  // specification value is 5.
  int reserve_run = kReserveRun;
  arg = context->commandArgsPlusMatch("reserve_run=");
  if (arg[0]) reserve_run = atoi(arg + 13);

  long epoch = 0;
  long next_advance = set.epoch_period;
  long last_advance = 0;
  long init_start = 0;  // cycle F of the latest init
  long reset_end = 0;   // first cycle after the latest reset
  size_t next_init = 0;

  // expected results in flight
  bool exp_valid[kTiles] = {false, false};
  bool exp_known[kTiles] = {false, false};
  int exp_metric[kTiles][kUplinks];
  bool exp_perr[kTiles] = {false, false};
  int exp_leaf[kTiles] = {0, 0};
  int exp_perr_count = -1;  // for the reads two cycles back
  int exp_drop = -1;        // for the queue cycle two back
  int exp_drop_next = -1;   // for the queue cycle one back

  long errors = 0, read_checks = 0, perr_rows = 0, drops = 0, overruns = 0;
  long late_overruns = 0, injections = 0;

  // Tile reservation as the arbiter applies it: a bank that both tiles read
  // in kReserveRun cycles in a row is refused to tile 1 in the next cycle.
  int both_run[kBanks] = {};
  long refusals = 0, longest_run = 0;

  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->eval();

  for (long cycle = -3; cycle < set.cycles; ++cycle) {
    bool reset = cycle < 0 || (cycle >= set.reset_at && cycle < set.reset_at + 3);
    if (cycle == set.reset_at + 3) {
      reset_end = cycle;
      init_start = cycle;
    }
    if (next_init < set.inits.size() && cycle == set.inits[next_init]) {
      init_start = cycle;
      ++next_init;
    }

    // ---- epoch
    if (set.mode == "overrun" && cycle >= set.cycles / 2) {
      next_advance = -1;  // frozen for the second half
    } else if (set.epoch_period > 0 && cycle == next_advance) {
      ++epoch;
      last_advance = cycle;
      next_advance = cycle + set.epoch_period - 20 + static_cast<long>(rng() % 41);
    }

    // ---- init row counter
    long since = cycle - init_start;
    bool clr_en = since >= 3 && since < 3 + kInitCycles;
    int clr_row = clr_en ? static_cast<int>(since - 3) : static_cast<int>(rng() % kInitCycles);
    bool clear = clr_en && clr_row >= kClearFirst && clr_row < kClearFirst + kRows;
    bool settled = cycle - reset_end >= 0 && since >= kClearFirst + kRows + 3;

    // ---- writes
    Write writes[kLanes];
    long phase = since - (kClearFirst + kRows + 3);
    for (int lane = 0; lane < kLanes; ++lane) {
      Write& w = writes[lane];
      w.metric = static_cast<int>(rng() % 8);
      if (set.mode == "queue") {
        // distinct keys, then a few keys that merge, then a mix
        long part = (phase / 2000) % 3;
        int keys = part == 0 ? 128 * 8 : (part == 1 ? 3 : 6);
        int key = static_cast<int>(rng() % keys);
        int row = part == 0 ? key / 8 : (key * 37) % kRows;
        int path = key % 8;
        w.valid = pct(part == 2 ? 70 : set.write_pct);
        w.leaf = row * kBanks + q_bank;
        w.tag = q_col * 8 + path;
      } else if (busy_columns && lane < 2) {
        // Lanes 0 and 1 each keep one column of the bank busy in every cycle.
        // After every advance one of their 16 paths takes a live metric in
        // each row, so that every pass from the eighth epoch on finds each
        // row aged in a busy column and needs a scrub cycle for it.
        long step = cycle - last_advance;
        int k = static_cast<int>(epoch % 16);
        bool sweep = step < kRows && lane == k / 8;
        int row = sweep ? static_cast<int>(step) : kRows - 1 - static_cast<int>(step & 1);
        w.valid = true;
        w.leaf = row * kBanks + q_bank;
        w.tag = (q_col + lane) * 8 + (sweep ? k % 8 : 7);
        w.metric = 1 + static_cast<int>(rng() % 7);
      } else if (set.mode == "race") {
        // Aim at the rows that the scrub engines visit just after an advance.
        long step = cycle - last_advance;
        int row = static_cast<int>((step / 2 + static_cast<long>(rng() % 5) - 2) & (kRows - 1));
        w.valid = step < 2 * kRows + 60 && pct(40);
        w.leaf = row * kBanks + static_cast<int>(rng() % kBanks);
        w.tag = static_cast<int>(rng() % 8) * 8 + 3;
        w.metric = 1 + static_cast<int>(rng() % 7);
      } else {
        w.valid = pct(set.write_pct);
        w.leaf = set.leaf_pool ? leaves[rng() % leaves.size()] : static_cast<int>(rng() % kLeaves);
        w.tag = set.tag_pool ? tags[rng() % tags.size()] : static_cast<int>(rng() % kUplinks);
      }
      // same entry as an earlier lane now and then
      bool busy_lane = busy_columns && lane < 2;
      if (lane > 0 && !busy_lane && pct(10)) {
        int other = static_cast<int>(rng() % lane);
        w.leaf = writes[other].leaf;
        w.tag = writes[other].tag;
      }
      if (reset) w.valid = false;
      if (w.valid) recent[rng() % recent.size()] = w.leaf;
    }

    // ---- row reads
    bool rd_en[kTiles];
    int rd_leaf[kTiles];
    for (int tile = 0; tile < kTiles; ++tile) {
      rd_en[tile] = pct(set.read_pct);
      if (set.mode == "saturate" || set.mode == "read_starve") {
        // tile 0 on the saturated bank, tile 1 anywhere or on the same bank
        int row = static_cast<int>(rng() % kRows);
        bool same = tile == 0 || set.mode == "read_starve";
        rd_leaf[tile] = same ? row * kBanks + q_bank : static_cast<int>(rng() % kLeaves);
      } else if (set.mode == "race") {
        long step = cycle - last_advance;
        int row = static_cast<int>((step / 2 + static_cast<long>(rng() % 5) - 2) & (kRows - 1));
        rd_leaf[tile] = row * kBanks + static_cast<int>(rng() % kBanks);
      } else if (pct(75)) {
        rd_leaf[tile] = recent[rng() % recent.size()];
      } else {
        rd_leaf[tile] = static_cast<int>(rng() % kLeaves);
      }
    }

    // ---- tile reservation
    if (reset) {
      for (int bank = 0; bank < kBanks; ++bank) both_run[bank] = 0;
    } else {
      if (rd_en[1] && both_run[rd_leaf[1] % kBanks] >= reserve_run) {
        rd_en[1] = false;
        ++refusals;
      }
      for (int bank = 0; bank < kBanks; ++bank) {
        bool both = rd_en[0] && rd_en[1] && rd_leaf[0] % kBanks == bank &&
                    rd_leaf[1] % kBanks == bank;
        both_run[bank] = both ? both_run[bank] + 1 : 0;
        if (both_run[bank] > longest_run) longest_run = both_run[bank];
      }
    }

    // ---- drive
    top->rst_n = reset ? 0 : 1;
    uint32_t valid = 0;
    uint64_t leaf_bus = 0, tag_bus = 0, metric_bus = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      valid |= (writes[lane].valid ? 1u : 0u) << lane;
      leaf_bus |= static_cast<uint64_t>(writes[lane].leaf) << (lane * kLeafW);
      tag_bus |= static_cast<uint64_t>(writes[lane].tag) << (lane * kUplinkW);
      metric_bus |= static_cast<uint64_t>(writes[lane].metric) << (lane * kMetricW);
    }
    top->fbrx_fl_valid = valid;
    top->fbrx_fl_leaf = leaf_bus;
    top->fbrx_fl_tag = static_cast<uint32_t>(tag_bus);
    top->fbrx_fl_metric = static_cast<uint32_t>(metric_bus);
    top->fbrx_tl_valid = static_cast<uint32_t>(rng() % 16);
    top->fbrx_tl_leaf = rng() & ((1ull << 40) - 1);
    top->fbrx_tl_tag = static_cast<uint32_t>(rng() & 0xffffff);
    top->fbrx_tl_metric = static_cast<uint32_t>(rng() & 0xfff);
    top->sel_rd_en_s9 = (rd_en[0] ? 1 : 0) | (rd_en[1] ? 2 : 0);
    top->sel_rd_leaf_s9 = static_cast<uint32_t>(rd_leaf[0] | (rd_leaf[1] << kLeafW));
    top->age_rmt_epoch = static_cast<uint8_t>(epoch & 15);
    top->age_clr_en = clr_en;
    top->age_clr_row = static_cast<uint16_t>(clr_row);
    top->clk = 0;
    top->eval();

    // ---- check the outputs of earlier cycles
    if (!reset) {
      for (int tile = 0; tile < kTiles; ++tile) {
        if (!exp_valid[tile] || !exp_known[tile] || !set.check_reads) continue;
        ++read_checks;
        for (int uplink = 0; uplink < kUplinks; ++uplink) {
          int pos = tile * kUplinks * kMetricW + uplink * kMetricW;
          uint32_t word = top->ctb_row_s10[pos / 32];
          uint32_t next = top->ctb_row_s10[(pos / 32 + 1) % 12];
          uint64_t pair = word | (static_cast<uint64_t>(next) << 32);
          int got = static_cast<int>((pair >> (pos % 32)) & 7);
          if (got != exp_metric[tile][uplink]) {
            if (errors < 20) {
              printf("cycle %ld: tile %d leaf %d uplink %d metric %d expected %d\n", cycle, tile,
                     exp_leaf[tile], uplink, got, exp_metric[tile][uplink]);
            }
            ++errors;
          }
        }
      }
      if (exp_drop >= 0 && top->ctb_drop_count != exp_drop) {
        if (errors < 20) {
          printf("cycle %ld: drop count %d expected %d\n", cycle, top->ctb_drop_count, exp_drop);
        }
        ++errors;
      }
      if (exp_perr_count >= 0 && set.check_reads && top->ctb_perr_count != exp_perr_count) {
        if (errors < 20) {
          printf("cycle %ld: parity count %d expected %d\n", cycle, top->ctb_perr_count,
                 exp_perr_count);
        }
        ++errors;
      }
      if (top->ctb_ev_scrub_ovr) {
        ++overruns;
        if (set.mode == "overrun" && cycle > set.cycles / 2 + 4000) ++late_overruns;
      }
      if (exp_drop > 0) drops += exp_drop;
    }

    // ---- model the cycle
    int next_perr = -1;
    bool perr_known = true;
    int perr_sum = 0;
    for (int tile = 0; tile < kTiles; ++tile) {
      if (exp_valid[tile]) {
        perr_known &= exp_known[tile];
        perr_sum += exp_perr[tile] ? 1 : 0;
      }
    }
    if (!reset && perr_known) next_perr = perr_sum;
    if (exp_valid[0] || exp_valid[1]) perr_rows += perr_sum;

    for (int tile = 0; tile < kTiles; ++tile) {
      exp_valid[tile] = rd_en[tile] && !reset;
      exp_leaf[tile] = rd_leaf[tile];
      if (exp_valid[tile]) {
        exp_known[tile] =
            model.read(tile, rd_leaf[tile], epoch, exp_metric[tile], &exp_perr[tile]);
      }
    }
    exp_perr_count = next_perr;
    if (reset) {
      model.reset();
      exp_drop = -1;
      exp_drop_next = -1;
    } else {
      bool scrub_cycle = (cycle - reset_end) % kScrubEvery == kScrubEvery - 1;
      exp_drop = exp_drop_next;
      exp_drop_next = model.step(writes, epoch, clear, clr_row - kClearFirst, scrub_cycle);
    }

    // ---- optional trace of one entry
    if (trace_leaf >= 0) {
      for (int lane = 0; lane < kLanes; ++lane) {
        const Write& w = writes[lane];
        if (w.valid && w.leaf == trace_leaf && w.tag == trace_uplink) {
          printf("trace %ld: lane %d writes %d epoch %ld clear %d drop %d\n", cycle, lane,
                 writes[lane].metric, epoch, clear, exp_drop_next);
        }
      }
      for (int tile = 0; tile < kTiles; ++tile) {
        if (exp_valid[tile] && rd_leaf[tile] == trace_leaf) {
          printf("trace %ld: tile %d reads, expects %d\n", cycle, tile,
                 exp_metric[tile][trace_uplink]);
        }
      }
    }

    top->clk = 1;
    top->eval();

    // ---- parity flips between cycles
    if (set.inject_every && !reset && settled && cycle % set.inject_every == 0) {
      int leaf = rd_leaf[0], uplink = static_cast<int>(rng() % kUplinks);
      int bit = static_cast<int>(rng() % 8);
      Entry& e = model.table[leaf][uplink];
      // A flip in one copy of a live metric could be undone by a scrub that
      // reads the other copy, so live metrics are flipped in both copies, and
      // only while young enough that no scrub has picked them yet.
      bool both = e.metric != 0;
      if (e.known && (!both || epoch - e.stamp <= 7) && !e.perr[0] && !e.perr[1]) {
        int copy = static_cast<int>(rng() % kTiles);
        for (int k = 0; k < kTiles; ++k) {
          if (!both && k != copy) continue;
          if (!flip_bit(k, leaf, uplink, bit)) {
            printf("parity flip failed: no VPI access to the macro words\n");
            printf("TEST FAIL\n");
            return 1;
          }
          e.perr[k] = true;
        }
        ++injections;
      }
    }
  }
  top->final();

  printf("mode %s cycles %ld reads %ld parity rows %ld flips %ld drops %ld overruns %ld\n",
         set.mode.c_str(), set.cycles, read_checks, perr_rows, injections, drops, overruns);
  printf("aged metrics read %ld, of which past the stamp wrap %ld\n", model.aged_reads,
         model.wrapped_reads);
  printf("tile 1 refusals %ld, longest both-tile run %ld\n", refusals, longest_run);
  bool ok = errors == 0 && (read_checks > 0 || !set.check_reads);
  if (set.expect_overrun == 0 && overruns != 0) {
    printf("scrub overruns where none are allowed\n");
    ok = false;
  }
  if (set.expect_overrun == 1 && (overruns == 0 || late_overruns != 0)) {
    printf("overruns %ld, after the epoch froze %ld\n", overruns, late_overruns);
    ok = false;
  }
  if (set.inject_every && perr_rows == 0) {
    printf("no parity error was read back\n");
    ok = false;
  }
  if ((set.mode == "saturate" || set.mode == "read_starve") && model.wrapped_reads == 0) {
    printf("no metric past the stamp wrap was read back\n");
    ok = false;
  }
  if (set.mode == "read_starve" && (refusals == 0 || longest_run != reserve_run)) {
    printf("the reservation was not exercised\n");
    ok = false;
  }
    if (set.mode == "queue" && drops == 0) {
    printf("the directed queue test saw no drop\n");
    ok = false;
  }
  printf("errors %ld\n", errors);
  printf(ok ? "TEST PASS\n" : "TEST FAIL\n");
  return ok ? 0 : 1;
}
