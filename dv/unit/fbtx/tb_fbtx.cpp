// ============================================================================
// tb_fbtx.cpp : to-leaf table and pick port against an entry-level model
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vasl_fbtx_tb.h"
#include "verilated.h"
#include "verilated_vpi.h"

// ---------------------------------------------------------------- sizes
static const int kLanes = 4;
static const int kLeaves = 1024;
static const int kTags = 64;
static const int kBanks = 8;
static const int kRows = 128;
static const int kCols = 8;
static const int kQueue = 4;
static const int kLeafW = 10;
static const int kTagW = 6;
static const int kMetricW = 3;
static const int kClearFirst = 5;
static const int kInitCycles = 2048;
static const int kFirstRead = kClearFirst + 3 + kRows;  // first valid read after reset
static const int kLatency = 6;
static const int kClear = 4;
static const long kNever = -100;

static int parity8(int v) { return __builtin_parity(static_cast<unsigned>(v & 0xff)); }

// ---------------------------------------------------------------- model
// Written from sections 8.6, 8.7 and 12.3 to 12.4 of the specification:
// the pointer word of a leaf holds the pick pointer (5:0), the response count
// K (9:6), the pending bit (10), the result R (18:11), its STAMP_SHIFT
// (21:19) and a parity bit (22) that makes bits 22:11 even.
static const int kCountMod = 16;

static int pw_ptr(uint32_t w) { return static_cast<int>(w & 63); }
static int pw_count(uint32_t w) { return static_cast<int>((w >> 6) & 15); }
static bool pw_pend(uint32_t w) { return (w >> 10) & 1; }
static int pw_res(uint32_t w) { return static_cast<int>((w >> 11) & 255); }
static int pw_shift(uint32_t w) { return static_cast<int>((w >> 19) & 7); }
static bool pw_good(uint32_t w) { return __builtin_parity((w >> 11) & 0xfff) == 0; }

// payload kinds
static const int kNone = 0, kPair = 1, kStamp = 2, kReport = 3;

struct Waiting {
  int row, path, metric;
};

struct Pick {
  int lane = 0, leaf = 0, uplink = 0, stamp = 0;
  bool read_ok = false;
  int kind = kNone;  // as carried by the response
  bool pair = false;
  int tag = 0, metric = 0;
  bool hit = false, perr = false;
  int report = 0;     // R carried by a report
  bool rperr = false; // the group's result parity event, on its first request
};

// Results of the picks of one leaf in one cycle, forwarded to later reads.
struct LeafResult {
  int end = 0;
  uint64_t taken = 0;
  int count = 0;
  bool carried = false;
};

// What the read of cycle a + 1 returned for one leaf.
struct Snapshot {
  uint8_t row[kTags];
  uint32_t pw = 0;
};

struct Slot {
  bool valid = false;
  int leaf = 0, value = 0, shift = 0;
};

struct Config {
  bool skew_en = false;
  int every = 8, shift = 0;
};

class Model {
 public:
  uint8_t table[kLeaves][kTags];
  uint32_t pw[kLeaves];
  long written[kLeaves][kTags];
  long res_written[kLeaves];
  Slot slot[kBanks];
  std::deque<Waiting> queue[kBanks][kCols];
  std::map<long, std::vector<Pick>> picks;                    // by acceptance cycle
  std::map<long, std::map<int, Snapshot>> snaps;              // by acceptance cycle, leaf
  std::map<long, std::map<int, LeafResult>> results;          // by acceptance cycle, leaf
  long cancels = 0, clears = 0, changed = 0, refresh = 0, perrs = 0, forwards = 0;
  long stamps = 0, reports = 0, rperrs = 0, merges = 0, alone = 0, lost = 0, pend_clears = 0,
       pend_cancels = 0, empty_pair_groups = 0, stale_shift = 0;

  Model() {
    for (int l = 0; l < kLeaves; ++l) {
      pw[l] = 0;
      res_written[l] = kNever;
      for (int t = 0; t < kTags; ++t) {
        table[l][t] = 0;
        written[l][t] = kNever;
      }
    }
  }

  bool waiting(int leaf, int tag) const {
    for (const auto& w : queue[leaf % kBanks][tag / 8]) {
      if (w.row == leaf / kBanks && w.path == tag % 8) return true;
    }
    return false;
  }

  // Read at cycle c of the picks accepted at c - 1.
  void read(long c, bool valid) {
    auto it = picks.find(c - 1);
    if (it == picks.end()) return;
    for (auto& p : it->second) {
      p.read_ok = valid;
      if (!valid) continue;
      Snapshot& s = snaps[c - 1][p.leaf];
      for (int t = 0; t < kTags; ++t) s.row[t] = table[p.leaf][t];
      s.pw = pw[p.leaf];
    }
  }

  // Payload choice at cycle c of the picks accepted at c - 2, with the
  // configuration of cycle c.
  void choose(long c, const Config& cfg) {
    long a = c - 2;
    auto it = picks.find(a);
    if (it == picks.end()) return;
    std::map<int, std::vector<Pick*>> groups;
    for (auto& p : it->second) {
      if (p.read_ok) groups[p.leaf].push_back(&p);
    }
    for (auto& g : groups) {
      int leaf = g.first;
      const Snapshot& s = snaps[a][leaf];
      int q = pw_ptr(s.pw), k = pw_count(s.pw);
      bool carried = false;
      uint64_t reported = 0;
      for (long back = 3; back >= 1; --back) {
        auto r = results.find(a - back);
        if (r == results.end()) continue;
        auto lr = r->second.find(leaf);
        if (lr == r->second.end()) continue;
        q = lr->second.end;
        k = lr->second.count;
        carried |= lr->second.carried;
        reported |= lr->second.taken;
        ++forwards;
      }
      bool pend_bit = pw_pend(s.pw) && !carried;
      bool good = pw_good(s.pw);
      if (cfg.skew_en && pend_bit && good && pw_shift(s.pw) != cfg.shift) ++stale_shift;
      bool pending = cfg.skew_en && pend_bit && good && pw_shift(s.pw) == cfg.shift;
      int n = static_cast<int>(g.second.size());
      bool report_given = false;
      uint64_t taken = 0;
      int pairs = 0;
      for (int j = 0; j < n; ++j) {
        Pick* p = g.second[j];
        p->rperr = j == 0 && pend_bit && !good;
        bool stamp = cfg.skew_en && ((k + j) % cfg.every) == 0;
        if (stamp) {
          p->kind = kStamp;
          continue;
        }
        if (pending && !report_given) {
          report_given = true;
          p->kind = kReport;
          p->report = pw_res(s.pw);
          continue;
        }
        // a pair: the choice rule of section 8.7 among the pair requests
        ++pairs;
        p->pair = true;
        int found = -1;
        for (int i = 0; i < kTags; ++i) {
          int t = (q + i) % kTags;
          uint8_t e = s.row[t];
          bool chg = (e & 8) && !parity8(e) && !((reported >> t) & 1) && !((taken >> t) & 1);
          if (chg) {
            found = t;
            break;
          }
        }
        p->hit = found >= 0;
        p->tag = p->hit ? found : q;
        uint8_t e = s.row[p->tag];
        p->metric = e & 7;
        p->perr = parity8(e) != 0;
        p->kind = p->perr ? kNone : kPair;
        if (p->hit) taken |= 1ull << p->tag;
        q = (p->tag + 1) % kTags;
      }
      if (pairs == 0) ++empty_pair_groups;
      results[a][leaf] = LeafResult{q, taken, (k + n) % kCountMod, report_given};
    }
  }

  // Writes of cycle c: returns the number of dropped arrivals, and sets
  // *lost_here when a result was replaced in its slot by another leaf's.
  int write(long c, bool clear, int clear_row, const bool av[], const int al[], const int at[],
            const int am[], bool res_valid, int res_leaf, int res_value, int res_shift,
            bool* lost_here) {
    *lost_here = false;
    if (clear) {
      for (int b = 0; b < kBanks; ++b) {
        int leaf = clear_row * kBanks + b;
        pw[leaf] = 0;
        for (int t = 0; t < kTags; ++t) table[leaf][t] = 0;
        for (int col = 0; col < kCols; ++col) queue[b][col].clear();
        slot[b].valid = false;
      }
      return 0;
    }

    // pick clears and pointer words of the picks accepted at c - 4
    bool held[kBanks][kCols] = {};
    bool ptr_write[kBanks] = {};
    auto it = picks.find(c - kClear);
    if (it != picks.end()) {
      std::map<int, bool> done;
      for (auto& p : it->second) {
        if (!p.read_ok) continue;
        if (!done[p.leaf]) {
          done[p.leaf] = true;
          int b = p.leaf % kBanks;
          const LeafResult& r = results[c - kClear][p.leaf];
          ptr_write[b] = true;
          pw[p.leaf] = (pw[p.leaf] & ~0x3ffu) | static_cast<uint32_t>(r.end) |
                       static_cast<uint32_t>(r.count) << 6;
          if (slot[b].valid && slot[b].leaf == p.leaf) {
            store_result(c, b);
            ++merges;
          } else if (r.carried) {
            long w = res_written[p.leaf];
            if (w >= c - 3 && w <= c - 1) {
              ++pend_cancels;
            } else {
              pw[p.leaf] &= ~(1u << 10);
              ++pend_clears;
            }
          }
        }
        if (!p.pair || !p.hit) continue;
        long w = written[p.leaf][p.tag];
        if ((w >= c - 3 && w <= c - 1) || waiting(p.leaf, p.tag)) {
          ++cancels;
          continue;
        }
        ++clears;
        table[p.leaf][p.tag] = static_cast<uint8_t>((p.metric & 7) | (parity8(p.metric) << 7));
        held[p.leaf % kBanks][p.tag / 8] = true;
      }
    }

    // results waiting in the slots of banks without a pointer write
    for (int b = 0; b < kBanks; ++b) {
      if (slot[b].valid && !ptr_write[b]) {
        store_result(c, b);
        ++alone;
      }
    }

    // the result presented in this cycle
    if (res_valid) {
      Slot& sl = slot[res_leaf % kBanks];
      if (sl.valid && sl.leaf != res_leaf) {
        *lost_here = true;
        ++lost;
      }
      sl.valid = true;
      sl.leaf = res_leaf;
      sl.value = res_value;
      sl.shift = res_shift;
    }

    // queue heads
    for (int b = 0; b < kBanks; ++b) {
      for (int col = 0; col < kCols; ++col) {
        auto& q = queue[b][col];
        if (q.empty() || held[b][col]) continue;
        Waiting w = q.front();
        q.pop_front();
        int leaf = w.row * kBanks + b, tag = col * 8 + w.path;
        int e = (w.metric & 7) | 8;
        table[leaf][tag] = static_cast<uint8_t>(e | (parity8(e) << 7));
        written[leaf][tag] = c;
      }
    }

    // new arrivals in lane order
    int drops = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!av[lane]) continue;
      auto& q = queue[al[lane] % kBanks][at[lane] / 8];
      int row = al[lane] / kBanks, path = at[lane] % 8;
      bool merged = false;
      for (auto& w : q) {
        if (w.row == row && w.path == path) {
          w.metric = am[lane];
          merged = true;
        }
      }
      if (merged) continue;
      if (static_cast<int>(q.size()) < kQueue) {
        q.push_back({row, path, am[lane]});
      } else {
        ++drops;
      }
    }
    return drops;
  }

  // A written result sets R, its shift and parity and the pending bit.
  void store_result(long c, int b) {
    Slot& sl = slot[b];
    uint32_t hi = static_cast<uint32_t>(sl.value & 255) | static_cast<uint32_t>(sl.shift & 7) << 8;
    hi |= static_cast<uint32_t>(__builtin_parity(hi)) << 11;
    pw[sl.leaf] = (pw[sl.leaf] & 0x3ffu) | 1u << 10 | hi << 11;
    res_written[sl.leaf] = c;
    sl.valid = false;
  }

  void reset() {
    for (int b = 0; b < kBanks; ++b) {
      for (int col = 0; col < kCols; ++col) queue[b][col].clear();
      slot[b].valid = false;
    }
    picks.clear();
    snaps.clear();
    results.clear();
    for (int l = 0; l < kLeaves; ++l) {
      res_written[l] = kNever;
      for (int t = 0; t < kTags; ++t) written[l][t] = kNever;
    }
  }
};

// ---------------------------------------------------------------- macro access
// Test-only path into the RAM models through VPI.
static vpiHandle word_handle(bool pointer, int leaf, int tag) {
  char name[200];
  if (pointer) {
    snprintf(name, sizeof name, "TOP.asl_fbtx_tb.u_ctb.u_tol.g_bank[%d].u_ptr_ram.mem_q",
             leaf % kBanks);
  } else {
    snprintf(name, sizeof name, "TOP.asl_fbtx_tb.u_ctb.u_tol.g_bank[%d].g_col[%d].u_ram.mem_q",
             leaf % kBanks, tag / 8);
  }
  vpiHandle mem = vpi_handle_by_name(name, nullptr);
  if (!mem) return nullptr;
  return vpi_handle_by_index(mem, leaf / kBanks);
}

static bool read_word(bool pointer, int leaf, int tag, uint64_t* out) {
  vpiHandle word = word_handle(pointer, leaf, tag);
  if (!word) return false;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(word, &value);
  *out = value.value.vector[0].aval | (static_cast<uint64_t>(value.value.vector[1].aval) << 32);
  return true;
}

static bool flip_bit(bool pointer, int leaf, int tag, int bit) {
  vpiHandle word = word_handle(pointer, leaf, tag);
  if (!word) return false;
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(word, &value);
  s_vpi_vecval vec[2];
  vec[0] = value.value.vector[0];
  vec[1] = value.value.vector[1];
  int pos = pointer ? bit : (tag % 8) * 8 + bit;
  vec[pos / 32].aval ^= 1u << (pos % 32);
  value.value.vector = vec;
  vpi_put_value(word, &value, nullptr, vpiNoDelay);
  return true;
}

// ---------------------------------------------------------------- test settings
struct Settings {
  std::string mode = "random";
  long cycles = 60000;
  int arrival_pct = 30;   // per lane and cycle
  int pick_pct = 50;      // per lane and cycle
  int same_pct = 20;      // cycles whose four lanes pick one leaf
  int leaf_pool = 12;
  int inject_every = 0;
  std::vector<long> inits;
  long reset_at = -1;
  // adaptive gap: SKEW_EN at the start, a toggle about once in skew_flip
  // cycles (0 never), results presented per cycle, and rare changes of
  // STAMP_EVERY and STAMP_SHIFT
  bool skew_en = true;
  int skew_flip = 0;
  int res_pct = 0;
  int cfg_change = 0;
  int pw_inject_every = 0;
};

static Settings settings_for(const std::string& mode) {
  Settings s;
  s.mode = mode;
  if (mode == "random") {
    s.cycles = 60000;
    s.inject_every = 211;
    s.inits = {20000};
    s.reset_at = 40000;
    s.skew_flip = 3000;
    s.res_pct = 8;
    s.cfg_change = 2500;
    s.pw_inject_every = 307;
  } else if (mode == "race") {
    // release 1.1 behaviour: SKEW_EN clear, every request a pair
    s.cycles = 40000;
    s.arrival_pct = 10;
    s.pick_pct = 20;
    s.skew_en = false;
  } else if (mode == "pend") {
    // result and report races on one leaf, see the trial schedule
    s.cycles = 60000;
    s.arrival_pct = 10;
    s.pick_pct = 30;
    s.res_pct = 10;
  } else if (mode == "dense") {
    s.cycles = 40000;
    s.arrival_pct = 90;
    s.pick_pct = 90;
    s.same_pct = 50;
    s.leaf_pool = 4;
    s.inits = {15000};
    s.res_pct = 30;
    s.cfg_change = 4000;
  }
  return s;
}

// ---------------------------------------------------------------- test
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vasl_fbtx_tb>(context.get());

  int seed = 1;
  std::string mode = "random";
  const char* arg = context->commandArgsPlusMatch("seed=");
  if (arg[0]) seed = atoi(arg + 6);
  arg = context->commandArgsPlusMatch("mode=");
  if (arg[0]) mode = arg + 6;
  Settings set = settings_for(mode);
  arg = context->commandArgsPlusMatch("cycles=");
  if (arg[0]) set.cycles = atol(arg + 8);
  std::mt19937_64 rng(seed);
  auto pct = [&](int p) { return static_cast<int>(rng() % 100) < p; };

  static Model model;
  std::vector<int> leaves;
  for (int i = 0; i < set.leaf_pool; ++i) leaves.push_back(static_cast<int>(rng() % kLeaves));

  // The race leaf is kept out of the random traffic: its picks and arrivals
  // are placed by the trial schedule below.
  const int race_leaf = 517;
  const int race_period = 24;
  long race_offsets[8] = {};  // trials per arrival offset -2 .. 5
  long race_reports[8] = {};  // later picks that reported the second arrival

  // Pend trials on the same leaf: a result, a group of two picks that carries
  // its report, a second result presented at an offset of -2 to 5 cycles
  // from that group, and a later group that shows whether it was pending.
  const int pend_period = 32;
  long pend_trials[8] = {};
  long pend_first_new[8] = {};  // first group reported the second result
  long pend_later_new[8] = {};  // later group reported the second result
  long pend_later_any[8] = {};  // later group carried a report at all

  Config cfg;
  cfg.skew_en = set.skew_en;
  cfg.every = set.mode == "pend" ? 16 : 8;
  cfg.shift = 3;
  std::map<long, bool> lost_history;

  long init_start = 0, reset_end = 0;
  size_t next_init = 0;
  std::map<long, std::vector<int>> dre_history;
  std::map<long, int> leaf_id_history;
  int exp_drop = -1;       // for the queue cycle two back
  int exp_drop_next = -1;  // for the queue cycle one back
  long errors = 0, responses = 0, injections = 0, drops = 0, four_same = 0, table_checks = 0;
  long pw_injections = 0, lost_seen = 0, results_sent = 0;
  long early_responses = 0;  // responses of reads before kFirstRead after a reset

  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->eval();

  auto error = [&](long cycle, const char* what, long got, long want) {
    if (errors < 20) printf("cycle %ld: %s %ld expected %ld\n", cycle, what, got, want);
    ++errors;
  };

  long cycle_base = 0;  // cycle 0 of the model after the latest reset
  for (long cycle = -3; cycle < set.cycles; ++cycle) {
    bool reset = cycle < 0 || (cycle >= set.reset_at && cycle < set.reset_at + 3);
    if (cycle == set.reset_at + 3) {
      reset_end = cycle;
      init_start = cycle;
      cycle_base = cycle;
    }
    if (next_init < set.inits.size() && cycle == set.inits[next_init]) {
      init_start = cycle;
      ++next_init;
    }
    long rel = cycle - cycle_base;  // cycles since reset, for the rank

    // ---- init row counter
    long since = cycle - init_start;
    bool clr_en = since >= 3 && since < 3 + kInitCycles;
    int clr_row = clr_en ? static_cast<int>(since - 3) : static_cast<int>(rng() % kInitCycles);
    bool clear = clr_en && clr_row >= kClearFirst && clr_row < kClearFirst + kRows;

    // ---- arrivals
    bool av[kLanes] = {};
    int al[kLanes] = {}, at[kLanes] = {}, am[kLanes] = {};
    for (int lane = 0; lane < kLanes; ++lane) {
      av[lane] = pct(set.arrival_pct);
      al[lane] = leaves[rng() % leaves.size()];
      at[lane] = static_cast<int>(rng() % kTags);
      if (set.mode == "dense") at[lane] = static_cast<int>(rng() % 24);
      am[lane] = static_cast<int>(rng() % 8);
      if (lane > 0 && pct(10)) {
        int other = static_cast<int>(rng() % lane);
        al[lane] = al[other];
        at[lane] = at[other];
      }
    }

    // ---- picks
    bool pv[kLanes] = {};
    int pl[kLanes] = {}, pu[kLanes] = {};
    bool same = pct(set.same_pct);
    int same_leaf = leaves[rng() % leaves.size()];
    for (int lane = 0; lane < kLanes; ++lane) {
      pv[lane] = same ? true : pct(set.pick_pct);
      pl[lane] = same ? same_leaf : leaves[rng() % leaves.size()];
      pu[lane] = static_cast<int>(rng() % kTags);
    }

    // ---- race trials: an arrival to (race_leaf, tag), a pick four cycles
    // later, a second arrival to the entry at an offset of -2 to 5 cycles
    // from the pick, and a pick that shows whether the change survived.
    if (set.mode == "race" && rel > kClearFirst + kRows + 8) {
      long trial = rel / race_period, step = rel % race_period;
      int offset = static_cast<int>(trial % 8) - 2;
      int tag = static_cast<int>((trial * 7) % kTags);
      // Other traffic stays out of the race leaf's bank, so the race picks
      // are always ready and the race arrivals never wait behind others.
      for (int lane = 0; lane < kLanes; ++lane) {
        if (pl[lane] % kBanks == race_leaf % kBanks) pv[lane] = false;
        if (al[lane] % kBanks == race_leaf % kBanks) av[lane] = false;
      }
      if (step == 0 || step == 4 + offset) {
        av[3] = true;
        al[3] = race_leaf;
        at[3] = tag;
        am[3] = step == 0 ? 1 + static_cast<int>(trial % 3) : 5 + static_cast<int>(trial % 3);
      }
      if (step == 4 || step == 16) {
        pv[1] = true;
        pl[1] = race_leaf;
        if (step == 4) ++race_offsets[offset + 2];
      }
      // The pick at step 16 reports the second arrival when its change
      // survived the first pick's clear. Its choice is made in its cycle
      // a + 2, so it is looked at one cycle later.
      if (step == 16 + 3) {
        auto it = model.picks.find(cycle - 3);
        if (it != model.picks.end()) {
          for (auto& p : it->second) {
            if (p.leaf == race_leaf && p.read_ok && p.hit && p.tag == tag && p.metric >= 5) {
              ++race_reports[offset + 2];
            }
          }
        }
      }
    }

    // ---- configuration and results
    if (set.skew_flip && rng() % set.skew_flip == 0) cfg.skew_en = !cfg.skew_en;
    if (set.cfg_change && rng() % set.cfg_change == 0) cfg.every = 2 << (rng() % 4);
    if (set.cfg_change && rng() % (2 * set.cfg_change) == 0) cfg.shift = static_cast<int>(rng() % 8);
    bool rv = pct(set.res_pct);
    int rl = pct(90) ? leaves[rng() % leaves.size()] : static_cast<int>(rng() % kLeaves);
    int rval = static_cast<int>(rng() % 256);
    int rsh = pct(85) ? cfg.shift : static_cast<int>(rng() % 8);
    int pst[kLanes];
    for (int lane = 0; lane < kLanes; ++lane) pst[lane] = static_cast<int>(rng() % 512);

    if (set.mode == "pend" && rel > kClearFirst + kRows + 8) {
      long trial = rel / pend_period, step = rel % pend_period;
      int offset = static_cast<int>(trial % 8) - 2;
      for (int lane = 0; lane < kLanes; ++lane) {
        if (pl[lane] % kBanks == race_leaf % kBanks) pv[lane] = false;
        if (al[lane] % kBanks == race_leaf % kBanks) av[lane] = false;
      }
      if (rl % kBanks == race_leaf % kBanks) rv = false;
      if (step == 0 || step == 8 + offset) {
        rv = true;
        rl = race_leaf;
        rval = step == 0 ? 10 + static_cast<int>(trial % 100) : 150 + static_cast<int>(trial % 100);
        rsh = cfg.shift;
      }
      if (step == 8 || step == 24) {
        pv[1] = pv[2] = true;
        pl[1] = pl[2] = race_leaf;
        if (step == 8) ++pend_trials[offset + 2];
      }
      // reports of the two groups, once their choices are made
      if (step == 12 || step == 28) {
        auto it = model.picks.find(cycle - 4);
        if (it != model.picks.end()) {
          for (auto& p : it->second) {
            if (p.leaf != race_leaf || p.kind != kReport) continue;
            bool second = p.report >= 150;
            if (step == 12 && second) ++pend_first_new[offset + 2];
            if (step == 28) {
              ++pend_later_any[offset + 2];
              if (second) ++pend_later_new[offset + 2];
            }
          }
        }
      }
    }

    uint64_t dre = rng();
    int leaf_id = static_cast<int>(rng() % kLeaves);

    // The macros hold random words until the first init has cleared them, so
    // only picks are sent before then, and their reads are not valid.
    bool quiet = cycle < kFirstRead;
    // No result is presented in an init's clear window (section 12.4: no
    // stamp is measured from F + 1 to F + 135).
    if (reset || quiet || clear) rv = false;

    // ---- drive
    top->rst_n = reset ? 0 : 1;
    uint32_t avb = 0, pvb = 0;
    uint64_t alb = 0, atb = 0, amb = 0, plb = 0, pub = 0, psb = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (reset || quiet) av[lane] = false;
      if (reset) pv[lane] = false;
      avb |= (av[lane] ? 1u : 0u) << lane;
      alb |= static_cast<uint64_t>(al[lane]) << (lane * kLeafW);
      atb |= static_cast<uint64_t>(at[lane]) << (lane * kTagW);
      amb |= static_cast<uint64_t>(am[lane]) << (lane * kMetricW);
      pvb |= (pv[lane] ? 1u : 0u) << lane;
      plb |= static_cast<uint64_t>(pl[lane]) << (lane * kLeafW);
      pub |= static_cast<uint64_t>(pu[lane]) << (lane * kTagW);
      psb |= static_cast<uint64_t>(pst[lane]) << (lane * 9);
    }
    top->fbrx_tl_valid = avb;
    top->fbrx_tl_leaf = alb;
    top->fbrx_tl_tag = static_cast<uint32_t>(atb);
    top->fbrx_tl_metric = static_cast<uint32_t>(amb);
    top->pick_valid = pvb;
    top->pick_leaf = plb;
    top->pick_uplink = static_cast<uint32_t>(pub);
    top->pick_stamp = psb;
    top->csr_skew_en = cfg.skew_en;
    top->csr_stamp_every = cfg.every;
    top->csr_stamp_shift = cfg.shift;
    top->skew_res_valid = rv;
    top->skew_res_leaf = rl;
    top->skew_res_value = rval;
    top->skew_res_shift = rsh;
    if (rv) ++results_sent;
    for (int w = 0; w < 6; ++w) {
      top->dre_metric[w] = static_cast<uint32_t>(w % 2 ? (dre >> 32) : dre) ^ (w * 0x9e3779b9u);
    }
    int dre_of[kTags];
    for (int t = 0; t < kTags; ++t) {
      int pos = t * kMetricW;
      uint64_t pair = top->dre_metric[pos / 32] |
                      (static_cast<uint64_t>(top->dre_metric[(pos / 32 + 1) % 6]) << 32);
      dre_of[t] = static_cast<int>((pair >> (pos % 32)) & 7);
    }
    top->csr_leaf_id = leaf_id;
    top->age_clr_en = clr_en;
    top->age_clr_row = static_cast<uint16_t>(clr_row);
    top->clk = 0;
    top->eval();

    // ---- ready
    bool ready[kLanes];
    int rank = static_cast<int>(rel & 3);
    for (int i = 0; i < kLanes; ++i) {
      ready[i] = !reset;
      int place = (i - rank) & 3;
      for (int p = 0; p < place; ++p) {
        int j = (rank + p) & 3;
        if (pv[j] && pl[j] % kBanks == pl[i] % kBanks) {
          if (pl[j] != pl[i]) ready[i] = false;
          break;
        }
      }
      if (((top->pick_ready >> i) & 1) != (ready[i] ? 1 : 0)) {
        error(cycle, "pick_ready lane", i, ready[i]);
      }
    }

    // ---- responses and events
    if (!reset) {
      auto it = model.picks.find(cycle - kLatency);
      for (int lane = 0; lane < kLanes; ++lane) {
        const Pick* p = nullptr;
        if (it != model.picks.end()) {
          for (auto& q : it->second) {
            if (q.lane == lane) p = &q;
          }
        }
        bool rv = (top->rsp_valid >> lane) & 1;
        if (rv != (p != nullptr)) {
          error(cycle, "rsp_valid lane", lane, p != nullptr);
          continue;
        }
        if (!p) continue;
        ++responses;
        if (cycle - kLatency + 1 - cycle_base < kFirstRead) ++early_responses;
        // version 2 shim of section 8.7 and the payload table of 12.3
        int kind = p->read_ok ? p->kind : kNone;
        uint32_t payload = 0;
        if (kind == kPair) payload = static_cast<uint32_t>(p->tag | p->metric << 6);
        if (kind == kStamp) payload = static_cast<uint32_t>(p->stamp);
        if (kind == kReport) payload = static_cast<uint32_t>(p->report & 255);
        bool fbv = kind == kPair;
        uint32_t want = static_cast<uint32_t>(p->uplink) |
                        static_cast<uint32_t>(dre_history[cycle - 1][p->uplink]) << 6 |
                        static_cast<uint32_t>(kind) << 9 | payload << 11 |
                        static_cast<uint32_t>(leaf_id_history[cycle - 1]) << 20 | 2u << 30;
        uint32_t got = top->rsp_shim[lane];
        if (got != want) {
          if (errors < 20) {
            printf("cycle %ld lane %d leaf %d: shim %08x expected %08x (kind %d hit %d read %d)\n",
                   cycle, lane, p->leaf, got, want, kind, p->hit, p->read_ok);
          }
          ++errors;
        }
        int ev = ((top->fbtx_ev_pick >> lane) & 1) | ((top->fbtx_ev_changed >> lane) & 1) << 1 |
                 ((top->fbtx_ev_refresh >> lane) & 1) << 2 | ((top->fbtx_ev_perr >> lane) & 1) << 3 |
                 ((top->fbtx_ev_stamp >> lane) & 1) << 4 | ((top->fbtx_ev_report >> lane) & 1) << 5 |
                 ((top->fbtx_ev_rperr >> lane) & 1) << 6;
        bool pair_perr = p->read_ok && p->pair && p->perr;
        bool rperr = p->read_ok && p->rperr;
        int want_ev = 1 | (fbv && p->hit ? 2 : 0) | (fbv && !p->hit ? 4 : 0) | (pair_perr ? 8 : 0) |
                      (kind == kStamp ? 16 : 0) | (kind == kReport ? 32 : 0) | (rperr ? 64 : 0);
        if (ev != want_ev) error(cycle, "events", ev, want_ev);
        if (fbv && p->hit) ++model.changed;
        if (fbv && !p->hit) ++model.refresh;
        if (pair_perr) ++model.perrs;
        if (kind == kStamp) ++model.stamps;
        if (kind == kReport) ++model.reports;
        if (rperr) ++model.rperrs;
      }
      if (exp_drop >= 0 && top->ctb_tl_drop_count != exp_drop) {
        error(cycle, "drop count", top->ctb_tl_drop_count, exp_drop);
      }
      if (exp_drop > 0) drops += exp_drop;
      bool want_lost = lost_history.count(cycle - 2) && lost_history[cycle - 2];
      if (top->ctb_ev_lost != (want_lost ? 1 : 0)) error(cycle, "lost event", top->ctb_ev_lost, want_lost);
      if (want_lost) ++lost_seen;
    }

    // ---- model the cycle
    dre_history[cycle] = std::vector<int>(dre_of, dre_of + kTags);
    leaf_id_history[cycle] = leaf_id;
    if (reset) {
      model.reset();
      lost_history.clear();
      exp_drop = -1;
      exp_drop_next = -1;
    } else {
      model.choose(cycle, cfg);
      model.read(cycle, !clear && rel >= kFirstRead);
      exp_drop = exp_drop_next;
      bool lost_here = false;
      exp_drop_next = model.write(cycle, clear, clr_row - kClearFirst, av, al, at, am, rv, rl, rval,
                                  rsh, &lost_here);
      lost_history[cycle] = lost_here;
      std::vector<Pick> accepted;
      bool all_same = true;
      int count = 0;
      for (int lane = 0; lane < kLanes; ++lane) {
        if (!pv[lane] || !ready[lane]) continue;
        Pick p;
        p.lane = lane;
        p.leaf = pl[lane];
        p.uplink = pu[lane];
        p.stamp = pst[lane];
        accepted.push_back(p);
        all_same &= pl[lane] == pl[0];
        ++count;
      }
      if (count == kLanes && all_same) ++four_same;
      if (!accepted.empty()) model.picks[cycle] = accepted;
      model.picks.erase(cycle - 16);
      model.results.erase(cycle - 16);
      model.snaps.erase(cycle - 16);
      lost_history.erase(cycle - 16);
      dre_history.erase(cycle - 16);
      leaf_id_history.erase(cycle - 16);
    }

    top->clk = 1;
    top->eval();

    // ---- parity flips between cycles
    if (set.inject_every && !reset && !quiet && cycle % set.inject_every == 0) {
      int leaf = leaves[rng() % leaves.size()], tag = static_cast<int>(rng() % kTags);
      int bit = static_cast<int>(rng() % 8);
      if (!flip_bit(false, leaf, tag, bit)) {
        printf("parity flip failed: no VPI access to the macro words\n");
        printf("TEST FAIL\n");
        return 1;
      }
      model.table[leaf][tag] ^= static_cast<uint8_t>(1 << bit);
      ++injections;
    }

    // ---- flips in the pointer words: result, shift, parity and pending
    // bits, and now and then the pointer or count
    if (set.pw_inject_every && !reset && !quiet && cycle % set.pw_inject_every == 0) {
      int leaf = leaves[rng() % leaves.size()];
      int bit = pct(80) ? 10 + static_cast<int>(rng() % 13) : static_cast<int>(rng() % 10);
      // A word is not flipped between a group's read and its pointer write,
      // so that the end-to-end checks of the wrapper (a cleared result is
      // the one that was read) hold; flips before the read are the test.
      for (long back = 1; back <= 3; ++back) {
        auto it = model.picks.find(cycle - back);
        if (it == model.picks.end()) continue;
        for (auto& p : it->second) {
          if (p.leaf == leaf) leaf = -1;
        }
        if (leaf < 0) break;
      }
      if (leaf < 0) leaf = static_cast<int>(rng() % kLeaves);  // no picks, a quiet word
      if (!flip_bit(true, leaf, 0, bit)) {
        printf("pointer flip failed: no VPI access to the macro words\n");
        printf("TEST FAIL\n");
        return 1;
      }
      model.pw[leaf] ^= 1u << bit;
      ++pw_injections;
    }

    // ---- table and pointers against the macros, now and then
    if (!reset && !quiet && cycle % 997 == 0) {
      for (int leaf : leaves) {
        uint64_t word = 0;
        for (int t = 0; t < kTags; ++t) {
          if (t % 8 == 0 && !read_word(false, leaf, t, &word)) {
            printf("no VPI access to the macro words\n");
            printf("TEST FAIL\n");
            return 1;
          }
          int got = static_cast<int>((word >> ((t % 8) * 8)) & 0xff);
          if (got != model.table[leaf][t]) {
            if (errors < 20) {
              printf("cycle %ld: leaf %d tag %d entry %02x expected %02x\n", cycle, leaf, t, got,
                     model.table[leaf][t]);
            }
            ++errors;
          }
        }
        if (!read_word(true, leaf, 0, &word)) return 1;
        if (static_cast<uint32_t>(word & 0x7fffff) != model.pw[leaf]) {
          if (errors < 20) {
            printf("cycle %ld: leaf %d pointer word %06x expected %06x\n", cycle, leaf,
                   static_cast<unsigned>(word & 0x7fffff), model.pw[leaf]);
          }
          ++errors;
        }
        ++table_checks;
      }
    }
  }
  top->final();

  printf("mode %s cycles %ld responses %ld changed %ld refresh %ld perr %ld clears %ld "
         "cancels %ld forwards %ld drops %ld flips %ld four-lane picks %ld table checks %ld\n",
         set.mode.c_str(), set.cycles, responses, model.changed, model.refresh, model.perrs,
         model.clears, model.cancels, model.forwards, drops, injections, four_same, table_checks);
  printf("responses to reads before cycle %d after reset %ld\n", kFirstRead, early_responses);
  printf("stamps %ld reports %ld result perr %ld results %ld merged %ld alone %ld lost %ld "
         "(seen %ld) pending clears %ld cancelled %ld groups without pairs %ld stale shift %ld "
         "pointer flips %ld\n",
         model.stamps, model.reports, model.rperrs, results_sent, model.merges, model.alone,
         model.lost, lost_seen, model.pend_clears, model.pend_cancels, model.empty_pair_groups,
         model.stale_shift, pw_injections);
  bool ok = errors == 0 && responses > 0 && model.changed > 0 && model.refresh > 0;
  bool skew_seen = model.stamps > 0 && model.reports > 0 && model.merges > 0 && model.alone > 0 &&
                   model.pend_clears > 0 && model.empty_pair_groups > 0;
  if ((set.mode == "random" || set.mode == "dense" || set.mode == "pend") && !skew_seen) {
    printf("run missed stamps, reports, merged or lone result writes, pending clears or groups "
           "without pairs\n");
    ok = false;
  }
  if (set.mode == "random" && (model.rperrs == 0 || model.lost == 0 || model.stale_shift == 0 ||
                               model.pend_cancels == 0)) {
    printf("random run missed result parity errors, lost results, stale shifts or cancelled "
           "pending clears\n");
    ok = false;
  }
  if (set.mode == "race" && (model.stamps != 0 || model.reports != 0)) {
    printf("race run with SKEW_EN clear sent stamps or reports\n");
    ok = false;
  }
  if (set.mode == "pend") {
    for (int k = 0; k < 8; ++k) {
      printf("result offset %+d: trials %ld, first group reported it %ld, later group reported it "
             "%ld, later group reported any %ld\n",
             k - 2, pend_trials[k], pend_first_new[k], pend_later_new[k], pend_later_any[k]);
      // A result written before the first group's read is reported and
      // cleared by it; one written from that read on stays pending for the
      // later group.
      bool kept_ok = k < 2 ? pend_first_new[k] + 1 >= pend_trials[k] && pend_later_any[k] == 0
                           : pend_first_new[k] == 0 && pend_later_new[k] + 1 >= pend_trials[k];
      if (pend_trials[k] == 0 || !kept_ok) ok = false;
    }
  }
  if (set.mode == "random" &&
      (model.perrs == 0 || four_same == 0 || model.cancels == 0 || early_responses == 0)) {
    printf("random run missed parity errors, four-lane picks, cancelled clears or picks "
           "before the first clear\n");
    ok = false;
  }
  if (set.mode == "dense" && drops == 0) {
    printf("dense run saw no drop\n");
    ok = false;
  }
  if (set.mode == "race") {
    for (int k = 0; k < 8; ++k) {
      printf("arrival offset %+d: trials %ld, change kept %ld\n", k - 2, race_offsets[k],
             race_reports[k]);
      // An arrival written before the pick's read is reported by that pick;
      // one from the pick's cycle on keeps its change for the next pick.
      bool kept_ok = k < 2 ? race_reports[k] == 0 : race_reports[k] + 1 >= race_offsets[k];
      if (race_offsets[k] == 0 || !kept_ok) ok = false;
    }
  }
  printf("errors %ld\n", errors);
  printf(ok ? "TEST PASS\n" : "TEST FAIL\n");
  return ok ? 0 : 1;
}
