// ============================================================================
// tb_flt_sweep.cpp : sweeper against drains and lookups in its window
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "Vasl_flt.h"
#include "Vasl_flt___024root.h"
#include "flt_bench.h"
#include "verilated.h"

// ---------------------------------------------------------------- sizes and fields
// The model is built with ROWS = 2, so every row of a bank is revisited within
// a few cycles of an idle lane.
static const int kRows = 2;
static const int kEntries = kBanks * kRows;
static const int kStride = 32;
static const int kSettle = 64;

static const int kStateWait = 1;
static const int kStateWrite = 2;

// ---------------------------------------------------------------- entry helpers
static uint32_t other_row(uint32_t idx) { return idx ^ kBanks; }

// ---------------------------------------------------------------- schedule slots
struct Slot {
  bool v = false;
  uint32_t idx = 0;
  bool write = false;
  bool must_sweep = false;
};

static Slot look(uint32_t idx, bool write) {
  Slot s;
  s.v = true;
  s.idx = idx;
  s.write = write;
  return s;
}

static Slot look_swept(uint32_t idx) {
  Slot s = look(idx, false);
  s.must_sweep = true;
  return s;
}

// ---------------------------------------------------------------- testbench
class Bench : public FltBench {
 public:
  explicit Bench(uint32_t seed) : FltBench(seed, kEntries) {}

  // ---------------------------------------------------------------- phases
  void init_clear() {
    for (int row = 0; row < kClearCycles; ++row) {
      clear_row_ = row;
      step(Slot());
    }
    clear_row_ = -1;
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

  // Timestamp held from the next cycle, or moving one quantum a cycle.
  void hold(bool on) { stride_ = on ? 0 : 1; }

  void run(const std::vector<Slot>& slots) {
    for (const Slot& s : slots) step(s);
  }

  // Gap changes only on a quiet lane.
  void set_gap(int gap) {
    idle(16);
    gap_ = gap;
  }

  // Lookups of every entry, none writing.
  void read_all() {
    for (uint32_t idx = 0; idx < kEntries; ++idx) step(look(idx, false));
    idle(16);
  }

  // ---------------------------------------------------------------- results
  int64_t now() const { return now_; }
  int gap() const override { return gap_; }
  int64_t wtime(uint32_t idx) const {
    int64_t when = 0;
    stored_now(idx, &when);
    return when;
  }
  int drain_hits() const { return drain_hits_; }
  int look_hits() const { return look_hits_; }
  std::mt19937& rng() { return rng_; }

 private:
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
  void before_edge() override {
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

  void after_edge() override {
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
    slot_ = slot;
    tick();
  }

  // ---------------------------------------------------------------- cycle hooks
  void begin_cycle() override {
    if (cycle_ > 0) now_ += stride_;
  }

  int64_t clear_row() const override { return clear_row_; }

  bool write_now(const Desc& d) override { return d.write; }

  uint64_t write_fields(uint64_t data, const Desc& d) override {
    data &= ~(0x1FFFFull << kTagLsb);
    data |= static_cast<uint64_t>((d.idx * 0x2F1u + 0x155u) & 0x1FFFF) << kTagLsb;
    if (rng_() % 5 == 0) data ^= 1ull << kConBit;
    data |= 1ull << kValidBit;
    return data;
  }

  bool next_lookup(bool clr, Desc& d) override {
    if (!slot_.v || clr) return false;
    d.idx = slot_.idx;
    d.write = slot_.write;
    d.must_sweep = slot_.must_sweep;
    return true;
  }

  Slot slot_;
  int gap_ = 16;
  int stride_ = 1;
  int clear_row_ = -1;

  bool drain_mark_[kBanks] = {};
  bool look_mark_[kBanks] = {};
  int mark_row_[kBanks] = {};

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

// The entry is looked up at its clear age, where it must still be valid,
// and one quantum later, where it must be cleared. Time is held at each age
// for long enough that the sweeper visits the row several times.
static void edge_trial(Bench& bench, uint32_t target) {
  bench.run({look(target, true)});
  bench.idle(24);

  int64_t age = clear_age(bench.gap());
  bench.idle_until(bench.wtime(target) + age);
  bench.hold(true);
  bench.idle(24);
  bench.run({look(target, false)});
  bench.idle(24);
  bench.hold(false);

  bench.idle_until(bench.wtime(target) + age + 1);
  bench.hold(true);
  bench.idle(24);
  bench.run({look_swept(target)});
  bench.idle(24);
  bench.hold(false);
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

// A write of the target reaches a slot while the entry in its bank is
// stale, and a write of another bank of the same half sits in a lower slot
// because a lookup reads that bank in the cycle of the target's push. In
// the next cycle the lower slot drains and the target's bank is free while
// its slot still holds the index, which no longer cancels a sweep write.
// The start is shifted over the engine's visit of the row.
static void held_trial(Bench& bench, uint32_t target, int shift) {
  std::mt19937& rng = bench.rng();
  uint32_t bank = target % kBanks;
  uint32_t half = bank / (kBanks / 2);
  uint32_t other_bank = half * (kBanks / 2) + (bank + 1 + rng() % 3) % (kBanks / 2);
  uint32_t other = (rng() % kRows) * kBanks + other_bank;
  bench.run({look(target, true)});
  bench.idle(24);

  int64_t start = bench.wtime(target) + clear_age(bench.gap()) - 12;
  bench.idle_until(start);
  bench.idle(shift);

  std::vector<Slot> slots(40);
  slots[0] = look(other, true);
  slots[1] = look(target, true);
  slots[14] = look(other ^ kBanks, false);
  bench.run(slots);
  bench.run({look(target, false), Slot(), Slot(), look(target, true)});
  bench.idle(20);
}

// ---------------------------------------------------------------- main
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = plusarg_seed();
  Checks checks(56);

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
  checks.expect(bench.drain_hits() > 0, "drains landed between sweep read and write");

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
  checks.expect(bench.look_hits() > 0, "lookups landed between sweep read and write");

  // sweep writes beside a slot that holds the index
  int held_before = bench.sweeper().held_writes();
  int errors_before = bench.errors();
  for (int gap : gaps) {
    bench.set_gap(gap);
    for (uint32_t target = 0; target < kEntries; ++target) {
      for (int shift = 0; shift < 8; ++shift) held_trial(bench, target, shift);
    }
    bench.read_all();
  }
  std::printf("held trials done at cycle %lld, %d sweep writes while a slot held the index, %d "
              "in all phases, %d sweep writes cancelled\n",
              static_cast<long long>(bench.cycle()), bench.sweeper().held_writes() - held_before,
              bench.sweeper().held_writes(), bench.sweeper().cancels());
  checks.expect(bench.sweeper().held_writes() - held_before > 20 && bench.errors() == errors_before,
                "a slot holding the index does not cancel a sweep write");

  // clear age boundary, 2047 up to GAP 2047 and GAP above
  const int edge_gaps[] = {16, 2046, 2047, 2048, 3072};
  int sweeps_before = bench.sweeps();
  errors_before = bench.errors();
  for (int gap : edge_gaps) {
    bench.set_gap(gap);
    for (uint32_t target = 0; target < kEntries; ++target) edge_trial(bench, target);
    bench.read_all();
  }
  std::printf("edge trials done at cycle %lld, %d swept reads\n",
              static_cast<long long>(bench.cycle()), bench.sweeps() - sweeps_before);
  checks.expect(bench.sweeps() - sweeps_before >= 5 * kEntries && bench.errors() == errors_before,
                "entries cleared one quantum past the clear age");

  checks.expect(bench.sweeps() > 0, "stale entries were read swept");
  std::printf("lane write forwarded: s7 %d, s14 %d, s15 %d\n", bench.forwards(0), bench.forwards(1),
              bench.forwards(2));
  checks.expect(bench.forwards(0) > 0 && bench.forwards(1) > 0 && bench.forwards(2) > 0,
                "lane write forwarded at s7, s14 and s15");
  checks.expect(bench.drops() == 0, "no write-buffer drop");
  std::printf("bank write counts checked in %lld cycles, %d pass restarts\n",
              static_cast<long long>(bench.write_checks()), bench.sweeper().restarts());

  std::printf("cycles %lld, swept reads %d, check errors %d\n",
              static_cast<long long>(bench.cycle()), bench.sweeps(), bench.errors());
  bench.print_errors();
  checks.expect(bench.errors() == 0, "every entry, flag and count matches the model");
  return checks.finish("flt_sweep");
}
