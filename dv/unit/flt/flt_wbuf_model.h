// ============================================================================
// flt_wbuf_model.h : write buffer slots and drop marks of one lane
// ============================================================================
#pragma once

#include <cstdint>
#include <set>
#include <vector>

// ---------------------------------------------------------------- write buffer
// Slots of one lane by the push, drain and clear rules of the write buffer.
class WbufModel {
 public:
  static const int kDepth = 16;
  static const int kBanks = 8;

  int count() const {
    int n = 0;
    for (int s = 0; s < kDepth; ++s) n += held_[s];
    return n;
  }

  bool holds(uint32_t idx) const {
    for (int s = 0; s < kDepth; ++s) {
      if (held_[s] && idx_[s] == idx) return true;
    }
    return false;
  }

  // One cycle. read_bank is the bank that the lane reads, -1 for none.
  // Returns true when the push is dropped.
  bool step(int read_bank, bool push, uint32_t push_idx, bool clear) {
    if (clear) {
      for (int s = 0; s < kDepth; ++s) held_[s] = false;
      return false;
    }
    bool start[kDepth];
    for (int s = 0; s < kDepth; ++s) start[s] = held_[s];

    // push
    int merge = -1;
    bool drop = false;
    if (push) {
      for (int s = 0; s < kDepth; ++s) {
        if (start[s] && idx_[s] == push_idx) merge = s;
      }
      if (merge < 0) {
        int free = -1;
        for (int s = kDepth - 1; s >= 0; --s) {
          if (!start[s]) free = s;
        }
        if (free >= 0) {
          held_[free] = true;
          idx_[free] = push_idx;
        } else {
          drop = true;
        }
      }
    }

    // drain, lowest eligible slot of each half of the banks
    for (int half = 0; half < 2; ++half) {
      for (int s = 0; s < kDepth; ++s) {
        int bank = static_cast<int>(idx_[s] % kBanks);
        bool eligible = start[s] && bank / (kBanks / 2) == half && bank != read_bank && s != merge;
        if (eligible) {
          held_[s] = false;
          break;
        }
      }
    }
    return drop;
  }

 private:
  bool held_[kDepth] = {};
  uint32_t idx_[kDepth] = {};
};

// ---------------------------------------------------------------- drop marks
// Current and previous mark vectors with their roll-over, and the run time
// of each bit.
class MarkModel {
 public:
  explicit MarkModel(int mark_w) : mask_((1u << mark_w) - 1) {
    current_.assign(mask_ + 1, false);
    previous_.assign(mask_ + 1, false);
    run_.assign(mask_ + 1, 0);
    last_drop_.assign(mask_ + 1, 0);
    prior_run_.assign(mask_ + 1, -1);
  }

  static uint32_t mark_of(uint32_t idx, uint32_t mask) { return (idx / WbufModel::kBanks) & mask; }

  bool marked(uint32_t idx) const {
    uint32_t m = mark_of(idx, mask_);
    return current_[m] || previous_[m];
  }

  // Run time of the bit, the timestamp of the first drop of its run.
  int run_time(uint32_t idx) const { return run_[mark_of(idx, mask_)]; }
  // Timestamp of the newest drop of the bit.
  int last_drop(uint32_t idx) const { return last_drop_[mark_of(idx, mask_)]; }
  // Run time of the run before the current one, -1 when there was none.
  int prior_run(uint32_t idx) const { return prior_run_[mark_of(idx, mask_)]; }

  // State for the next cycle from timestamp, GAP, clear and drop of this
  // one. drop_ts is the timestamp of the descriptor whose write is dropped.
  void step(int now, int gap, bool clear, bool drop, uint32_t drop_idx, int drop_ts) {
    if (clear) {
      current_.assign(mask_ + 1, false);
      previous_.assign(mask_ + 1, false);
      roll_ts_ = now;
      return;
    }

    // The run time is judged against the vectors before the roll-over.
    bool was_marked = drop && marked(drop_idx);
    bool previous_only = was_marked && !current_[mark_of(drop_idx, mask_)];
    if (((now - roll_ts_) & 4095) > gap) {
      run_keeps_rolled_ += previous_only;
      previous_ = current_;
      current_.assign(mask_ + 1, false);
      roll_ts_ = now;
      ++rolls_;
    }
    if (!drop) return;

    uint32_t m = mark_of(drop_idx, mask_);
    current_[m] = true;
    last_drop_[m] = drop_ts;
    if (was_marked) {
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
  // Drops that started a run, restarted a bit after an earlier run rolled
  // out, and kept the run time of a marked bit.
  int run_starts() const { return run_starts_; }
  int run_restarts() const { return run_restarts_; }
  int run_keeps() const { return run_keeps_; }
  // Drops that kept the run time of a bit marked only by the previous
  // vector, in the cycle where that vector rolls out.
  int run_keeps_rolled() const { return run_keeps_rolled_; }

 private:
  uint32_t mask_;
  std::vector<bool> current_;
  std::vector<bool> previous_;
  std::vector<int> run_;
  std::vector<int> last_drop_;
  std::vector<int> prior_run_;
  std::set<uint32_t> seen_;
  int roll_ts_ = 0;
  int rolls_ = 0;
  int run_starts_ = 0;
  int run_restarts_ = 0;
  int run_keeps_ = 0;
  int run_keeps_rolled_ = 0;
};
