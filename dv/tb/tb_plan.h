// ============================================================================
// tb_plan.h : planned arrivals, pick requests and unused leaves
// ============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"

namespace tb {

// arrivals as (lane, shim) and pick requests as (lane, leaf), by cycle
using ArrivalPlan = std::map<int64_t, std::vector<std::pair<int, uint32_t>>>;
using PickPlanMap = std::map<int64_t, std::vector<std::pair<int, uint16_t>>>;

inline void drive_arrivals(ArrivalPlan& arrivals, int64_t c, CycleIn& in) {
  auto arrival = arrivals.find(c);
  if (arrival == arrivals.end()) return;
  for (const auto& one : arrival->second) in.arr[one.first] = asl::ArrIn{true, one.second};
  arrivals.erase(arrival);
}

// each request on a random uplink
inline void drive_picks(PickPlanMap& picks, Env& e, int64_t c, CycleIn& in) {
  auto pick = picks.find(c);
  if (pick == picks.end()) return;
  for (const auto& one : pick->second) {
    in.pick[one.first].valid  = true;
    in.pick[one.first].leaf   = one.second;
    in.pick[one.first].uplink = static_cast<uint8_t>(e.rand_below(asl::kUplinks));
  }
  picks.erase(pick);
}

// leaves below a limit in random order, each handed out once
class LeafPool {
 public:
  void fill(Env& env, int limit) {
    free_.clear();
    for (int leaf = 0; leaf < limit; leaf++) free_.push_back(static_cast<uint16_t>(leaf));
    std::shuffle(free_.begin(), free_.end(), env.rng);
  }

  // a leaf of a given bank, or of any bank
  uint16_t take(Env& env, int bank = -1) {
    for (size_t i = 0; i < free_.size(); i++) {
      if (bank >= 0 && (free_[i] & 7) != bank) continue;
      uint16_t leaf = free_[i];
      free_.erase(free_.begin() + static_cast<long>(i));
      return leaf;
    }
    env.fail("no unused leaf left in bank " + std::to_string(bank));
    return 0;
  }

 private:
  std::vector<uint16_t> free_;
};

}  // namespace tb
