// ============================================================================
// tb_sweep.cpp : flowlet sweeper clears and pass overruns
// ============================================================================
#include "tb_sweep.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kLatency;

namespace {

// -------------------------------------------------------------- settings
constexpr uint8_t  kGroup      = 1;
constexpr uint32_t kBitSweep   = 1u << asl::kIrqSweepOvr;
constexpr int      kQuantum    = 6;
constexpr uint32_t kPeriodSlow = 16u << 16;   // four cycles a quantum
constexpr uint32_t kPeriodFast = 128u << 16;  // two quanta a cycle
constexpr uint32_t kGapSlow    = 16;
constexpr uint32_t kGapFast    = 64;
constexpr int      kWrap       = 4096;
constexpr int      kSettle     = 48;

uint16_t counter_addr(int index) { return static_cast<uint16_t>(reg::kCounters + 4 * index); }

int pass_limit(uint32_t gap) { return static_cast<int>((4095 - gap) / 2); }

std::vector<uint8_t> spread(Env& env, const std::vector<uint8_t>& members) {
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = members[s % members.size()];
  std::shuffle(slots.begin(), slots.end(), env.rng);
  return slots;
}

// -------------------------------------------------------------- bench
struct Sleeper {
  int     lane = 0;
  Key     key;
  int64_t last = 0;  // cycle of the write before the idle time
  int64_t back = 0;  // first packet after it
  int     age  = 0;  // wrapped age at the return, in quanta
};

class SweepBench {
 public:
  explicit SweepBench(Env& e) : env(e) {}

  Env& env;
  double load    = 0.0;
  int busy_lane  = -1;  // a new flow on busy_bank of this lane in every free cycle
  int busy_bank  = 0;
  int quiet_lane = -1;  // no background traffic on this lane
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
      for (int lane = 0; lane < kLanes; lane++) {
        asl::DescIn& desc = in.desc[lane];
        auto it           = plan_.find({c, lane});
        if (it != plan_.end())
          desc.key = it->second;
        else if (lane == busy_lane)
          desc.key = key_on(lane, busy_bank);
        else if (lane != quiet_lane && e.chance(load))
          desc.key = key_on(lane, -1);
        else
          continue;
        desc.valid = true;
        desc.group = kGroup;
        desc.leaf  = static_cast<uint16_t>(e.rand_below(asl::kLeaves));
        desc.len   = static_cast<uint16_t>(64 + e.rand_below(1400));
      }
    };
    env.on_decision = [this](Env&, int lane, const asl::DescTrace& trace, uint8_t, uint8_t kind) {
      if (!plan_.count({trace.t, lane})) return;
      classes_[{trace.t, lane}] = trace.cls;
      kinds_[{trace.t, lane}]   = kind;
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

 private:
  std::map<std::pair<int64_t, int>, Key> plan_;
  std::map<std::pair<int64_t, int>, uint8_t> classes_;
  std::map<std::pair<int64_t, int>, uint8_t> kinds_;
  int64_t last_planned_ = 0;
};

// Two packets of each sleeper, then one after an idle time of kWrap + age
// quanta and one more 20 cycles later. A return that has to move to a free
// cycle may add a quantum or two to the age.
std::vector<Sleeper> plan_sleepers(SweepBench& bench, int per_lane, int max_age, uint32_t period) {
  std::vector<Sleeper> sleepers;
  const int64_t base = bench.env.cycle() + 10;
  for (int lane = 0; lane < kLanes; lane++) {
    for (int i = 0; i < per_lane; i++) {
      Sleeper one;
      one.lane  = lane;
      one.key   = bench.reserve(lane);
      one.age   = static_cast<int>(bench.env.rand_below(static_cast<uint32_t>(max_age + 1)));
      int64_t first = bench.send(base + 3 * i + lane, lane, one.key);
      one.last      = bench.send(first + 20, lane, one.key);
      int64_t back  = bench.cycle_with_quanta(one.last, bench.quanta_at(one.last, period) + kWrap + one.age, period);
      one.back      = bench.send(back, lane, one.key);
      one.age       = static_cast<int>(bench.quanta_at(one.back, period) - bench.quanta_at(one.last, period)) - kWrap;
      bench.send(one.back + 20, lane, one.key);
      sleepers.push_back(one);
    }
  }
  return sleepers;
}

}  // namespace

// -------------------------------------------------------------- sweep
// Phase cancel: packets aimed at the engine's read of expired entries, on
// both sides of the window in which they cancel the sweep write. Phase clear: four cycles a quantum and gap 16, light traffic, and sleepers
// that return kWrap to kWrap + 15 quanta after their last write. Every pass
// ends in time, so each sleeper's entry is cleared before it wraps and the
// return starts a flowlet. Phase busy: a new flow on one bank of lane 0 in
// every cycle holds that bank's engine, so lane 0's pass overruns. Phase wrap:
// two quanta a cycle and gap 64, so every pass overruns on every lane, and a
// sleeper whose entry the sweeper did not reach in time finds it fresh again
// after the wrap and keeps its path. Every decision is compared with the
// model, FLT_WRITES is held to the model's range on every read, and
// SWEEP_OVR and its interrupt bit are compared at the end of each phase.
bool test_sweep(Env& env) {
  const char* name = "sweep";
  SweepBench bench(env);
  if (!env.flowlet()) {
    env.fail("sweep needs a flowlet build");
    return env.finish(name);
  }
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run(2);
  env.program_group(kGroup, spread(env, {3, 10, 18, 27, 34, 42, 51, 60}));
  env.apb_write(reg::kIrqEnable, kBitSweep);
  env.wait_init_done();
  for (int i = 0; i < 200 && (env.apb_read(reg::kStatus) & ASL_STATUS_WINDOW_MASK); i++) env.run(40);
  env.apb_write(reg::kIrqStatus, 0x7FF);

  // a read with no bank write near it fixes the sweep writes made at reset
  env.run(2 * asl::kCountSeen);
  bench.read_writes();
  bench.attach();

  // Cancel: expired entries on rows of one bank of a quiet lane, and a
  // packet of each entry's flow at an offset of -16 to +7 cycles from the
  // engine's read of the row. The engine of an idle bank reads a row every
  // two cycles, so the read is aimed from ten rows before.
  {
    env.apb_write(reg::kGap, kGapSlow);
    env.apb_write(reg::kClkPeriod, kPeriodSlow);
    env.run(4);
    const int lane   = 1 + static_cast<int>(env.rand_below(kLanes - 1));
    const int bank   = static_cast<int>(env.rand_below(8));
    const int lead   = 10;
    bench.quiet_lane = lane;
    bench.load       = 0.2;
    struct Target {
      int     row;
      int     offset;
      Key     key;
      int64_t back  = 0;
      int64_t after = 0;
      int64_t wrote = 0;
    };
    std::vector<Target> targets;
    for (int j = 0; j < 24; j++) {
      Target one;
      one.row    = 40 + 80 * j;
      one.offset = j - 16;
      one.key    = bench.key_at(lane, static_cast<uint32_t>(one.row * 8 + bank));
      targets.push_back(one);
    }

    // Planted just after a restart, the entries are young when the next pass
    // reads them and expired, not yet wrapped, in the pass after that.
    const int64_t passes = env.model().sweep_passes(lane);
    const int64_t limit  = env.cycle() + 3 * 4200;
    while (env.model().sweep_passes(lane) == passes && env.cycle() < limit) env.tick();
    const int64_t planted = env.model().sweep_passes(lane);
    for (int j = 0; j < 24; j++) bench.send(env.cycle() + 2 + 2 * j, lane, targets[static_cast<size_t>(j)].key);
    while (env.model().sweep_passes(lane) < planted + 2 && env.cycle() < limit + 3 * 4200) env.tick();
    for (Target& one : targets) {
      const int64_t give_up = env.cycle() + 3 * 4200;
      while (env.cycle() < give_up &&
             !(env.model().sweep_reading(lane, bank) && env.model().sweep_row(lane, bank) == one.row - lead))
        env.tick();
      if (env.cycle() >= give_up) {
        env.fail("cancel: the engine of lane " + std::to_string(lane) + " bank " + std::to_string(bank) +
                 " did not reach row " + std::to_string(one.row - lead));
        break;
      }
      const int64_t read  = env.cycle() + 2 * lead;
      const int64_t start = env.model().sweep_writes(lane);
      one.back            = bench.send(read + one.offset, lane, one.key);
      one.after           = bench.send(one.back + 40, lane, one.key);
      bench.run_until(read + 30);
      one.wrote = env.model().sweep_writes(lane) - start;
      bench.read_writes();
    }
    bench.settle();
    int cancelled = 0, written = 0;
    std::string pattern;
    for (const Target& one : targets) {
      if (bench.class_of(one.back, lane) != asl::kClassStart)
        env.fail("cancel: the return of row " + std::to_string(one.row) + " was class " +
                 std::to_string(bench.class_of(one.back, lane)) + ", expected a start");
      if (bench.class_of(one.after, lane) != asl::kClassHit)
        env.fail("cancel: the packet after the return of row " + std::to_string(one.row) + " was class " +
                 std::to_string(bench.class_of(one.after, lane)) + ", expected a hit on the new flowlet");
      pattern += " " + std::to_string(one.offset) + (one.wrote ? "w" : "c");
      (one.wrote ? written : cancelled)++;
    }
    printf("sweep cancel: lane %d bank %d, offset and model outcome (w written, c cancelled):%s\n", lane, bank,
           pattern.c_str());
    if (cancelled == 0 || written == 0)
      env.fail("cancel: the offsets gave " + std::to_string(cancelled) + " cancelled and " + std::to_string(written) +
               " written sweeps, so the plan missed the window");
    bench.quiet_lane = -1;
  }

  // clear
  {
    env.apb_write(reg::kGap, kGapSlow);
    env.apb_write(reg::kClkPeriod, kPeriodSlow);
    env.run(4);
    const uint32_t overruns = bench.read_overruns("clear, start");
    const int64_t writes    = bench.sweep_writes();
    bench.load              = 0.2;
    std::vector<Sleeper> sleepers = plan_sleepers(bench, 24, static_cast<int>(kGapSlow) - 2, kPeriodSlow);
    bench.settle();
    int starts = 0;
    for (const Sleeper& one : sleepers) {
      if (bench.class_of(one.back, one.lane) == asl::kClassStart) starts++;
      else
        env.fail("clear: sleeper on lane " + std::to_string(one.lane) + " back at t=" + std::to_string(one.back) +
                 " with wrapped age " + std::to_string(one.age) + " was class " +
                 std::to_string(bench.class_of(one.back, one.lane)) + ", expected a start after the sweeper cleared it");
    }
    const uint32_t now = bench.read_overruns("clear");
    if (now != overruns) env.fail("clear: SWEEP_OVR grew by " + std::to_string(now - overruns) + " with every pass in time");
    bench.check_bit("clear", false);
    const int64_t cleared = bench.sweep_writes() - writes;
    if (cleared < static_cast<int64_t>(sleepers.size()))
      env.fail("clear: the model made " + std::to_string(cleared) + " sweep writes for " +
               std::to_string(sleepers.size()) + " sleepers");
    printf("sweep clear: %zu sleepers, %d starts after the wrap time, %lld sweep writes, FLT_WRITES %u, SWEEP_OVR %u\n",
           sleepers.size(), starts, static_cast<long long>(cleared), bench.read_writes(), now);
  }

  // busy
  {
    const uint32_t overruns = bench.read_overruns("busy, start");
    const uint32_t drops    = env.model().counter(asl::kCntWbDrop);
    bench.busy_lane         = 0;
    bench.busy_bank         = static_cast<int>(env.rand_below(8));
    const int64_t hold      = 4LL * pass_limit(kGapSlow) + 6000;

    // Reads back to back from just before lane 0's overrun to just after it,
    // each against the counts after cycles t-4 to t of its data cycle t.
    const int64_t end = env.cycle() + hold;
    int around = 0, early = 0, late = 0;
    while (env.cycle() < end) {
      const bool near = !env.model().sweep_over(0) && env.model().sweep_changes(0) >= pass_limit(kGapSlow) - 1;
      const bool just = env.model().counter(asl::kCntSweepOvr) != overruns &&
                        env.cycle() - env.model().counter_event(asl::kCntSweepOvr) <= 2 * asl::kCountSeen + 2;
      if (!near && !just) {
        env.tick();
        continue;
      }
      while (env.apb_busy()) env.tick();
      const int64_t taken  = env.cycle() + 1;
      const uint32_t value = env.apb_read(counter_addr(asl::kCntSweepOvr));
      uint32_t low = 0, high = 0;
      if (!bench.overrun_range(taken, &low, &high)) {
        env.fail("busy: no model history of SWEEP_OVR around cycle " + std::to_string(taken));
        break;
      }
      if (value < low || value > high)
        env.fail("busy: SWEEP_OVR read taking its data in cycle " + std::to_string(taken) + " is " +
                 std::to_string(value) + ", model " + std::to_string(low) + " to " + std::to_string(high));
      around++;
      if (low != high && value == low) early++;
      if (low != high && value == high) late++;
    }
    bench.busy_lane = -1;
    env.run(200);
    const uint32_t now    = bench.read_overruns("busy");
    const uint32_t model  = env.model().counter(asl::kCntSweepOvr);
    if (model == overruns) env.fail("busy: the model counts no overrun, so the plan missed its case");
    bench.check_bit("busy", model != overruns);
    if (around == 0) env.fail("busy: no SWEEP_OVR read around the overrun");
    printf("sweep busy: %d SWEEP_OVR reads around the overrun, %d inside the four-cycle window (%d without it, "
           "%d with it)\n",
           around, early + late, early, late);
    printf("sweep busy: lane 0 bank %d held for %lld cycles, SWEEP_OVR +%u (model +%u), lane 0 pass count %d, "
           "WB_DROP +%u, FLT_WRITES %u\n",
           bench.busy_bank, static_cast<long long>(hold), now - overruns, model - overruns,
           env.model().sweep_changes(0), env.model().counter(asl::kCntWbDrop) - drops, bench.read_writes());
  }

  // wrap
  {
    env.apb_write(reg::kGap, kGapFast);
    env.apb_write(reg::kClkPeriod, kPeriodFast);
    env.run(4);
    const uint32_t overruns = bench.read_overruns("wrap, start");
    const int64_t writes    = bench.sweep_writes();
    uint32_t fresh_lanes    = 0;
    for (int lane = 0; lane < kLanes; lane++) fresh_lanes += env.model().sweep_over(lane) ? 0 : 1;
    bench.load              = 0.1;
    std::vector<Sleeper> sleepers = plan_sleepers(bench, 32, static_cast<int>(kGapFast) - 4, kPeriodFast);
    bench.settle();
    int kept = 0, starts = 0;
    for (const Sleeper& one : sleepers) {
      int cls = bench.class_of(one.back, one.lane);
      if (cls == asl::kClassHit && bench.kind_of(one.back, one.lane) == asl::kKeep) kept++;
      else if (cls == asl::kClassStart) starts++;
      else
        env.fail("wrap: sleeper on lane " + std::to_string(one.lane) + " back at t=" + std::to_string(one.back) +
                 " was class " + std::to_string(cls));
    }
    const uint32_t now = bench.read_overruns("wrap");
    // a pass already over its time when the phase starts is not counted again
    if (now - overruns < fresh_lanes)
      env.fail("wrap: SWEEP_OVR grew by " + std::to_string(now - overruns) + ", expected at least " +
               std::to_string(fresh_lanes) + ", a pass over its time on every lane not already over");
    bench.check_bit("wrap", true);
    if (kept == 0) env.fail("wrap: no sleeper found its entry fresh after the wrap");
    if (starts == 0) env.fail("wrap: the sweeper cleared no sleeper before the wrap");
    printf("sweep wrap: %zu sleepers, %d kept their path after the wrap, %d started, %lld sweep writes, SWEEP_OVR +%u, "
           "FLT_WRITES %u\n",
           sleepers.size(), kept, starts, static_cast<long long>(bench.sweep_writes() - writes), now - overruns,
           bench.read_writes());
  }

  // back to the reset period: the passes end in time again
  {
    env.apb_write(reg::kGap, kGapSlow);
    env.apb_write(reg::kClkPeriod, ASL_CLK_PERIOD_RESET);
    bench.load = 0.2;
    env.run(8400);
    const uint32_t overruns = bench.read_overruns("recover, start");
    env.apb_write(reg::kIrqStatus, kBitSweep);
    env.run(6000);
    const uint32_t now = bench.read_overruns("recover");
    if (now != overruns) env.fail("recover: SWEEP_OVR grew by " + std::to_string(now - overruns));
    bench.check_bit("recover", false);
  }

  bench.detach();
  int64_t passes = 0;
  for (int lane = 0; lane < kLanes; lane++) passes += env.model().sweep_passes(lane);
  printf("sweep: %lld passes, %lld sweep writes over four lanes\n", static_cast<long long>(passes),
         static_cast<long long>(bench.sweep_writes()));
  return env.finish(name);
}

}  // namespace tb
