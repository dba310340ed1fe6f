// ============================================================================
// tb_weight_util.h : shared helpers of the weighted group tests
// ============================================================================
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <iterator>
#include <limits>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"

namespace tb {
namespace weighted {

// -------------------------------------------------------------- sizes
constexpr int      kPerReg     = ASL_WEIGHT_PER_REG;
constexpr int      kWeightRegs = ASL_WEIGHT_COUNT;
constexpr uint32_t kIndexMask  = 0x3FFF;

using Weights = asl::Weights;
using Slots   = std::array<uint8_t, asl::kSlots>;

inline uint64_t bit(int uplink) { return 1ull << uplink; }

// -------------------------------------------------------------- registers
struct RegWrite {
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t  strb = 0xF;
};

inline uint16_t weight_addr(int index) { return static_cast<uint16_t>(ASL_REG_WEIGHT(index)); }

inline bool is_weight_addr(uint16_t addr) {
  return addr >= weight_addr(0) && addr <= weight_addr(kWeightRegs - 1) && (addr & 3) == 0;
}

inline int weight_index(uint16_t addr) { return (addr - weight_addr(0)) / 4; }

inline Weights all_weights(uint8_t value) {
  Weights weights;
  weights.fill(value);
  return weights;
}

inline uint32_t pack(const Weights& weights, int index) {
  uint32_t word = 0;
  for (int i = 0; i < kPerReg; i++) word |= static_cast<uint32_t>(weights[kPerReg * index + i] & 0xF) << (4 * i);
  return word;
}

// PSTRB merge, then a field of 0 is stored as 1
inline Weights merge(const Weights& old, int index, uint32_t data, uint8_t strb) {
  Weights next = old;
  for (int i = 0; i < kPerReg; i++) {
    if (!((strb >> (i / 2)) & 1)) continue;
    uint8_t field             = static_cast<uint8_t>((data >> (4 * i)) & 0xF);
    next[kPerReg * index + i] = field ? field : 1;
  }
  return next;
}

// ADMIN_DOWN after a write to its low or high half
inline uint64_t admin_after(uint64_t old, uint16_t addr, uint32_t data, uint8_t strb) {
  uint64_t mask = 0;
  for (int i = 0; i < 4; i++)
    if ((strb >> i) & 1) mask |= 0xFFull << (8 * i);
  const int shift = addr == asl::reg::kAdminLo ? 0 : 32;
  return (old & ~(mask << shift)) | ((static_cast<uint64_t>(data) & mask) << shift);
}

// -------------------------------------------------------------- groups
struct Group {
  bool  committed = false;
  Slots slots{};
};

inline uint64_t members_of(const Slots& slots) {
  uint64_t members = 0;
  for (uint8_t uplink : slots) members |= bit(uplink & 0x3F);
  return members;
}

inline uint32_t live_total(uint64_t live, const Weights& weights) {
  uint32_t total = 0;
  for (int m = 0; m < asl::kUplinks; m++)
    if ((live >> m) & 1) total += weights[m];
  return total;
}

// -------------------------------------------------------------- hashes
inline uint32_t h1_of(const Key& key) { return asl::hash_h1(0, key); }
inline uint32_t index_of(const Key& key) { return asl::hash_h0(0, key) & kIndexMask; }
inline int slot_of(uint32_t h1) { return static_cast<int>(h1 & 0xFF); }
inline uint32_t dividend_of(uint32_t h1) { return h1 >> 16; }

// -------------------------------------------------------------- remap
// member m of L with P(m) <= k < P(m) + w[m], k = dividend mod W
inline int weighted_remap(uint64_t live, const Weights& weights, uint32_t dividend) {
  const uint32_t total = live_total(live, weights);
  if (total == 0) return -1;
  const uint32_t k = dividend % total;
  uint32_t below   = 0;
  for (int m = 0; m < asl::kUplinks; m++) {
    if (!((live >> m) & 1)) continue;
    if (k < below + weights[m]) return m;
    below += weights[m];
  }
  return -1;
}

// -------------------------------------------------------------- tie rule
struct Tie {
  int pointer = 0;
  int count   = 0;
};

// first uplink of M at or after P, then the run update of section 8.2
inline int tie_choice(const Tie& state, uint64_t tied) {
  for (int i = 0; i < asl::kUplinks; i++) {
    int m = (state.pointer + i) % asl::kUplinks;
    if ((tied >> m) & 1) return m;
  }
  return -1;
}

inline Tie tie_next(const Tie& state, uint64_t tied, int u, uint8_t weight) {
  if (__builtin_popcountll(tied) < 2) return state;
  int count = u == state.pointer ? state.count + 1 : 1;
  if (count >= weight) return Tie{(u + 1) % asl::kUplinks, 0};
  return Tie{u, count};
}

// -------------------------------------------------------------- tile arbitration
// Section 8.1 for the requests of cycle t, one bank a lane and -1 for a lane
// without a request.
class TileArbiter {
 public:
  std::array<int, asl::kLanes> arbitrate(int64_t t, const std::array<int, asl::kLanes>& bank) {
    std::array<int, asl::kLanes> tile{-1, -1, -1, -1};
    if (t != last_arbitrated_ + 1) runs_.fill(0);
    std::array<bool, 8> reserved{};
    for (int b = 0; b < 8; b++) reserved[b] = runs_[b] >= asl::kTileRsvRun;
    int next = 0, last = -1;
    std::array<int, asl::kTiles> bank_read{-1, -1};
    for (int i = 0; i < asl::kLanes; i++) {
      int lane = (rotate_ + i) % asl::kLanes;
      if (bank[lane] < 0) continue;
      if (next == 1 && reserved[bank[lane]]) {
        next = 2;
        overflows_++;
      } else if (next < asl::kTiles) {
        tile[lane]      = next;
        bank_read[next] = bank[lane];
        next++;
        last = lane;
        grants_++;
      } else {
        overflows_++;
      }
    }
    if (last >= 0) rotate_ = (last + 1) % asl::kLanes;
    for (int b = 0; b < 8; b++) {
      bool both = bank_read[0] == b && bank_read[1] == b;
      runs_[b]  = both ? std::min(runs_[b] + 1, asl::kTileRsvRun) : 0;
    }
    last_arbitrated_ = t;
    return tile;
  }

  uint64_t grants() const { return grants_; }
  uint64_t overflows() const { return overflows_; }

 private:
  int rotate_              = 0;
  int64_t last_arbitrated_ = -10;
  std::array<int, 8> runs_{};
  uint64_t grants_ = 0, overflows_ = 0;
};

// -------------------------------------------------------------- value history
template <typename T>
class History {
 public:
  explicit History(const T& first) { steps_.push_back({std::numeric_limits<int64_t>::min(), first}); }

  void set(int64_t from, const T& value) {
    while (steps_.size() > 1 && steps_.back().first >= from) steps_.pop_back();
    steps_.push_back({from, value});
  }

  const T& at(int64_t cycle) const {
    auto found = std::upper_bound(steps_.begin(), steps_.end(), cycle,
                                  [](int64_t c, const std::pair<int64_t, T>& step) { return c < step.first; });
    return std::prev(found)->second;
  }

  const T& last() const { return steps_.back().second; }

 private:
  std::vector<std::pair<int64_t, T>> steps_;
};

// -------------------------------------------------------------- fresh keys
// Every key takes an index not used before on its lane, so that each
// descriptor is a start on an empty, uncontended entry and never dependent.
class KeySource {
 public:
  using Accept = std::function<bool(uint32_t h1)>;
  using Miss   = std::function<void(long tries)>;

  KeySource(Env& env, long tries, Miss miss) : env_(env), tries_(tries), miss_(std::move(miss)) {
    for (auto& lane : used_) lane.assign(kIndexMask + 1, false);
  }

  // a key with a new index on the lane, left unclaimed
  Key peek(int lane, const Accept& accept) {
    for (long tries = 0; tries < tries_; tries++) {
      Key key = env_.random_key();
      if (used_[lane][index_of(key)]) continue;
      if (accept && !accept(h1_of(key))) continue;
      return key;
    }
    miss_(tries_);
    return env_.random_key();
  }

  void claim(int lane, const Key& key) { used_[lane][index_of(key)] = true; }

  Key draw(int lane, const Accept& accept) {
    Key key = peek(lane, accept);
    claim(lane, key);
    return key;
  }

  Key any(int lane) { return draw(lane, nullptr); }

 private:
  Env& env_;
  long tries_;
  Miss miss_;
  std::array<std::vector<bool>, asl::kLanes> used_;
};

// -------------------------------------------------------------- bench steps
inline void start_block(Env& env) {
  env.reset(4);
  env.run_release();
}

// Waits for a finished init and a clear STATUS.WINDOW, false if it stays set.
inline bool wait_window(Env& env) {
  env.wait_init_done();
  uint32_t status = 0;
  for (int i = 0; i < 2000; i++) {
    status = env.apb_read(asl::reg::kStatus);
    if (!(status & ASL_STATUS_WINDOW_MASK)) break;
    env.run(40);
  }
  return !(status & ASL_STATUS_WINDOW_MASK);
}

inline void put_desc(asl::DescIn& desc, const Key& key, uint8_t group, uint16_t leaf) {
  desc.valid = true;
  desc.key   = key;
  desc.group = group;
  desc.leaf  = leaf;
  desc.len   = 64;
}

}  // namespace weighted
}  // namespace tb
