// ============================================================================
// flt_wbuf_model.h : write buffer, marks, runs and sweeper of one lane
// ============================================================================
#pragma once

#include <cstdint>
#include <set>
#include <vector>

static const int kModelTsMod = 4096;
static const int kModelClearMin = 2047;
static const int kModelValidBit = 37;

inline int entry_ts(uint64_t ent) { return static_cast<int>(ent & (kModelTsMod - 1)); }

// ---------------------------------------------------------------- write buffer
// Slots of one lane by the push, expiry, drain and clear rules of the write
// buffer. Each slot keeps its entry, so that expiry and a discarded entry
// can be followed.
class WbufModel {
 public:
  static const int kDepth = 16;
  static const int kBanks = 8;

  struct Push {
    bool v = false;
    uint32_t idx = 0;
    uint64_t entry = 0;
    int64_t time = 0;  // bench time of the entry's timestamp
    bool hit = false;
  };

  struct Drain {
    uint32_t idx = 0;
    uint64_t entry = 0;
    int64_t time = 0;
  };

  struct Outcome {
    bool drop = false;
    bool merge = false;
    bool fill = false;
    bool replace = false;
    int slot = -1;
    uint32_t discard_idx = 0;
    uint64_t discard_entry = 0;
    bool full = false;          // every slot held at the start of the cycle
    int expired = 0;            // slots expired at the start of the cycle
    bool replace_lowest = false;  // the replaced slot was the lowest eligible of its half
    int drains = 0;
    Drain drained[2];
  };

  int count() const {
    int n = 0;
    for (int s = 0; s < kDepth; ++s) n += held_[s];
    return n;
  }

  bool holds(uint32_t idx) const { return slot_of(idx) >= 0; }

  int slot_of(uint32_t idx) const {
    for (int s = 0; s < kDepth; ++s) {
      if (held_[s] && idx_[s] == idx) return s;
    }
    return -1;
  }

  // A slot held the index at the start of the last stepped cycle.
  bool held_at_start(uint32_t idx) const {
    for (int s = 0; s < kDepth; ++s) {
      if (start_held_[s] && start_idx_[s] == idx) return true;
    }
    return false;
  }

  uint64_t entry(int s) const { return entry_[s]; }
  int64_t time(int s) const { return time_[s]; }
  bool expired(int s) const { return held_[s] && expired_[s]; }

  // One cycle. read_bank is the bank that the lane reads, -1 for none; now
  // and gap are the timestamp and GAP of the cycle, for the expiry of the
  // next one.
  Outcome step(int read_bank, const Push& push, bool clear, int now, int gap) {
    Outcome out;
    for (int s = 0; s < kDepth; ++s) {
      start_held_[s] = held_[s];
      start_idx_[s] = idx_[s];
    }
    if (clear) {
      for (int s = 0; s < kDepth; ++s) {
        held_[s] = false;
        expired_[s] = false;
      }
      return out;
    }
    bool start[kDepth];
    for (int s = 0; s < kDepth; ++s) {
      start[s] = held_[s];
      out.expired += held_[s] && expired_[s];
    }
    out.full = count() == kDepth;

    // push, first matching row of the outcome table
    int taken = -1;
    if (push.v) {
      for (int s = 0; s < kDepth; ++s) {
        if (start[s] && idx_[s] == push.idx) taken = s;
      }
      if (taken >= 0) {
        out.merge = true;
      } else {
        for (int s = kDepth - 1; s >= 0; --s) {
          if (!start[s]) taken = s;
        }
        if (taken >= 0) {
          out.fill = true;
        } else if (push.hit) {
          for (int s = kDepth - 1; s >= 0; --s) {
            if (start[s] && expired_[s]) taken = s;
          }
          if (taken >= 0) {
            out.replace = true;
            out.discard_idx = idx_[taken];
            out.discard_entry = entry_[taken];
          }
        }
        if (taken < 0) out.drop = true;
      }
      out.slot = taken;
    }

    // Drain, the lowest eligible slot of each half. A slot that the push
    // merges into does not drain. A slot that the push replaces still
    // drains its old entry, and holds the new one from the next cycle.
    bool drained[kDepth] = {};
    for (int half = 0; half < 2; ++half) {
      bool lowest_seen = false;
      for (int s = 0; s < kDepth; ++s) {
        int bank = static_cast<int>(idx_[s] % kBanks);
        bool candidate = start[s] && bank / (kBanks / 2) == half && bank != read_bank;
        if (!candidate) continue;
        if (out.replace && s == taken && !lowest_seen) out.replace_lowest = true;
        lowest_seen = true;
        if (s == taken && out.merge) continue;
        Drain& d = out.drained[out.drains++];
        d.idx = idx_[s];
        d.entry = entry_[s];
        d.time = time_[s];
        drained[s] = true;
        break;
      }
    }

    // slots for the next cycle
    for (int s = 0; s < kDepth; ++s) {
      if (drained[s]) held_[s] = false;
    }
    if (taken >= 0) {
      held_[taken] = true;
      idx_[taken] = push.idx;
      entry_[taken] = push.entry;
      time_[taken] = push.time;
    }
    for (int s = 0; s < kDepth; ++s) {
      int age = (now - entry_ts(entry_[s])) & (kModelTsMod - 1);
      expired_[s] = held_[s] && s != taken && age > gap;
    }
    return out;
  }

 private:
  bool held_[kDepth] = {};
  bool expired_[kDepth] = {};
  bool start_held_[kDepth] = {};
  uint32_t start_idx_[kDepth] = {};
  uint32_t idx_[kDepth] = {};
  uint64_t entry_[kDepth] = {};
  int64_t time_[kDepth] = {};
};

// ---------------------------------------------------------------- marks and runs
// Current and previous mark and run vectors with their common roll-over, and
// the run time of each bit. Every drop marks its bit, and only a hit's drop
// puts it in a run.
class MarkModel {
 public:
  explicit MarkModel(int mark_w) : mask_((1u << mark_w) - 1) {
    current_.assign(mask_ + 1, false);
    previous_.assign(mask_ + 1, false);
    run_current_.assign(mask_ + 1, false);
    run_previous_.assign(mask_ + 1, false);
    run_.assign(mask_ + 1, 0);
    last_drop_.assign(mask_ + 1, 0);
    prior_run_.assign(mask_ + 1, -1);
  }

  static uint32_t mark_of(uint32_t idx, uint32_t mask) { return (idx / WbufModel::kBanks) & mask; }

  bool marked(uint32_t idx) const {
    uint32_t m = mark_of(idx, mask_);
    return current_[m] || previous_[m];
  }

  bool in_run(uint32_t idx) const {
    uint32_t m = mark_of(idx, mask_);
    return run_current_[m] || run_previous_[m];
  }

  // Run time of the bit, the timestamp of the first hit drop of its run.
  int run_time(uint32_t idx) const { return run_[mark_of(idx, mask_)]; }
  // Timestamp of the newest hit drop of the bit.
  int last_drop(uint32_t idx) const { return last_drop_[mark_of(idx, mask_)]; }
  // Run time of the run before the current one, -1 when there was none.
  int prior_run(uint32_t idx) const { return prior_run_[mark_of(idx, mask_)]; }

  // State for the next cycle from timestamp, GAP, clear and drop of this
  // one. drop_ts is the timestamp of the descriptor whose write is dropped.
  void step(int now, int gap, bool clear, bool drop, bool hit, uint32_t drop_idx, int drop_ts) {
    if (clear) {
      current_.assign(mask_ + 1, false);
      previous_.assign(mask_ + 1, false);
      run_current_.assign(mask_ + 1, false);
      run_previous_.assign(mask_ + 1, false);
      roll_ts_ = now;
      roll_next_ = false;
      last_now_ = now;
      return;
    }

    // The run time is judged against the vectors before the roll-over. The
    // roll-over of this cycle was decided in the previous one, from its
    // timestamp and GAP against the roll time that this cycle holds.
    uint32_t m = mark_of(drop_idx, mask_);
    bool was_run = drop && hit && in_run(drop_idx);
    bool previous_only = was_run && !run_current_[m];
    if (roll_next_) {
      run_keeps_rolled_ += previous_only;
      previous_ = current_;
      run_previous_ = run_current_;
      current_.assign(mask_ + 1, false);
      run_current_.assign(mask_ + 1, false);
      roll_ts_ = last_now_;
      ++rolls_;
    }
    roll_next_ = ((now - roll_ts_) & (kModelTsMod - 1)) > gap;
    last_now_ = now;
    if (!drop) return;

    current_[m] = true;
    if (!hit) {
      ++start_drops_;
      start_drops_outside_ += !in_run(drop_idx);
      return;
    }
    ++hit_drops_;
    run_current_[m] = true;
    last_drop_[m] = drop_ts;
    if (was_run) {
      ++run_keeps_;
      return;
    }
    if (seen_.count(m)) {
      prior_run_[m] = run_[m];
      ++run_restarts_;
    }
    seen_.insert(m);
    run_[m] = drop_ts;
    ++run_starts_;
  }

  int rolls() const { return rolls_; }
  // Hit drops that started a run, restarted a bit after an earlier run
  // rolled out, and kept the run time of a bit in a run.
  int run_starts() const { return run_starts_; }
  int run_restarts() const { return run_restarts_; }
  int run_keeps() const { return run_keeps_; }
  // Hit drops that kept the run time of a bit in the previous run vector
  // only, in the cycle where that vector rolls out.
  int run_keeps_rolled() const { return run_keeps_rolled_; }
  int hit_drops() const { return hit_drops_; }
  // Drops of other writes, and of them those on a bit that is in no run.
  int start_drops() const { return start_drops_; }
  int start_drops_outside() const { return start_drops_outside_; }

 private:
  uint32_t mask_;
  std::vector<bool> current_;
  std::vector<bool> previous_;
  std::vector<bool> run_current_;
  std::vector<bool> run_previous_;
  std::vector<int> run_;
  std::vector<int> last_drop_;
  std::vector<int> prior_run_;
  std::set<uint32_t> seen_;
  int roll_ts_ = 0;
  bool roll_next_ = false;
  int last_now_ = 0;
  int rolls_ = 0;
  int run_starts_ = 0;
  int run_restarts_ = 0;
  int run_keeps_ = 0;
  int run_keeps_rolled_ = 0;
  int hit_drops_ = 0;
  int start_drops_ = 0;
  int start_drops_outside_ = 0;
};

// ---------------------------------------------------------------- banks
// Bank contents of one lane, with the parity state and write time of each
// entry.
class BankModel {
 public:
  explicit BankModel(int entries)
      : entry_(entries, 0), time_(entries, 0), corrupt_(entries, false), swept_(entries, false) {}

  uint64_t entry(uint32_t idx) const { return entry_[idx]; }
  int64_t time(uint32_t idx) const { return time_[idx]; }
  bool corrupt(uint32_t idx) const { return corrupt_[idx]; }
  // The entry was last written by the sweeper.
  bool swept(uint32_t idx) const { return swept_[idx]; }

  void write(uint32_t idx, uint64_t ent, int64_t when, bool sweep) {
    entry_[idx] = ent;
    time_[idx] = when;
    corrupt_[idx] = false;
    swept_[idx] = sweep;
  }

  void set_corrupt(uint32_t idx) { corrupt_[idx] = true; }

 private:
  std::vector<uint64_t> entry_;
  std::vector<int64_t> time_;
  std::vector<bool> corrupt_;
  std::vector<bool> swept_;
};

// ---------------------------------------------------------------- sweeper
// Eight engines with the Read, Check, Write and Done steps, restart cycles,
// the cancel rules and the pass time. The model starts with the first
// restart cycle, the first cycle of a clear.
class SweepModel {
 public:
  static const int kRead = 0;
  static const int kCheck = 1;
  static const int kWrite = 2;
  static const int kDone = 3;

  struct Write {
    uint32_t idx = 0;
    uint64_t entry = 0;
  };

  explicit SweepModel(int rows) : rows_(rows) {}

  bool started() const { return started_; }

  // One cycle. lookup is the index of the lane's tracked lookup in this
  // cycle, -1 for none, and wbuf and out the slots and outcome of the
  // cycle. Sweep writes go to the bank at the end of the cycle, and the
  // caller then applies the drains. Returns the number of sweep writes.
  int step(bool clear, int now, int gap, int read_bank, int64_t lookup, bool push,
           uint32_t push_idx, const WbufModel& wbuf, const WbufModel::Outcome& out,
           BankModel& bank) {
    writes_.clear();
    ovr_ = false;
    if (clear) started_ = true;
    if (!started_) {
      prev_now_ = now;
      return 0;
    }

    bool drain_to[WbufModel::kBanks] = {};
    for (int i = 0; i < out.drains; ++i) drain_to[out.drained[i].idx % WbufModel::kBanks] = true;

    bool all_done = true;
    for (const Engine& e : engines_) all_done = all_done && e.state == kDone;
    bool restart = clear || all_done;

    if (restart) {
      for (Engine& e : engines_) e = Engine();
      ++restarts_;
    } else {
      int clear_age = gap > kModelClearMin ? gap : kModelClearMin;
      int limit = (kModelTsMod - 1 - clear_age) / 2;
      if (!over_counted_ && pass_count_ > limit) {
        ovr_ = true;
        over_counted_ = true;
      }
      for (int b = 0; b < WbufModel::kBanks; ++b) {
        Engine& e = engines_[b];
        bool free = read_bank != b && !drain_to[b];
        uint32_t idx = static_cast<uint32_t>(e.row * WbufModel::kBanks + b);
        if (e.state == kRead) {
          if (free) {
            e.state = kCheck;
            e.read_cycle = cycle_;
            e.read_now = now;
            e.read_entry = bank.entry(idx);
            e.read_corrupt = bank.corrupt(idx);
            e.drained = false;
          }
        } else if (e.state == kCheck) {
          int age = (e.read_now - entry_ts(e.read_entry)) & (kModelTsMod - 1);
          bool valid = (e.read_entry >> kModelValidBit) & 1;
          if (!e.read_corrupt && valid && age > clear_age) {
            e.state = kWrite;
          } else {
            next_row(e);
          }
        } else if (e.state == kWrite) {
          if (cancelled(e, idx, push, push_idx)) {
            ++cancels_;
            next_row(e);
          } else if (free) {
            Write w;
            w.idx = idx;
            w.entry = e.read_entry & ~(1ull << kModelValidBit);
            writes_.push_back(w);
            held_writes_ += wbuf.held_at_start(idx);
            next_row(e);
          }
        }
      }
    }

    // drains of this cycle, seen by the cancel test from the next cycle
    for (int i = 0; i < out.drains; ++i) {
      const WbufModel::Drain& d = out.drained[i];
      Engine& e = engines_[d.idx % WbufModel::kBanks];
      bool waiting = e.state == kCheck || e.state == kWrite;
      bool same_row = static_cast<uint32_t>(e.row) == d.idx / WbufModel::kBanks;
      if (waiting && e.read_cycle < cycle_ && same_row) e.drained = true;
    }

    for (const Write& w : writes_) bank.write(w.idx, w.entry, bank.time(w.idx), true);

    // pass count for the next cycle
    if (restart) {
      pass_count_ = 0;
      over_counted_ = false;
    } else if (now != prev_now_ && pass_count_ < kModelTsMod - 1) {
      ++pass_count_;
    }
    prev_now_ = now;
    lookups_[cycle_ & 15] = lookup;
    ++cycle_;
    return static_cast<int>(writes_.size());
  }

  const std::vector<Write>& writes() const { return writes_; }
  bool ovr() const { return ovr_; }
  int restarts() const { return restarts_; }
  int cancels() const { return cancels_; }
  // Sweep writes made while a slot held the index, which does not cancel
  // them.
  int held_writes() const { return held_writes_; }

 private:
  struct Engine {
    int state = kRead;
    int row = 0;
    int64_t read_cycle = 0;
    int read_now = 0;
    uint64_t read_entry = 0;
    bool read_corrupt = false;
    bool drained = false;
  };

  void next_row(Engine& e) const {
    if (e.row + 1 < rows_) {
      e.row += 1;
      e.state = kRead;
    } else {
      e.state = kDone;
    }
  }

  bool cancelled(const Engine& e, uint32_t idx, bool push, uint32_t push_idx) const {
    for (int back = 1; back <= 12; ++back) {
      if (cycle_ - back < 0) break;
      if (lookups_[(cycle_ - back) & 15] == static_cast<int64_t>(idx)) return true;
    }
    if (push && push_idx == idx) return true;
    return e.drained;
  }

  int rows_;
  bool started_ = false;
  Engine engines_[WbufModel::kBanks];
  int64_t cycle_ = 0;
  int64_t lookups_[16] = {-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1};
  int prev_now_ = 0;
  int pass_count_ = 0;
  bool over_counted_ = false;
  bool ovr_ = false;
  std::vector<Write> writes_;
  int restarts_ = 0;
  int cancels_ = 0;
  int held_writes_ = 0;
};
