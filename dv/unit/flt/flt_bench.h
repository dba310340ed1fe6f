// ============================================================================
// flt_bench.h : flowlet store reference model, port driver and checks
// ============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vasl_flt.h"
#include "flt_wbuf_model.h"
#include "verilated.h"

// ---------------------------------------------------------------- sizes and fields
static const int kBanks = 8;
static const int kClearCycles = 2048;
static const int kTsMod = 4096;
static const int kClearMin = kModelClearMin;
static const int kRunAgeMax = 4095;
static const uint32_t kTagMask = 0x1FFFF;

static const int kTsLsb = 0;
static const int kPathLsb = 12;
static const int kTagLsb = 18;
static const int kInhBit = 35;
static const int kConBit = 36;
static const int kValidBit = 37;
static const uint64_t kDataMask = (1ull << 38) - 1;

static const int kEvPerr = 0;
static const int kEvDrop = 1;
static const int kEvOvr = 2;

// ---------------------------------------------------------------- entry helpers
// Entries leave the store without their parity bit, so the model holds the
// data bits only.
inline bool is_valid(uint64_t ent) { return (ent >> kValidBit) & 1; }

inline uint64_t swept(uint64_t ent) { return ent & kDataMask & ~(1ull << kValidBit); }

inline uint32_t tag_of(uint64_t ent) { return static_cast<uint32_t>(ent >> kTagLsb) & kTagMask; }

// sweeper clear age of a GAP value
inline int clear_age(int gap) { return gap > kClearMin ? gap : kClearMin; }

// ---------------------------------------------------------------- bench core
// One lane into the store, checked against an in-order model: lookups at s3,
// the entry out at s8 with its mark, run flag and run age, the match flags,
// and the views of s7, s14 and s15 that the lane forms with its own write
// register. The stand-in write is decided at s15 and held in that register
// for s16. The model holds the slots, the banks, the runs and the sweeper,
// so every entry, drop, bank write count and late pass is exact.
//
// A lookup at s3 in cycle L stands for the descriptor of cycle L-3, whose
// timestamp is the one of that cycle. Its run flag and age at s8 are those
// of the key of its entry as it stands in cycle L+2 (t+5), with the pushes
// made before that cycle, and of the run state of that cycle. A push in
// t+5 to t+7 can still change the entry that s8 hands out.
class FltBench {
 public:
  FltBench(uint32_t seed, int entries)
      : rng_(seed),
        rows_(entries / kBanks),
        bank_(entries),
        marks_(mark_width(entries / kBanks)),
        sweep_(entries / kBanks) {
    dut_.reset(new Vasl_flt);
    last_push_.assign(entries, Pushed());
  }
  virtual ~FltBench() = default;

  void reset() {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->lane_flt_valid_s3 = 0;
    dut_->lane_index_s3 = 0;
    dut_->lane_wr_v_s16 = 0;
    dut_->lane_wr_hit_s16 = 0;
    dut_->lane_wr_entry_s16 = 0;
    dut_->lane_wr_ts_s16 = 0;
    dut_->age_now_q = 0;
    dut_->csr_gap = gap();
    dut_->age_clr_en = 0;
    dut_->age_clr_bank = 0;
    dut_->age_clr_row = 0;
    dut_->eval();
    for (int i = 0; i < 4; ++i) {
      dut_->clk = !dut_->clk;
      dut_->eval();
    }
    dut_->rst_n = 1;
    dut_->eval();
  }

  virtual int gap() const = 0;

  int errors() const { return errors_; }
  int64_t cycle() const { return cycle_; }
  int drops() const { return drops_; }
  int sweeps() const { return sweeps_; }
  int uncovered() const { return uncovered_; }
  int marked_looks() const { return marked_looks_; }
  int mark_rolls() const { return marks_.rolls(); }
  // Lookups in a run, of them with a run age above 0 and saturated.
  int run_looks() const { return run_looks_; }
  int run_aged() const { return run_aged_; }
  int run_saturated() const { return run_saturated_; }
  const MarkModel& marks() const { return marks_; }
  const SweepModel& sweeper() const { return sweep_; }
  // Views that took the lane write, for s7, s14 and s15.
  int forwards(int view) const { return forwards_[view]; }
  // Write buffer: hit pushes that replaced an expired slot, pushes at a
  // full buffer with an expired slot that were dropped, replaced slots
  // that were the lowest eligible of their half, lookups of an index whose
  // slot was discarded, and bank write counts checked.
  int replaces() const { return replaces_; }
  int expired_drops() const { return expired_drops_; }
  int replace_lowest() const { return replace_lowest_; }
  int discard_looks() const { return discard_looks_; }
  // Hit pushes that passed over a slot held back by a lookup in flight.
  int held_back_skips() const { return held_back_skips_; }
  int64_t write_checks() const { return write_checks_; }

  void error(const char* what, uint32_t idx, uint64_t got, uint64_t want) {
    if (error_kinds_[what] < 10) {
      std::printf("ERROR cycle %lld %s idx %u got %010llx want %010llx\n",
                  static_cast<long long>(cycle_), what, idx, static_cast<unsigned long long>(got),
                  static_cast<unsigned long long>(want));
    }
    ++errors_;
    ++error_kinds_[what];
  }

  void print_errors() const {
    for (const auto& kind : error_kinds_) {
      std::printf("errors of %s: %d\n", kind.first.c_str(), kind.second);
    }
  }

 protected:
  struct Desc {
    bool v = false;
    uint32_t idx = 0;
    bool write = false;
    int hit = -1;  // forced hit flag of the write, -1 for a random one
    int64_t tag = -1;  // forced tag of a write that is not a hit's
    int probe = -1;
    bool dep = false;
    bool must_sweep = false;
    int64_t seen = 0;
    bool wrote = false;
    bool hit_write = false;
    bool cover = false;
    bool mark = false;
    int64_t ts_time = 0;  // bench time of the descriptor's timestamp
    uint32_t key = 0;     // run key of the entry as it stands in t+5
    // Slot or bank entry at the start of the lookup cycle, or that of the
    // youngest lookup of the index in the 12 cycles before, whose view the
    // store takes over, and the cycle from which pushes replace it.
    int64_t base = 0;
    uint64_t stored = 0;
    bool stored_swept = false;
  };

  // Run flag and age of a lookup at s8.
  struct RunWant {
    bool run = false;
    int age = 0;
  };

  struct Pushed {
    int64_t cycle = -1;
    uint64_t entry = 0;
  };

  // Mark bits are the row bits 7:0, fewer on a smaller store.
  static int mark_width(int rows) {
    int width = 0;
    while ((1 << width) < rows && width < 8) ++width;
    return width;
  }

  // ---------------------------------------------------------------- per-bench hooks
  // Time and model updates at the start of a cycle.
  virtual void begin_cycle() = 0;
  // Row of the init clear in this cycle, -1 when none runs.
  virtual int64_t clear_row() const = 0;
  virtual void on_events(uint8_t) {}
  virtual void on_broadcast(uint32_t, bool) {}
  // The push's descriptor has the bench time push_ts_time_.
  virtual void on_push(const WbufModel::Push&, const WbufModel::Outcome&) {}
  virtual void on_s8(const Desc&) {}
  virtual void on_bank_read(uint32_t) {}
  virtual bool write_now(const Desc& d) = 0;
  virtual bool write_hit(const Desc& d) {
    if (d.hit >= 0) return d.hit != 0;
    return rng_() % 2 == 0;
  }
  // The write keeps the timestamp field of the entry it replaces, as a
  // collision does.
  virtual bool keep_ts(const Desc&) { return false; }
  // Tag, flag and valid bits of the stand-in write.
  virtual uint64_t write_fields(uint64_t data, const Desc& d) = 0;
  // Index (and write intent) of a new lookup; false for an idle lane.
  virtual bool next_lookup(bool clr, Desc& d) = 0;
  virtual void before_edge() {}
  virtual void after_edge() {}

  // ---------------------------------------------------------------- stored entry
  // The entry that a slot holds for the index at the start of this cycle,
  // or else the bank's entry, which reads as zero with a parity error.
  uint64_t stored_now(uint32_t idx, int64_t* when = nullptr, bool* swept = nullptr) const {
    int s = wbuf_.slot_of(idx);
    if (s >= 0) {
      if (when) *when = wbuf_.time(s);
      if (swept) *swept = false;
      return wbuf_.entry(s);
    }
    if (when) *when = bank_.time(idx);
    if (swept) *swept = bank_.swept(idx) && !bank_.corrupt(idx);
    return bank_.corrupt(idx) ? 0 : bank_.entry(idx);
  }

  // The newest write pushed since the base cycle, dropped or not, else the
  // stored entry of that cycle.
  uint64_t expect(const Desc& d) const {
    const Pushed& p = last_push_[d.idx];
    return p.cycle >= d.base ? p.entry : d.stored;
  }

  // Key and run state of t+5, seen at s8.
  RunWant run_want(const Desc& d) const {
    RunWant w;
    const RunState& state = runs_[(cycle_ - 3) & 7];
    w.run = state.in_run(d.key);
    int64_t age = state.age(d.key, d.ts_time);
    w.age = static_cast<int>(age < kRunAgeMax ? age : kRunAgeMax);
    return w;
  }

  // The flag is set when the stage holds the index of the s16 descriptor.
  void check_match(const char* what, const Desc& d, const Desc& d16, bool got) {
    if (!d.v) return;
    bool want = d16.v && d16.idx == d.idx;
    if (got != want) error(what, d.idx, got, want);
  }

  void check(const char* what, const Desc& d, uint64_t got) {
    uint64_t want = expect(d);
    if (d.must_sweep && is_valid(got)) {
      error("entry kept past its clear age", d.idx, got, swept(want));
    }
    if (got != want) error(what, d.idx, got, want);
  }

  // ---------------------------------------------------------------- one cycle
  void tick() {
    // time and configuration of this cycle
    begin_cycle();
    int64_t row = clear_row();
    bool clr = row >= 0;
    int now_ts = static_cast<int>(now_ % kTsMod);
    now_hist_[cycle_ & 7] = now_;
    dut_->age_now_q = static_cast<uint16_t>(now_ts);
    dut_->csr_gap = static_cast<uint16_t>(gap());
    dut_->age_clr_en = clr;
    dut_->age_clr_bank = clr ? 0xFF : 0;
    dut_->age_clr_row = clr ? static_cast<uint16_t>(row) : 0;

    // lane write register, loaded at s15 last cycle
    WbufModel::Push push;
    push.v = bc_v_;
    push.idx = bc_idx_;
    push.entry = bc_ent_;
    push.time = bc_time_;
    push.hit = bc_hit_;
    int push_ts = bc_ts_;
    int64_t push_ts_time = bc_ts_time_;
    push_ts_time_ = push_ts_time;
    dut_->lane_wr_v_s16 = push.v;
    dut_->lane_wr_hit_s16 = push.hit;
    dut_->lane_wr_entry_s16 = push.entry;
    dut_->lane_wr_ts_s16 = static_cast<uint16_t>(push_ts);

    // registered events and bank writes of the previous cycle
    uint8_t ev = dut_->flt_events;
    bool got_drop = (ev >> kEvDrop) & 1;
    drops_ += got_drop;
    if (got_drop != model_drop_) error("WB_DROP against the slot model", 0, got_drop, model_drop_);
    if (model_valid_) {
      ++write_checks_;
      if (dut_->flt_wr_count != model_writes_) {
        error("FLT_WRITES against the drain and sweeper model", 0, dut_->flt_wr_count,
              model_writes_);
      }
      bool got_ovr = (ev >> kEvOvr) & 1;
      if (got_ovr != model_ovr_) error("SWEEP_OVR against the pass model", 0, got_ovr, model_ovr_);
    }
    on_events(ev);

    // s8 output, before this cycle's broadcast
    const Desc& d8 = pipe_[(cycle_ - 5) & 31];
    if (d8.v) {
      if (dut_->flt_dep_s8 != d8.dep) error("flt_dep_s8", d8.idx, dut_->flt_dep_s8, d8.dep);
      check("flt_entry_s8", d8, dut_->flt_entry_s8);
      if (last_push_[d8.idx].cycle < d8.base && d8.stored_swept) ++sweeps_;
      if (dut_->flt_cover_s8 != d8.cover) error("flt_cover_s8", d8.idx, dut_->flt_cover_s8, d8.cover);
      if (dut_->flt_mark_s8 != d8.mark) error("flt_mark_s8", d8.idx, dut_->flt_mark_s8, d8.mark);
      RunWant rw = run_want(d8);
      if (dut_->flt_run_s8 != rw.run) error("flt_run_s8", d8.idx, dut_->flt_run_s8, rw.run);
      if (rw.run) {
        ++run_looks_;
        run_aged_ += rw.age > 0;
        run_saturated_ += rw.age == kRunAgeMax;
        if (dut_->flt_run_age_s8 != rw.age) {
          error("flt_run_age_s8", d8.idx, dut_->flt_run_age_s8, rw.age);
        }
      }
      on_s8(d8);
    }

    // run key of the s5 lookup, before this cycle's push
    Desc& d5 = pipe_[(cycle_ - 2) & 31];
    if (d5.v) d5.key = run_key(d5.idx, tag_of(expect(d5)));

    // broadcast of the write decided last cycle
    if (bc_v_) {
      last_push_[bc_idx_].cycle = cycle_;
      last_push_[bc_idx_].entry = bc_ent_;
      on_broadcast(bc_idx_, clr);
    }
    bc_v_ = false;
    bc_hit_ = false;

    // match flags, against the descriptor of s16 whether it writes or not
    const Desc& d16 = pipe_[(cycle_ - 13) & 31];
    const Desc& d7 = pipe_[(cycle_ - 4) & 31];
    const Desc& d14 = pipe_[(cycle_ - 11) & 31];
    Desc& d15 = pipe_[(cycle_ - 12) & 31];
    check_match("flt_match_s7", d7, d16, dut_->flt_match_s7);
    check_match("flt_match_s14", d14, d16, dut_->flt_match_s14);
    check_match("flt_match_s15", d15, d16, dut_->flt_match_s15);

    // lane views, the entries that s8 and s15 load at this edge and the s15
    // entry, with the lane's own write forwarded
    bool fwd7 = dut_->flt_match_s7 && push.v;
    bool fwd14 = dut_->flt_match_s14 && push.v;
    bool fwd15 = dut_->flt_match_s15 && push.v;
    uint64_t view7 = fwd7 ? push.entry : dut_->flt_entry_s7;
    uint64_t view14 = fwd14 ? push.entry : dut_->flt_entry_s14;
    uint64_t view15 = fwd15 ? push.entry : dut_->flt_entry_s15;
    forwards_[0] += d7.v && fwd7;
    forwards_[1] += d14.v && fwd14;
    forwards_[2] += d15.v && fwd15;
    if (d7.v) check("lane view s7", d7, view7);
    if (d14.v) check("lane view s14", d14, view14);

    // s15 view and the stand-in write decision
    if (d15.v) {
      check("lane view s15", d15, view15);
      d15.wrote = write_now(d15);
      if (d15.wrote) {
        uint64_t data = expect(d15) & kDataMask;
        uint64_t path = ((data >> kPathLsb) + 1) & 63;
        data &= ~(63ull << kPathLsb);
        data |= path << kPathLsb;
        int ts = now_ts;
        int kept = entry_ts(data);
        if (keep_ts(d15) && ((now_ts - kept) & (kTsMod - 1)) <= gap()) ts = kept;
        data &= ~0xFFFull;
        data |= static_cast<uint64_t>(ts) << kTsLsb;
        data = write_fields(data, d15);
        d15.hit_write = write_hit(d15);
        // A hit keeps its entry's tag and sets the valid bit.
        int64_t tag = d15.hit_write ? tag_of(expect(d15)) : d15.tag;
        if (tag >= 0) {
          data &= ~(static_cast<uint64_t>(kTagMask) << kTagLsb);
          data |= static_cast<uint64_t>(tag) << kTagLsb;
        }
        if (d15.hit_write) data |= 1ull << kValidBit;
        bc_v_ = true;
        bc_idx_ = d15.idx;
        bc_ent_ = data & kDataMask;
        bc_time_ = now_ - ((now_ts - ts) & (kTsMod - 1));
        bc_ts_ = static_cast<int>(d15.ts_time % kTsMod);
        bc_ts_time_ = d15.ts_time;
        bc_hit_ = d15.hit_write;
      } else {
        // The lane loads its entry register for every s15 descriptor, so
        // the store must ignore it without the valid. The hit flag is low
        // without the valid, as the store's checker requires.
        bc_ent_ = ((static_cast<uint64_t>(rng_()) << 32) | rng_()) & kDataMask;
        bc_ts_ = static_cast<int>(rng_() % kTsMod);
        bc_hit_ = false;
      }
    }

    // new lookup at s3
    Desc& d3 = pipe_[cycle_ & 31];
    d3 = Desc();
    Desc next;
    if (next_lookup(clr, next)) {
      d3 = next;
      d3.v = true;
      d3.seen = now_;
      d3.ts_time = cycle_ >= 3 ? now_hist_[(cycle_ - 3) & 7] : 0;
      for (int back = 1; back <= 8; ++back) {
        const Desc& older = pipe_[(cycle_ - back) & 31];
        if (older.v && older.idx == d3.idx) d3.dep = true;
      }
    }
    dut_->lane_flt_valid_s3 = d3.v;
    dut_->lane_index_s3 = d3.idx;

    // bank read of the lookup, unless a newer copy is in flight or buffered
    int read_bank = -1;
    if (d3.v) {
      int slot = wbuf_.slot_of(d3.idx);
      const Desc* youngest = nullptr;
      for (int back = 12; back >= 1; --back) {
        const Desc& older = pipe_[(cycle_ - back) & 31];
        if (older.v && older.idx == d3.idx) youngest = &older;
      }
      bool newer = slot >= 0 || youngest != nullptr || (d16.v && d16.wrote && d16.idx == d3.idx);
      if (!newer) {
        read_bank = static_cast<int>(d3.idx % kBanks);
        on_bank_read(d3.idx);
      }
      if (youngest != nullptr) {
        d3.base = youngest->base;
        d3.stored = youngest->stored;
        d3.stored_swept = youngest->stored_swept;
      } else {
        d3.base = cycle_;
        d3.stored = stored_now(d3.idx, nullptr, &d3.stored_swept);
      }
      discard_looks_ += slot < 0 && discarded_.count(d3.idx) != 0;
      discarded_.erase(d3.idx);
      d3.mark = marks_.marked(d3.idx);
      marked_looks_ += d3.mark;
    }

    // cover of the descriptor of s7: slots held now and pushes to come
    Desc& d7c = pipe_[(cycle_ - 4) & 31];
    if (d7c.v) {
      int pending = 0;
      for (int back = 5; back <= 13; ++back) pending += pipe_[(cycle_ - back) & 31].v;
      d7c.cover = wbuf_.count() + pending <= WbufModel::kDepth - 1;
      uncovered_ += !d7c.cover;
    }

    // slots, sweeper, banks and marks for the next cycle
    int64_t look_idx = d3.v ? static_cast<int64_t>(d3.idx) : -1;
    WbufModel::Outcome out = wbuf_.step(read_bank, look_idx, push, clr, now_ts, gap());
    int sweeps = sweep_.step(clr, now_ts, gap(), read_bank, look_idx, push.v, push.idx, wbuf_, out,
                             bank_);
    for (int i = 0; i < out.drains; ++i) {
      const WbufModel::Drain& d = out.drained[i];
      bank_.write(d.idx, d.entry, d.time, false);
    }
    if (clr) {
      for (int b = 0; b < kBanks; ++b) {
        bank_.write(static_cast<uint32_t>((row % rows_) * kBanks + b), 0, now_, false);
      }
    }
    marks_.snapshot(runs_[cycle_ & 7]);
    uint32_t push_tag = tag_of(push.entry);
    marks_.step(now_ts, gap(), clr, out.drop, push.hit, push.idx, run_key(push.idx, push_tag),
                push_ts_time, push_tag);
    held_back_skips_ += out.skipped;
    if (out.replace) {
      ++replaces_;
      replace_lowest_ += out.replace_lowest;
      discarded_.insert(out.discard_idx);
    }
    expired_drops_ += out.drop && out.expired > 0;
    if (push.v) on_push(push, out);
    model_drop_ = out.drop;
    model_writes_ = out.drains + sweeps + (clr ? kBanks : 0);
    model_ovr_ = sweep_.ovr();
    model_valid_ = sweep_.started();

    // clock edge
    dut_->eval();
    before_edge();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    after_edge();
    ++cycle_;
  }

  std::unique_ptr<Vasl_flt> dut_;
  std::mt19937 rng_;
  int rows_;
  std::vector<Pushed> last_push_;
  std::set<uint32_t> discarded_;
  Desc pipe_[32];
  BankModel bank_;
  WbufModel wbuf_;
  MarkModel marks_;
  SweepModel sweep_;
  bool model_drop_ = false;
  bool model_ovr_ = false;
  bool model_valid_ = false;
  int model_writes_ = 0;
  int uncovered_ = 0;
  int marked_looks_ = 0;
  int run_looks_ = 0;
  int run_aged_ = 0;
  int run_saturated_ = 0;
  int held_back_skips_ = 0;
  RunState runs_[8];
  int64_t now_hist_[8] = {};
  int replaces_ = 0;
  int replace_lowest_ = 0;
  int expired_drops_ = 0;
  int discard_looks_ = 0;
  int64_t write_checks_ = 0;

  int64_t cycle_ = 0;
  int64_t now_ = 0;

  bool bc_v_ = false;
  bool bc_hit_ = false;
  uint32_t bc_idx_ = 0;
  uint64_t bc_ent_ = 0;
  int64_t bc_time_ = 0;
  int bc_ts_ = 0;
  int64_t bc_ts_time_ = 0;
  int64_t push_ts_time_ = 0;

  int errors_ = 0;
  std::map<std::string, int> error_kinds_;
  int drops_ = 0;
  int sweeps_ = 0;
  int forwards_[3] = {0, 0, 0};
};

// ---------------------------------------------------------------- run helpers
inline uint32_t plusarg_seed() {
  uint32_t seed = 1;
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = static_cast<uint32_t>(std::strtoul(arg + 6, nullptr, 10));
  return seed;
}

// Named checks, one line each, and the closing verdict.
class Checks {
 public:
  explicit Checks(int width) : width_(width) {}

  void expect(bool cond, const char* what) {
    std::printf("%-*s %s\n", width_, what, cond ? "ok" : "FAILED");
    if (!cond) ++fails_;
  }

  int finish(const char* test) const {
    if (fails_ == 0) {
      std::printf("TEST PASS %s\n", test);
      return 0;
    }
    std::printf("TEST FAIL %s (%d checks)\n", test, fails_);
    return 1;
  }

 private:
  int width_;
  int fails_ = 0;
};
