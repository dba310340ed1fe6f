// ============================================================================
// tb_flt.cpp : flowlet store testbench against a one-at-a-time model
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

// ---------------------------------------------------------------- sizes
static const int kRows = 2048;
static const int kEntries = kBanks * kRows;
static const int kWbDepth = 16;
static const uint32_t kSlotRandom = 0xFFFFFFFFu;
static const uint32_t kSlotIdle = 0xFFFFFFFEu;

// ---------------------------------------------------------------- traffic settings
struct Mode {
  double look_rate = 0.9;           // lookup probability per cycle
  double write_rate = 0.6;          // write probability per descriptor
  std::vector<uint32_t> pool;       // indices to draw from, empty for all
  int gap = 16;                     // csr_gap
  int quantum_cycles = 20;          // cycles per timestamp quantum
};

// ---------------------------------------------------------------- testbench
class Bench : public FltBench {
 public:
  explicit Bench(uint32_t seed) : FltBench(seed, kEntries) {
    lastlook_.assign(kEntries, -1);
    corrupt_.assign(kEntries, false);
    touch_.assign(kEntries, -100000);
  }

  // ---------------------------------------------------------------- phases
  // Clear of 2048 rows starting in the current cycle; lookups stop for it.
  void clear_now() {
    clear_start_ = cycle_;
    clear_writes_ = 0;
  }

  bool clearing() const { return clear_start_ >= 0 && cycle_ - clear_start_ < kClearCycles; }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  // Hammer bank 0 with reads of fresh rows so the buffer cannot drain.
  void hammer(int cycles) {
    forced_.assign(24, kSlotIdle);
    for (int i = 0; i < cycles; ++i) {
      uint32_t row = 1 + (hammer_row_++ % (kRows - 1));
      forced_.push_back(row * kBanks);
    }
    Mode saved = mode_;
    mode_.write_rate = 1.0;
    drops_window_start_ = drops_;
    hammer_first_ = cycle_ + 24;
    hammer_len_ = cycles;
    run(cycles + 24 + 40);
    mode_ = saved;
  }

  // Pairs and triples of one index at every spacing from 1 to 15 cycles.
  void spacing_sweep() {
    Mode saved = mode_;
    mode_.write_rate = 0.85;
    for (int rep = 0; rep < 24; ++rep) {
      for (int sp = 1; sp <= 15; ++sp) {
        uint32_t idx = rng_() % kEntries;
        std::vector<int> slot(40, -1);
        slot[0] = idx;
        slot[sp] = idx;
        if (rep % 3 == 0) slot[sp + 1 + rng_() % 15] = idx;
        if (rep % 4 == 1) slot[1 + rng_() % 8] = idx ^ 8;  // same bank, other row
        forced_.clear();
        for (int s : slot) forced_.push_back(s < 0 ? kSlotRandom : static_cast<uint32_t>(s));
        run(static_cast<int>(slot.size()));
      }
    }
    mode_ = saved;
  }

  void inject_parity(int count) {
    int done = 0;
    for (int tries = 0; done < count && tries < 100000; ++tries) {
      uint32_t idx = pick_index();
      if (cycle_ - touch_[idx] < 256 || corrupt_[idx] || !known_[idx]) continue;
      bool fresh = is_valid(model_[idx]) && now_ - wtime_[idx] + 8 < static_cast<int64_t>(mode_.gap);
      if (is_valid(model_[idx]) && !fresh) continue;
      flip_ram_bit(idx, rng_() % 39);
      corrupt_[idx] = true;
      model_[idx] = 0;
      ++injected_;
      ++done;
    }
  }

  // Entries written from now on must be swept before their timestamp wraps.
  void require_sweep(bool on) { must_from_ = on ? now_ : -1; }

  // Forced lookups, one a cycle, then the pipeline drained. With sweep set,
  // every valid entry among them must read swept.
  void look_each(const std::vector<uint32_t>& indices, bool sweep) {
    forced_.assign(indices.begin(), indices.end());
    force_sweep_ = sweep;
    run(static_cast<int>(indices.size()) + 24);
    force_sweep_ = false;
  }

  // Idle lane until the timestamp reaches an absolute quantum count.
  void idle_until(int64_t when) {
    while (now_ < when) {
      forced_.assign(1, kSlotIdle);
      tick();
    }
  }

  // Timestamp held from the next cycle, or moving again.
  void freeze(bool on) { held_ = on; }

  // Idle lane for a number of cycles with the timestamp held.
  void hold(int cycles) {
    held_ = true;
    forced_.assign(cycles, kSlotIdle);
    run(cycles);
    held_ = false;
  }

  void set_mode(const Mode& mode) {
    mode_ = mode;
    gaps_.push_back({now_, mode.gap});
  }

  int gap() const override { return mode_.gap; }

  // ---------------------------------------------------------------- results
  int ovr() const { return ovr_; }
  int perr() const { return perr_; }
  int max_wb() const { return max_wb_; }
  void clear_max_wb() { max_wb_ = 0; }
  int64_t clear_writes() const { return clear_writes_; }
  int hammer_drops() const { return drops_ - drops_window_start_; }
  int first_drop_push() const { return first_drop_push_; }
  int perr_lo() const { return perr_lo_; }
  int perr_hi() const { return perr_hi_; }
  int injected() const { return injected_; }
  int must_checks() const { return must_checks_; }
  int64_t now() const { return now_; }
  int64_t wtime(uint32_t idx) const { return wtime_[idx]; }
  bool valid(uint32_t idx) const { return known_[idx] && is_valid(model_[idx]); }
  bool marked(uint32_t idx) const { return marks_.marked(idx); }

 private:
  // ---------------------------------------------------------------- ram access
  void flip_ram_bit(uint32_t idx, int bit) {
    uint32_t bank = idx % kBanks;
    uint32_t row = idx / kBanks;
    auto* root = dut_->rootp;
    QData* cell = nullptr;
    switch (bank) {
      case 0: cell = &root->asl_flt__DOT__g_bank__BRA__0__KET____DOT__u_ram__DOT__mem_q[row]; break;
      case 1: cell = &root->asl_flt__DOT__g_bank__BRA__1__KET____DOT__u_ram__DOT__mem_q[row]; break;
      case 2: cell = &root->asl_flt__DOT__g_bank__BRA__2__KET____DOT__u_ram__DOT__mem_q[row]; break;
      case 3: cell = &root->asl_flt__DOT__g_bank__BRA__3__KET____DOT__u_ram__DOT__mem_q[row]; break;
      case 4: cell = &root->asl_flt__DOT__g_bank__BRA__4__KET____DOT__u_ram__DOT__mem_q[row]; break;
      case 5: cell = &root->asl_flt__DOT__g_bank__BRA__5__KET____DOT__u_ram__DOT__mem_q[row]; break;
      case 6: cell = &root->asl_flt__DOT__g_bank__BRA__6__KET____DOT__u_ram__DOT__mem_q[row]; break;
      default: cell = &root->asl_flt__DOT__g_bank__BRA__7__KET____DOT__u_ram__DOT__mem_q[row]; break;
    }
    *cell ^= 1ull << bit;
  }

  int wb_used() const {
    return __builtin_popcount(dut_->rootp->asl_flt__DOT__u_wbuf__DOT__wb_v_q);
  }

  uint32_t pick_index() {
    if (!mode_.pool.empty()) return mode_.pool[rng_() % mode_.pool.size()];
    return rng_() % kEntries;
  }

  // ---------------------------------------------------------------- cycle hooks
  void begin_cycle() override {
    if (cycle_ % mode_.quantum_cycles == 0 && cycle_ > 0 && !held_) ++now_;
    if (clear_start_ >= 0 && cycle_ - clear_start_ == kClearCycles) {
      std::fill(model_.begin(), model_.end(), 0);
      std::fill(wtime_.begin(), wtime_.end(), now_);
      std::fill(known_.begin(), known_.end(), true);
      std::fill(corrupt_.begin(), corrupt_.end(), false);
      std::fill(lastlook_.begin(), lastlook_.end(), -1);
    }
  }

  int64_t clear_row() const override { return clearing() ? cycle_ - clear_start_ : -1; }

  void on_events(uint8_t ev) override {
    if (((ev >> kEvDrop) & 1) && first_drop_push_ < 0 && hammer_first_ >= 0) {
      first_drop_push_ = pushes_in_hammer_;
    }
    if ((ev >> kEvPerr) & 1) ++perr_;
    if ((ev >> kEvOvr) & 1) ++ovr_;
    if (clear_start_ >= 0 && cycle_ - clear_start_ >= 1 && cycle_ - clear_start_ <= kClearCycles) {
      clear_writes_ += dut_->flt_wr_count;
    }
    if (dut_->flt_wr_count > kBanks) error("write count above bank count", 0, dut_->flt_wr_count, 8);
  }

  void on_broadcast(uint32_t idx, bool clr) override {
    corrupt_[idx] = false;
    touch_[idx] = cycle_;
    bool in_hammer = cycle_ >= hammer_first_ && cycle_ < hammer_first_ + hammer_len_;
    if (!clr && in_hammer) ++pushes_in_hammer_;
  }

  bool write_now(const Desc&) override {
    return std::uniform_real_distribution<double>(0, 1)(rng_) < mode_.write_rate;
  }

  uint64_t write_fields(uint64_t data, const Desc&) override {
    if (rng_() % 4 == 0) {
      data &= ~(0x1FFFFull << kTagLsb);
      data |= static_cast<uint64_t>(rng_() & 0x1FFFF) << kTagLsb;
    }
    if (rng_() % 5 == 0) data ^= 1ull << kConBit;
    if (rng_() % 3 == 0) data ^= 1ull << kInhBit;
    if (rng_() % 10 == 0) {
      data &= ~(1ull << kValidBit);
    } else {
      data |= 1ull << kValidBit;
    }
    return data;
  }

  bool next_lookup(bool clr, Desc& d) override {
    bool want = false;
    uint32_t idx = 0;
    uint32_t slot = kSlotRandom;
    if (!forced_.empty()) {
      slot = forced_.front();
      forced_.erase(forced_.begin());
    }
    if (slot != kSlotRandom) {
      want = slot != kSlotIdle;
      idx = slot;
    } else if (std::uniform_real_distribution<double>(0, 1)(rng_) < mode_.look_rate) {
      want = true;
      idx = pick_index();
    }
    if (clr) want = false;
    if (!want) return false;
    d.idx = idx;
    // must read swept: valid, past the wrap, and not looked up once stale
    int64_t age = now_ - wtime_[idx];
    if (must_from_ >= 0 && wtime_[idx] >= must_from_ && known_[idx] &&
        is_valid(model_[idx]) && age >= kTsMod + 2 &&
        lastlook_[idx] <= wtime_[idx] + mode_.gap) {
      d.must_sweep = true;
      ++must_checks_;
    }
    if (force_sweep_ && known_[idx] && is_valid(model_[idx])) {
      d.must_sweep = true;
      ++must_checks_;
    }
    lastlook_[idx] = now_;
    touch_[idx] = cycle_;
    if (corrupt_[idx]) {
      if (!corrupt_seen_[idx]) ++perr_lo_;
      corrupt_seen_[idx] = true;
      ++perr_hi_;
    }
    return true;
  }

  void after_edge() override {
    int used = wb_used();
    if (used > max_wb_) max_wb_ = used;
  }

 public:
  std::vector<bool> corrupt_seen_ = std::vector<bool>(kEntries, false);

 private:
  Mode mode_;
  std::vector<int64_t> lastlook_;
  std::vector<bool> corrupt_;
  std::vector<int64_t> touch_;
  std::vector<uint32_t> forced_;

  int64_t clear_start_ = -1;
  int64_t must_from_ = -1;
  bool force_sweep_ = false;
  bool held_ = false;
  int64_t clear_writes_ = 0;

  int64_t hammer_first_ = -1;
  int hammer_len_ = 0;
  uint32_t hammer_row_ = 0;
  int pushes_in_hammer_ = 0;
  int first_drop_push_ = -1;
  int drops_window_start_ = 0;

  int perr_ = 0;
  int ovr_ = 0;
  int max_wb_ = 0;
  int perr_lo_ = 0;
  int perr_hi_ = 0;
  int injected_ = 0;
  int must_checks_ = 0;
};

// ---------------------------------------------------------------- helpers
static std::vector<uint32_t> make_pool(std::mt19937& rng, int count, int banks) {
  std::vector<uint32_t> pool;
  for (int i = 0; i < count; ++i) {
    uint32_t row = rng() % kRows;
    uint32_t bank = rng() % banks;
    pool.push_back(row * kBanks + bank);
  }
  return pool;
}

// ---------------------------------------------------------------- main
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = plusarg_seed();
  Checks checks(52);
  std::mt19937 rng(seed ^ 0x5EEDu);

  Bench bench(seed);
  Mode base;
  Mode quiet = base;
  quiet.look_rate = 0.0;
  bench.set_mode(quiet);
  bench.reset();

  // init clear after reset
  bench.run(3);
  bench.set_mode(base);
  bench.clear_now();
  bench.run(kClearCycles + 8);
  checks.expect(bench.clear_writes() == kClearCycles * kBanks,
                "init clear writes every row of every bank");

  // spacing sweep over a random background
  bench.spacing_sweep();
  std::printf("spacing sweep done at cycle %lld\n", static_cast<long long>(bench.cycle()));

  // few indices, heavy forwarding
  Mode few = base;
  few.look_rate = 0.95;
  few.write_rate = 0.7;
  few.pool = make_pool(rng, 6, 8);
  few.pool.push_back(few.pool[0] ^ 8);
  few.pool.push_back(few.pool[1] ^ 16);
  bench.set_mode(few);
  bench.run(30000);
  std::printf("lane write forwarded: s7 %d, s14 %d, s15 %d\n", bench.forwards(0), bench.forwards(1),
              bench.forwards(2));
  checks.expect(bench.forwards(0) > 0 && bench.forwards(1) > 0 && bench.forwards(2) > 0,
                "lane write forwarded at s7, s14 and s15");

  // one bank under pressure
  Mode pressure = base;
  pressure.look_rate = 0.6;
  pressure.write_rate = 0.7;
  pressure.pool = make_pool(rng, 64, 1);
  bench.set_mode(pressure);
  bench.clear_max_wb();
  int drops_before = bench.drops();
  bench.run(20000);
  std::printf("one-bank pressure: buffer peak %d of %d, %d drops\n", bench.max_wb(), kWbDepth,
              bench.drops() - drops_before);

  // hashed traffic, every descriptor writes
  Mode hashed = base;
  hashed.look_rate = 1.0;
  hashed.write_rate = 1.0;
  bench.set_mode(hashed);
  bench.run(200);
  bench.clear_max_wb();
  drops_before = bench.drops();
  bench.run(100000);
  std::printf("hashed traffic: buffer peak %d of %d\n", bench.max_wb(), kWbDepth);
  checks.expect(bench.drops() == drops_before, "hashed traffic never drops a write");

  // full buffer: bank 0 read every cycle
  bench.set_mode(base);
  bench.hammer(100);
  std::printf("hammer drops %d, first drop at push %d\n", bench.hammer_drops(),
              bench.first_drop_push());
  checks.expect(bench.hammer_drops() >= 1, "full write buffer drops and pulses WB_DROP");
  checks.expect(bench.first_drop_push() == kWbDepth + 1,
                "first drop is the write after a full buffer");
  std::printf("cover and marks: %d uncovered descriptors, %d marked lookups, %d roll-overs\n",
              bench.uncovered(), bench.marked_looks(), bench.mark_rolls());
  checks.expect(bench.uncovered() > 0, "full buffer leaves descriptors uncovered");
  checks.expect(bench.marked_looks() > 0, "lookups of marked indices");
  bench.set_mode(base);
  bench.run(20000);

  // parity errors on idle entries
  bench.run(2000);
  Mode perr = base;
  perr.look_rate = 0.95;
  perr.gap = 200;
  perr.pool = make_pool(rng, 512, 8);
  bench.set_mode(perr);
  bench.run(6000);
  bench.inject_parity(120);
  bench.run(30000);
  std::printf("parity: injected %d, events %d, expected %d to %d\n", bench.injected(),
              bench.perr(), bench.perr_lo(), bench.perr_hi());
  checks.expect(bench.perr_lo() > 0, "injected entries were looked up");
  checks.expect(bench.perr() >= bench.perr_lo() && bench.perr() <= bench.perr_hi(),
                "FLT_PERR events match the corrupted reads");

  // sweeper against pending writes
  Mode sweep = base;
  sweep.look_rate = 0.5;
  sweep.write_rate = 0.5;
  sweep.gap = 6;
  sweep.quantum_cycles = 2;
  sweep.pool = make_pool(rng, 256, 8);
  bench.set_mode(sweep);
  int sweeps_before = bench.sweeps();
  bench.run(40000);
  std::printf("sweeper: %d swept entries seen\n", bench.sweeps() - sweeps_before);
  checks.expect(bench.sweeps() > sweeps_before, "sweeper cleared stale entries under traffic");

  // timestamp wrap with a small gap, eight cycles a quantum to keep each
  // pass inside its limit of 1024 quanta
  Mode wrap = base;
  wrap.look_rate = 0.03;
  wrap.write_rate = 0.6;
  wrap.gap = 16;
  wrap.quantum_cycles = 8;
  wrap.pool = make_pool(rng, 1024, 8);
  bench.set_mode(wrap);
  bench.run(12000);
  bench.require_sweep(true);
  int ovr_before = bench.ovr();
  bench.run(120000);
  bench.require_sweep(false);
  std::printf("wrap: %d lookups past the wrap checked\n", bench.must_checks());
  checks.expect(bench.must_checks() > 0, "entries idle past the wrap were looked up");
  checks.expect(bench.ovr() == ovr_before, "no sweep pass over its time");

  // Marked rows are swept like any other. Entries of banks 1 to 7 are
  // written, a run of drops in bank 0 marks every row while they are close
  // to the clear age, and the sweeper must keep them at the clear age and
  // clear them one quantum later, with time held for two passes at each.
  Mode aging = base;
  aging.look_rate = 0.0;
  aging.write_rate = 1.0;
  aging.gap = 3000;
  bench.set_mode(aging);
  bench.run(200);
  std::vector<uint32_t> aged;
  for (int i = 0; i < 96; ++i) {
    uint32_t idx = (rng() % kRows) * kBanks + 1 + rng() % (kBanks - 1);
    if (std::find(aged.begin(), aged.end(), idx) == aged.end()) aged.push_back(idx);
  }
  bench.freeze(true);
  bench.look_each(aged, false);
  bench.freeze(false);
  int64_t written = bench.now();
  bench.idle_until(written + aging.gap - 40);
  bench.hammer(320);
  bench.idle_until(written + aging.gap);
  bench.hold(2 * (kRows * 2 + 1) + 200);
  Mode reading = aging;
  reading.write_rate = 0.0;
  bench.set_mode(reading);
  bench.freeze(true);
  bench.look_each(aged, false);
  bench.freeze(false);
  bench.idle_until(written + aging.gap + 1);
  bench.hold(2 * (kRows * 2 + 1) + 200);
  int aged_valid = 0;
  int aged_marked = 0;
  for (uint32_t idx : aged) {
    aged_valid += bench.valid(idx) && bench.wtime(idx) == written;
    aged_marked += bench.marked(idx);
  }
  int must_before = bench.must_checks();
  int errors_before = bench.errors();
  bench.freeze(true);
  bench.look_each(aged, true);
  bench.freeze(false);
  std::printf("marked rows: %zu entries, %d valid at age %d, %d marked, %d read swept at %d\n",
              aged.size(), aged_valid, aging.gap, aged_marked, bench.must_checks() - must_before,
              aging.gap + 1);
  std::printf("run times: %d set, %d set again after a roll-out, %d kept by a marked drop (%d as "
              "the previous vector rolls out), %d checked at s8, %d of them with a later drop\n",
              bench.marks().run_starts(), bench.marks().run_restarts(), bench.marks().run_keeps(),
              bench.marks().run_keeps_rolled(), bench.run_checks(), bench.run_kept_checks());
  checks.expect(bench.marks().run_restarts() > 0 && bench.run_kept_checks() > 0,
                "run times set again and kept, checked at s8");
  checks.expect(aged_valid > 60 && aged_marked == static_cast<int>(aged.size()) &&
                    bench.must_checks() - must_before == aged_valid &&
                    bench.errors() == errors_before,
                "marked rows cleared one quantum past the clear age");

  // init clear under traffic
  bench.set_mode(base);
  bench.run(500);
  bench.clear_now();
  bench.run(kClearCycles + 8);
  checks.expect(bench.clear_writes() == kClearCycles * kBanks,
                "clear under traffic writes every row");
  bench.run(20000);

  // pass over its time
  Mode fast = base;
  fast.look_rate = 0.0;
  fast.gap = 3072;
  fast.quantum_cycles = 1;
  bench.set_mode(fast);
  ovr_before = bench.ovr();
  bench.run(12000);
  std::printf("overrun: %d events\n", bench.ovr() - ovr_before);
  checks.expect(bench.ovr() - ovr_before >= 2 && bench.ovr() - ovr_before <= 4,
                "SWEEP_OVR once for each late pass");

  std::printf("cycles %lld, check errors %d\n", static_cast<long long>(bench.cycle()),
              bench.errors());
  checks.expect(bench.errors() == 0, "every delivered entry matches the model");
  return checks.finish("flt_unit");
}
