// ============================================================================
// flt_bench.h : flowlet store reference model, port driver and checks
// ============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <utility>
#include <vector>

#include "Vasl_flt.h"
#include "flt_wbuf_model.h"
#include "verilated.h"

// ---------------------------------------------------------------- sizes and fields
static const int kBanks = 8;
static const int kClearCycles = 2048;
static const int kTsMod = 4096;
static const int kClearMin = 2047;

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

// sweeper clear age of a GAP value
inline int clear_age(int gap) { return gap > kClearMin ? gap : kClearMin; }

// ---------------------------------------------------------------- bench core
// One lane into the store, checked against an in-order model: lookups at s3,
// the entry out at s8, the match flags, and the views of s7, s14 and s15
// that the lane forms with its own write register. The stand-in write is
// decided at s15 and held in that register for s16.
class FltBench {
 public:
  FltBench(uint32_t seed, int entries) : rng_(seed), marks_(mark_width(entries / kBanks)) {
    dut_.reset(new Vasl_flt);
    model_.assign(entries, 0);
    wtime_.assign(entries, 0);
    known_.assign(entries, true);
  }
  virtual ~FltBench() = default;

  void reset() {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->lane_flt_valid_s3 = 0;
    dut_->lane_index_s3 = 0;
    dut_->lane_wr_v_s16 = 0;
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
  const MarkModel& marks() const { return marks_; }
  // Run times checked at s8, and of them those where a later drop of the
  // run had another timestamp.
  int run_checks() const { return run_checks_; }
  int run_kept_checks() const { return run_kept_checks_; }
  // Views that took the lane write, for s7, s14 and s15.
  int forwards(int view) const { return forwards_[view]; }

  void error(const char* what, uint32_t idx, uint64_t got, uint64_t want) {
    if (errors_ < 20) {
      std::printf("ERROR cycle %lld %s idx %u got %010llx want %010llx\n",
                  static_cast<long long>(cycle_), what, idx, static_cast<unsigned long long>(got),
                  static_cast<unsigned long long>(want));
    }
    ++errors_;
  }

 protected:
  struct Desc {
    bool v = false;
    uint32_t idx = 0;
    bool write = false;
    bool dep = false;
    bool must_sweep = false;
    int64_t seen = 0;
    bool wrote = false;
    bool cover = false;
    bool mark = false;
    int run = 0;
    bool run_kept = false;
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
  virtual bool write_now(const Desc& d) = 0;
  // Tag, flag and valid bits of the stand-in write.
  virtual uint64_t write_fields(uint64_t data, const Desc& d) = 0;
  // Index (and write intent) of a new lookup; false for an idle lane.
  virtual bool next_lookup(bool clr, Desc& d) = 0;
  virtual void before_edge() {}
  virtual void after_edge() {}

  // ---------------------------------------------------------------- sweep rules
  // An entry may read swept when its age passed the clear age under the gap
  // of that time, at some time from its write to the lookup that reads it.
  // The sweeper ages an entry at its bank read, which comes before any
  // lookup that can see the cleared copy.
  bool may_sweep(uint32_t idx, int64_t seen) const {
    if (!is_valid(model_[idx])) return false;
    int64_t w = wtime_[idx];
    for (size_t i = 0; i < gaps_.size(); ++i) {
      int64_t end = (i + 1 < gaps_.size()) ? gaps_[i + 1].first : now_;
      if (end > seen) end = seen;
      if (end < w) continue;
      if (end - w > clear_age(gaps_[i].second)) return true;
    }
    return false;
  }

  // The flag is set when the stage holds the index of the s16 descriptor.
  void check_match(const char* what, const Desc& d, const Desc& d16, bool got) {
    if (!d.v) return;
    bool want = d16.v && d16.idx == d.idx;
    if (got != want) error(what, d.idx, got, want);
  }

  void check(const char* what, const Desc& d, uint64_t got) {
    uint32_t idx = d.idx;
    if (!known_[idx]) return;
    uint64_t want = model_[idx];
    if (d.must_sweep && is_valid(got)) error("entry kept past its clear age", idx, got, swept(want));
    if (got == want) return;
    if (may_sweep(idx, d.seen) && got == swept(want)) {
      model_[idx] = got;
      ++sweeps_;
      return;
    }
    error(what, idx, got, want);
  }

  // ---------------------------------------------------------------- one cycle
  void tick() {
    // time and configuration of this cycle
    begin_cycle();
    int64_t row = clear_row();
    bool clr = row >= 0;
    dut_->age_now_q = static_cast<uint16_t>(now_ % kTsMod);
    dut_->csr_gap = static_cast<uint16_t>(gap());
    dut_->age_clr_en = clr;
    dut_->age_clr_bank = clr ? 0xFF : 0;
    dut_->age_clr_row = clr ? static_cast<uint16_t>(row) : 0;

    // lane write register, loaded at s15 last cycle
    bool wr_v = bc_v_;
    uint64_t wr_ent = bc_ent_;
    uint32_t wr_idx = bc_idx_;
    int wr_ts = bc_ts_;
    dut_->lane_wr_v_s16 = wr_v;
    dut_->lane_wr_entry_s16 = wr_ent;
    dut_->lane_wr_ts_s16 = static_cast<uint16_t>(wr_ts);

    // registered events of the previous cycle
    uint8_t ev = dut_->flt_events;
    if ((ev >> kEvDrop) & 1) {
      ++drops_;
      known_[last_push_idx_] = false;
    }
    if (((ev >> kEvDrop) & 1) != model_drop_) error("WB_DROP against the slot model", 0, ev, model_drop_);
    on_events(ev);

    // s8 output, before this cycle's broadcast
    const Desc& d8 = pipe_[(cycle_ - 5) & 31];
    if (d8.v) {
      if (dut_->flt_dep_s8 != d8.dep) error("flt_dep_s8", d8.idx, dut_->flt_dep_s8, d8.dep);
      check("flt_entry_s8", d8, dut_->flt_entry_s8);
      if (dut_->flt_cover_s8 != d8.cover) error("flt_cover_s8", d8.idx, dut_->flt_cover_s8, d8.cover);
      if (dut_->flt_mark_s8 != d8.mark) error("flt_mark_s8", d8.idx, dut_->flt_mark_s8, d8.mark);
      if (d8.mark) {
        ++run_checks_;
        run_kept_checks_ += d8.run_kept;
        if (dut_->flt_mark_ts_s8 != d8.run) {
          error("flt_mark_ts_s8", d8.idx, dut_->flt_mark_ts_s8, d8.run);
        }
      }
    }

    // broadcast of the write decided last cycle
    if (bc_v_) {
      model_[bc_idx_] = bc_ent_;
      wtime_[bc_idx_] = bc_time_;
      known_[bc_idx_] = true;
      if (!clr) last_push_idx_ = bc_idx_;
      on_broadcast(bc_idx_, clr);
    }
    bc_v_ = false;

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
    bool fwd7 = dut_->flt_match_s7 && wr_v;
    bool fwd14 = dut_->flt_match_s14 && wr_v;
    bool fwd15 = dut_->flt_match_s15 && wr_v;
    uint64_t view7 = fwd7 ? wr_ent : dut_->flt_entry_s7;
    uint64_t view14 = fwd14 ? wr_ent : dut_->flt_entry_s14;
    uint64_t view15 = fwd15 ? wr_ent : dut_->flt_entry_s15;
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
        uint64_t data = view15 & kDataMask;
        uint64_t path = ((data >> kPathLsb) + 1) & 63;
        data &= ~(63ull << kPathLsb);
        data |= path << kPathLsb;
        data &= ~0xFFFull;
        data |= static_cast<uint64_t>(now_ % kTsMod) << kTsLsb;
        data = write_fields(data, d15);
        bc_v_ = true;
        bc_idx_ = d15.idx;
        bc_ent_ = data & kDataMask;
        bc_time_ = now_;
        bc_ts_ = static_cast<int>(d15.seen % kTsMod);
      } else {
        // The lane loads its entry register for every s15 descriptor, so
        // the store must ignore it without the valid.
        bc_ent_ = ((static_cast<uint64_t>(rng_()) << 32) | rng_()) & kDataMask;
        bc_ts_ = static_cast<int>(rng_() % kTsMod);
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
      bool newer = wbuf_.holds(d3.idx);
      for (int back = 1; back <= 12; ++back) {
        const Desc& older = pipe_[(cycle_ - back) & 31];
        if (older.v && older.idx == d3.idx) newer = true;
      }
      const Desc& d16 = pipe_[(cycle_ - 13) & 31];
      if (d16.v && d16.wrote && d16.idx == d3.idx) newer = true;
      if (!newer) read_bank = static_cast<int>(d3.idx % kBanks);
      d3.mark = marks_.marked(d3.idx);
      d3.run = marks_.run_time(d3.idx);
      d3.run_kept = marks_.last_drop(d3.idx) != d3.run;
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

    // slots and marks for the next cycle
    model_drop_ = wbuf_.step(read_bank, wr_v, wr_idx, clr);
    marks_.step(static_cast<int>(now_ % kTsMod), gap(), clr, model_drop_, wr_idx, wr_ts);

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
  std::vector<std::pair<int64_t, int>> gaps_{{0, 16}};
  std::vector<uint64_t> model_;
  std::vector<int64_t> wtime_;
  std::vector<bool> known_;
  Desc pipe_[32];
  WbufModel wbuf_;
  MarkModel marks_;
  bool model_drop_ = false;
  int uncovered_ = 0;
  int marked_looks_ = 0;
  int run_checks_ = 0;
  int run_kept_checks_ = 0;

  int64_t cycle_ = 0;
  int64_t now_ = 0;

  bool bc_v_ = false;
  uint32_t bc_idx_ = 0;
  uint64_t bc_ent_ = 0;
  int64_t bc_time_ = 0;
  int bc_ts_ = 0;
  uint32_t last_push_idx_ = 0;

  int errors_ = 0;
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
