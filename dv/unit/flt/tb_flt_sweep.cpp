// ============================================================================
// tb_flt_sweep.cpp : sweeper against drains and lookups in its window
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <algorithm>
#include <cstdlib>
#include <memory>
#include <random>
#include <utility>
#include <vector>

#include "Vasl_flt.h"
#include "Vasl_flt___024root.h"
#include "verilated.h"

// ---------------------------------------------------------------- sizes and fields
// The model is built with ROWS = 2, so every row of a bank is revisited within
// a few cycles of an idle lane.
static const int kBanks = 8;
static const int kRows = 2;
static const int kEntries = kBanks * kRows;
static const int kClearCycles = 2048;
static const int kTsMod = 4096;
static const int kTsMax = kTsMod - 1;
static const int kStride = 32;
static const int kSettle = 64;

static const int kTsLsb = 0;
static const int kPathLsb = 12;
static const int kTagLsb = 18;
static const int kConBit = 36;
static const int kValidBit = 37;
static const int kParBit = 38;
static const uint64_t kDataMask = (1ull << 38) - 1;

static const int kEvDrop = 1;

static const int kStateWait = 1;
static const int kStateWrite = 2;

// ---------------------------------------------------------------- entry helpers
static uint64_t with_parity(uint64_t data) {
  data &= kDataMask;
  return data | (static_cast<uint64_t>(__builtin_parityll(data)) << kParBit);
}

static bool is_valid(uint64_t ent) { return (ent >> kValidBit) & 1; }

static uint64_t swept(uint64_t ent) { return with_parity(ent & ~(1ull << kValidBit)); }

// Age past which the sweeper may find an entry stale under a given gap.
static int clear_age(int gap) { return kTsMax - (kTsMax - gap) / 2; }

static uint32_t other_row(uint32_t idx) { return idx ^ kBanks; }

// ---------------------------------------------------------------- schedule slots
struct Slot {
  bool v = false;
  uint32_t idx = 0;
  bool write = false;
};

static Slot look(uint32_t idx, bool write) {
  Slot s;
  s.v = true;
  s.idx = idx;
  s.write = write;
  return s;
}

// ---------------------------------------------------------------- testbench
class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    dut_.reset(new Vasl_flt);
    model_.assign(kEntries, 0);
    wtime_.assign(kEntries, 0);
    known_.assign(kEntries, true);
  }

  // ---------------------------------------------------------------- phases
  void reset() {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->lane_flt_valid_s3 = 0;
    dut_->lane_index_s3 = 0;
    dut_->lane_wr_en_s15 = 0;
    dut_->lane_wr_entry_s15 = 0;
    dut_->age_now_q = 0;
    dut_->csr_gap = gap_;
    dut_->age_clr_en = 0;
    dut_->age_clr_row = 0;
    dut_->eval();
    for (int i = 0; i < 4; ++i) {
      dut_->clk = !dut_->clk;
      dut_->eval();
    }
    dut_->rst_n = 1;
    dut_->eval();
  }

  void init_clear() {
    for (int row = 0; row < kClearCycles; ++row) {
      clear_row_ = row;
      step(Slot());
    }
    clear_row_ = -1;
    std::fill(model_.begin(), model_.end(), 0);
    std::fill(wtime_.begin(), wtime_.end(), now_);
    std::fill(known_.begin(), known_.end(), true);
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step(Slot());
  }

  // Idle until the timestamp reaches an absolute quantum count. Time runs
  // kStride quanta per cycle until kSettle quanta before the target, which
  // still has the sweeper pass over every row well inside its visit interval.
  void idle_until(int64_t when) {
    while (now_ + kSettle < when) {
      stride_ = static_cast<int>(std::min<int64_t>(kStride, when - kSettle - now_));
      step(Slot());
    }
    stride_ = 1;
    while (now_ < when) step(Slot());
  }

  void run(const std::vector<Slot>& slots) {
    for (const Slot& s : slots) step(s);
  }

  // Gap changes only on a quiet lane.
  void set_gap(int gap) {
    idle(16);
    gap_ = gap;
    gaps_.push_back({now_, gap});
  }

  // Lookups of every entry, none writing.
  void read_all() {
    for (uint32_t idx = 0; idx < kEntries; ++idx) step(look(idx, false));
    idle(16);
  }

  // ---------------------------------------------------------------- results
  int errors() const { return errors_; }
  int64_t cycle() const { return cycle_; }
  int64_t now() const { return now_; }
  int gap() const { return gap_; }
  int64_t wtime(uint32_t idx) const { return wtime_[idx]; }
  uint64_t entry(uint32_t idx) const { return model_[idx]; }
  int drops() const { return drops_; }
  int sweeps() const { return sweeps_; }
  int drain_hits() const { return drain_hits_; }
  int look_hits() const { return look_hits_; }
  std::mt19937& rng() { return rng_; }

 private:
  struct Desc {
    bool v = false;
    uint32_t idx = 0;
    bool write = false;
    bool dep = false;
  };

  void error(const char* what, uint32_t idx, uint64_t got, uint64_t want) {
    if (errors_ < 20) {
      std::printf("ERROR cycle %lld %s idx %u got %010llx want %010llx\n",
                  static_cast<long long>(cycle_), what, idx, static_cast<unsigned long long>(got),
                  static_cast<unsigned long long>(want));
    }
    ++errors_;
  }

  // ---------------------------------------------------------------- sweep rules
  // An entry may read swept once its age passed the gap in force at that time.
  bool may_sweep(uint32_t idx) const {
    if (!is_valid(model_[idx])) return false;
    int64_t w = wtime_[idx];
    for (size_t i = 0; i < gaps_.size(); ++i) {
      int64_t end = (i + 1 < gaps_.size()) ? gaps_[i + 1].first : now_;
      if (end < w) continue;
      if (end - w > gaps_[i].second) return true;
    }
    return false;
  }

  void check(const char* what, uint32_t idx, uint64_t got) {
    if (!known_[idx]) return;
    uint64_t want = model_[idx];
    if (got == want) return;
    if (may_sweep(idx) && got == swept(want)) {
      model_[idx] = got;
      ++sweeps_;
      return;
    }
    error(what, idx, got, want);
  }

  // ---------------------------------------------------------------- sweeper probes
  // Cover points only: engine state and row of one bank, read for counting.
  void engine(int bank, int& state, int& row) const {
    auto* r = dut_->rootp;
    switch (bank) {
#define ASL_ENGINE(n)                                                        \
  case n:                                                                    \
    state = r->asl_flt__DOT__u_sweep__DOT__g_eng__BRA__##n##__KET____DOT__sw_state_q; \
    row = r->asl_flt__DOT__u_sweep__DOT__g_eng__BRA__##n##__KET____DOT__sw_row_q;     \
    break;
      ASL_ENGINE(0)
      ASL_ENGINE(1)
      ASL_ENGINE(2)
      ASL_ENGINE(3)
      ASL_ENGINE(4)
      ASL_ENGINE(5)
      ASL_ENGINE(6)
      default:
        state = r->asl_flt__DOT__u_sweep__DOT__g_eng__BRA__7__KET____DOT__sw_state_q;
        row = r->asl_flt__DOT__u_sweep__DOT__g_eng__BRA__7__KET____DOT__sw_row_q;
        break;
#undef ASL_ENGINE
    }
  }

  // A drain or lookup of the entry an engine holds between its read and its
  // write decision, with that engine then going to write.
  void probe_before_edge() {
    auto* r = dut_->rootp;
    uint32_t go = r->asl_flt__DOT__flt_drain_go;
    for (int b = 0; b < kBanks; ++b) {
      int state = 0;
      int row = 0;
      engine(b, state, row);
      int drow = b < kBanks / 2 ? r->asl_flt__DOT__flt_drain_row_lo
                                : r->asl_flt__DOT__flt_drain_row_hi;
      bool in_window = state == kStateWait;
      drain_mark_[b] = in_window && ((go >> b) & 1) && drow == row;
      uint32_t idx = static_cast<uint32_t>(row * kBanks + b);
      look_mark_[b] = in_window && dut_->lane_flt_valid_s3 && dut_->lane_index_s3 == idx;
      mark_row_[b] = row;
    }
  }

  void probe_after_edge() {
    for (int b = 0; b < kBanks; ++b) {
      int state = 0;
      int row = 0;
      engine(b, state, row);
      bool write = state == kStateWrite && row == mark_row_[b];
      if (write && drain_mark_[b]) ++drain_hits_;
      if (write && look_mark_[b]) ++look_hits_;
    }
  }

  // ---------------------------------------------------------------- one cycle
  void step(const Slot& slot) {
    // time and configuration of this cycle
    if (cycle_ > 0) now_ += stride_;
    dut_->age_now_q = static_cast<uint16_t>(now_ % kTsMod);
    dut_->csr_gap = static_cast<uint16_t>(gap_);
    bool clr = clear_row_ >= 0;
    dut_->age_clr_en = clr;
    dut_->age_clr_row = clr ? static_cast<uint16_t>(clear_row_) : 0;

    // registered events of the previous cycle
    uint8_t ev = dut_->flt_events;
    if ((ev >> kEvDrop) & 1) {
      ++drops_;
      known_[last_push_idx_] = false;
    }

    // s8 output, before this cycle's broadcast
    const Desc& d8 = pipe_[(cycle_ - 5) & 31];
    if (d8.v) {
      if (dut_->flt_dep_s8 != d8.dep) error("flt_dep_s8", d8.idx, dut_->flt_dep_s8, d8.dep);
      check("flt_entry_s8", d8.idx, dut_->flt_entry_s8);
    }

    // broadcast of the write decided last cycle
    if (bc_v_) {
      model_[bc_idx_] = bc_ent_;
      wtime_[bc_idx_] = bc_time_;
      known_[bc_idx_] = true;
      if (!clr) last_push_idx_ = bc_idx_;
    }
    bc_v_ = false;

    // s15 output and the stand-in write decision
    const Desc& d15 = pipe_[(cycle_ - 12) & 31];
    dut_->lane_wr_en_s15 = 0;
    if (d15.v) {
      uint64_t got = dut_->flt_entry_s15;
      check("flt_entry_s15", d15.idx, got);
      if (d15.write) {
        uint64_t data = got & kDataMask;
        uint64_t path = ((data >> kPathLsb) + 1) & 63;
        data &= ~(63ull << kPathLsb);
        data |= path << kPathLsb;
        data &= ~0xFFFull;
        data |= static_cast<uint64_t>(now_ % kTsMod) << kTsLsb;
        data &= ~(0x1FFFFull << kTagLsb);
        data |= static_cast<uint64_t>((d15.idx * 0x2F1u + 0x155u) & 0x1FFFF) << kTagLsb;
        if (rng_() % 5 == 0) data ^= 1ull << kConBit;
        data |= 1ull << kValidBit;
        dut_->lane_wr_en_s15 = 1;
        dut_->lane_wr_entry_s15 = data;
        bc_v_ = true;
        bc_idx_ = d15.idx;
        bc_ent_ = with_parity(data);
        bc_time_ = now_;
      }
    }

    // new lookup at s3
    Desc& d3 = pipe_[cycle_ & 31];
    d3 = Desc();
    if (slot.v && !clr) {
      d3.v = true;
      d3.idx = slot.idx;
      d3.write = slot.write;
      for (int back = 1; back <= 8; ++back) {
        const Desc& older = pipe_[(cycle_ - back) & 31];
        if (older.v && older.idx == slot.idx) d3.dep = true;
      }
    }
    dut_->lane_flt_valid_s3 = d3.v;
    dut_->lane_index_s3 = d3.idx;

    // clock edge
    dut_->eval();
    probe_before_edge();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    probe_after_edge();
    ++cycle_;
  }

  std::unique_ptr<Vasl_flt> dut_;
  std::mt19937 rng_;
  int gap_ = 16;
  int stride_ = 1;
  std::vector<std::pair<int64_t, int>> gaps_{{0, 16}};
  std::vector<uint64_t> model_;
  std::vector<int64_t> wtime_;
  std::vector<bool> known_;
  Desc pipe_[32];

  int64_t cycle_ = 0;
  int64_t now_ = 0;
  int clear_row_ = -1;

  bool bc_v_ = false;
  uint32_t bc_idx_ = 0;
  uint64_t bc_ent_ = 0;
  int64_t bc_time_ = 0;
  uint32_t last_push_idx_ = 0;

  bool drain_mark_[kBanks] = {};
  bool look_mark_[kBanks] = {};
  int mark_row_[kBanks] = {};

  int errors_ = 0;
  int drops_ = 0;
  int sweeps_ = 0;
  int drain_hits_ = 0;
  int look_hits_ = 0;
};

// ---------------------------------------------------------------- trials
// The entry is written, left to age until it goes stale while a second
// descriptor holds it, and the second descriptor's write then drains as the
// sweeper reaches the row. Fillers on other entries shift the engines.
static void drain_trial(Bench& bench, uint32_t target, int excess, int fillers) {
  std::mt19937& rng = bench.rng();
  bench.run({look(target, true)});
  bench.idle(24);

  // stale by `excess` quanta when the new write can first drain
  int64_t start = bench.wtime(target) + clear_age(bench.gap()) + 1 + excess - 14;
  bench.idle_until(start);

  std::vector<Slot> slots(32);
  slots[0] = look(target, true);
  for (int i = 0; i < fillers; ++i) {
    uint32_t other = rng() % kEntries;
    if (other == target) other = other_row(target);
    int at = 1 + static_cast<int>(rng() % 13);
    slots[at] = look(other, rng() % 2 == 0);
  }
  bench.run(slots);

  // later lookups see the new write
  bench.run({look(target, false), Slot(), Slot(), look(target, true)});
  bench.idle(20);
}

// Lookups of a stale entry, some writing, racing the sweeper's read of it.
static void look_trial(Bench& bench, uint32_t target, int excess) {
  std::mt19937& rng = bench.rng();
  bench.run({look(target, true)});
  bench.idle(24);

  int64_t start = bench.wtime(target) + clear_age(bench.gap()) - 3 + excess;
  bench.idle_until(start);

  std::vector<Slot> slots(40);
  int at = static_cast<int>(rng() % 4);
  while (at < 28) {
    slots[at] = look(target, rng() % 3 == 0);
    at += 1 + static_cast<int>(rng() % 14);
  }
  for (int i = 0; i < 3; ++i) {
    int pos = static_cast<int>(rng() % 28);
    if (!slots[pos].v) slots[pos] = look(other_row(target), rng() % 2 == 0);
  }
  bench.run(slots);
  bench.run({look(target, false), Slot(), look(target, true)});
  bench.idle(20);
}

static int fails = 0;

static void expect(bool cond, const char* what) {
  std::printf("%-56s %s\n", what, cond ? "ok" : "FAILED");
  if (!cond) ++fails;
}

// ---------------------------------------------------------------- main
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = static_cast<uint32_t>(std::strtoul(arg + 6, nullptr, 10));

  Bench bench(seed);
  bench.reset();
  bench.idle(3);
  bench.init_clear();
  bench.idle(8);

  const int gaps[] = {16, 200, 3072};

  // drain of a new write into the sweeper's window
  for (int gap : gaps) {
    bench.set_gap(gap);
    for (uint32_t target = 0; target < kEntries; ++target) {
      for (int excess = 0; excess < 12; ++excess) {
        drain_trial(bench, target, excess, excess % 3);
      }
    }
    bench.read_all();
  }
  std::printf("drain trials done at cycle %lld, %d drains in the window\n",
              static_cast<long long>(bench.cycle()), bench.drain_hits());
  expect(bench.drain_hits() > 0, "drains landed between sweep read and write");

  // lookups racing the sweeper
  for (int gap : gaps) {
    bench.set_gap(gap);
    for (uint32_t target = 0; target < kEntries; ++target) {
      for (int excess = -2; excess < 6; ++excess) look_trial(bench, target, excess);
    }
    bench.read_all();
  }
  std::printf("lookup trials done at cycle %lld, %d lookups in the window\n",
              static_cast<long long>(bench.cycle()), bench.look_hits());
  expect(bench.look_hits() > 0, "lookups landed between sweep read and write");

  expect(bench.sweeps() > 0, "stale entries were read swept");
  expect(bench.drops() == 0, "no write-buffer drop");

  std::printf("cycles %lld, swept reads %d, check errors %d\n",
              static_cast<long long>(bench.cycle()), bench.sweeps(), bench.errors());
  expect(bench.errors() == 0, "every delivered entry matches the model");
  if (fails == 0) {
    std::printf("TEST PASS flt_sweep\n");
    return 0;
  }
  std::printf("TEST FAIL flt_sweep (%d checks)\n", fails);
  return 1;
}
