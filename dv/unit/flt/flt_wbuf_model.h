// ============================================================================
// flt_wbuf_model.h : write buffer slots and drop marks of one lane
// ============================================================================
#pragma once

#include <cstdint>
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
// Current and previous mark vectors with their roll-over.
class MarkModel {
 public:
  explicit MarkModel(int mark_w) : mask_((1u << mark_w) - 1) {
    current_.assign(mask_ + 1, false);
    previous_.assign(mask_ + 1, false);
  }

  static uint32_t mark_of(uint32_t idx, uint32_t mask) { return (idx / WbufModel::kBanks) & mask; }

  bool marked(uint32_t idx) const {
    uint32_t m = mark_of(idx, mask_);
    return current_[m] || previous_[m];
  }

  // State for the next cycle from timestamp, GAP, clear and drop of this one.
  void step(int now, int gap, bool clear, bool drop, uint32_t drop_idx) {
    if (clear) {
      current_.assign(mask_ + 1, false);
      previous_.assign(mask_ + 1, false);
      roll_ts_ = now;
      return;
    }
    if (((now - roll_ts_) & 4095) > gap) {
      previous_ = current_;
      current_.assign(mask_ + 1, false);
      roll_ts_ = now;
      ++rolls_;
    }
    if (drop) current_[mark_of(drop_idx, mask_)] = true;
  }

  int rolls() const { return rolls_; }

 private:
  uint32_t mask_;
  std::vector<bool> current_;
  std::vector<bool> previous_;
  int roll_ts_ = 0;
  int rolls_ = 0;
};
