// ============================================================================
// tb_sweep.cpp : flowlet sweeper clears and pass overruns
// ============================================================================
#include "tb_sweep.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_review.h"
#include "tb_sweep_bench.h"
#include "tb_vpi.h"

namespace tb {

using namespace sweep;

namespace {

// -------------------------------------------------------------- settings
constexpr uint32_t kPeriodSlow  = 16u << 16;   // four cycles a quantum
constexpr uint32_t kPeriodClear = 8u << 16;    // eight cycles a quantum
constexpr uint32_t kPeriodFast  = 128u << 16;  // two quanta a cycle
constexpr uint32_t kGapSlow     = 16;
constexpr uint32_t kGapFast     = 64;
constexpr int      kWrap        = 4096;
constexpr uint32_t kGapRestart  = 2048;  // L = 1023, one less than the changes of an idle pass
constexpr int      kIdlePass    = 4097;  // restart to restart with no bank taken (section 5.8)
constexpr uint32_t kBitFltPerr  = 1u << asl::kIrqFltPerr;
static_assert(asl::sweep_limit(kGapRestart) == 1023, "restart trials need a pass limit of 1023");

// -------------------------------------------------------------- flowlet words
// Entry layout of section 5.1, with even parity over bits 38:0
constexpr int kBitValid  = 37;
constexpr int kBitParity = 38;

uint64_t with_parity(uint64_t word) {
  word &= (1ull << kBitParity) - 1;
  return word | (static_cast<uint64_t>(__builtin_popcountll(word) & 1) << kBitParity);
}

// the entry a start installs (section 5.4)
uint64_t start_word(const asl::DescTrace& trace) {
  uint64_t word = static_cast<uint64_t>(trace.tq & 0xFFF) |
                  (static_cast<uint64_t>(trace.result.uplink & 0x3F) << 12) |
                  (static_cast<uint64_t>((trace.h0 >> 14) & 0x1FFFF) << 18) |
                  (static_cast<uint64_t>(trace.wrote_inherited) << 35) | (1ull << kBitValid);
  return with_parity(word);
}

int pass_limit(uint32_t gap) { return asl::sweep_limit(gap); }

// -------------------------------------------------------------- bench
struct Sleeper {
  int     lane = 0;
  Key     key;
  int64_t last = 0;  // cycle of the write before the idle time
  int64_t back = 0;  // first packet after it
  int     age  = 0;  // wrapped age at the return, in quanta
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

// reset, one group of eight members, the SWEEP_OVR interrupt enabled, and
// the post-init window closed
void start_block(Env& env) {
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run_release();
  env.program_group(kGroup, spread_slots(env, {3, 10, 18, 27, 34, 42, 51, 60}));
  env.apb_write(reg::kIrqEnable, kBitSweep);
  env.wait_init_done();
  for (int i = 0; i < 200 && (env.apb_read(reg::kStatus) & ASL_STATUS_WINDOW_MASK); i++) env.run(40);
  env.apb_write(reg::kIrqStatus, 0x7FF);
}

// passes of one lane counted in SWEEP_OVR and first over in a restart cycle
struct PassCount {
  int64_t overs   = 0;
  int64_t restart = 0;
};

PassCount pass_count(Env& env, int lane) {
  return {env.model().sweep_overs(lane), env.model().sweep_restart_overs(lane)};
}

}  // namespace

// -------------------------------------------------------------- sweep
// Phase cancel: packets aimed at the engine's read of expired entries, on both
// sides of the window in which they cancel the sweep write. Phase clear: eight
// cycles a quantum and gap 16, light traffic, and sleepers that return kWrap
// to kWrap + 15 quanta after their last write. Every pass ends in time, so
// each sleeper's entry is cleared before it wraps and the return starts a
// flowlet. Phase busy: a new flow on one bank of lane 0 in every cycle holds
// that bank's engine, so lane 0's pass overruns. Phase wrap: two quanta a
// cycle and gap 64, so every pass overruns on every lane, and a sleeper whose
// entry the sweeper did not reach in time finds it fresh again after the wrap
// and keeps its path. Every decision is compared with the model, FLT_WRITES is
// held to the model's range on every read, and SWEEP_OVR and its interrupt bit
// are compared at the end of each phase.
bool test_sweep(Env& env) {
  const char* name = "sweep";
  SweepBench bench(env);
  if (!env.flowlet()) {
    env.fail("sweep needs a flowlet build");
    return env.finish(name);
  }
  start_block(env);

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

  // Clear. An idle pass takes 1,024 quanta at four cycles a quantum, which
  // is the limit for gap 16, so this phase runs at eight.
  {
    env.apb_write(reg::kGap, kGapSlow);
    env.apb_write(reg::kClkPeriod, kPeriodClear);
    env.run(4);

    // passes begun at the slower rate may still go over, so start on new ones
    std::array<int64_t, kLanes> begun{};
    for (int lane = 0; lane < kLanes; lane++) begun[lane] = env.model().sweep_passes(lane);
    const int64_t give_up = env.cycle() + 3 * 4200;
    for (int lane = 0; lane < kLanes; lane++)
      while (env.model().sweep_passes(lane) == begun[lane] && env.cycle() < give_up) env.tick();
    if (env.cycle() >= give_up) env.fail("clear: a lane did not restart its pass");
    const uint32_t overruns = bench.read_overruns("clear, start");
    env.apb_write(reg::kIrqStatus, kBitSweep);
    const int64_t writes    = bench.sweep_writes();
    bench.load              = 0.2;
    std::vector<Sleeper> sleepers = plan_sleepers(bench, 24, static_cast<int>(kGapSlow) - 2, kPeriodClear);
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

// -------------------------------------------------------------- sweep_restart
// Phase clear: at two quanta a cycle the timestamp changes in every cycle, so
// the pass that starts after the last clear cycle R is first over its limit L
// in cycle R+L+2 on every lane. The next flush places its first clear cycle
// from 2 cycles before to 2 cycles after that cycle. At offset 0 the pass
// would first go over its limit in a restart cycle and must not be counted.
// Phase end: lanes 1 to 3 carry no descriptor, so their passes take exactly
// 4097 cycles and see 1023 or 1024 timestamp changes at four cycles a
// quantum. With L = 1023 one pass in four reaches L+1 only in the restart
// cycle that ends it and must not be counted. Lane 0 carries traffic in both
// phases. The outcome of each trial and pass, worked out from the recorded
// timestamps, must match the model's per-lane counts, and SWEEP_OVR and its
// interrupt bit must match both.
bool test_sweep_restart(Env& env) {
  const char* name = "sweep_restart";
  SweepBench bench(env);
  if (!env.flowlet()) {
    env.fail("sweep_restart needs a flowlet build");
    return env.finish(name);
  }
  start_block(env);
  bench.reuse = 0.5;
  bench.attach();
  int restart_cases = 0, counted_cases = 0, quiet_cases = 0;

  // clear
  {
    env.apb_write(reg::kGap, kGapFast);
    env.apb_write(reg::kClkPeriod, kPeriodFast);
    bench.load      = 0.3;
    const int limit = pass_limit(kGapFast);
    env.flush();
    env.wait_init_done();
    int64_t init = env.model().last_init();
    bench.run_until(init + 1000);
    uint32_t overruns = bench.read_overruns("restart clear, start");
    env.apb_write(reg::kIrqStatus, kBitSweep);

    std::vector<int> offsets = {-2, -1, 0, 1, 2, 0, 0, -1, 1};
    std::shuffle(offsets.begin(), offsets.end(), env.rng);
    std::string pattern;
    for (int offset : offsets) {
      const int64_t restart = init + asl::kClearLast;
      const int64_t first   = restart + limit + 2;
      const int64_t flush   = first - asl::kClearFirst + offset;
      std::array<PassCount, kLanes> before{};
      for (int lane = 0; lane < kLanes; lane++) before[lane] = pass_count(env, lane);
      if (!bench.flush_at(flush)) break;
      init = flush;

      // pass time at the last cycle of the old pass and at the first clear cycle
      const int64_t clear = flush + asl::kClearFirst;
      bench.run_until(clear + 1);
      const int  at_last    = bench.stamp_changes(restart, clear - 1);
      const int  at_clear   = bench.stamp_changes(restart, clear);
      const bool counted    = at_last > limit;
      const bool in_restart = !counted && at_clear > limit;
      if (at_clear != static_cast<int>(clear - restart - 1))
        env.fail("restart clear: " + std::to_string(at_clear) + " timestamp changes from cycle " +
                 std::to_string(restart) + " to " + std::to_string(clear) + ", expected one a cycle");

      bench.run_until(flush + 1000);
      const uint32_t now = bench.read_overruns("restart clear, offset " + std::to_string(offset));
      bench.check_bit("restart clear, offset " + std::to_string(offset), counted);
      for (int lane = 0; lane < kLanes; lane++) {
        const PassCount after = pass_count(env, lane);
        if (after.overs - before[lane].overs != (counted ? 1 : 0) ||
            after.restart - before[lane].restart != (in_restart ? 1 : 0))
          env.fail("restart clear, offset " + std::to_string(offset) + ": model lane " + std::to_string(lane) +
                   " counted " + std::to_string(after.overs - before[lane].overs) + " and " +
                   std::to_string(after.restart - before[lane].restart) +
                   " over in a restart cycle, section 5.8 gives " + std::to_string(counted) + " and " +
                   std::to_string(in_restart));
      }
      if (now - overruns != (counted ? static_cast<uint32_t>(kLanes) : 0u))
        env.fail("restart clear, offset " + std::to_string(offset) + ": SWEEP_OVR grew by " +
                 std::to_string(now - overruns) + ", expected " + std::to_string(counted ? kLanes : 0));
      printf("sweep_restart clear: offset %+d, clear from cycle %lld, pass time %d in the cycle before and %d in "
             "it, limit %d, SWEEP_OVR +%u (%s)\n",
             offset, static_cast<long long>(clear), at_last, at_clear, limit, now - overruns,
             counted ? "counted" : in_restart ? "over in the restart cycle, not counted" : "in time");
      pattern += " " + std::to_string(offset) + (counted ? "c" : in_restart ? "r" : "-");
      restart_cases += in_restart ? kLanes : 0;
      counted_cases += counted ? kLanes : 0;
      quiet_cases += !counted && !in_restart ? kLanes : 0;
      overruns = now;
    }
    printf("sweep_restart clear: offset and outcome (c counted, r over in the restart cycle, - in time):%s\n",
           pattern.c_str());
  }

  // end
  {
    const int quiet = 0xE;
    env.apb_write(reg::kGap, kGapRestart);
    env.apb_write(reg::kClkPeriod, kPeriodSlow);
    bench.quiet_mask = quiet;
    bench.load       = 0.3;
    const int limit  = pass_limit(kGapRestart);
    env.flush();
    env.wait_init_done();
    int64_t restart = env.model().last_init() + asl::kClearLast;
    bench.run_until(restart + 200);
    const uint32_t base   = bench.read_overruns("restart end, start");
    const int64_t  lane0  = env.model().sweep_overs(0);
    int64_t quiet_counted = 0;
    int ends = 0, in_restart_passes = 0;
    std::string pattern;
    for (int pass = 0; pass < 8; pass++) {
      std::array<PassCount, kLanes> before{};
      std::array<int64_t, kLanes> passes{};
      for (int lane = 0; lane < kLanes; lane++) {
        before[lane] = pass_count(env, lane);
        passes[lane] = env.model().sweep_passes(lane);
      }
      const int64_t give_up = restart + kIdlePass + 64;
      while (env.model().sweep_passes(1) == passes[1] && env.cycle() < give_up) env.tick();
      const int64_t end = env.cycle() - 1;
      if (end - restart != kIdlePass) {
        env.fail("restart end: lane 1 restarted " + std::to_string(end - restart) + " cycles after cycle " +
                 std::to_string(restart) + ", expected " + std::to_string(kIdlePass) + " with no bank taken");
        break;
      }
      for (int lane = 2; lane < kLanes; lane++)
        if (env.model().sweep_passes(lane) != passes[lane] + 1)
          env.fail("restart end: lane " + std::to_string(lane) + " did not restart with lane 1 in cycle " +
                   std::to_string(end));

      const int  at_last    = bench.stamp_changes(restart, end - 1);
      const int  at_end     = bench.stamp_changes(restart, end);
      const bool counted    = at_last > limit;
      const bool in_restart = !counted && at_end > limit;
      for (int lane = 1; lane < kLanes; lane++) {
        const PassCount after = pass_count(env, lane);
        if (after.overs - before[lane].overs != (counted ? 1 : 0) ||
            after.restart - before[lane].restart != (in_restart ? 1 : 0))
          env.fail("restart end, pass " + std::to_string(pass) + ": model lane " + std::to_string(lane) +
                   " counted " + std::to_string(after.overs - before[lane].overs) + " and " +
                   std::to_string(after.restart - before[lane].restart) +
                   " over in a restart cycle, section 5.8 gives " + std::to_string(counted) + " and " +
                   std::to_string(in_restart));
      }
      quiet_counted += counted ? 3 : 0;
      in_restart_passes += in_restart ? 1 : 0;
      restart_cases += in_restart ? 3 : 0;
      counted_cases += counted ? 3 : 0;
      quiet_cases += !counted && !in_restart ? 3 : 0;

      // lane 0 adds its own passes, taken from the model
      bench.run_until(end + 100);
      const uint32_t now      = bench.read_overruns("restart end, pass " + std::to_string(pass));
      const int64_t  expected = quiet_counted + env.model().sweep_overs(0) - lane0;
      if (static_cast<int64_t>(now - base) != expected)
        env.fail("restart end, pass " + std::to_string(pass) + ": SWEEP_OVR grew by " + std::to_string(now - base) +
                 ", expected " + std::to_string(expected) + " (" + std::to_string(quiet_counted) +
                 " from lanes 1 to 3)");
      printf("sweep_restart end: pass %d of lanes 1 to 3 restarts in cycle %lld, pass time %d in the cycle before "
             "and %d in it, limit %d, SWEEP_OVR +%u since the start (%s)\n",
             pass, static_cast<long long>(end), at_last, at_end, limit, now - base,
             counted ? "counted" : in_restart ? "over in the restart cycle, not counted" : "in time");
      pattern += counted ? " c" : in_restart ? " r" : " -";
      restart = end;
      ends++;
    }
    printf("sweep_restart end: %d passes of lanes 1 to 3 (c counted, r over in the restart cycle):%s, lane 0 "
           "counted %lld\n",
           ends, pattern.c_str(), static_cast<long long>(env.model().sweep_overs(0) - lane0));
    if (in_restart_passes == 0) env.fail("restart end: no pass of lanes 1 to 3 reached its limit in a restart cycle");
    bench.quiet_mask = 0;
  }

  if (restart_cases == 0) env.fail("no pass went over its limit in a restart cycle, so the plan missed its case");
  if (counted_cases == 0) env.fail("no pass was counted, so the plan missed the neighbouring case");
  printf("sweep_restart: %d lane passes over in a restart cycle, %d counted, %d in time\n", restart_cases,
         counted_cases, quiet_cases);
  bench.detach();
  return env.finish(name);
}

// -------------------------------------------------------------- sweep_parity
// At four cycles a quantum and gap 16, one lane without background traffic
// gets 24 flows of one packet each. Every second entry has one bit flipped
// (parity, tag, path, inherited or contended, never valid or ts) and is
// reported to the model. Once the engines have tested every entry while it
// was older than the clear age, the flipped words must be unchanged in the
// banks and every other entry must have its valid bit cleared with the parity
// recomputed, FLT_PERR and its interrupt bit must not have moved, and the
// model must count a skip for every flipped entry and a sweep write for every
// other one. The flows then return before the wrap: every return is a start,
// and FLT_PERR grows by exactly the flipped entries.
bool test_sweep_parity(Env& env) {
  const char* name = "sweep_parity";
  SweepBench bench(env);
  if (!env.flowlet()) {
    env.fail("sweep_parity needs a flowlet build");
    return env.finish(name);
  }
  start_block(env);
  env.apb_write(reg::kGap, kGapSlow);
  env.apb_write(reg::kClkPeriod, kPeriodSlow);
  env.run(4);
  const int lane   = static_cast<int>(env.rand_below(kLanes));
  const uint32_t clear_age = asl::sweep_clear_age(kGapSlow);
  bench.quiet_mask = 1 << lane;
  bench.load       = 0.2;
  bench.reuse      = 0.5;
  bench.attach();
  env.run(100);

  struct Planted {
    Key      key;
    uint32_t index = 0;
    int64_t  t     = 0;
    bool     bad   = false;
    int      bit   = -1;
    uint64_t word  = 0;  // as planted, before the flip
    int64_t  back  = 0;
    int64_t  after = 0;
  };
  std::vector<Planted> planted(24);
  const int64_t base = env.cycle() + 10;
  for (size_t i = 0; i < planted.size(); i++) {
    Planted& one = planted[i];
    one.key      = bench.reserve(lane);
    one.index    = bench.h0_of(one.key) & 0x3FFF;
    one.bad      = i % 2 == 1;
    one.t        = bench.send(base + 4 * static_cast<int64_t>(i), lane, one.key);
  }
  bench.settle();
  env.run(200);

  // the planted words, then the flips
  const std::vector<int> bits = {kBitParity, 12, 15, 17, 18, 25, 34, 35, 36};
  for (Planted& one : planted) {
    const asl::DescTrace* trace = bench.trace_of(one.t, lane);
    if (!trace || trace->cls != asl::kClassStart || !trace->wrote) {
      env.fail("parity: the first packet of index " + std::to_string(one.index) + " did not start a flowlet");
      continue;
    }
    const std::string ram = flt_ram(lane, static_cast<int>(one.index & 7));
    const int row         = static_cast<int>(one.index >> 3);
    uint64_t word         = 0;
    if (!read_word(ram, row, word)) {
      env.fail("no VPI access to " + ram);
      return env.finish(name);
    }
    one.word = start_word(*trace);
    if (word != one.word)
      env.fail("parity: lane " + std::to_string(lane) + " index " + std::to_string(one.index) + " holds " +
               hex(word) + ", the start wrote " + hex(one.word));
    if (!one.bad) continue;
    one.bit = bits[env.rand_below(static_cast<uint32_t>(bits.size()))];
    write_word(ram, row, one.word ^ (1ull << one.bit));
    env.model().inject_flt_error(lane, one.index);
  }
  const int64_t flipped = env.cycle();
  const uint32_t perr   = bench.read_settled(asl::kCntFltPerr);
  const int64_t writes  = env.model().sweep_writes(lane);
  const size_t  skips   = env.model().sweep_bad_skips(lane).size();
  int bad_count = 0;
  for (const Planted& one : planted) bad_count += one.bad ? 1 : 0;

  // wait for a skip of every flipped entry and a sweep write of every other one
  auto skipped = [&](uint32_t index) {
    const auto& list = env.model().sweep_bad_skips(lane);
    for (size_t i = skips; i < list.size(); i++)
      if (list[i].second == index) return true;
    return false;
  };
  auto all_done = [&]() {
    for (const Planted& one : planted)
      if (one.bad && !skipped(one.index)) return false;
    return env.model().sweep_writes(lane) - writes >= static_cast<int64_t>(planted.size()) - bad_count;
  };
  const int64_t wrap_at = base + 4LL * kWrap - 400;  // four cycles a quantum
  while (!all_done() && env.cycle() < wrap_at) env.tick();
  if (!all_done())
    env.fail("parity: the model did not test every planted entry as expired before the wrap, so the plan missed "
             "its case");
  env.run(50);

  // banks, counter and interrupt before any lookup
  int kept = 0, cleared = 0;
  for (const Planted& one : planted) {
    uint64_t word = 0;
    read_word(flt_ram(lane, static_cast<int>(one.index & 7)), static_cast<int>(one.index >> 3), word);
    const uint64_t expected = one.bad ? one.word ^ (1ull << one.bit) : with_parity(one.word & ~(1ull << kBitValid));
    if (word != expected)
      env.fail(std::string("parity: ") + (one.bad ? "flipped" : "good") + " entry at index " +
               std::to_string(one.index) + " holds " + hex(word) + " after the sweeper tested it, expected " +
               hex(expected));
    else
      (one.bad ? kept : cleared)++;
  }
  const uint32_t perr_quiet = bench.read_settled(asl::kCntFltPerr);
  if (perr_quiet != perr)
    env.fail("parity: FLT_PERR moved from " + std::to_string(perr) + " to " + std::to_string(perr_quiet) +
             " with no lookup of a flipped entry");
  if (env.apb_read(reg::kIrqStatus) & kBitFltPerr) env.fail("parity: IRQ_STATUS.FLT_PERR set with no lookup");
  const int64_t sweep_writes = env.model().sweep_writes(lane) - writes;
  const auto&   list         = env.model().sweep_bad_skips(lane);

  // age of each skipped entry in its Check cycle, from the recorded stamps
  uint32_t youngest = 4096, oldest = 0;
  for (size_t i = skips; i < list.size(); i++) {
    for (const Planted& one : planted) {
      if (one.index != list[i].second) continue;
      const uint32_t age = (bench.stamp_at(list[i].first) - static_cast<uint32_t>(one.word & 0xFFF)) & 0xFFF;
      youngest           = std::min(youngest, age);
      oldest             = std::max(oldest, age);
      if (age <= clear_age)
        env.fail("parity: the model skipped index " + std::to_string(one.index) + " at age " + std::to_string(age) +
                 ", not older than " + std::to_string(clear_age));
    }
  }
  printf("sweep_parity: lane %d, %d entries flipped and %d not, flipped at cycle %lld, %zu skips of a flipped "
         "expired entry at ages %u to %u quanta (expired above %u), %lld sweep writes, %d flipped words kept and "
         "%d good words cleared in the banks, FLT_PERR %u before the returns\n",
         lane, bad_count, static_cast<int>(planted.size()) - bad_count, static_cast<long long>(flipped),
         list.size() - skips, youngest, oldest, clear_age, static_cast<long long>(sweep_writes), kept, cleared,
         perr_quiet);
  if (sweep_writes != static_cast<int64_t>(planted.size()) - bad_count)
    env.fail("parity: the model made " + std::to_string(sweep_writes) + " sweep writes for " +
             std::to_string(planted.size() - static_cast<size_t>(bad_count)) + " good entries");

  // returns before the wrap, and one more packet of each
  const int64_t back = env.cycle() + 10;
  for (size_t i = 0; i < planted.size(); i++) {
    Planted& one = planted[i];
    one.back     = bench.send(back + 4 * static_cast<int64_t>(i), lane, one.key);
    one.after    = bench.send(one.back + 20, lane, one.key);
  }
  bench.settle();
  for (const Planted& one : planted) {
    if (bench.class_of(one.back, lane) != asl::kClassStart)
      env.fail("parity: the return of index " + std::to_string(one.index) + " was class " +
               std::to_string(bench.class_of(one.back, lane)) + ", expected a start");
    if (bench.class_of(one.after, lane) != asl::kClassHit)
      env.fail("parity: the packet after the return of index " + std::to_string(one.index) + " was class " +
               std::to_string(bench.class_of(one.after, lane)) + ", expected a hit");
  }
  const uint32_t perr_end = bench.read_settled(asl::kCntFltPerr);
  if (perr_end - perr != static_cast<uint32_t>(bad_count))
    env.fail("parity: FLT_PERR grew by " + std::to_string(perr_end - perr) + " over the returns, expected " +
             std::to_string(bad_count));
  if (!(env.apb_read(reg::kIrqStatus) & kBitFltPerr))
    env.fail("parity: IRQ_STATUS.FLT_PERR clear after the returns");
  printf("sweep_parity: returns before the wrap, FLT_PERR +%u, every return a start\n", perr_end - perr);
  bench.detach();
  return env.finish(name);
}

namespace {

// -------------------------------------------------------------- GAP trials
constexpr uint32_t kGapDeep   = 3072;  // L = 511, far below the pass time near a pass end
constexpr int      kGapHold   = 1000;  // cycles a held low GAP stays after the restart
constexpr int      kClearLead = 1000;  // first clear cycle after the last restart

enum GapVariant { kGapPulse, kGapHeld, kGapEdge, kGapLate };

const char* variant_name(int variant) {
  return variant == kGapPulse ? "pulse" : variant == kGapHeld ? "held" : variant == kGapEdge ? "edge" : "late";
}

// GAP value whose limit is exactly limit, for limits up to 1024
constexpr uint32_t gap_for_limit(int limit) { return static_cast<uint32_t>(4094 - 2 * limit); }
static_assert(asl::sweep_limit(gap_for_limit(1024)) == 1024 && asl::sweep_limit(gap_for_limit(511)) == 511,
              "GAP for a pass limit out of step with the clear age");

// Passes of one lane over their time from cycle restart+1 to cycle to, by
// the pass rules of section 5.8 applied to the recorded timestamps and GAP
// values, with the restart cycles named by the caller.
struct GapOutcome {
  int     counted    = 0;
  int     in_restart = 0;
  int64_t over_at    = -1;  // first cycle over its time
};

GapOutcome spec_outcome(const SweepBench& bench, int64_t restart, int64_t to,
                        const std::function<bool(int64_t)>& is_restart) {
  GapOutcome out;
  int  changes = 0;
  bool over    = false;
  for (int64_t c = restart + 1; c <= to; c++) {
    const int limit = pass_limit(bench.gap_at(c));
    if (is_restart(c)) {
      if (!over && changes > limit) out.in_restart++;
      changes = 0;
      over    = false;
      continue;
    }
    if (!over && changes > limit) {
      over = true;
      out.counted++;
      if (out.over_at < 0) out.over_at = c;
    }
    if (bench.stamp_at(c) != bench.stamp_at(c - 1)) changes = std::min(changes + 1, asl::kStampChangesMax);
  }
  return out;
}

char outcome_code(const GapOutcome& out) { return out.counted ? 'c' : out.in_restart ? 'r' : '-'; }

const char* outcome_name(const GapOutcome& out) {
  return out.counted ? "counted" : out.in_restart ? "over in the restart cycle, not counted" : "in time";
}

}  // namespace

// -------------------------------------------------------------- sweep_gap
// A GAP write lowers the pass limit so that it first takes effect two cycles
// before to two cycles after a restart cycle. Phase end: no lane carries a
// descriptor, so every pass takes exactly 4097 cycles at four cycles a quantum
// with GAP 16 (L = 1024). The write takes the limit to 511 for two cycles
// (pulse) or for 1,000 cycles after the restart (held), or to one less than
// the pass time of the restart cycle for two cycles (edge). A late trial is an
// edge trial 1 or 2 cycles before a restart cycle whose pass time is one more
// than that of the cycle before it. At offset -1 the pass then reaches the new
// limit only in the restart cycle, and at offset -2 the limit is back to 1024
// by then. A late trial waits for such a pass. Phase clear: at two quanta a
// cycle, GAP 64 and traffic on every lane, a flush places its first clear
// cycle 1,000 cycles into a pass and a pulse or edge write takes effect one
// cycle before it, in it or one cycle after it. A limit of 511 that takes
// effect before the restart cycle makes the pass over in the cycle it takes
// effect, and one that takes effect in a restart cycle is not counted. The
// outcome of each trial, worked out from the recorded timestamps and GAP
// values, must match the model's per-lane counts, SWEEP_OVR must grow by
// exactly four for a counted trial and its IRQ_STATUS bit must be set only
// then.
bool test_sweep_gap(Env& env) {
  const char* name = "sweep_gap";
  SweepBench bench(env);
  if (!env.flowlet()) {
    env.fail("sweep_gap needs a flowlet build");
    return env.finish(name);
  }
  start_block(env);
  bench.reuse = 0.5;
  bench.attach();
  std::map<std::string, int> reached;  // phase, offset and outcome code

  // one trial's model counts, SWEEP_OVR and interrupt bit against the outcome
  auto judge = [&](const std::string& what, const std::array<PassCount, kLanes>& before, uint32_t base,
                   const GapOutcome& out, uint32_t* now) {
    *now = bench.read_overruns(what);
    bench.check_bit(what, out.counted > 0);
    for (int lane = 0; lane < kLanes; lane++) {
      const PassCount after = pass_count(env, lane);
      if (after.overs - before[lane].overs != out.counted ||
          after.restart - before[lane].restart != out.in_restart)
        env.fail(what + ": model lane " + std::to_string(lane) + " counted " +
                 std::to_string(after.overs - before[lane].overs) + " and " +
                 std::to_string(after.restart - before[lane].restart) +
                 " over in a restart cycle, section 5.8 gives " + std::to_string(out.counted) + " and " +
                 std::to_string(out.in_restart));
    }
    if (*now - base != static_cast<uint32_t>(kLanes * out.counted))
      env.fail(what + ": SWEEP_OVR grew by " + std::to_string(*now - base) + ", expected " +
               std::to_string(kLanes * out.counted));
  };

  // end
  {
    env.apb_write(reg::kGap, kGapSlow);
    env.apb_write(reg::kClkPeriod, kPeriodSlow);
    bench.quiet_mask = (1 << kLanes) - 1;
    bench.load       = 0.0;
    env.flush();
    env.wait_init_done();
    int64_t restart = env.model().last_init() + asl::kClearLast;
    bench.run_until(restart + 200);
    uint32_t overruns = bench.read_overruns("gap end, start");
    env.apb_write(reg::kIrqStatus, kBitSweep);

    std::vector<std::pair<int, int>> trials;
    for (int offset = -2; offset <= 2; offset++)
      for (int variant : {kGapPulse, kGapHeld, kGapEdge}) trials.push_back({offset, variant});
    trials.push_back({-1, kGapLate});
    trials.push_back({-2, kGapLate});
    std::shuffle(trials.begin(), trials.end(), env.rng);
    std::string pattern;
    int waits = 0;
    for (size_t trial = 0; trial < trials.size(); trial++) {
      const auto [offset, variant] = trials[trial];
      const int64_t end    = restart + kIdlePass;
      const int64_t effect = end + offset;
      const int64_t passes_at_start = env.model().sweep_passes(1);
      const std::string what =
          "gap end, offset " + std::to_string(offset) + " " + variant_name(variant);
      while (env.apb_busy()) env.tick();
      if (env.cycle() > effect - 3) {
        env.fail(what + ": GAP write planned for cycle " + std::to_string(effect) + " too late");
        break;
      }

      // Edge: the limit one below the pass time of the restart cycle, whose
      // timestamps are known from the fixed period.
      bench.run_until(effect - 3);
      const int planned = bench.stamp_changes(restart, env.cycle()) +
                          static_cast<int>(bench.quanta_at(end - 1, kPeriodSlow) -
                                           bench.quanta_at(env.cycle() - 1, kPeriodSlow));
      const bool edge    = variant == kGapEdge || variant == kGapLate;
      const uint32_t low = edge ? gap_for_limit(planned - 1) : kGapDeep;
      const bool last_changes =
          bench.quanta_at(end - 1, kPeriodSlow) != bench.quanta_at(end - 2, kPeriodSlow);
      if (variant == kGapLate && !last_changes) {
        if (++waits > 8) {
          env.fail(what + ": no pass whose timestamp changes in the cycle before its restart cycle");
          break;
        }
        bench.run_until(end + 1);
        if (env.model().sweep_passes(1) != passes_at_start + 1)
          env.fail(what + ": lane 1 did not restart in cycle " + std::to_string(end) + " while waiting");
        restart = end;
        trial--;
        continue;
      }
      if (low < 1 || low > 3072) {
        env.fail(what + ": edge GAP " + std::to_string(low) + " out of range");
        break;
      }

      std::array<PassCount, kLanes> before{};
      std::array<int64_t, kLanes> passes{};
      for (int lane = 0; lane < kLanes; lane++) {
        before[lane] = pass_count(env, lane);
        passes[lane] = env.model().sweep_passes(lane);
      }
      const int64_t stop = std::max(end, effect + 2) + 1;
      while (env.cycle() < stop) {
        const int64_t c = env.cycle();
        if (c == effect - 2) env.apb_start(true, reg::kGap, low);
        if (c == effect && variant != kGapHeld) env.apb_start(true, reg::kGap, kGapSlow);
        env.tick();
        if (c == end - 1 || c == end)
          for (int lane = 0; lane < kLanes; lane++)
            if (env.model().sweep_passes(lane) != passes[lane] + (c == end ? 1 : 0))
              env.fail(what + ": lane " + std::to_string(lane) + " did not restart exactly in cycle " +
                       std::to_string(end) + ", 4,097 cycles after cycle " + std::to_string(restart));
      }
      // The held write-back has its setup phase in end + kGapHold, so GAP
      // returns two cycles later. The checks below read the GAP recorded in
      // that cycle, so the run must pass it first.
      const int64_t back = variant == kGapHeld ? end + kGapHold + 2 : effect + 2;
      if (variant == kGapHeld) {
        while (env.apb_busy()) env.tick();
        if (env.cycle() > back - 2) {
          env.fail(what + ": GAP write-back planned for cycle " + std::to_string(back - 2) + " too late");
          break;
        }
        bench.run_until(back - 2);
        env.apb_start(true, reg::kGap, kGapSlow);
      }
      bench.run_until(std::max(std::max(end, effect), back) + 100);

      // the write took effect in the planned cycle (section 3.1)
      if (bench.gap_at(effect - 1) != kGapSlow || bench.gap_at(effect) != low || bench.gap_at(back - 1) != low ||
          bench.gap_at(back) != kGapSlow)
        env.fail(what + ": GAP " + std::to_string(bench.gap_at(effect - 1)) + ", " +
                 std::to_string(bench.gap_at(effect)) + " in cycles " + std::to_string(effect - 1) + " and " +
                 std::to_string(effect) + ", " + std::to_string(bench.gap_at(back - 1)) + ", " +
                 std::to_string(bench.gap_at(back)) + " in cycles " + std::to_string(back - 1) + " and " +
                 std::to_string(back) + ", planned " + std::to_string(kGapSlow) + ", " + std::to_string(low) +
                 ", " + std::to_string(low) + ", " + std::to_string(kGapSlow));
      const int at_end = bench.stamp_changes(restart, end);
      if (edge && at_end != planned)
        env.fail(what + ": pass time " + std::to_string(at_end) + " in the restart cycle, planned " +
                 std::to_string(planned) + ", so the edge plan missed its case");

      const GapOutcome out = spec_outcome(bench, restart, env.cycle() - 1, [end](int64_t c) { return c == end; });
      uint32_t now         = 0;
      judge(what, before, overruns, out, &now);
      const int at_effect = effect <= end ? bench.stamp_changes(restart, effect) : bench.stamp_changes(end, effect);
      printf("sweep_gap end: offset %+d %s, restart cycle %lld, GAP %u (L %d) from cycle %lld to %lld, pass time "
             "%d in cycle %lld and %d in the restart cycle, over at %lld, SWEEP_OVR +%u, IRQ bit %d (%s)\n",
             offset, variant_name(variant), static_cast<long long>(end), low, pass_limit(low),
             static_cast<long long>(effect), static_cast<long long>(back - 1), at_effect,
             static_cast<long long>(effect), at_end, static_cast<long long>(out.over_at), now - overruns,
             out.counted > 0 ? 1 : 0, outcome_name(out));
      pattern += " " + std::to_string(offset) + variant_name(variant)[0] + outcome_code(out);
      reached["end " + std::to_string(offset) + outcome_code(out)]++;
      overruns = now;
      restart  = end;
    }
    printf("sweep_gap end: offset, variant (p pulse, h held, e edge, l late) and outcome (c counted, r over in "
           "the restart cycle, - in time):%s, %d passes waited for late trials\n",
           pattern.c_str(), waits);
    bench.quiet_mask = 0;
  }

  // clear
  {
    env.apb_write(reg::kGap, kGapFast);
    env.apb_write(reg::kClkPeriod, kPeriodFast);
    bench.load = 0.3;
    env.flush();
    env.wait_init_done();
    int64_t restart = env.model().last_init() + asl::kClearLast;
    bench.run_until(restart + 200);
    uint32_t overruns = bench.read_overruns("gap clear, start");
    env.apb_write(reg::kIrqStatus, kBitSweep);

    std::vector<std::pair<int, int>> trials;
    for (int offset = -1; offset <= 1; offset++)
      for (int variant : {kGapPulse, kGapEdge}) trials.push_back({offset, variant});
    std::shuffle(trials.begin(), trials.end(), env.rng);
    std::string pattern;
    for (const auto& [offset, variant] : trials) {
      const int64_t clear  = restart + kClearLead;
      const int64_t flush  = clear - asl::kClearFirst;
      const int64_t effect = clear + offset;
      const std::string what =
          "gap clear, offset " + std::to_string(offset) + " " + variant_name(variant);

      // The timestamp changes in every cycle, so the pass time of the first
      // clear cycle is kClearLead - 1.
      const uint32_t low = variant == kGapEdge ? gap_for_limit(kClearLead - 2) : kGapDeep;
      while (env.apb_busy()) env.tick();
      if (env.cycle() > flush - 2) {
        env.fail(what + ": flush planned for cycle " + std::to_string(flush) + " too late");
        break;
      }
      bench.run_until(flush - 2);
      std::array<PassCount, kLanes> before{};
      for (int lane = 0; lane < kLanes; lane++) before[lane] = pass_count(env, lane);

      // the CMD write in cycles flush-2 and flush-1, the GAP writes after it
      while (env.cycle() < effect + 3) {
        const int64_t c = env.cycle();
        if (c == flush - 2) env.apb_start(true, reg::kCmd, 1);
        if (c == effect - 2) env.apb_start(true, reg::kGap, low);
        if (c == effect) env.apb_start(true, reg::kGap, kGapFast);
        env.tick();
      }
      if (env.model().last_init() != flush) {
        env.fail(what + ": flush planned for cycle " + std::to_string(flush) + " started its init in cycle " +
                 std::to_string(env.model().last_init()));
        break;
      }
      bench.run_until(clear + 100);
      if (bench.gap_at(effect - 1) != kGapFast || bench.gap_at(effect) != low || bench.gap_at(effect + 1) != low ||
          bench.gap_at(effect + 2) != kGapFast)
        env.fail(what + ": GAP " + std::to_string(bench.gap_at(effect - 1)) + ", " +
                 std::to_string(bench.gap_at(effect)) + ", " + std::to_string(bench.gap_at(effect + 1)) + ", " +
                 std::to_string(bench.gap_at(effect + 2)) + " in cycles " + std::to_string(effect - 1) + " to " +
                 std::to_string(effect + 2) + ", planned " + std::to_string(kGapFast) + ", " +
                 std::to_string(low) + ", " + std::to_string(low) + ", " + std::to_string(kGapFast));
      const int at_clear = bench.stamp_changes(restart, clear);
      if (at_clear != kClearLead - 1)
        env.fail(what + ": pass time " + std::to_string(at_clear) + " in the first clear cycle, expected " +
                 std::to_string(kClearLead - 1) + " at one change a cycle");

      const int64_t last   = flush + asl::kClearLast;
      const GapOutcome out = spec_outcome(bench, restart, env.cycle() - 1,
                                          [clear, last](int64_t c) { return c >= clear && c <= last; });
      uint32_t now         = 0;
      judge(what, before, overruns, out, &now);
      printf("sweep_gap clear: offset %+d %s, clear from cycle %lld, GAP %u (L %d) in cycles %lld and %lld, pass "
             "time %d in cycle %lld and %d in the first clear cycle, over at %lld, SWEEP_OVR +%u, IRQ bit %d (%s)\n",
             offset, variant_name(variant), static_cast<long long>(clear), low, pass_limit(low),
             static_cast<long long>(effect), static_cast<long long>(effect + 1),
             effect <= clear ? bench.stamp_changes(restart, effect) : 0, static_cast<long long>(effect),
             at_clear, static_cast<long long>(out.over_at), now - overruns, out.counted > 0 ? 1 : 0,
             outcome_name(out));
      pattern += " " + std::to_string(offset) + variant_name(variant)[0] + outcome_code(out);
      reached["clear " + std::to_string(offset) + outcome_code(out)]++;
      overruns = now;
      env.wait_init_done();
      restart = last;
      bench.run_until(restart + 200);
    }
    printf("sweep_gap clear: offset, variant (p pulse, e edge) and outcome (c counted, r over in the restart "
           "cycle, - in time):%s\n",
           pattern.c_str());
  }

  // each phase must reach a counted pass and one over only in the restart
  // cycle for a write one cycle before it, one over in it for a write in it,
  // and none for a write one cycle after it
  std::string cases;
  for (const char* want :
       {"end -1c", "end -1r", "end 0r", "end 1-", "clear -1c", "clear -1r", "clear 0r", "clear 1-"}) {
    const std::string key = want;
    const int seen        = reached.count(key) ? reached[key] : 0;
    cases += " " + key + "=" + std::to_string(seen);
    if (seen == 0) env.fail(key + ": case not reached, so the plan missed it");
  }
  printf("sweep_gap: cases reached (phase, offset, outcome):%s\n", cases.c_str());
  bench.detach();
  return env.finish(name);
}

}  // namespace tb
