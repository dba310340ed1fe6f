// ============================================================================
// tb_sweep_bench.h : planned packets and sweeper reads for sweep tests
// ============================================================================
#pragma once

#include <algorithm>
#include <array>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {
namespace sweep {

using asl::kLanes;
using asl::kLatency;
namespace reg = asl::reg;

constexpr uint8_t  kGroup    = 1;
constexpr uint32_t kBitSweep = 1u << asl::kIrqSweepOvr;
constexpr int      kQuantum  = 6;
constexpr int      kSettle   = 48;

inline uint16_t counter_addr(int index) { return static_cast<uint16_t>(reg::kCounters + 4 * index); }

class SweepBench {
 public:
  explicit SweepBench(Env& e) : env(e) {}

  Env& env;
  uint8_t group  = kGroup;
  double load    = 0.0;
  int busy_lane  = -1;  // a new flow on busy_bank of this lane in every free cycle
  int busy_bank  = 0;
  int quiet_lane = -1;  // no background traffic on this lane
  int quiet_mask = 0;   // nor on these lanes, one bit a lane
  double reuse   = 0.0;  // share of background packets from a pool of flows
  std::array<std::set<uint32_t>, kLanes> reserved;

  uint32_t h0_of(const Key& key) const { return asl::hash_h0(env.model().active_seed(0), key); }

  // a key off the reserved indices, on one bank when bank is not negative
  Key key_on(int lane, int bank) {
    for (;;) {
      Key key        = env.random_key();
      uint32_t h0    = h0_of(key);
      uint32_t index = h0 & 0x3FFF;
      if (bank >= 0 && static_cast<int>(h0 & 7) != bank) continue;
      if (!reserved[lane].count(index)) return key;
    }
  }

  // a background flow that comes back, drawn once per lane
  Key pool_key(int lane) {
    auto& pool = pool_[static_cast<size_t>(lane)];
    while (pool.size() < kPoolFlows) pool.push_back(key_on(lane, -1));
    return pool[env.rand_below(kPoolFlows)];
  }

  // a key of one index, reserved
  Key key_at(int lane, uint32_t index) {
    for (;;) {
      Key key = env.random_key();
      if ((h0_of(key) & 0x3FFF) != index) continue;
      reserved[lane].insert(index);
      return key;
    }
  }

  Key reserve(int lane) {
    Key key = key_on(lane, -1);
    reserved[lane].insert(h0_of(key) & 0x3FFF);
    return key;
  }

  // first free cycle of the lane at or after c
  int64_t send(int64_t c, int lane, const Key& key) {
    if (c <= env.cycle()) env.fail("packet planned in the past on lane " + std::to_string(lane));
    while (plan_.count({c, lane})) c++;
    plan_[{c, lane}] = key;
    last_planned_    = std::max(last_planned_, c);
    return c;
  }

  // Quanta of cycle c at the current CLK_PERIOD, once that period holds.
  // The period is a whole number of nanoseconds, so the count is exact.
  int64_t quanta_at(int64_t c, uint32_t period) const {
    uint64_t ns = env.model().now_ns() + static_cast<uint64_t>(c - env.cycle()) * (period >> 16);
    return static_cast<int64_t>(ns >> kQuantum);
  }

  int64_t cycle_with_quanta(int64_t from, int64_t target, uint32_t period) const {
    while (quanta_at(from, period) < target) from++;
    return from;
  }

  void attach() {
    env.traffic = [this](Env& e, CycleIn& in) {
      const int64_t c = e.cycle();
      stamps_[static_cast<size_t>(c) % kStampRing] = e.model().stamp();
      gaps_[static_cast<size_t>(c) % kStampRing] = e.model().gap();
      if (first_recorded_ < 0) first_recorded_ = c;
      last_recorded_ = c;
      for (int lane = 0; lane < kLanes; lane++) {
        asl::DescIn& desc = in.desc[lane];
        auto it           = plan_.find({c, lane});
        if (it != plan_.end())
          desc.key = it->second;
        else if (lane == busy_lane)
          desc.key = key_on(lane, busy_bank);
        else if (lane != quiet_lane && !((quiet_mask >> lane) & 1) && e.chance(load))
          desc.key = reuse > 0 && e.chance(reuse) ? pool_key(lane) : key_on(lane, -1);
        else
          continue;
        desc.valid = true;
        desc.group = group;
        desc.leaf  = static_cast<uint16_t>(e.rand_below(asl::kLeaves));
        desc.len   = static_cast<uint16_t>(64 + e.rand_below(1400));
      }
    };
    env.on_decision = [this](Env&, int lane, const asl::DescTrace& trace, uint8_t, uint8_t kind) {
      if (!plan_.count({trace.t, lane})) return;
      classes_[{trace.t, lane}] = trace.cls;
      kinds_[{trace.t, lane}]   = kind;
      traces_[{trace.t, lane}]  = trace;
    };
  }

  void detach() {
    env.traffic     = nullptr;
    env.on_decision = nullptr;
  }

  void run_until(int64_t c) {
    while (env.cycle() < c) env.tick();
  }

  void settle() { run_until(last_planned_ + kLatency + 8); }

  int class_of(int64_t t, int lane) const {
    auto it = classes_.find({t, lane});
    return it == classes_.end() ? -1 : it->second;
  }

  int kind_of(int64_t t, int lane) const {
    auto it = kinds_.find({t, lane});
    return it == kinds_.end() ? -1 : it->second;
  }

  const asl::DescTrace* trace_of(int64_t t, int lane) const {
    auto it = traces_.find({t, lane});
    return it == traces_.end() ? nullptr : &it->second;
  }

  int64_t sweep_writes() const {
    int64_t total = 0;
    for (int lane = 0; lane < kLanes; lane++) total += env.model().sweep_writes(lane);
    return total;
  }

  // A read set up in cycle s takes its data in t = s+1 (section 9.1); low
  // and high are the model's counts after cycles t-4 and t (section 9.2).
  bool overrun_range(int64_t t, uint32_t* low, uint32_t* high) const {
    return env.model().counter_range(asl::kCntSweepOvr, t, low, high);
  }

  // SWEEP_OVR once the last overrun is at least kSettle cycles old, against
  // the model in the read's data cycle
  uint32_t read_overruns(const std::string& what) {
    while (env.cycle() - env.model().counter_event(asl::kCntSweepOvr) <= kSettle) env.tick();
    while (env.apb_busy()) env.tick();
    const int64_t t = env.cycle() + 1;
    uint32_t value  = env.apb_read(counter_addr(asl::kCntSweepOvr));
    uint32_t low = 0, high = 0;
    if (!overrun_range(t, &low, &high))
      env.fail(what + ": no model history of SWEEP_OVR around cycle " + std::to_string(t));
    else if (value < low || value > high)
      env.fail(what + ": SWEEP_OVR " + std::to_string(value) + " read taking its data in cycle " +
               std::to_string(t) + ", model " +
               (low == high ? std::to_string(low) : std::to_string(low) + " to " + std::to_string(high)));
    return value;
  }

  // IRQ_STATUS.SWEEP_OVR against whether the phase overran, then cleared
  void check_bit(const std::string& what, bool expected) {
    while (env.cycle() - env.model().counter_event(asl::kCntSweepOvr) <= kSettle) env.tick();
    uint32_t status = env.apb_read(reg::kIrqStatus);
    if (((status & kBitSweep) != 0) != expected)
      env.fail(what + ": IRQ_STATUS " + hex(status) + ", SWEEP_OVR bit expected " + std::to_string(expected));
    env.apb_write(reg::kIrqStatus, kBitSweep);
  }

  // FLT_WRITES is held to the model's range by the environment on every read
  uint32_t read_writes() { return env.apb_read(counter_addr(asl::kCntFltWrites)); }

  // a counter once its last event is kSettle cycles old, which the
  // environment then compares with the model exactly
  uint32_t read_settled(int index) {
    while (env.cycle() - env.model().counter_event(index) <= kSettle) env.tick();
    return env.apb_read(counter_addr(index));
  }

  // A flush whose init starts in cycle f: the CMD write has its setup phase
  // in f-2 and its access phase in f-1 (sections 3.1 and 5.5).
  bool flush_at(int64_t f) {
    while (env.apb_busy()) env.tick();
    if (env.cycle() > f - 2) {
      env.fail("flush planned for cycle " + std::to_string(f) + " too late to start");
      return false;
    }
    run_until(f - 2);
    env.apb_start(true, reg::kCmd, 1);
    run_until(f + 1);
    if (env.model().last_init() != f) {
      env.fail("flush planned for cycle " + std::to_string(f) + " started its init in cycle " +
               std::to_string(env.model().last_init()));
      return false;
    }
    return true;
  }

  // A ring slot of a cycle not yet run, or run before the bench was
  // attached, holds an older cycle's value, so reading one fails the test.
  bool recorded(int64_t c, const char* what) const {
    if (c >= first_recorded_ && c <= last_recorded_ && c > last_recorded_ - static_cast<int64_t>(kStampRing))
      return true;
    env.fail(std::string(what) + " of cycle " + std::to_string(c) + " asked for, recorded cycles " +
             std::to_string(std::max(first_recorded_, last_recorded_ - static_cast<int64_t>(kStampRing) + 1)) +
             " to " + std::to_string(last_recorded_));
    return false;
  }

  uint32_t stamp_at(int64_t c) const {
    recorded(c, "timestamp");
    return stamps_[static_cast<size_t>(c) % kStampRing];
  }

  // GAP value in cycle c, recorded while the bench was attached
  uint32_t gap_at(int64_t c) const {
    recorded(c, "GAP");
    return gaps_[static_cast<size_t>(c) % kStampRing];
  }

  // Timestamp changes in the cycles c' with from < c' < to, from the stamps
  // recorded while the bench was attached (section 5.8, pass time).
  int stamp_changes(int64_t from, int64_t to) const {
    if (to - 1 > from && !(recorded(from, "timestamp") && recorded(to - 1, "timestamp"))) return 0;
    int changes = 0;
    for (int64_t c = from + 1; c < to; c++)
      if (stamps_[static_cast<size_t>(c) % kStampRing] != stamps_[static_cast<size_t>(c - 1) % kStampRing])
        changes++;
    return std::min(changes, asl::kStampChangesMax);
  }

 private:
  static constexpr size_t kStampRing = 1u << 14;
  static constexpr uint32_t kPoolFlows = 16;
  std::array<std::vector<Key>, kLanes> pool_;
  std::vector<uint32_t> stamps_ = std::vector<uint32_t>(kStampRing, 0);
  std::vector<uint32_t> gaps_   = std::vector<uint32_t>(kStampRing, 0);
  std::map<std::pair<int64_t, int>, Key> plan_;
  std::map<std::pair<int64_t, int>, uint8_t> classes_;
  std::map<std::pair<int64_t, int>, uint8_t> kinds_;
  std::map<std::pair<int64_t, int>, asl::DescTrace> traces_;
  int64_t last_planned_   = 0;
  int64_t first_recorded_ = -1;
  int64_t last_recorded_  = -1;
};

}  // namespace sweep
}  // namespace tb
