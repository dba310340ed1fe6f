// ============================================================================
// tb_lane_flt.cpp : one lane with its store against a cycle model
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "Vasl_lane_flt_pair.h"
#include "flt_wbuf_model.h"
#include "verilated.h"

// ---------------------------------------------------------------- sizes and fields
static const int kLatency = 16;
static const int kClearCycles = 2048;
static const int kRing = 64;
static const int kTsMask = 4095;
static const int kIndexMask = (1 << 14) - 1;
static const int kTagMask = (1 << 17) - 1;
static const int kBanks = 8;
static const int kMarkW = 8;
static const int kRows = 2048;
static const int kEntries = kRows * kBanks;
static const int kClearMin = 2047;
static const int kRunAgeMax = 4095;
static const int kNoClass = -1;

static const int kTsLsb = 0;
static const int kPathLsb = 12;
static const int kTagLsb = 18;
static const int kInhBit = 35;
static const int kConBit = 36;
static const int kValidBit = 37;

static const int kKindKeep = 0;
static const int kKindCong = 1;
static const int kKindHash = 2;
static const int kKindRemap = 3;
static const int kKindNopath = 4;

static const int kEvDecision = 0;
static const int kEvStart = 1;
static const int kEvHit = 2;
static const int kEvCollision = 3;
static const int kEvInherited = 4;
static const int kEvTileOvf = 5;
static const int kEvNopath = 6;
static const int kEvCong = 7;
static const int kEvRemap = 8;

static const int kFevDrop = 1;

// ---------------------------------------------------------------- adaptive gap stimulus
// Off leaves the adaptive inputs low, as in release 1.1. Free draws a value
// up to twice the largest GAP of the phase for 70% of descriptors. Bands
// puts each descriptor in one band of the adaptive value against GAP, with
// GAP and every value inside the register ranges.
enum class GapMix { kOff, kFree, kBands };

static const int kBandUnused = 0;
static const int kBandBelow = 1;
static const int kBandEqual = 2;
static const int kBandAbove = 3;
static const int kBands = 4;
static const char* const kBandName[kBands] = {"not in use", "below GAP", "equal to GAP",
                                              "above GAP"};

// ---------------------------------------------------------------- entry
struct Entry {
  bool valid = false;
  bool con = false;
  bool inh = false;
  uint32_t tag = 0;
  int path = 0;
  int ts = 0;
};

// ---------------------------------------------------------------- descriptor
struct Desc {
  bool v = false;
  bool tracked = false;
  bool cong = false;
  bool window = false;
  int ts = 0;
  int gap = 0;
  bool use = false;
  int value = 0;
  int own = 0;
  int band = kBandUnused;
  uint32_t index = 0;
  uint32_t tag = 0;
  uint32_t h0 = 0;
  uint32_t h1 = 0;
  uint64_t snap = 0;
  bool req = false;
  bool granted = false;
  // grant of the lane's own request, which a tile result may follow
  bool tile = false;
  // store side: bench time of the timestamp, entry of the bank or buffer
  // at t+3, mark of t+3, cover of t+7, and the entry as the descriptor
  // leaves it. The run state of t+5 is kept by cycle in the bench.
  int64_t time = 0;
  Entry look;
  bool mark = false;
  bool cover = false;
  bool fallback = false;
  bool wrote = false;
  bool hit_write = false;
  Entry after;
  // expected outputs, one cycle after s15
  int uplink = 0;
  int kind = 0;
  uint32_t events = 0;
  // class event that a directed case requires, kNoClass for none
  int expect = kNoClass;
};

// ---------------------------------------------------------------- directed descriptor
struct Planned {
  uint32_t index = 0;
  uint32_t tag = 0;
  int expect = kNoClass;
};

// Fallback cases, counted for classified descriptors.
enum FallbackCase {
  kFbRunHit,        // own flow not fresh, kept by its key's run
  kFbRunStart,      // own flow with its key in a run, r past G
  kFbRunCollision,  // other flow, entry not held, held by the key's run
  kFbRunOther,      // other flow with the key in a run, r past GAP
  kFbStaleUncover,  // own flow past G, uncovered and not marked
  kFbMarkOnly,      // own flow past G, marked with its key in no run
  kFbSharedKey,     // kept or held by a run whose last drop was another flow's
  kFbInvalid,       // kept by a run with E.valid clear, the write sets it
  kFbLongAge,       // key in a run with r of 4096 or more
  kFbCases
};

// ---------------------------------------------------------------- bench
class Bench {
 public:
  // The mix applies from the first cycle, because the free mix also drives
  // the adaptive inputs of cycles without a descriptor, the clear included.
  Bench(uint32_t seed, GapMix mix)
      : dut_(new Vasl_lane_flt_pair), rng_(seed), mix_(mix), marks_(kMarkW) {
    for (int i = 0; i < 8; ++i) hot_[i] = rng_() & kIndexMask;
    for (int i = 0; i < 8; ++i) hot_tag_[i][0] = rng_() & kTagMask;
    for (int i = 0; i < 8; ++i) hot_tag_[i][1] = rng_() & kTagMask;
  }
  ~Bench() { dut_->final(); }

  int errors() const { return errors_; }
  int64_t cycle() const { return cycle_; }
  void print_errors() const {
    for (const auto& kind : error_kinds_) {
      std::printf("errors of %s: %d\n", kind.first.c_str(), kind.second);
    }
  }
  int count(int ev) const { return counts_[ev]; }
  // Same index as the descriptor 1, 2 and 9 cycles ahead, the spacings at
  // which the lane forwards its write to s15, s14 and s7.
  int forwards(int view) const { return forwards_[view]; }
  // classes where the own gap and GAP disagree
  int own_starts() const { return own_starts_; }
  int other_collisions() const { return other_collisions_; }
  int band_count(int band, int ev) const { return band_counts_[band][ev]; }
  int band_own_starts(int band) const { return band_own_starts_[band]; }
  int band_other_collisions(int band) const { return band_other_collisions_[band]; }
  int drops() const { return drops_; }
  // Write buffer: hit drops, starts and collisions dropped beside an
  // expired slot, hit writes that replaced an expired slot, cycles that
  // began with a full buffer holding an expired slot, and lookups of an
  // index whose slot was discarded.
  int hit_drops() const { return marks_.hit_drops(); }
  // Hit pushes that passed over a slot held back by a lookup in flight.
  int held_back_skips() const { return held_back_skips_; }
  // Run flag and age checked at s8, and of them in a run.
  int run_port_checks() const { return run_port_checks_; }
  int run_port_runs() const { return run_port_runs_; }
  int expired_drops() const { return expired_drops_; }
  int replaces() const { return replaces_; }
  int full_expired() const { return full_expired_; }
  int discard_looks() const { return discard_looks_; }
  int drop_checks() const { return drop_checks_; }
  int uncovered() const { return uncovered_; }
  int marked() const { return marked_; }
  int fallback_count(int ev) const { return fallback_counts_[ev]; }
  int fallback_case(int c) const { return fallback_cases_[c]; }
  const MarkModel& marks() const { return marks_; }
  // Hits one quantum old, which write, own flow fresh at exactly G and
  // stale at G + 1, other flow held at GAP and stale at GAP + 1, writes
  // checked at s16, windows that reach below 0, and entries stamped before
  // the timestamp wrapped, fresh or not.
  int age1_hits() const { return age1_hits_; }
  int edge_fresh() const { return edge_fresh_; }
  int edge_stale() const { return edge_stale_; }
  int edge_held() const { return edge_held_; }
  int edge_other_stale() const { return edge_other_stale_; }
  int write_checks() const { return write_checks_; }
  int wrap_windows() const { return wrap_windows_; }
  int wrap_entries() const { return wrap_entries_; }
  int wrap_fresh() const { return wrap_fresh_; }

  // Run key of a flow, and the bench time that a directed case needs.
  static uint32_t key_of(uint32_t index, uint32_t tag) { return run_key(index, tag); }

  // Flows of one bank, sent in turn so that every lookup reads the bank and
  // the buffer cannot drain it. About one in `share` takes the row of an
  // earlier flow under another tag.
  void set_bank_flows(int count, int bank, int share = 8) {
    flows_.clear();
    for (int i = 0; i < count; ++i) {
      if (i > 0 && rng_() % share == 0) {
        flows_.push_back({flows_[rng_() % i].first, rng_() & kTagMask});
        continue;
      }
      uint32_t row = rng_() % 2048;
      uint32_t index = (row * kBanks + bank) & kIndexMask;
      bool dup = false;
      for (const auto& f : flows_) dup = dup || f.first == index;
      if (dup) {
        --i;
        continue;
      }
      flows_.push_back({index, rng_() & kTagMask});
    }
    next_flow_ = 0;
    cold_.clear();
  }

  // Rare flows on other rows of the mark bits of the first `rows` flows, two
  // tags to a row, each cycle taken with probability `rate` in place of the
  // next flow. They find the bits of busy flows in a run with old entries.
  void add_cold_flows(int rows, double rate) {
    cold_rate_ = rate;
    for (int i = 0; i < rows && i < static_cast<int>(flows_.size()); ++i) {
      uint32_t row = (flows_[i].first / kBanks) ^ (256u * (1 + rng_() % 7));
      uint32_t index = (row * kBanks + flows_[i].first % kBanks) & kIndexMask;
      cold_.push_back({index, rng_() & kTagMask});
      cold_.push_back({index, rng_() & kTagMask});
    }
  }

  void clear_bank_flows() {
    flows_.clear();
    cold_.clear();
  }

  void reset() {
    zero_inputs();
    dut_->rst_n = 0;
    dut_->clk = 0;
    dut_->eval();
    for (int i = 0; i < 4; ++i) {
      dut_->clk = !dut_->clk;
      dut_->eval();
    }
    dut_->rst_n = 1;
    dut_->eval();
  }

  // Init clear of every row with no traffic, as after reset. The pipeline
  // must be idle, and the clear empties the model's table.
  //
  // Time jumps at the start of the clear, so that the timestamp wraps
  // wrap_after quanta of traffic later. Neither a lookup nor an entry sees
  // the jump.
  void clear(int wrap_after) {
    now_ = kTsMask + 1 - wrap_after;
    quantum_count_ = 0;
    for (int row = 0; row < kClearCycles; ++row) step(false, row);
    for (int i = 0; i < 4; ++i) step(false, -1);
  }

  void run(int cycles, double rate, int quantum, int max_gap, GapMix mix) {
    rate_ = rate;
    quantum_ = quantum;
    max_gap_ = max_gap;
    mix_ = mix;
    if (mix_ == GapMix::kBands) gap_ = draw_gap();
    for (int i = 0; i < cycles; ++i) step(true, -1);
  }

  // Drain the pipeline.
  void idle(int cycles) {
    rate_ = 0.0;
    for (int i = 0; i < cycles; ++i) step(true, -1);
  }

  // ---------------------------------------------------------------- directed cases
  // Steady inputs for directed cases: every uplink up and a member, group
  // committed, hash kind, no congestion or window, a fixed GAP and every
  // descriptor with the same adaptive value.
  void steady(int gap, int value, int quantum) {
    steady_ = true;
    gap_ = gap;
    steady_value_ = value;
    quantum_ = quantum;
    snap_ = ~0ull;
  }

  // One descriptor a cycle.
  void send(const std::vector<Planned>& list) {
    script_.insert(script_.end(), list.begin(), list.end());
    while (!script_.empty()) step(true, -1);
  }

  // Idle lane until the timestamp reaches an absolute quantum count.
  void wait_until(int64_t when) {
    rate_ = 0.0;
    while (now_ < when) step(true, -1);
  }

  int64_t now() const { return now_; }
  // The bank holds a valid entry for the index, which no slot holds.
  bool bank_valid(uint32_t index) const {
    return wbuf_.slot_of(index) < 0 && ((bank_.entry(index) >> kValidBit) & 1);
  }
  int directed_checks() const { return directed_checks_; }
  int directed_errors() const { return directed_errors_; }
  int directed_misses() const { return directed_misses_; }

 private:
  void zero_inputs() {
    dut_->desc_valid = 0;
    for (int w = 0; w < 4; ++w) dut_->desc_key[w] = 0;
    dut_->desc_group = 0;
    dut_->desc_leaf = 0;
    dut_->desc_len = 0;
    dut_->hash_h0_s3 = 0;
    dut_->hash_h1_s3 = 0;
    dut_->age_now_q = 0;
    dut_->age_init_busy = 1;
    dut_->age_window = 0;
    dut_->csr_gap = 0;
    dut_->gap_use_s3 = 0;
    dut_->gap_value_s3 = 0;
    dut_->csr_cong_en = 0;
    dut_->uplink_up = ~0ull;
    dut_->csr_admin_down = 0;
    dut_->age_clr_en = 0;
    dut_->age_clr_row = 0;
    dut_->chg_mask_s15 = 0;
    dut_->chg_hash_path_s15 = 0;
    dut_->chg_hash_kind_s15 = kKindHash;
    dut_->chg_walk_s15 = 0;
    dut_->chg_grp_ok_s15 = 0;
    dut_->sel_grant_s9 = 0;
    dut_->sel_found_s15 = 0;
    dut_->sel_path_s15 = 0;
  }

  bool coin(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  // GAP is 1 to 3072 in the bands phases. The other phases keep their
  // release 1.1 draw, which includes 0.
  int draw_gap() {
    if (mix_ == GapMix::kBands) return 1 + static_cast<int>(rng_() % max_gap_);
    return static_cast<int>(rng_() % (max_gap_ + 1));
  }

  // adaptive inputs of a descriptor, and its G by section 12.6
  void draw_adaptive(Desc& d) {
    if (mix_ == GapMix::kFree) {
      d.use = coin(0.7);
      d.value = rng_() % (2 * max_gap_ + 2);
    } else if (mix_ == GapMix::kBands) {
      d.band = static_cast<int>(rng_() % kBands);
      if (d.band == kBandBelow && d.gap < 2) d.band = kBandEqual;
      d.use = d.band != kBandUnused;
      if (d.band == kBandUnused) d.value = rng_() & kTsMask;
      if (d.band == kBandBelow) d.value = 1 + static_cast<int>(rng_() % (d.gap - 1));
      if (d.band == kBandEqual) d.value = d.gap;
      if (d.band == kBandAbove) d.value = d.gap + 1 + static_cast<int>(rng_() % (kTsMask - d.gap));
    }
    d.own = d.use && d.value < d.gap ? d.value : d.gap;
  }

  void error(const char* what, int64_t t, uint64_t got, uint64_t want) {
    if (error_kinds_[what] < 10) {
      std::printf("ERROR cycle %lld %s (descriptor of cycle %lld) got %llx want %llx\n",
                  static_cast<long long>(cycle_), what, static_cast<long long>(t),
                  static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
    }
    ++errors_;
    ++error_kinds_[what];
  }

  Desc& at(int64_t t) { return ring_[t & (kRing - 1)]; }

  static int age(const Entry& e, int now) { return (now - e.ts) & kTsMask; }

  static bool fresh(const Entry& e, int now, int gap) { return e.valid && age(e, now) <= gap; }

  static int clear_age(int gap) { return std::max(gap, kClearMin); }

  static Entry entry_of_bits(uint64_t b) {
    Entry e;
    e.ts = static_cast<int>((b >> kTsLsb) & kTsMask);
    e.path = static_cast<int>((b >> kPathLsb) & 63);
    e.tag = static_cast<uint32_t>((b >> kTagLsb) & kTagMask);
    e.inh = (b >> kInhBit) & 1;
    e.con = (b >> kConBit) & 1;
    e.valid = (b >> kValidBit) & 1;
    return e;
  }

  static uint64_t bits(const Entry& e) {
    return static_cast<uint64_t>(e.ts) << kTsLsb | static_cast<uint64_t>(e.path) << kPathLsb |
           static_cast<uint64_t>(e.tag) << kTagLsb | static_cast<uint64_t>(e.inh) << kInhBit |
           static_cast<uint64_t>(e.con) << kConBit | static_cast<uint64_t>(e.valid) << kValidBit;
  }

  // Run state of cycle t+5 for the run key of the entry E.
  const RunState& run_state(int64_t t) const { return runs_[(t + 5) & (kRing - 1)]; }

  // Fallback class of a start, 0 start, 1 hit, 2 collision. Neither run
  // test looks at E.ts or E.valid.
  int fallback_class(const Desc& d, const Entry& e, bool member, bool up, int64_t t) const {
    uint32_t key = key_of(d.index, e.tag);
    const RunState& state = run_state(t);
    bool in_run = state.in_run(key);
    int64_t r = state.age(key, d.time);
    bool tag_hit = e.tag == d.tag;
    if (tag_hit && member && up && in_run && r <= d.own) return 1;
    if (!tag_hit && (fresh(e, d.ts, d.gap) || (in_run && r <= d.gap))) return 2;
    return 0;
  }

  // ---------------------------------------------------------------- new descriptor
  void new_descriptor(bool traffic) {
    Desc& d = at(cycle_);
    d = Desc();
    if (steady_) {
      if (!traffic || script_.empty()) return;
      planned(d, script_.front());
      script_.pop_front();
      return;
    }
    if (!traffic || !coin(rate_)) return;
    d.v = true;
    d.tracked = true;
    d.cong = coin(0.9);
    d.window = coin(0.05);
    d.ts = now_ & kTsMask;
    d.time = now_;
    d.gap = gap_;
    draw_adaptive(d);
    if (!cold_.empty() && coin(cold_rate_)) {
      const auto& c = cold_[rng_() % cold_.size()];
      d.index = c.first;
      d.tag = c.second;
    } else if (!flows_.empty()) {
      d.index = flows_[next_flow_].first;
      d.tag = flows_[next_flow_].second;
      next_flow_ = (next_flow_ + 1) % flows_.size();
    } else if (coin(0.8)) {
      int h = rng_() % 8;
      d.index = hot_[h];
      d.tag = hot_tag_[h][coin(0.9) ? 0 : 1];
    } else {
      d.index = rng_() & kIndexMask;
      d.tag = rng_() & kTagMask;
    }
    d.h0 = d.index | (d.tag << 14) | ((rng_() & 1u) << 31);
    d.h1 = rng_();
  }

  void planned(Desc& d, const Planned& p) {
    d.v = true;
    d.tracked = true;
    d.ts = now_ & kTsMask;
    d.time = now_;
    d.gap = gap_;
    d.use = true;
    d.value = steady_value_;
    d.own = std::min(d.value, d.gap);
    d.index = p.index;
    d.tag = p.tag;
    d.expect = p.expect;
    d.h0 = d.index | (d.tag << 14) | ((rng_() & 1u) << 31);
    d.h1 = rng_();
  }

  // ---------------------------------------------------------------- entry of a descriptor
  // As left by the youngest descriptor of the index in t-12 to t-1, dropped
  // write or not, else the write of t-13, else the bank or buffer at t+3.
  Entry entry_of(int64_t t) {
    const Desc& d = at(t);
    for (int back = 1; back <= 12; ++back) {
      const Desc& o = at(t - back);
      if (o.v && o.tracked && o.index == d.index) return o.after;
    }
    const Desc& o = at(t - 13);
    if (o.v && o.tracked && o.wrote && o.index == d.index) return o.after;
    return d.look;
  }

  // ---------------------------------------------------------------- store side
  // Lookup of t+3, cover of t+7 and push of t+16, then the slots, sweeper,
  // banks and marks for the next cycle. clear_row is the row of the init
  // clear in this cycle, -1 when none runs.
  void store(int clear_row) {
    bool clear = clear_row >= 0;
    clear_row_ = clear_row;
    Desc& d3 = at(cycle_ - 3);
    int read_bank = -1;
    if (d3.v && d3.tracked) {
      int slot = wbuf_.slot_of(d3.index);
      bool newer = slot >= 0;
      for (int back = 1; back <= 12; ++back) {
        const Desc& o = at(cycle_ - 3 - back);
        if (o.v && o.tracked && o.index == d3.index) newer = true;
      }
      const Desc& o = at(cycle_ - 16);
      if (o.v && o.tracked && o.wrote && o.index == d3.index) newer = true;
      if (!newer) read_bank = static_cast<int>(d3.index % kBanks);
      d3.look = entry_of_bits(slot >= 0 ? wbuf_.entry(slot) : bank_.entry(d3.index));
      if (slot < 0 && discarded_.count(d3.index)) ++discard_looks_;
      discarded_.erase(d3.index);
      d3.mark = marks_.marked(d3.index);
      marked_ += d3.mark;
    }

    Desc& d7 = at(cycle_ - 7);
    if (d7.v && d7.tracked) {
      int pending = 0;
      for (int back = 1; back <= 9; ++back) {
        const Desc& o = at(cycle_ - 7 - back);
        pending += o.v && o.tracked;
      }
      d7.cover = wbuf_.count() + pending <= WbufModel::kDepth - 1;
      uncovered_ += !d7.cover;
    }

    const Desc& d16 = at(cycle_ - 16);
    WbufModel::Push push;
    push.v = d16.v && d16.tracked && d16.wrote;
    push.idx = d16.index;
    push.entry = bits(d16.after);
    push.hit = d16.hit_write;
    int now_ts = static_cast<int>(now_ & kTsMask);
    int64_t look = d3.v && d3.tracked ? static_cast<int64_t>(d3.index) : -1;
    WbufModel::Outcome out = wbuf_.step(read_bank, look, push, clear, now_ts, gap_);
    sweep_.step(clear, now_ts, gap_, read_bank, look, push.v, push.idx, wbuf_, out, bank_);
    for (int i = 0; i < out.drains; ++i) {
      bank_.write(out.drained[i].idx, out.drained[i].entry, 0, false);
    }
    if (clear) {
      for (int b = 0; b < kBanks; ++b) bank_.write(clear_row_ * kBanks + b, 0, 0, false);
    }
    drops_ += out.drop;
    held_back_skips_ += out.skipped;
    expired_drops_ += out.drop && out.expired > 0;
    full_expired_ += out.full && out.expired > 0;
    if (out.replace) {
      ++replaces_;
      discarded_.insert(out.discard_idx);
    }
    model_drop_ = out.drop;
    marks_.snapshot(runs_[cycle_ & (kRing - 1)]);
    marks_.step(now_ts, gap_, clear, out.drop, push.hit, d16.index, key_of(d16.index, d16.after.tag),
                d16.time, d16.after.tag);
  }

  // ---------------------------------------------------------------- early class in t+8
  void request(int64_t t) {
    Desc& d = at(t);
    if (!d.v) return;
    bool dep = false;
    for (int back = 1; back <= 8; ++back) {
      const Desc& o = at(t - back);
      if (o.v && o.tracked && o.index == d.index) dep = true;
    }
    const Entry e = entry_of(t);
    bool same = e.tag == d.tag;
    bool up = (d.snap >> e.path) & 1;
    bool early_start = same ? !fresh(e, d.ts, d.own) || !up : !fresh(e, d.ts, d.gap);
    d.fallback = !d.cover || d.mark;
    d.req = d.tracked && d.cong && !d.window && !dep && early_start && !e.con && !d.fallback;
  }

  // ---------------------------------------------------------------- class in t+15
  void classify(int64_t t, uint64_t mask, uint64_t stand, int hash_path, int hash_kind,
                bool grp_ok, bool found, int sel_path) {
    Desc& d = at(t);
    if (!d.v) return;
    Entry e = entry_of(t);
    bool f = fresh(e, d.ts, d.own);
    bool held = fresh(e, d.ts, d.gap);
    bool tag_hit = e.tag == d.tag;
    bool member = (mask >> e.path) & 1;
    bool up = (stand >> e.path) & 1;
    bool hit = f && tag_hit && member && up;
    bool collision = (!tag_hit && held) || (tag_hit && f && !member);
    bool start = !hit && !collision;
    bool classed = d.tracked && grp_ok;

    // fallback of an uncovered or marked start, by the run of E's key
    if (start && d.fallback) {
      int fb = fallback_class(d, e, member, up, t);
      hit = fb == 1;
      collision = fb == 2;
      start = fb == 0;
      if (classed) {
        ++fallback_counts_[hit ? kEvHit : collision ? kEvCollision : kEvStart];
        count_fallback(d, e, member, up, fb, t);
      }
    }
    if (classed && tag_hit && held && !f) {
      ++own_starts_;
      ++band_own_starts_[d.band];
    }
    if (classed && !tag_hit && held && !fresh(e, d.ts, d.own)) {
      ++other_collisions_;
      ++band_other_collisions_[d.band];
    }
    if (classed && mix_ == GapMix::kBands) {
      ++band_counts_[d.band][hit ? kEvHit : collision ? kEvCollision : kEvStart];
    }
    if (classed && tag_hit && e.valid) {
      edge_fresh_ += age(e, d.ts) == d.own;
      edge_stale_ += age(e, d.ts) == d.own + 1;
    }
    if (classed && !tag_hit && e.valid) {
      edge_held_ += age(e, d.ts) == d.gap;
      edge_other_stale_ += age(e, d.ts) == d.gap + 1;
    }
    if (classed && d.ts <= d.gap) ++wrap_windows_;
    if (classed && e.valid && e.ts > d.ts) {
      ++wrap_entries_;
      wrap_fresh_ += held;
    }
    bool cong_used = start && d.granted && found;
    bool hash_none = hash_kind == kKindNopath;

    if (!grp_ok) {
      d.uplink = 0;
      d.kind = kKindNopath;
    } else if (d.tracked && hit) {
      d.uplink = e.path;
      d.kind = kKindKeep;
    } else if (d.tracked && cong_used) {
      d.uplink = sel_path;
      d.kind = kKindCong;
    } else {
      d.uplink = hash_none ? 0 : hash_path;
      d.kind = hash_kind;
    }

    bool write = classed && d.kind != kKindNopath &&
                 ((hit && (e.ts != d.ts || !e.valid)) || (collision && !e.con) || start);
    if (classed && d.kind != kKindNopath && hit && age(e, d.ts) == 1) ++age1_hits_;
    uint32_t ev = 1u << kEvDecision;
    if (classed && start) ev |= 1u << kEvStart;
    if (classed && hit) ev |= 1u << kEvHit;
    if (classed && collision) ev |= 1u << kEvCollision;
    if (write && start && !cong_used) ev |= 1u << kEvInherited;
    if (d.req && !d.granted) ev |= 1u << kEvTileOvf;
    if (d.kind == kKindNopath) ev |= 1u << kEvNopath;
    if (d.kind == kKindCong) ev |= 1u << kEvCong;
    if (d.kind == kKindRemap) ev |= 1u << kEvRemap;
    d.events = ev;

    d.wrote = write;
    d.hit_write = write && hit;
    if (write) {
      if (start) {
        e.valid = true;
        e.con = false;
        e.inh = !cong_used;
        e.tag = d.tag;
        e.path = d.uplink;
        e.ts = d.ts;
      } else if (hit) {
        e.ts = d.ts;
        e.valid = true;
      } else {
        e.con = true;
      }
    }
    d.after = e;
  }

  // Cases of the fallback, with the run of E's key as the descriptor
  // takes it.
  void count_fallback(const Desc& d, const Entry& e, bool member, bool up, int fb, int64_t t) {
    uint32_t key = key_of(d.index, e.tag);
    const RunState& state = run_state(t);
    bool in_run = state.in_run(key);
    int64_t r = state.age(key, d.time);
    bool own = e.tag == d.tag && member && up;
    bool other = e.tag != d.tag;
    if (in_run && own) {
      if (fb == 1) ++fallback_cases_[kFbRunHit];
      if (fb == 0) ++fallback_cases_[kFbRunStart];
      if (fb == 1 && !e.valid) ++fallback_cases_[kFbInvalid];
    }
    if (in_run && other) {
      if (fb == 2 && !fresh(e, d.ts, d.gap)) ++fallback_cases_[kFbRunCollision];
      if (fb == 0) ++fallback_cases_[kFbRunOther];
    }
    if (!d.mark && own && e.valid && age(e, d.ts) > d.own) ++fallback_cases_[kFbStaleUncover];
    if (d.mark && !in_run && own && e.valid && age(e, d.ts) > d.own) ++fallback_cases_[kFbMarkOnly];
    int64_t writer = static_cast<int64_t>(d.index) << 17 | e.tag;
    bool by_run = fb == 1 || (fb == 2 && !fresh(e, d.ts, d.gap));
    if (in_run && by_run && state.writer[key] != writer) ++fallback_cases_[kFbSharedKey];
    if (in_run && r > kTsMask) ++fallback_cases_[kFbLongAge];
  }

  // The lane's write at s16 against the class of section 5.4, dropped or not.
  void check_write() {
    const Desc& d = at(cycle_ - 16);
    bool want = d.v && d.tracked && d.wrote;
    bool got = dut_->lane_wr_v_s16;
    if (got != want) {
      error("lane_wr_v_s16", cycle_ - 16, got, want);
      return;
    }
    if (!want) return;
    ++write_checks_;
    if (dut_->lane_wr_hit_s16 != d.hit_write) {
      error("lane_wr_hit_s16", cycle_ - 16, dut_->lane_wr_hit_s16, d.hit_write);
    }
    if (dut_->lane_wr_entry_s16 != bits(d.after)) {
      error("lane_wr_entry_s16", cycle_ - 16, dut_->lane_wr_entry_s16, bits(d.after));
    }
    if (dut_->lane_wr_ts_s16 != d.ts) {
      error("lane_wr_ts_s16", cycle_ - 16, dut_->lane_wr_ts_s16, d.ts);
    }
  }

  // Mark of t+3, as the store hands it to the lane at s8, and the store's
  // WB_DROP for the push of the last cycle. The run flag and run age are
  // checked when no descriptor of t-13 to t-1 has the index, so that the
  // entry that s8 hands out is E, the one that the lookup found.
  void check_mark() {
    bool got_drop = (dut_->flt_events >> kFevDrop) & 1;
    if (got_drop != model_drop_) error("WB_DROP", cycle_ - 17, got_drop, model_drop_);
    ++drop_checks_;
    int64_t t = cycle_ - 8;
    const Desc& d = at(t);
    if (!d.v || !d.tracked) return;
    if (dut_->flt_mark_s8 != d.mark) error("flt_mark_s8", t, dut_->flt_mark_s8, d.mark);
    for (int back = 1; back <= 13; ++back) {
      const Desc& o = at(t - back);
      if (o.v && o.tracked && o.index == d.index) return;
    }
    uint32_t key = key_of(d.index, d.look.tag);
    const RunState& state = run_state(t);
    bool in_run = state.in_run(key);
    int64_t r = state.age(key, d.time);
    int want_age = static_cast<int>(r < kRunAgeMax ? r : kRunAgeMax);
    ++run_port_checks_;
    if (dut_->flt_run_s8 != in_run) error("flt_run_s8", t, dut_->flt_run_s8, in_run);
    if (in_run) {
      ++run_port_runs_;
      if (dut_->flt_run_age_s8 != want_age) {
        error("flt_run_age_s8", t, dut_->flt_run_age_s8, want_age);
      }
    }
  }

  // ---------------------------------------------------------------- one cycle
  void step(bool traffic, int clear_row) {
    // time, gap and status of this cycle
    if (traffic && ++quantum_count_ >= quantum_) {
      quantum_count_ = 0;
      ++now_;
    }
    if (traffic && !steady_ && coin(0.02)) gap_ = draw_gap();
    if (!steady_ && coin(0.01)) snap_ ^= 1ull << (rng_() % 64);

    dut_->age_now_q = now_ & kTsMask;
    dut_->csr_gap = gap_;
    dut_->age_init_busy = !traffic;
    dut_->age_clr_en = clear_row >= 0;
    dut_->age_clr_row = clear_row >= 0 ? clear_row : 0;
    dut_->uplink_up = snap_;
    dut_->csr_admin_down = 0;

    // descriptor of this cycle
    new_descriptor(traffic);
    const Desc& d0 = at(cycle_);
    dut_->desc_valid = d0.v;
    dut_->csr_cong_en = d0.cong;
    dut_->age_window = d0.window;
    dut_->desc_group = rng_() & 0xFF;
    dut_->desc_leaf = rng_() & 0x3FF;
    dut_->desc_len = rng_() & 0x3FFF;

    // snapshot taken in t+7, hashes in t+3
    at(cycle_ - 7).snap = snap_;
    const Desc& d3 = at(cycle_ - 3);
    dut_->hash_h0_s3 = d3.v ? d3.h0 : rng_();
    dut_->hash_h1_s3 = d3.v ? d3.h1 : rng_();
    if (d3.v || mix_ == GapMix::kOff) {
      dut_->gap_use_s3 = d3.use;
      dut_->gap_value_s3 = d3.value;
    } else {
      dut_->gap_use_s3 = rng_() & 1;
      dut_->gap_value_s3 = rng_() & kTsMask;
    }

    // grant in t+9 for the request of t+8
    Desc& d9 = at(cycle_ - 9);
    bool req9 = dut_->lane_tile_req_s9;
    if (req9 != (d9.v && d9.req)) error("lane_tile_req_s9", cycle_ - 9, req9, d9.v && d9.req);
    bool grant = req9 && coin(0.7);
    dut_->sel_grant_s9 = grant;
    d9.granted = d9.v && d9.req && grant;
    d9.tile = grant;

    // group state and tile result in t+15
    uint64_t mask = (static_cast<uint64_t>(rng_()) << 32) | rng_();
    mask |= (static_cast<uint64_t>(rng_()) << 32) | rng_();
    uint64_t live = mask & snap_;
    if (coin(0.1)) live &= ~(1ull << (rng_() % 64));
    int hash_path = rng_() % 64;
    int hash_kind = coin(0.05) ? kKindNopath : (coin(0.2) ? kKindRemap : kKindHash);
    bool grp_ok = !coin(0.03);
    const Desc& d15 = at(cycle_ - 15);
    bool found = d15.tile && coin(0.8);
    if (steady_) {
      mask = ~0ull;
      live = snap_;
      hash_kind = kKindHash;
      grp_ok = true;
    }
    int sel_path = rng_() % 64;
    dut_->chg_mask_s15 = mask;
    // The standing vector is the live one, less an uplink now and then.
    uint64_t walk_vec = live;
    if (!steady_ && coin(0.1)) walk_vec &= ~(1ull << (rng_() % 64));
    if (hash_kind == kKindRemap && walk_vec == 0) walk_vec = 1ull << hash_path;
    int take_path = hash_kind == kKindRemap ? walk_from(hash_path, walk_vec) : hash_path;
    dut_->chg_hash_path_s15 = hash_none_path(hash_kind, hash_path);
    dut_->chg_hash_kind_s15 = hash_kind;
    dut_->chg_walk_s15 = walk_vec;
    dut_->chg_grp_ok_s15 = grp_ok;
    dut_->sel_found_s15 = found;
    dut_->sel_path_s15 = sel_path;

    // decisions of the descriptor classified last cycle
    check_decision(at(cycle_ - kLatency), cycle_ - kLatency);
    check_mark();

    // model: requests of t+8 see the table before this cycle's class
    request(cycle_ - 8);
    classify(cycle_ - 15, mask, walk_vec, hash_none_path(hash_kind, take_path), hash_kind, grp_ok,
             found, sel_path);
    store(clear_row);

    // clock edge
    dut_->eval();
    check_write();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
  }

  static int hash_none_path(int kind, int path) { return kind == kKindNopath ? 0 : path; }

  // lowest uplink of the vector at or above the start, else its lowest
  static int walk_from(int start, uint64_t vec) {
    for (int m = start; m < 64; ++m)
      if ((vec >> m) & 1) return m;
    for (int m = 0; m < start; ++m)
      if ((vec >> m) & 1) return m;
    return 0;
  }

  void check_decision(const Desc& d, int64_t t) {
    bool v = dut_->dec_valid;
    if (v != d.v) {
      error("dec_valid", t, v, d.v);
      return;
    }
    uint32_t ev = dut_->lane_events;
    if (!d.v) {
      if (ev != 0) error("lane_events without a decision", t, ev, 0);
      return;
    }
    if (d.expect != kNoClass) {
      ++directed_checks_;
      if (!((d.events >> d.expect) & 1)) {
        ++directed_errors_;
        error("directed case, model events against the planned class", t, d.events,
              1u << d.expect);
      }
      if (dut_->dec_kind != d.kind || ev != d.events) {
        ++directed_misses_;
        std::printf("directed case of cycle %lld, index %u, timestamp %d: kind %d events %x, "
                    "planned kind %d events %x\n",
                    static_cast<long long>(t), d.index, d.ts, dut_->dec_kind, ev, d.kind,
                    d.events);
      }
    }
    if (dut_->dec_uplink != d.uplink) error("dec_uplink", t, dut_->dec_uplink, d.uplink);
    if (dut_->dec_kind != d.kind) error("dec_kind", t, dut_->dec_kind, d.kind);
    if (ev != d.events) error("lane_events", t, ev, d.events);
    for (int b = 0; b < 9; ++b) counts_[b] += (d.events >> b) & 1;
    const int spacing[3] = {1, 2, 9};
    for (int i = 0; i < 3; ++i) {
      const Desc& prev = at(t - spacing[i]);
      if (prev.v && prev.index == d.index) ++forwards_[i];
    }
  }

  std::unique_ptr<Vasl_lane_flt_pair> dut_;
  std::mt19937 rng_;
  GapMix mix_;
  BankModel bank_{kEntries};
  SweepModel sweep_{kRows};
  RunState runs_[kRing];
  int clear_row_ = -1;
  int held_back_skips_ = 0;
  int run_port_checks_ = 0;
  int run_port_runs_ = 0;
  std::set<uint32_t> discarded_;
  WbufModel wbuf_;
  MarkModel marks_;
  std::vector<std::pair<uint32_t, uint32_t>> flows_;
  size_t next_flow_ = 0;
  std::vector<std::pair<uint32_t, uint32_t>> cold_;
  double cold_rate_ = 0.0;
  std::deque<Planned> script_;
  bool steady_ = false;
  int steady_value_ = 0;
  int directed_checks_ = 0;
  int directed_errors_ = 0;
  int directed_misses_ = 0;
  int drops_ = 0;
  bool model_drop_ = false;
  int expired_drops_ = 0;
  int replaces_ = 0;
  int full_expired_ = 0;
  int discard_looks_ = 0;
  int drop_checks_ = 0;
  int uncovered_ = 0;
  int marked_ = 0;
  int fallback_counts_[9] = {};
  int fallback_cases_[kFbCases] = {};
  int age1_hits_ = 0;
  int edge_fresh_ = 0;
  int edge_stale_ = 0;
  int edge_held_ = 0;
  int edge_other_stale_ = 0;
  int write_checks_ = 0;
  int wrap_windows_ = 0;
  int wrap_entries_ = 0;
  int wrap_fresh_ = 0;
  Desc ring_[kRing];
  uint32_t hot_[8];
  uint32_t hot_tag_[8][2];

  int64_t cycle_ = 0;
  int64_t now_ = 0;
  int quantum_count_ = 0;
  int quantum_ = 8;
  int gap_ = 4;
  int max_gap_ = 8;
  double rate_ = 0.0;
  uint64_t snap_ = ~0ull;

  int errors_ = 0;
  std::map<std::string, int> error_kinds_;
  int counts_[9] = {};
  int forwards_[3] = {};
  int own_starts_ = 0;
  int other_collisions_ = 0;
  int band_counts_[kBands][9] = {};
  int band_own_starts_[kBands] = {};
  int band_other_collisions_[kBands] = {};
};

// ---------------------------------------------------------------- summaries
static void print_counts(const Bench& bench) {
  std::printf("cycles %lld, starts %d, hits %d, collisions %d, inherited %d\n",
              static_cast<long long>(bench.cycle()), bench.count(kEvStart), bench.count(kEvHit),
              bench.count(kEvCollision), bench.count(kEvInherited));
  std::printf("congestion %d, tile overflows %d\n", bench.count(kEvCong), bench.count(kEvTileOvf));
  std::printf("same index at spacing 1, 2 and 9: %d, %d, %d\n", bench.forwards(0), bench.forwards(1),
              bench.forwards(2));
  std::printf("hits one quantum old %d, own flow at G %d and at G + 1 %d, other flow at GAP %d and "
              "at GAP + 1 %d\n",
              bench.age1_hits(), bench.edge_fresh(), bench.edge_stale(), bench.edge_held(),
              bench.edge_other_stale());
  std::printf("lane writes checked %d, WB_DROP checked in %d cycles\n", bench.write_checks(),
              bench.drop_checks());
}

static void print_wrap(const Bench& bench) {
  std::printf("windows below 0 %d, entries stamped before the wrap %d, of them held %d\n",
              bench.wrap_windows(), bench.wrap_entries(), bench.wrap_fresh());
}

static bool wrap_mix(const Bench& bench) {
  return bench.wrap_windows() > 50 && bench.wrap_entries() > 50 && bench.wrap_fresh() > 20;
}

// ---------------------------------------------------------------- fallback summary
static void print_fallback(const Bench& bench) {
  std::printf("one bank: %d drops, %d uncovered, %d marked lookups, fallback starts %d, hits %d, "
              "collisions %d\n",
              bench.drops(), bench.uncovered(), bench.marked(), bench.fallback_count(kEvStart),
              bench.fallback_count(kEvHit), bench.fallback_count(kEvCollision));
  std::printf("write buffer: %d hit drops, %d other drops (%d beside an expired slot), %d "
              "cycles full with an expired slot, %d expired slots replaced, %d hit pushes past a "
              "slot held back by a lookup in flight, %d lookups of a discarded index\n",
              bench.hit_drops(), bench.marks().start_drops(), bench.expired_drops(),
              bench.full_expired(), bench.replaces(), bench.held_back_skips(),
              bench.discard_looks());
  std::printf("runs: %d keys put in a run, %d kept by a later hit drop, %d of them by another "
              "flow; run flag checked at s8 %d times, %d in a run\n",
              bench.marks().run_starts(), bench.marks().run_keeps(), bench.marks().run_shared(),
              bench.run_port_checks(), bench.run_port_runs());
  std::printf("key in a run: own flow kept %d (%d with E.valid clear), own flow past G %d, "
              "other flow held %d, other flow past GAP %d, r of 4096 or more %d\n",
              bench.fallback_case(kFbRunHit), bench.fallback_case(kFbInvalid),
              bench.fallback_case(kFbRunStart), bench.fallback_case(kFbRunCollision),
              bench.fallback_case(kFbRunOther), bench.fallback_case(kFbLongAge));
  std::printf("uncovered and not marked, own flow past G %d; marked with its key in no run, own "
              "flow past G %d; kept or held by another flow's run %d\n",
              bench.fallback_case(kFbStaleUncover), bench.fallback_case(kFbMarkOnly),
              bench.fallback_case(kFbSharedKey));
}

// Random one-bank traffic reaches every case of the fallback that does not
// need a run of more than 4,096 quanta, and fills the write buffer with
// expired slots that hit writes take.
static bool fallback_mix(const Bench& bench) {
  print_fallback(bench);
  return bench.drops() > 0 && bench.uncovered() > 0 && bench.marked() > 0 &&
         bench.hit_drops() > 0 && bench.expired_drops() > 0 && bench.full_expired() > 0 &&
         bench.replaces() > 0 && bench.discard_looks() > 0 &&
         bench.fallback_case(kFbMarkOnly) > 0 && bench.fallback_count(kEvHit) > 0 &&
         bench.fallback_count(kEvStart) > 0 && bench.marks().run_keeps() > 0 &&
         bench.fallback_case(kFbRunHit) > 0 && bench.fallback_case(kFbRunStart) > 0 &&
         bench.fallback_case(kFbRunCollision) > 0 && bench.fallback_case(kFbRunOther) > 0 &&
         bench.fallback_case(kFbStaleUncover) > 0 && bench.run_port_runs() > 0;
}

static bool release_mix(const Bench& bench) {
  return bench.count(kEvHit) > 100 && bench.count(kEvStart) > 100 &&
         bench.count(kEvCollision) > 20 && bench.count(kEvCong) > 20 && bench.forwards(0) > 100 &&
         bench.forwards(1) > 20 && bench.forwards(2) > 20 && bench.age1_hits() > 100 &&
         bench.edge_fresh() > 20 && bench.edge_stale() > 20 && bench.edge_held() > 20 &&
         bench.edge_other_stale() > 20;
}

// ---------------------------------------------------------------- timestamp wrap
// Quanta from a clear to the wrap: halfway through the second phase of a
// series, and halfway through the first phase of one bank.
static const int kWrapSecondPhase = 4000 / 8 + 4000 / 4 / 2;
static const int kWrapBankPhase = 2000 / 8 / 2;

// ---------------------------------------------------------------- run cases
// Directed cases of the fallback, eight cycles a quantum and G 10. A burst
// of 40 flows of bank 2 fills the write buffer, and the writes of positions
// 16 to 27 are dropped. The flows under test sit at positions 16 to 27, and
// are sent alone a few quanta before their first burst, so that they are
// hits in it and their dropped hit writes put their keys in a run. The other
// positions hold the same flows in every burst of a case. Bursts start nine
// quanta apart or more, so that the buffer is empty at each, and a flow
// sent alone between them reads its bank after the buffer has drained.
// Every flow of a case has its own run key unless the case shares one.
static const int kRunGap = 60;
static const int kRunWideGap = 3000;
static const int kRunG = 10;
static const int kRunQuantum = 8;
static const int kRunWrap = 1000;
static const int kBurstLen = 40;
static const int kBurstEvery = 9;
static const int kLongBursts = 470;

static uint32_t index_of(int bank, int row) { return static_cast<uint32_t>(row * kBanks + bank); }

class RunCases {
 public:
  RunCases(Bench& bench, uint32_t seed) : bench_(bench), rng_(seed ^ 0x3A5Cu) {}

  bool run() {
    int checks_before = bench_.directed_checks();
    int errors_before = bench_.directed_errors();
    bool edges = edges_case();
    bool keys = keys_case();
    bool long_run = long_case();
    bool swept = swept_case();
    bool true_age = true_age_case();
    int checks = bench_.directed_checks() - checks_before;
    int errors = bench_.directed_errors() - errors_before;
    std::printf("run cases: edges %d, keys %d, long run %d, cleared entry %d, true age %d, %d "
                "directed decisions of %d, %d against the plan, %d of the design against the "
                "model\n",
                edges, keys, long_run, swept, true_age, checks, planned_, errors,
                bench_.directed_misses());
    return edges && keys && long_run && swept && true_age && checks == planned_ && errors == 0;
  }

 private:
  // ---------------------------------------------------------------- flows
  // A new row of a bank, or of one mark bit when mark >= 0, from rows low
  // to high.
  uint32_t new_index(int bank, int mark = -1, int low = 0, int high = kRows - 1) {
    uint32_t index = 0;
    do {
      int row = low + static_cast<int>(rng_() % (high + 1 - low));
      if (mark >= 0) row = (row & ~255) | mark;
      index = index_of(bank, row);
    } while (used_.count(index));
    used_.insert(index);
    return index;
  }

  // A tag whose run key no other flow of the case has, or the given key.
  uint32_t new_tag(uint32_t index, int key = -1) {
    uint32_t tag = rng_() & kTagMask;
    for (;;) {
      uint32_t k = Bench::key_of(index, tag);
      if (key >= 0 ? k == static_cast<uint32_t>(key) : keys_.count(k) == 0) break;
      tag = (tag + 1) & kTagMask;
    }
    keys_.insert(Bench::key_of(index, tag));
    return tag;
  }

  Planned flow(int bank, int mark = -1, int key = -1, int low = 0, int high = kRows - 1) {
    Planned p;
    p.index = new_index(bank, mark, low, high);
    p.tag = new_tag(p.index, key);
    return p;
  }

  Planned as(Planned p, int expect) {
    p.expect = expect;
    planned_ += expect != kNoClass;
    return p;
  }

  // A new case: an init, the gap, and the flows of a burst.
  void begin(int gap) {
    bench_.clear(kRunWrap);
    bench_.steady(gap, kRunG, kRunQuantum);
    used_.clear();
    keys_.clear();
    burst_.clear();
    for (int i = 0; i < kBurstLen; ++i) burst_.push_back(flow(2));
    s_ = bench_.now() + 40;
  }

  // Descriptors sent at a quantum relative to s, from its first cycle on.
  void send_at(int64_t when, const std::vector<Planned>& list) {
    bench_.wait_until(s_ + when);
    bench_.send(list);
  }

  // The burst with flows under test at their positions, planned as hits.
  void burst_at(int64_t when, const std::vector<std::pair<int, Planned>>& under_test) {
    std::vector<Planned> list = burst_;
    for (const auto& u : under_test) list[u.first] = u.second;
    send_at(when, list);
  }

  // Run time of a flow's key relative to s, -1 when the key is in no run.
  int64_t run_at(const Planned& p) const {
    uint32_t key = Bench::key_of(p.index, p.tag);
    if (!bench_.marks().in_run(key)) return -1;
    return bench_.marks().run_time(key) - s_;
  }

  // ---------------------------------------------------------------- cases
  // GAP 60. F1 to F4 are hits in the burst at s + 25, and their dropped
  // writes put their keys in a run from s + 27. F1 at r = G keeps its path
  // and F2 at r = G + 1 starts, both with entries past G. O3 and O4, under
  // other tags at the indices of F3 and F4, find entries past GAP and
  // collide at r = GAP and start at r = GAP + 1.
  bool edges_case() {
    begin(kRunGap);
    Planned f[4];
    for (auto& x : f) x = flow(2);
    send_at(20, {as(f[0], kEvStart), as(f[1], kEvStart), as(f[2], kEvStart), as(f[3], kEvStart)});
    burst_at(25, {{18, as(f[0], kEvHit)}, {19, as(f[1], kEvHit)}, {20, as(f[2], kEvHit)},
                  {21, as(f[3], kEvHit)}});
    int64_t d = run_at(f[0]);
    bool ok = d == 27 && run_at(f[1]) == d && run_at(f[2]) == d && run_at(f[3]) == d;
    Planned o3 = f[2];
    o3.tag = new_tag(o3.index);
    Planned o4 = f[3];
    o4.tag = new_tag(o4.index);
    send_at(d + kRunG, {as(f[0], kEvHit)});
    send_at(d + kRunG + 1, {as(f[1], kEvStart)});
    send_at(d + kRunGap, {as(o3, kEvCollision)});
    send_at(d + kRunGap + 1, {as(o4, kEvStart)});
    bench_.idle(kLatency + 4);
    return ok;
  }

  // GAP 60. Q of bank 2 on mark bit m is a hit in the bursts at s + 25 and
  // s + 34, and its dropped writes put its key in a run with the time
  // s + 36. P, on bit m of bank 5 with another key and stored at s + 20, is
  // marked at s + 43 with its key in no run and starts. S, on bit m of bank 6
  // with Q's key and stored at s + 0, is kept at s + 44 by Q's run. O5, at
  // the index of S2 on bit m of bank 7 with Q's key and stored at s - 30,
  // finds that entry past GAP at s + 45 and collides through Q's run.
  bool keys_case() {
    begin(kRunGap);
    Planned q = flow(2);
    int m = static_cast<int>((q.index / kBanks) & 255);
    uint32_t key = Bench::key_of(q.index, q.tag);
    Planned p = flow(5, m);
    Planned s = flow(6, m, static_cast<int>(key));
    Planned s2 = flow(7, m, static_cast<int>(key));
    Planned o5 = s2;
    o5.tag = new_tag(o5.index);
    send_at(-30, {as(s2, kEvStart)});
    send_at(0, {as(s, kEvStart)});
    send_at(20, {as(q, kEvStart), as(p, kEvStart)});
    burst_at(25, {{22, as(q, kEvHit)}});
    burst_at(34, {{22, as(q, kEvHit)}});
    bool ok = run_at(q) == 36;
    send_at(43, {as(p, kEvStart)});
    send_at(44, {as(s, kEvHit)});
    send_at(45, {as(o5, kEvCollision)});
    bench_.idle(kLatency + 4);
    return ok;
  }

  // GAP 60. L1 is a hit in 470 bursts nine quanta apart, 4,230 quanta,
  // with every hit write dropped, so that its entry passes the clear age
  // and its timestamp wraps. Bank 2's sweep writes wait across the next
  // burst and are cancelled by L1's lookup in it, so the entry stays valid.
  // G then falls to 9 for two bursts, where L1 keeps its path at r = 9, and
  // to 8, where L1 starts.
  bool long_case() {
    begin(kRunGap);
    Planned l1 = flow(2);
    send_at(20, {as(l1, kEvStart)});
    int64_t first = -1;
    bool in_run = true;
    int64_t at = 25;
    for (int k = 0; k < kLongBursts; ++k, at += kBurstEvery) {
      burst_at(at, {{20, as(l1, kEvHit)}});
      if (k == 0) first = run_at(l1);
      in_run = in_run && run_at(l1) == at + 2;
    }
    int64_t length = at - kBurstEvery + 2 - first;
    bench_.steady(kRunGap, kRunG - 1, kRunQuantum);
    for (int k = 0; k < 2; ++k, at += kBurstEvery) burst_at(at, {{20, as(l1, kEvHit)}});
    bench_.steady(kRunGap, kRunG - 2, kRunQuantum);
    burst_at(at, {{20, as(l1, kEvStart)}});
    bench_.idle(kLatency + 4);
    std::printf("long run: %lld quanta from the first dropped hit write to the last, key in a run "
                "at every burst %d\n",
                static_cast<long long>(length), in_run);
    return in_run && length > kTsMask + 1;
  }

  // GAP and G 3000, so that A is 3000 and one drop keeps a key in a run for
  // more than A. The roll-overs fall at s + 2961 and s + 5962. V is stored
  // at s + 0 and is a hit in the burst at s + 2962, 2,964 quanta old, and
  // its dropped write puts its key in a run from s + 2964. The idle lane
  // lets the sweeper clear V's entry past A. At s + 4096, where E.ts equals
  // T, V is kept by the run at r = 1132 with E.valid clear, so its hit
  // writes and sets E.valid again.
  bool swept_case() {
    begin(kRunWideGap);
    bench_.steady(kRunWideGap, kRunWideGap, kRunQuantum);
    Planned v = flow(2);
    int invalid_before = bench_.fallback_case(kFbInvalid);
    send_at(0, {as(v, kEvStart)});
    burst_at(2962, {{20, as(v, kEvHit)}});
    bool ok = run_at(v) == 2964;
    bench_.wait_until(s_ + kTsMask);
    ok = ok && !bench_.bank_valid(v.index);
    send_at(kTsMask + 1, {as(v, kEvHit)});
    bench_.idle(kLatency + 4);
    ok = ok && bench_.bank_valid(v.index) && bench_.fallback_case(kFbInvalid) == invalid_before + 1;
    bench_.steady(kRunWideGap, kRunG, kRunQuantum);
    return ok;
  }



  // GAP 3000. F6 and F7 are hits in the burst at s + 25, and their keys
  // stay in a run until the second roll-over, past s + 5,900. Their entries
  // are cleared at the clear age. At r = 4098, 2 modulo 4096, F6 starts and
  // O7, under another tag at the index of F7, starts too.
  bool true_age_case() {
    begin(kRunWideGap);
    Planned f6 = flow(2);
    Planned f7 = flow(2);
    Planned o7 = f7;
    o7.tag = new_tag(o7.index);
    send_at(20, {as(f6, kEvStart), as(f7, kEvStart)});
    burst_at(25, {{20, as(f6, kEvHit)}, {21, as(f7, kEvHit)}});
    int64_t d = run_at(f6);
    bool ok = d == 27 && run_at(f7) == d;
    int long_before = bench_.fallback_case(kFbLongAge);
    send_at(d + kTsMask + 3, {as(f6, kEvStart)});
    send_at(d + kTsMask + 4, {as(o7, kEvStart)});
    bench_.idle(kLatency + 4);
    return ok && bench_.fallback_case(kFbLongAge) - long_before == 2;
  }

  Bench& bench_;
  std::mt19937 rng_;
  std::set<uint32_t> used_;
  std::set<uint32_t> keys_;
  std::vector<Planned> burst_;
  int64_t s_ = 0;
  int planned_ = 0;
};

// ---------------------------------------------------------------- expired slots
// A hit write takes an expired slot of a full buffer, with GAP 20, G 10 and
// eight cycles a quantum. A and F share a mark bit in bank 2. A is stored 12
// quanta and F 3 quanta before the script, which sends one descriptor a
// cycle: A starts again into slot 0 and 15 new flows fill the others, then
// new flows of bank 2 keep the bank read, so no slot drains and their start
// writes are dropped. F's hit write of q4 is dropped and puts F's key in a
// run, and the run keeps F's entry at q14, whose hit write is dropped too.
// At q24 the slots are 24 quanta old and expired, and no lookup of A is in
// flight, so F's hit write takes slot 0 and A's slot entry of q0 is
// discarded. A at q27 then reads its entry of q-12, 39 quanta old, and
// starts, since its own key is in no run. F at q28 hits its new entry.
static const int kSlotGap = 20;

static bool expiry_case(Bench& bench, uint32_t seed) {
  std::mt19937 rng(seed ^ 0x51A7u);
  std::vector<int> rows;
  auto new_row = [&]() {
    int row = 0;
    do {
      row = static_cast<int>(rng() % 2048);
    } while (std::find(rows.begin(), rows.end(), row) != rows.end() ||
             std::find(rows.begin(), rows.end(), row ^ 256) != rows.end());
    rows.push_back(row);
    return row;
  };
  int f_row = new_row();
  rows.push_back(f_row ^ 256);
  auto planned = [&](int row, int expect) {
    Planned p;
    p.index = index_of(2, row);
    p.tag = rng() & kTagMask;
    p.expect = expect;
    return p;
  };
  Planned a = planned(f_row ^ 256, kNoClass);
  Planned f = planned(f_row, kNoClass);
  while (Bench::key_of(a.index, a.tag) == Bench::key_of(f.index, f.tag)) a.tag = rng() & kTagMask;
  auto as = [](Planned p, int expect) {
    p.expect = expect;
    return p;
  };

  bench.clear(kRunWrap);
  bench.steady(kSlotGap, kRunG, kRunQuantum);
  int checks_before = bench.directed_checks();
  int64_t q0 = bench.now() + 20;
  bench.wait_until(q0 - 12);
  bench.send({as(a, kEvStart)});
  bench.wait_until(q0 - 3);
  bench.send({as(f, kEvStart)});

  std::vector<Planned> script;
  script.push_back(as(a, kEvStart));
  while (script.size() < 225) script.push_back(planned(new_row(), kNoClass));
  script[32] = as(f, kEvHit);
  script[112] = as(f, kEvHit);
  script[192] = as(f, kEvHit);
  script[216] = as(a, kEvStart);
  script[224] = as(f, kEvHit);
  int replaces_before = bench.replaces();
  int expired_before = bench.expired_drops();
  int hit_drops_before = bench.hit_drops();
  int discards_before = bench.discard_looks();
  bench.wait_until(q0);
  bench.send(script);
  bench.idle(kLatency + 4);

  int checks = bench.directed_checks() - checks_before;
  int replaces = bench.replaces() - replaces_before;
  int expired = bench.expired_drops() - expired_before;
  int hit_drops = bench.hit_drops() - hit_drops_before;
  int discards = bench.discard_looks() - discards_before;
  std::printf("expired slots: %d replaced, %d drops beside them, %d hit drops, %d lookups of the "
              "discarded index, %d directed decisions, %d against the plan, %d of the design "
              "against the model\n",
              replaces, expired, hit_drops, discards, checks, bench.directed_errors(),
              bench.directed_misses());
  return replaces == 1 && expired > 0 && hit_drops == 2 && discards == 1 && checks == 8 &&
         bench.directed_errors() == 0;
}

// ---------------------------------------------------------------- lane_flt
// The release 1.1 phases with the adaptive inputs low, then an init and the
// same phases with every descriptor in one band of the adaptive value.
// Every series crosses the timestamp wrap. No entry grows older than 2,047
// quanta after a clear, so none ages into the sweeper's clear.
static bool run_flt(Bench& bench, uint32_t seed) {
  bench.run(4000, 0.9, 8, 8, GapMix::kOff);
  bench.run(4000, 0.6, 4, 20, GapMix::kOff);
  bench.run(4000, 1.0, 16, 2, GapMix::kOff);
  bench.idle(kLatency + 4);
  print_counts(bench);
  bool mix = release_mix(bench);

  bench.clear(kWrapSecondPhase);
  bench.run(4000, 0.9, 8, 8, GapMix::kBands);
  bench.run(4000, 0.6, 4, 20, GapMix::kBands);
  bench.run(4000, 1.0, 16, 2, GapMix::kBands);
  bench.idle(kLatency + 4);
  for (int b = 0; b < kBands; ++b) {
    std::printf("adaptive value %-12s starts %d, hits %d, collisions %d, own flow held but past "
                "G %d, other flow inside GAP past G %d\n",
                kBandName[b], bench.band_count(b, kEvStart), bench.band_count(b, kEvHit),
                bench.band_count(b, kEvCollision), bench.band_own_starts(b),
                bench.band_other_collisions(b));
    mix = mix && bench.band_count(b, kEvStart) > 100 && bench.band_count(b, kEvHit) > 100 &&
          bench.band_count(b, kEvCollision) > 50;
  }
  mix = mix && bench.band_own_starts(kBandBelow) > 20 && bench.band_other_collisions(kBandBelow) > 20;

  // Flows of one bank back to back, 40 of bank 2 at full rate and 60 of
  // bank 5 at 14 in 15 cycles, each sent again and again, then 60 of bank 3,
  // a quarter of them sharing a row, with gaps near the 7.5 quanta between
  // two packets of a flow, and 40 of bank 6 among rare pairs of flows on
  // other rows of their mark bits.
  bench.clear(kWrapBankPhase);
  bench.set_bank_flows(40, 2);
  bench.run(2000, 1.0, 8, 40, GapMix::kOff);
  bench.set_bank_flows(60, 5);
  bench.run(2000, 14.0 / 15.0, 8, 40, GapMix::kOff);
  bench.set_bank_flows(60, 3, 4);
  bench.run(2000, 1.0, 8, 6, GapMix::kOff);
  bench.set_bank_flows(40, 6);
  bench.add_cold_flows(20, 0.05);
  bench.run(4000, 1.0, 8, 40, GapMix::kOff);
  bench.clear_bank_flows();
  bench.idle(kLatency + 4);
  mix = mix && fallback_mix(bench);
  print_wrap(bench);
  mix = mix && wrap_mix(bench);

  bool marks = RunCases(bench, seed).run();
  bool slots = expiry_case(bench, seed);
  print_fallback(bench);
  return mix && marks && slots;
}

// ---------------------------------------------------------------- lane_gap
// The same phases with a free adaptive value for 70% of descriptors.
static bool run_gap(Bench& bench) {
  bench.run(4000, 0.9, 8, 8, GapMix::kFree);
  bench.run(4000, 0.6, 4, 20, GapMix::kFree);
  bench.run(4000, 1.0, 16, 2, GapMix::kFree);
  bench.idle(kLatency + 4);
  print_counts(bench);
  std::printf("own flow held but past its own gap %d, other flow inside GAP past the own gap %d\n",
              bench.own_starts(), bench.other_collisions());
  print_wrap(bench);
  bool mix = release_mix(bench) && bench.own_starts() > 20 && bench.other_collisions() > 20;

  // flows of one bank, so that the fallback limits take the own gap
  bench.clear(kWrapBankPhase);
  bench.set_bank_flows(40, 2);
  bench.run(2000, 1.0, 8, 40, GapMix::kFree);
  bench.set_bank_flows(60, 5);
  bench.run(2000, 14.0 / 15.0, 8, 40, GapMix::kFree);
  bench.set_bank_flows(60, 3, 4);
  bench.run(2000, 1.0, 8, 6, GapMix::kFree);
  bench.set_bank_flows(40, 6);
  bench.add_cold_flows(20, 0.05);
  bench.run(4000, 1.0, 8, 40, GapMix::kFree);
  bench.clear_bank_flows();
  bench.idle(kLatency + 4);
  return mix && fallback_mix(bench);
}

// ---------------------------------------------------------------- main
int main(int argc, char** argv) {
  // Line buffered, so that the errors before an assertion stop reach the log.
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = static_cast<uint32_t>(std::strtoul(arg + 6, nullptr, 10));
  arg = Verilated::commandArgsPlusMatch("mode=");
  const std::string mode = arg && *arg ? std::string(arg + 6) : std::string();
  if (mode != "flt" && mode != "gap") {
    std::printf("TEST FAIL lane (no mode, +mode=flt or +mode=gap)\n");
    return 1;
  }
  const std::string name = "lane_" + mode;

  int errors = 0;
  bool mix = false;
  {
    Bench bench(seed, mode == "flt" ? GapMix::kOff : GapMix::kFree);
    bench.reset();
    bench.clear(kWrapSecondPhase);
    mix = mode == "flt" ? run_flt(bench, seed) : run_gap(bench);
    errors = bench.errors();
    bench.print_errors();
  }

  if (!mix) std::printf("ERROR traffic mix too thin\n");
  if (errors == 0 && mix) {
    std::printf("TEST PASS %s\n", name.c_str());
    return 0;
  }
  std::printf("TEST FAIL %s (%d errors)\n", name.c_str(), errors);
  return 1;
}
