// ============================================================================
// flt_wbuf_model.h : write buffer, marks, runs and sweeper of one lane
// ============================================================================
#pragma once

#include <array>
#include <bitset>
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
// can be followed. A slot past GAP is held back from expiry while a lookup
// of cycles c-13 to c (the descriptors of c-16 to c-3) had its index.
class WbufModel {
 public:
  static const int kDepth = 16;
  static const int kBanks = 8;
  static const int kInFlight = 14;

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
    bool full = false;            // every slot held at the start of the cycle
    int expired = 0;              // slots expired at the start of the cycle
    int held_back = 0;            // past GAP, but held by a lookup in flight
    int first_held_back = -1;     // lowest such slot
    bool skipped = false;         // a hit push passed over a held-back slot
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
  uint32_t index(int s) const { return idx_[s]; }
  bool held(int s) const { return held_[s]; }
  // Past GAP for the next cycle, before the in-flight test.
  bool aged(int s) const { return held_[s] && aged_[s]; }

  // One cycle. read_bank is the bank that the lane reads and look the
  // index of its tracked lookup, -1 for none; now and gap are the
  // timestamp and GAP of the cycle, for the expiry of the next one.
  Outcome step(int read_bank, int64_t look, const Push& push, bool clear, int now, int gap) {
    Outcome out;
    looks_[cycle_ % kInFlight] = look;
    ++cycle_;
    for (int s = 0; s < kDepth; ++s) {
      start_held_[s] = held_[s];
      start_idx_[s] = idx_[s];
    }
    if (clear) {
      for (int s = 0; s < kDepth; ++s) {
        held_[s] = false;
        aged_[s] = false;
      }
      return out;
    }
    bool start[kDepth];
    bool expired[kDepth];
    for (int s = 0; s < kDepth; ++s) {
      start[s] = held_[s];
      bool back = held_[s] && aged_[s] && in_flight(idx_[s]);
      expired[s] = held_[s] && aged_[s] && !back;
      out.expired += expired[s];
      out.held_back += back;
      if (back && out.first_held_back < 0) out.first_held_back = s;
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
            if (expired[s]) taken = s;
          }
          if (taken >= 0) {
            out.replace = true;
            out.discard_idx = idx_[taken];
            out.discard_entry = entry_[taken];
          }
          out.skipped = out.first_held_back >= 0 && (taken < 0 || out.first_held_back < taken);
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
      aged_[s] = held_[s] && s != taken && age > gap;
    }
    return out;
  }

 private:
  // A lookup of this cycle or of the 13 before had the index.
  bool in_flight(uint32_t idx) const {
    for (int i = 0; i < kInFlight; ++i) {
      if (looks_[i] == static_cast<int64_t>(idx)) return true;
    }
    return false;
  }

  bool held_[kDepth] = {};
  bool aged_[kDepth] = {};
  bool start_held_[kDepth] = {};
  uint32_t start_idx_[kDepth] = {};
  uint32_t idx_[kDepth] = {};
  uint64_t entry_[kDepth] = {};
  int64_t time_[kDepth] = {};
  int64_t looks_[kInFlight] = {-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1};
  int64_t cycle_ = 0;
};

// ---------------------------------------------------------------- run keys
// H0[7:0] ^ H0[15:8] ^ H0[23:16] ^ {1'b0, H0[30:24]} with the index in
// H0[13:0] and the tag in H0[30:14].
static const int kRunKeys = 256;

inline uint32_t run_key(uint32_t idx, uint32_t tag) {
  uint32_t h = (idx & 0x3FFFu) | ((tag & 0x1FFFFu) << 14);
  return (h ^ (h >> 8) ^ (h >> 16) ^ ((h >> 24) & 0x7Fu)) & 0xFFu;
}

// Run bits and run times of one cycle, as a lookup takes them, and the
// flow (index and tag) of the latest dropped hit write of each key.
struct RunState {
  std::bitset<kRunKeys> run;
  std::array<int64_t, kRunKeys> time{};
  std::array<int64_t, kRunKeys> writer{};

  bool in_run(uint32_t key) const { return run[key]; }
  // run age of a descriptor timestamp, a true difference in quanta
  int64_t age(uint32_t key, int64_t when) const { return when - time[key]; }
};

// ---------------------------------------------------------------- marks and runs
// Current and previous mark vectors over index bits, run vectors over run
// keys, their common roll-over, and the run time of each key. Every drop
// marks its index, and only a hit's drop puts its entry's key in a run.
// Run times are bench times, so that the run age is a true difference.
class MarkModel {
 public:
  explicit MarkModel(int mark_w) : mask_((1u << mark_w) - 1) {
    current_.assign(mask_ + 1, false);
    previous_.assign(mask_ + 1, false);
    writer_.fill(-1);
  }

  static uint32_t mark_of(uint32_t idx, uint32_t mask) { return (idx / WbufModel::kBanks) & mask; }

  bool marked(uint32_t idx) const {
    uint32_t m = mark_of(idx, mask_);
    return current_[m] || previous_[m];
  }

  bool in_run(uint32_t key) const { return run_current_[key] || run_previous_[key]; }
  int64_t run_time(uint32_t key) const { return time_[key]; }

  // Run bits and times as they stand in this cycle.
  void snapshot(RunState& state) const {
    state.run = run_current_ | run_previous_;
    state.time = time_;
    state.writer = writer_;
  }

  // State for the next cycle from timestamp, GAP, clear and drop of this
  // one. The dropped write has its index, the key of its entry and the
  // bench time of its descriptor's timestamp.
  void step(int now, int gap, bool clear, bool drop, bool hit, uint32_t drop_idx, uint32_t drop_key,
            int64_t drop_time, uint32_t drop_tag) {
    if (clear) {
      current_.assign(mask_ + 1, false);
      previous_.assign(mask_ + 1, false);
      run_current_.reset();
      run_previous_.reset();
      roll_ts_ = now;
      roll_next_ = false;
      last_now_ = now;
      return;
    }

    // The roll-over of this cycle was decided in the previous one, from
    // its timestamp and GAP against the roll time that this cycle holds.
    bool was_run = drop && hit && in_run(drop_key);
    if (roll_next_) {
      previous_ = current_;
      run_previous_ = run_current_;
      current_.assign(mask_ + 1, false);
      run_current_.reset();
      roll_ts_ = last_now_;
      ++rolls_;
    }
    roll_next_ = ((now - roll_ts_) & (kModelTsMod - 1)) > gap;
    last_now_ = now;
    if (!drop) return;

    current_[mark_of(drop_idx, mask_)] = true;
    if (!hit) {
      ++start_drops_;
      return;
    }
    ++hit_drops_;
    int64_t writer = static_cast<int64_t>(drop_idx) << 17 | (drop_tag & 0x1FFFFu);
    if (was_run) {
      ++run_keeps_;
      run_shared_ += writer_[drop_key] != writer;
    } else {
      ++run_starts_;
    }
    run_current_[drop_key] = true;
    time_[drop_key] = drop_time;
    writer_[drop_key] = writer;
  }

  int rolls() const { return rolls_; }
  // Hit drops that put a key in a run, that kept a key in a run, and of
  // those the ones of another flow than the key's last dropped writer.
  int run_starts() const { return run_starts_; }
  int run_keeps() const { return run_keeps_; }
  int run_shared() const { return run_shared_; }
  int hit_drops() const { return hit_drops_; }
  int start_drops() const { return start_drops_; }

 private:
  uint32_t mask_;
  std::vector<bool> current_;
  std::vector<bool> previous_;
  std::bitset<kRunKeys> run_current_;
  std::bitset<kRunKeys> run_previous_;
  std::array<int64_t, kRunKeys> time_{};
  std::array<int64_t, kRunKeys> writer_{};
  int roll_ts_ = 0;
  bool roll_next_ = false;
  int last_now_ = 0;
  int rolls_ = 0;
  int run_starts_ = 0;
  int run_keeps_ = 0;
  int run_shared_ = 0;
  int hit_drops_ = 0;
  int start_drops_ = 0;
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
