// ============================================================================
// tb_flt.cpp : flowlet store testbench against a one-at-a-time model
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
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
  double hit_rate = 0.5;            // writes pushed as a hit's write
  double keep_rate = 0.25;          // writes that keep the entry's timestamp
};

// ---------------------------------------------------------------- forced lookups
// One cycle of a script: an index or idle, with its write and hit flags,
// -1 for a random draw. A probe number names the lookup or push for the
// directed checks.
struct Forced {
  uint32_t idx = 0;
  int write = -1;
  int hit = -1;
  int probe = -1;
  int64_t tag = -1;
};

static Forced forced(uint32_t idx, int write = -1, int hit = -1, int probe = -1,
                     int64_t tag = -1) {
  Forced f;
  f.idx = idx;
  f.write = write;
  f.hit = hit;
  f.probe = probe;
  f.tag = tag;
  return f;
}

// What a directed probe saw: the model's push outcome and the design's
// WB_DROP for a push, the entry, mark, run flag and run age at s8 for a
// lookup.
struct Probe {
  bool pushed = false;
  uint64_t push_entry = 0;
  int64_t push_ts_time = 0;
  WbufModel::Outcome out;
  bool got_drop = false;
  bool looked = false;
  uint64_t entry = 0;
  uint64_t want = 0;
  bool mark = false;
  bool run = false;
  int run_age = 0;
  bool want_mark = false;
  bool want_run = false;
  int want_run_age = 0;
  int64_t ts_time = 0;
};

// ---------------------------------------------------------------- testbench
class Bench : public FltBench {
 public:
  explicit Bench(uint32_t seed) : FltBench(seed, kEntries) {
    lastlook_.assign(kEntries, -1);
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

  // Hammer bank 0 with reads of fresh rows so the buffer cannot drain, each
  // read writing as a start.
  void hammer(int cycles) {
    forced_.assign(24, forced(kSlotIdle));
    for (int i = 0; i < cycles; ++i) {
      uint32_t row = 1 + (hammer_row_++ % (kRows - 1));
      forced_.push_back(forced(row * kBanks, 1, 0));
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
        for (int s : slot) {
          forced_.push_back(forced(s < 0 ? kSlotRandom : static_cast<uint32_t>(s)));
        }
        run(static_cast<int>(slot.size()));
      }
    }
    mode_ = saved;
  }

  void inject_parity(int count) {
    int done = 0;
    for (int tries = 0; done < count && tries < 100000; ++tries) {
      uint32_t idx = pick_index();
      if (cycle_ - touch_[idx] < 256 || bank_.corrupt(idx) || wbuf_.holds(idx)) continue;
      int64_t when = 0;
      uint64_t ent = stored_now(idx, &when);
      bool fresh = is_valid(ent) && now_ - when + 8 < static_cast<int64_t>(mode_.gap);
      if (is_valid(ent) && !fresh) continue;
      flip_ram_bit(idx, rng_() % 39);
      bank_.set_corrupt(idx);
      ++injected_;
      ++done;
    }
  }

  // Entries written from now on must be swept before their timestamp wraps.
  void require_sweep(bool on) { must_from_ = on ? now_ : -1; }

  // Forced lookups, one a cycle, then the pipeline drained. With sweep set,
  // every valid entry among them must read swept.
  void look_each(const std::vector<uint32_t>& indices, bool sweep) {
    forced_.clear();
    for (uint32_t idx : indices) forced_.push_back(forced(idx));
    force_sweep_ = sweep;
    run(static_cast<int>(indices.size()) + 24);
    force_sweep_ = false;
  }

  // Idle lane until the timestamp reaches an absolute quantum count.
  void idle_until(int64_t when) {
    while (now_ < when) {
      forced_.assign(1, forced(kSlotIdle));
      tick();
    }
  }

  // Timestamp held from the next cycle, or moving again.
  void freeze(bool on) { held_ = on; }

  // Idle lane for a number of cycles with the timestamp held.
  void hold(int cycles) {
    held_ = true;
    forced_.assign(cycles, forced(kSlotIdle));
    run(cycles);
    held_ = false;
  }

  void set_mode(const Mode& mode) { mode_ = mode; }

  // A script of forced cycles.
  void script(const std::vector<Forced>& cycles) {
    forced_.assign(cycles.begin(), cycles.end());
    run(static_cast<int>(cycles.size()));
  }

  const Probe& probe(int n) { return probes_[n]; }

  // Sixteen start writes of new rows of bank 0 fill the buffer while every
  // lookup reads bank 0, so that the hit write of idx, pushed next, finds
  // every slot held and none expired and is dropped. The buffer then
  // drains. idx is in bank 0 and neither buffered nor in flight.
  void drop_hit(uint32_t idx, int probe) {
    std::vector<Forced> plan;
    for (int k = 0; k < 16; ++k) plan.push_back(forced(filler(), 1, 0));
    plan.push_back(forced(idx, 1, 1, probe));
    while (plan.size() < 32) plan.push_back(forced(filler(), 0, 0));
    script(plan);
    forced_.assign(40, forced(kSlotIdle));
    run(40);
  }

  // Idle until the mark and run vectors roll over.
  void wait_roll() {
    int rolls = marks_.rolls();
    while (marks_.rolls() == rolls) {
      forced_.assign(1, forced(kSlotIdle));
      tick();
    }
  }

  // Lookups of idx without a write, one a cycle, the first at the cycle
  // whose descriptor has the timestamp `when`. Time moves one quantum a
  // cycle.
  void look_at(uint32_t idx, int64_t when, const std::vector<int>& probes) {
    idle_until(when + 2);
    std::vector<Forced> plan;
    for (int p : probes) plan.push_back(forced(idx, 0, 0, p));
    script(plan);
    forced_.assign(12, forced(kSlotIdle));
    run(12);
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
  int perr_model() const { return perr_model_; }
  int injected() const { return injected_; }
  int must_checks() const { return must_checks_; }
  int64_t now() const { return now_; }
  int64_t wtime(uint32_t idx) const {
    int64_t when = 0;
    stored_now(idx, &when);
    return when;
  }
  // Valid as last written, whether or not the sweeper has cleared it since.
  bool valid(uint32_t idx) const {
    bool swept = false;
    return is_valid(stored_now(idx, nullptr, &swept)) || swept;
  }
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

  // Rows 1970 to 2047 of bank 0 in turn, for the writes and reads that
  // hold the buffer full.
  uint32_t filler() {
    uint32_t row = 1970 + filler_row_++ % 78;
    return row * kBanks;
  }

  uint32_t pick_index() {
    if (!mode_.pool.empty()) return mode_.pool[rng_() % mode_.pool.size()];
    return rng_() % kEntries;
  }

  // ---------------------------------------------------------------- cycle hooks
  void begin_cycle() override {
    if (cycle_ % mode_.quantum_cycles == 0 && cycle_ > 0 && !held_) ++now_;
    if (clear_start_ >= 0 && cycle_ - clear_start_ == kClearCycles) {
      std::fill(lastlook_.begin(), lastlook_.end(), -1);
    }
  }

  int64_t clear_row() const override { return clearing() ? cycle_ - clear_start_ : -1; }

  void on_events(uint8_t ev) override {
    if (pending_probe_ >= 0) probes_[pending_probe_].got_drop = (ev >> kEvDrop) & 1;
    pending_probe_ = -1;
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
    touch_[idx] = cycle_;
    bool in_hammer = cycle_ >= hammer_first_ && cycle_ < hammer_first_ + hammer_len_;
    if (!clr && in_hammer) ++pushes_in_hammer_;
  }

  bool write_now(const Desc& d) override { return d.write; }

  bool write_hit(const Desc& d) override {
    if (d.hit >= 0) return d.hit != 0;
    return std::uniform_real_distribution<double>(0, 1)(rng_) < mode_.hit_rate;
  }

  bool keep_ts(const Desc& d) override {
    if (d.hit >= 0) return false;
    return std::uniform_real_distribution<double>(0, 1)(rng_) < mode_.keep_rate;
  }

  // probes: the push outcome now, the design's WB_DROP in the next cycle
  void on_push(const WbufModel::Push& push, const WbufModel::Outcome& out) override {
    pending_probe_ = -1;
    auto it = push_probe_.find(push.idx);
    if (it == push_probe_.end()) return;
    Probe& p = probes_[it->second];
    p.pushed = true;
    p.push_entry = push.entry;
    p.push_ts_time = push_ts_time_;
    p.out = out;
    pending_probe_ = it->second;
    push_probe_.erase(it);
  }

  void on_s8(const Desc& d) override {
    if (d.probe < 0) return;
    Probe& p = probes_[d.probe];
    p.looked = true;
    p.entry = dut_->flt_entry_s8;
    p.want = expect(d);
    p.mark = dut_->flt_mark_s8;
    p.run = dut_->flt_run_s8;
    p.run_age = dut_->flt_run_age_s8;
    RunWant rw = run_want(d);
    p.want_mark = d.mark;
    p.want_run = rw.run;
    p.want_run_age = rw.age;
    p.ts_time = d.ts_time;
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
    Forced slot = forced(kSlotRandom);
    if (!forced_.empty()) {
      slot = forced_.front();
      forced_.pop_front();
    }
    uint32_t idx = slot.idx;
    if (slot.idx != kSlotRandom) {
      want = slot.idx != kSlotIdle;
    } else if (std::uniform_real_distribution<double>(0, 1)(rng_) < mode_.look_rate) {
      want = true;
      idx = pick_index();
    }
    if (clr) want = false;
    if (!want) return false;
    d.idx = idx;
    bool draw = std::uniform_real_distribution<double>(0, 1)(rng_) < mode_.write_rate;
    d.write = slot.write >= 0 ? slot.write != 0 : draw;
    d.hit = slot.hit;
    d.probe = slot.probe;
    d.tag = slot.tag;
    if (slot.probe >= 0 && d.write) push_probe_[idx] = slot.probe;

    // must read swept: valid, past the wrap, and not looked up once stale
    int64_t when = 0;
    bool swept = false;
    bool written = is_valid(stored_now(idx, &when, &swept)) || swept;
    int64_t age = now_ - when;
    if (must_from_ >= 0 && when >= must_from_ && written && age >= kTsMod + 2 &&
        lastlook_[idx] <= when + mode_.gap) {
      d.must_sweep = true;
      ++must_checks_;
    }
    if (force_sweep_ && written) {
      d.must_sweep = true;
      ++must_checks_;
    }
    lastlook_[idx] = now_;
    touch_[idx] = cycle_;
    if (bank_.corrupt(idx)) {
      if (!corrupt_seen_[idx]) ++perr_lo_;
      corrupt_seen_[idx] = true;
      ++perr_hi_;
    }
    return true;
  }

  void on_bank_read(uint32_t idx) override { perr_model_ += bank_.corrupt(idx); }

  void after_edge() override {
    int used = wb_used();
    if (used > max_wb_) max_wb_ = used;
  }

 public:
  std::vector<bool> corrupt_seen_ = std::vector<bool>(kEntries, false);

 private:
  Mode mode_;
  std::vector<int64_t> lastlook_;
  std::vector<int64_t> touch_;
  std::deque<Forced> forced_;
  std::map<int, Probe> probes_;
  std::map<uint32_t, int> push_probe_;
  int pending_probe_ = -1;
  int perr_model_ = 0;

  int64_t clear_start_ = -1;
  int64_t must_from_ = -1;
  bool force_sweep_ = false;
  bool held_ = false;
  int64_t clear_writes_ = 0;

  int64_t hammer_first_ = -1;
  int hammer_len_ = 0;
  uint32_t hammer_row_ = 0;
  uint32_t filler_row_ = 0;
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

// A tag that gives the index the run key.
static uint32_t tag_with_key(uint32_t idx, uint32_t key, uint32_t from) {
  uint32_t tag = from & kTagMask;
  while (run_key(idx, tag) != key) tag = (tag + 1) & kTagMask;
  return tag;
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

  // ---------------------------------------------------------------- slot expiry
  // Bank 0 is read in every cycle, so that 16 writes fill the buffer for
  // good. A start and a hit write are dropped at once, and once the slots
  // are older than GAP a start is still dropped while two hits take slots 0
  // and 1. X was stored in its bank before the hammer, so the lookup after
  // its slot is replaced must read that older entry. The hit write keeps
  // its entry's tag, so a lookup of its index finds the key in a run, while
  // another index on the start's mark bit is marked in no run.
  Mode expiry = base;
  expiry.look_rate = 0.0;
  expiry.gap = 4;
  bench.set_mode(expiry);
  bench.run(200);
  const uint32_t x = 600 * kBanks;
  const uint32_t start1 = 700 * kBanks;
  const uint32_t hit1 = 720 * kBanks;
  const uint32_t start2 = 740 * kBanks;
  const uint32_t hit2 = 760 * kBanks;
  const uint32_t hit3 = 780 * kBanks;
  const uint32_t fill1 = 601 * kBanks;
  auto reader = [](int k) { return forced((1100 + k) * kBanks, 0, 0); };
  bench.script({forced(x, 1, 0, 10)});
  bench.run(60);
  std::vector<Forced> plan;
  for (int k = 0; k < 16; ++k) plan.push_back(forced(x + k * kBanks, 1, 0, k == 0 ? 11 : -1));
  plan.push_back(forced(start1, 1, 0, 1));
  plan.push_back(forced(hit1, 1, 1, 2));
  while (plan.size() < 40) plan.push_back(reader(static_cast<int>(plan.size())));
  plan.push_back(forced((700 + 256) * kBanks, 0, 0, 3));
  plan.push_back(forced(hit1, 0, 0, 4));
  while (plan.size() < 150) plan.push_back(reader(static_cast<int>(plan.size())));
  plan.push_back(forced(start2, 1, 0, 5));
  plan.push_back(forced(hit2, 1, 1, 6));
  while (plan.size() < 165) plan.push_back(reader(static_cast<int>(plan.size())));
  plan.push_back(forced(x, 0, 0, 7));
  plan.push_back(reader(166));
  plan.push_back(forced(hit3, 1, 1, 9));
  while (plan.size() < 190) plan.push_back(reader(static_cast<int>(plan.size())));
  int expiry_errors = bench.errors();
  bench.script(plan);
  bench.run(80);
  bench.script({forced(hit2, 0, 0, 8), forced(fill1, 0, 0, 12), forced(x, 0, 0, 13)});
  bench.run(40);
  expiry_errors = bench.errors() - expiry_errors;
  {
    const Probe& p1 = bench.probe(1);
    const Probe& p2 = bench.probe(2);
    const Probe& p3 = bench.probe(3);
    const Probe& p4 = bench.probe(4);
    const Probe& p5 = bench.probe(5);
    const Probe& p6 = bench.probe(6);
    const Probe& p7 = bench.probe(7);
    const Probe& p8 = bench.probe(8);
    const Probe& p9 = bench.probe(9);
    const Probe& p10 = bench.probe(10);
    const Probe& p11 = bench.probe(11);
    const Probe& p12 = bench.probe(12);
    const Probe& p13 = bench.probe(13);
    std::printf("expiry: %d errors in the window; start drop %d/%d, hit drop %d/%d, run %d/%d age "
                "%d/%d (%lld quanta after the hit), mark only %d/%d run %d\n",
                expiry_errors, p1.out.drop, p1.got_drop, p2.out.drop, p2.got_drop, p4.want_run,
                p4.run, p4.want_run_age, p4.run_age,
                static_cast<long long>(p4.ts_time - p2.push_ts_time), p3.mark, p3.want_mark,
                p3.run);
    std::printf("expiry: late start drop %d/%d with %d expired, hit replace %d slot %d/%d, "
                "second hit replace %d slot %d\n",
                p5.out.drop, p5.got_drop, p5.out.expired, p6.out.replace, p6.out.slot, p6.got_drop,
                p9.out.replace, p9.out.slot);
    std::printf("expiry: X after its slot went %010llx, older entry %010llx, discarded %010llx\n",
                static_cast<unsigned long long>(p7.entry),
                static_cast<unsigned long long>(p10.push_entry),
                static_cast<unsigned long long>(p11.push_entry));
    checks.expect(p1.pushed && p1.out.full && p1.out.expired == 0 && p1.out.drop && p1.got_drop,
                  "full buffer of read banks drops a start write");
    checks.expect(p2.pushed && p2.out.full && p2.out.expired == 0 && p2.out.drop && p2.got_drop,
                  "hit write dropped while no slot is expired");
    checks.expect(p3.looked && p3.want_mark && !p3.want_run && p3.mark && !p3.run,
                  "start drop marks its bit and starts no run");
    checks.expect(p4.looked && p4.want_run && p4.want_run_age == p4.ts_time - p2.push_ts_time &&
                      p4.run && p4.run_age == p4.want_run_age,
                  "hit drop puts its key in a run from its timestamp");
    checks.expect(p5.pushed && p5.out.expired == 16 && p5.out.drop && p5.got_drop,
                  "start write dropped beside expired slots");
    checks.expect(p6.pushed && p6.out.replace && p6.out.slot == 0 && p6.out.discard_idx == x &&
                      !p6.out.drop && !p6.got_drop,
                  "hit write takes the lowest expired slot");
    checks.expect(p9.pushed && p9.out.replace && p9.out.slot == 1 && p9.out.discard_idx == fill1 &&
                      !p9.got_drop,
                  "next hit write takes the next expired slot");
    checks.expect(p7.looked && p10.pushed && p11.pushed && p10.push_entry != p11.push_entry &&
                      p7.want == p10.push_entry && p7.entry == p10.push_entry,
                  "replaced slot leaves its older bank entry");
    checks.expect(p12.looked && p12.entry == p12.want && p12.want != p9.out.discard_entry &&
                      p13.looked && p13.entry == p10.push_entry,
                  "discarded entries never reach their banks");
    checks.expect(p8.looked && p8.entry == p6.push_entry && p8.want == p6.push_entry,
                  "replacing hit write reaches its bank");
    checks.expect(expiry_errors == 0, "expiry window matches the model in every check");
  }

  // The same with no lookup in the cycle of the replacing push, so that
  // bank 0 is free and Y's expired slot 0 is the lowest slot that could
  // drain. The drain is chosen from the slots at the start of the cycle, so
  // slot 0 drains Y's discarded entry in the cycle it is replaced, and Y
  // reads that entry from its bank afterwards.
  const uint32_t y = 1300 * kBanks;
  const uint32_t hit4 = 1400 * kBanks;
  auto reader2 = [](int k) { return forced((1500 + k) * kBanks, 0, 0); };
  bench.script({forced(y, 1, 0, 20)});
  bench.run(60);
  plan.clear();
  for (int k = 0; k < 16; ++k) plan.push_back(forced(y + k * kBanks, 1, 0, k == 0 ? 21 : -1));
  while (plan.size() < 150) plan.push_back(reader2(static_cast<int>(plan.size())));
  plan.push_back(forced(hit4, 1, 1, 22));
  while (plan.size() < 163) plan.push_back(reader2(static_cast<int>(plan.size())));
  plan.push_back(forced(kSlotIdle));
  plan.push_back(forced(y, 0, 0, 23));
  while (plan.size() < 180) plan.push_back(reader2(static_cast<int>(plan.size())));
  expiry_errors = bench.errors();
  bench.script(plan);
  bench.run(80);
  bench.script({forced(y + kBanks, 0, 0, 24), forced(y, 0, 0, 25)});
  bench.run(40);
  expiry_errors = bench.errors() - expiry_errors;
  {
    const Probe& p20 = bench.probe(20);
    const Probe& p21 = bench.probe(21);
    const Probe& p22 = bench.probe(22);
    const Probe& p23 = bench.probe(23);
    const Probe& p24 = bench.probe(24);
    const Probe& p25 = bench.probe(25);
    std::printf("free bank: replace %d slot %d, %d drains, first %u; Y read %010llx, older entry "
                "%010llx, discarded %010llx; %d errors in the window\n",
                p22.out.replace, p22.out.slot, p22.out.drains, p22.out.drained[0].idx,
                static_cast<unsigned long long>(p23.entry),
                static_cast<unsigned long long>(p20.push_entry),
                static_cast<unsigned long long>(p21.push_entry), expiry_errors);
    checks.expect(p22.pushed && p22.out.replace && p22.out.slot == 0 && p22.out.replace_lowest &&
                      p22.out.drains == 1 && p22.out.drained[0].idx == y && !p22.got_drop,
                  "replaced slot drains its old entry in the cycle it is replaced");
    checks.expect(p20.pushed && p21.pushed && p20.push_entry != p21.push_entry && p23.looked &&
                      p23.want == p21.push_entry && p23.entry == p21.push_entry &&
                      p25.looked && p25.entry == p21.push_entry,
                  "discarded entry drained to its free bank");
    checks.expect(p24.looked && p24.entry == p24.want && expiry_errors == 0,
                  "free bank window matches the model in every check");
  }


  // ---------------------------------------------------------------- slots held by a lookup in flight
  // The full buffer of bank 0 again, with A in slot 0, X in slot 1 and I2
  // to I15 in slots 2 to 15, all past GAP by step 150 of the script. The
  // lookup of I5 in step 160 reads no bank, so slot 0 drains and Y0 fills
  // it afresh in step 161. The lookup D of X in step 180 also reads no
  // bank, Y0 drains and Y1 fills slot 0 in step 181. D holds X's slot back
  // from expiry from step 180 to 193: the hit push of step 180 passes over
  // it and takes slot 2, the one of step 192 takes slot 3, and the one of
  // step 194 takes X's slot. I2 in step 186 and I3 in step 196 then read
  // their banks, and X after the buffer drains reads its older entry.
  const uint32_t ha = 1700 * kBanks;
  const uint32_t hx = 1701 * kBanks;
  auto held_index = [](int k) { return static_cast<uint32_t>((1700 + k) * kBanks); };
  auto reader3 = [](int k) { return forced((1750 + k) * kBanks, 0, 0); };
  bench.script({forced(hx, 1, 0, 40)});
  bench.run(60);
  plan.clear();
  plan.push_back(forced(ha, 1, 0));
  plan.push_back(forced(hx, 1, 0, 41));
  for (int k = 2; k < 16; ++k) plan.push_back(forced(held_index(k), 1, 0, k == 2 ? 51 : k == 3 ? 52 : -1));
  while (plan.size() < 216) plan.push_back(reader3(static_cast<int>(plan.size())));
  plan[148] = forced(1720 * kBanks, 1, 0);
  plan[160] = forced(held_index(5), 0, 0);
  plan[167] = forced(1730 * kBanks, 1, 1, 43);
  plan[168] = forced(1721 * kBanks, 1, 0);
  plan[179] = forced(1731 * kBanks, 1, 1, 44);
  plan[180] = forced(hx, 0, 0, 42);
  plan[181] = forced(1732 * kBanks, 1, 1, 45);
  plan[186] = forced(held_index(2), 0, 0, 47);
  plan[196] = forced(held_index(3), 0, 0, 48);
  plan[197] = forced(hx, 0, 0, 46);
  expiry_errors = bench.errors();
  int skips_before = bench.held_back_skips();
  bench.script(plan);
  bench.run(80);
  expiry_errors = bench.errors() - expiry_errors;
  {
    const Probe& p40 = bench.probe(40);
    const Probe& p41 = bench.probe(41);
    const Probe& p42 = bench.probe(42);
    const Probe& p43 = bench.probe(43);
    const Probe& p44 = bench.probe(44);
    const Probe& p45 = bench.probe(45);
    const Probe& p46 = bench.probe(46);
    const Probe& p47 = bench.probe(47);
    const Probe& p48 = bench.probe(48);
    const Probe& p51 = bench.probe(51);
    const Probe& p52 = bench.probe(52);
    std::printf("held back: hit pushes took slots %d, %d and %d (held back %d, %d and %d, first %d "
                "and %d); X read %010llx in flight, %010llx after, older %010llx; %d errors in "
                "the window\n",
                p43.out.slot, p44.out.slot, p45.out.slot, p43.out.held_back, p44.out.held_back,
                p45.out.held_back, p43.out.first_held_back, p44.out.first_held_back,
                static_cast<unsigned long long>(p42.entry),
                static_cast<unsigned long long>(p46.entry),
                static_cast<unsigned long long>(p40.push_entry), expiry_errors);
    checks.expect(p43.pushed && p43.out.replace && p43.out.slot == 2 &&
                      p43.out.first_held_back == 1 && p43.out.skipped && !p43.got_drop &&
                      p44.pushed && p44.out.replace && p44.out.slot == 3 &&
                      p44.out.first_held_back == 1 && p44.out.skipped && !p44.got_drop,
                  "slot of a lookup in flight is not replaced");
    checks.expect(p45.pushed && p45.out.replace && p45.out.slot == 1 && p45.out.discard_idx == hx &&
                      p45.out.held_back == 0 && !p45.got_drop,
                  "slot replaced once no lookup of it is in flight");
    checks.expect(p42.looked && p42.entry == p41.push_entry && p46.looked &&
                      p46.entry == p40.push_entry && p40.push_entry != p41.push_entry &&
                      p47.looked && p47.entry == p47.want && p47.want != p51.push_entry &&
                      p48.looked && p48.entry == p48.want && p48.want != p52.push_entry,
                  "replaced slots leave their older bank entries");
    checks.expect(expiry_errors == 0 && bench.held_back_skips() - skips_before == 2,
                  "held-back window matches the model in every check");
  }

  // Random hits and starts on one or two banks with a small gap, so that
  // slots expire in a full buffer and hit writes take them.
  Mode churn = base;
  churn.look_rate = 1.0;
  churn.write_rate = 0.7;
  churn.gap = 3;
  churn.quantum_cycles = 4;
  churn.pool = make_pool(rng, 600, 1);
  bench.set_mode(churn);
  int replaces_before = bench.replaces();
  int expired_drops_before = bench.expired_drops();
  int hit_drops_before = bench.marks().hit_drops();
  bench.run(10000);
  churn.gap = 40;
  bench.set_mode(churn);
  bench.run(10000);
  churn.pool = make_pool(rng, 600, 2);
  churn.gap = 6;
  bench.set_mode(churn);
  bench.run(10000);
  bench.set_mode(base);
  bench.run(2000);
  std::printf("churn: %d replaced slots (%d the lowest eligible of their half), %d drops beside "
              "expired slots, %d hit drops, %d lookups of a discarded index\n",
              bench.replaces() - replaces_before, bench.replace_lowest(),
              bench.expired_drops() - expired_drops_before,
              bench.marks().hit_drops() - hit_drops_before, bench.discard_looks());
  checks.expect(bench.replaces() - replaces_before > 100 &&
                    bench.expired_drops() - expired_drops_before > 100 &&
                    bench.marks().hit_drops() - hit_drops_before > 100 &&
                    bench.discard_looks() > 20,
                "random hits replace expired slots, others drop");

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
  std::printf("parity: injected %d, events %d, bank reads of a corrupted entry %d, lookups %d to "
              "%d\n",
              bench.injected(), bench.perr(), bench.perr_model(), bench.perr_lo(), bench.perr_hi());
  checks.expect(bench.perr_lo() > 0, "injected entries were looked up");
  checks.expect(bench.perr() == bench.perr_model(),
                "FLT_PERR events match the corrupted bank reads");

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
  wrap.keep_rate = 0.0;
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
  aging.keep_rate = 0.0;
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

  // ---------------------------------------------------------------- run ages
  // GAP 3072 and one quantum a cycle. The hit write of R is dropped just
  // after each of three roll-overs, so that its key stays in a run for
  // more than 6,000 quanta, and lookups of R read the age from the latest
  // drop. After the last drop R is read at ages 4094 to 4096, where the age
  // saturates, at 5000, which is 904 modulo 4096, and at 6600, past the
  // second roll-over, where the key has left the run.
  Mode ages = fast;
  bench.set_mode(ages);
  bench.run(100);
  const uint32_t rr = 1966 * kBanks;
  bench.script({forced(rr, 1, 0)});
  bench.run(40);
  int64_t drop_at[3] = {};
  bool run_kept = true;
  for (int i = 0; i < 3; ++i) {
    bench.wait_roll();
    bench.drop_hit(rr, 60 + i);
    drop_at[i] = bench.probe(60 + i).push_ts_time;
    run_kept = run_kept && bench.probe(60 + i).out.drop && bench.probe(60 + i).got_drop;
    bench.look_at(rr, drop_at[i] + 1500, {70 + i});
    const Probe& p = bench.probe(70 + i);
    run_kept = run_kept && p.looked && p.want_run && p.run &&
               p.want_run_age == p.ts_time - drop_at[i] && p.run_age == p.want_run_age;
  }
  const int64_t age_at[5] = {4094, 4095, 4096, 5000, 6600};
  const int age_want[5] = {4094, 4095, 4095, 4095, 0};
  bench.look_at(rr, drop_at[2] + age_at[0], {75, 76, 77});
  bench.look_at(rr, drop_at[2] + age_at[3], {78});
  bench.look_at(rr, drop_at[2] + age_at[4], {79});
  bool ages_ok = true;
  for (int i = 0; i < 5; ++i) {
    const Probe& p = bench.probe(75 + i);
    bool in_run = i < 4;
    ages_ok = ages_ok && p.looked && p.ts_time - drop_at[2] == age_at[i] &&
              p.want_run == in_run && p.run == in_run &&
              (!in_run || (p.want_run_age == age_want[i] && p.run_age == age_want[i]));
    std::printf("run age at %lld quanta: run %d/%d age %d/%d\n",
                static_cast<long long>(p.ts_time - drop_at[2]), p.run, p.want_run, p.run_age,
                p.want_run_age);
  }
  std::printf("run of %lld quanta from the first drop to the last lookup in it\n",
              static_cast<long long>(drop_at[2] + age_at[3] - drop_at[0]));
  checks.expect(run_kept && drop_at[2] - drop_at[0] > 4096,
                "key kept in a run past 4096 quanta, age from the latest drop");
  checks.expect(ages_ok, "run age a true difference, saturated at 4095");

  // Two flows with one run key: Q in bank 0 and P in bank 0 on another
  // mark bit, and U on Q's mark bit with another key. Q's dropped hit write
  // puts the key in a run, so P finds it in a run with Q's time and U is
  // marked in no run. P's dropped hit write then keeps the key with its own
  // time, which Q reads.
  Mode shared = base;
  shared.look_rate = 0.0;
  bench.set_mode(shared);
  bench.run(400);
  const uint32_t iq = 1967 * kBanks;
  const uint32_t ip = 1968 * kBanks;
  const uint32_t iu = (1967 ^ 256) * kBanks + 5;
  const uint32_t tq = rng() & kTagMask;
  const uint32_t kq = run_key(iq, tq);
  const uint32_t tp = tag_with_key(ip, kq, rng());
  const uint32_t tu = tag_with_key(iu, (kq + 1 + rng() % 255) & 0xFF, rng());
  int shared_before = bench.marks().run_shared();
  bench.script({forced(iq, 1, 0, -1, tq), forced(ip, 1, 0, -1, tp), forced(iu, 1, 0, -1, tu)});
  bench.run(60);
  bench.drop_hit(iq, 80);
  bench.script({forced(ip, 0, 0, 81), forced(kSlotIdle), forced(iu, 0, 0, 82)});
  bench.run(20);
  bench.drop_hit(ip, 83);
  bench.script({forced(iq, 0, 0, 84)});
  bench.run(20);
  {
    const Probe& p80 = bench.probe(80);
    const Probe& p81 = bench.probe(81);
    const Probe& p82 = bench.probe(82);
    const Probe& p83 = bench.probe(83);
    const Probe& p84 = bench.probe(84);
    std::printf("shared key %u: P run %d/%d age %d/%d, U mark %d run %d, Q run %d age %d/%d\n", kq,
                p81.run, p81.want_run, p81.run_age, p81.want_run_age, p82.mark, p82.run, p84.run,
                p84.run_age, p84.want_run_age);
    checks.expect(p80.got_drop && p81.looked && p81.want_run && p81.run &&
                      p81.want_run_age == p81.ts_time - p80.push_ts_time &&
                      p81.run_age == p81.want_run_age,
                  "flow finds the run of another flow with its key");
    checks.expect(p82.looked && p82.want_mark && p82.mark && !p82.want_run && !p82.run,
                  "other key on a marked index is in no run");
    checks.expect(p83.got_drop && p84.looked && p84.want_run && p84.run &&
                      p84.want_run_age == p84.ts_time - p83.push_ts_time &&
                      p84.run_age == p84.want_run_age &&
                      bench.marks().run_shared() - shared_before == 1,
                  "run time from the latest drop of the key, of either flow");
  }
  // The run key is taken from the entry as it stands in t+5. I is stored
  // with tag A and its hit write is dropped, so A's key is in a run. A
  // start under tag B, whose key is in no run, is pushed in t+5 of the
  // next lookup of I, which must still find A's key in a run. Another
  // under tag A is pushed in t+4 of the lookup after, which must find A's
  // key from that push.
  const uint32_t iv = 1969 * kBanks;
  const uint32_t ta = rng() & kTagMask;
  const uint32_t ka = run_key(iv, ta);
  uint32_t tb = rng() & kTagMask;
  while (run_key(iv, tb) == ka || run_key(iv, tb) == kq) tb = (tb + 1) & kTagMask;
  bench.script({forced(iv, 1, 0, -1, ta)});
  bench.run(60);
  bench.drop_hit(iv, 85);
  std::vector<Forced> view(12, forced(kSlotIdle));
  view[0] = forced(iv, 1, 0, -1, tb);
  view[11] = forced(iv, 0, 0, 86);
  bench.script(view);
  bench.run(40);
  view.assign(13, forced(kSlotIdle));
  view[0] = forced(iv, 1, 0, -1, ta);
  view[12] = forced(iv, 0, 0, 87);
  bench.script(view);
  bench.run(40);
  {
    const Probe& p86 = bench.probe(86);
    const Probe& p87 = bench.probe(87);
    bool b_out = !bench.marks().in_run(run_key(iv, tb));
    std::printf("run key view: push in t+5 run %d/%d, push in t+4 run %d/%d, B's key in no run %d\n",
                p86.run, p86.want_run, p87.run, p87.want_run, b_out);
    checks.expect(bench.probe(85).got_drop && p86.looked && p86.want_run && p86.run &&
                      p87.looked && p87.want_run && p87.run && b_out,
                  "run key from the entry as it stands in t+5");
  }

  std::printf("runs: %d keys put in a run, %d kept by a later drop (%d of another flow), %d "
              "lookups in a run, %d with an age above 0, %d saturated, %d hit pushes past a "
              "held-back slot\n",
              bench.marks().run_starts(), bench.marks().run_keeps(), bench.marks().run_shared(),
              bench.run_looks(), bench.run_aged(), bench.run_saturated(),
              bench.held_back_skips());
  checks.expect(bench.marks().run_keeps() > 0 && bench.run_looks() > 100 &&
                    bench.run_aged() > 0 && bench.held_back_skips() > 2,
                "runs kept and run ages checked at s8 under random traffic");

  std::printf("cycles %lld, check errors %d\n", static_cast<long long>(bench.cycle()),
              bench.errors());
  bench.print_errors();
  std::printf("bank write counts checked in %lld cycles, %d sweep writes while a slot held the "
              "index\n",
              static_cast<long long>(bench.write_checks()), bench.sweeper().held_writes());
  checks.expect(bench.errors() == 0, "every entry, flag and count matches the model");
  return checks.finish("flt_unit");
}
