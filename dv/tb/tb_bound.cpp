// ============================================================================
// tb_bound.cpp : drop count timing and flowlet write distance tests
// ============================================================================
#include "tb_bound.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "asl_shim.h"
#include "tb_env.h"
#include "tb_plan.h"
#include "tb_irq.h"
#include "verilated_vpi.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kUplinks;

namespace {

constexpr uint32_t kBitCtbDrop = 1u << asl::kIrqCtbDrop;
constexpr uint32_t kBitTlDrop  = 1u << asl::kIrqTlDrop;
constexpr uint32_t kDropBits   = kBitCtbDrop | kBitTlDrop;

// CLK_PERIOD values, ns with 16 fraction bits
constexpr uint32_t kPeriodSlow = 8u << 16;
constexpr uint32_t kPeriodFast = 64u << 16;

constexpr int kMaxDistance = 20;

uint16_t counter_addr(int index) { return static_cast<uint16_t>(reg::kCounters + 4 * index); }

std::vector<uint8_t> spread(Env& env, const std::vector<uint8_t>& members) {
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = members[s % members.size()];
  std::shuffle(slots.begin(), slots.end(), env.rng);
  return slots;
}

// ============================================================================
// Drop counts
// ============================================================================

enum DropTable { kFromLeaf = 0, kToLeaf = 1, kBoth = 2 };

const char* table_name(int table) {
  return table == kFromLeaf ? "from-leaf" : table == kToLeaf ? "to-leaf" : "both";
}

// init-relative cycles in which the tables are cleared and new writes discarded
constexpr int kClearFrom = 8;
constexpr int kClearTo   = 135;

// Writes entering one column queue per cycle, and the drops of a queue of
// four that writes its oldest entry in every cycle it is not blocked. An init
// starting in cycle F empties the queue in F+8 and discards the writes that
// would enter in F+8 to F+135.
std::map<int64_t, int> queue_drops(const std::map<int64_t, int>& entering,
                                   const std::function<bool(int64_t)>& blocked, int64_t init_start) {
  std::map<int64_t, int> drops;
  if (entering.empty()) return drops;
  int waiting = 0;
  for (int64_t c = entering.begin()->first; c <= entering.rbegin()->first; c++) {
    const bool discard = init_start >= 0 && c >= init_start + kClearFrom && c <= init_start + kClearTo;
    if (init_start >= 0 && c == init_start + kClearFrom) waiting = 0;
    if (waiting > 0 && !blocked(c)) waiting--;
    auto found = entering.find(c);
    int n      = found == entering.end() || discard ? 0 : found->second;
    if (waiting + n > asl::kCtbQueueMax) drops[c] = waiting + n - asl::kCtbQueueMax;
    waiting = std::min(asl::kCtbQueueMax, waiting + n);
  }
  return drops;
}

struct DropBench {
  explicit DropBench(Env& e) : env(e) {}
  Env& env;
  IrqPin irq;

  ArrivalPlan arrivals;
  PickPlanMap picks;
  std::array<std::vector<Flow>, kLanes> pool;
  double load = 0.6;

  void attach() {
    irq.attach(env);
    env.traffic = [this](Env& e, CycleIn& in) { generate(e, in); };
  }

  void generate(Env& e, CycleIn& in) {
    const int64_t c = e.cycle();
    irq.sample(c);
    drive_arrivals(arrivals, c, in);
    drive_picks(picks, e, c, in);
    for (int lane = 0; lane < kLanes; lane++) {
      if (!e.chance(load)) continue;
      auto& flows = pool[lane];
      Flow flow;
      if (flows.size() >= 64 && e.chance(0.9)) {
        flow = flows[e.rand_below(static_cast<uint32_t>(flows.size()))];
      } else {
        flow = e.new_flow(lane, {1}, 1024);
        if (flows.size() < 64) flows.push_back(flow);
        else flows[e.rand_below(64)] = flow;
      }
      in.desc[lane].valid = true;
      in.desc[lane].key   = flow.key;
      in.desc[lane].group = flow.group;
      in.desc[lane].leaf  = flow.leaf;
      in.desc[lane].len   = static_cast<uint16_t>(64 + e.rand_below(9000));
    }
  }

  void run_until(int64_t c) {
    while (env.cycle() < c) env.tick();
  }

  // read that takes its data in cycle t, so its setup cycle is t-1 (section
  // 9.1); returns false when the bus cannot start it then
  bool read_at(int64_t t, uint16_t addr, uint32_t* value) {
    const int64_t s = t - 1;
    while (env.apb_busy() && env.cycle() < s) env.tick();
    if (env.apb_busy() || env.cycle() > s) {
      env.fail("read of " + hex(addr) + " planned for setup cycle " + std::to_string(s) +
               " could not start then (cycle " + std::to_string(env.cycle()) +
               (env.apb_busy() ? ", bus busy)" : ")"));
      return false;
    }
    run_until(s);
    *value = env.apb_read(addr);
    return true;
  }

  // A read that takes its data in cycle s shows every event up to s - 4
  // (section 9.2) and none after s.
  bool check_count(int index, int64_t s, uint32_t value, const std::string& what) {
    uint32_t due = 0, latest = 0;
    if (!env.model().counter_after(index, s - asl::kCountSeen, &due) ||
        !env.model().counter_after(index, s, &latest)) {
      env.fail(what + ": no model history for " + asl::counter_name(index) + " around cycle " + std::to_string(s));
      return false;
    }
    if (value < due || value > latest) {
      env.fail(what + ": " + asl::counter_name(index) + " read taking its data in cycle " + std::to_string(s) + " is " +
               std::to_string(value) + ", expected " +
               (due == latest ? std::to_string(due)
                              : std::to_string(due) + " to " + std::to_string(latest)) +
               " (events up to cycle " + std::to_string(s - asl::kCountSeen) + " must be seen)");
      return false;
    }
    return true;
  }

  // irq in cycle s+1 follows IRQ_STATUS & IRQ_ENABLE as read in cycle s (section 9.3)
  void check_irq_read(int64_t s, uint32_t status, uint32_t enable, const std::string& what) {
    run_until(s + 2);
    int want = (status & enable & 0x7FF) ? 1 : 0;
    if (irq.at(s + 1) != want)
      env.fail(what + ": irq in cycle " + std::to_string(s + 1) + " is " + std::to_string(irq.at(s + 1)) +
               ", but IRQ_STATUS read in cycle " + std::to_string(s) + " is " + hex(status) +
               " with IRQ_ENABLE " + hex(enable));
  }
};

struct DropTrial {
  int table = kFromLeaf;
  bool burst = false;
  bool held = false;
  int irq_offset = 0;
  int64_t a = 0;
  int64_t pick_cycle = -1;
  std::map<int64_t, int> from_drops, to_drops;
  int64_t first = -1, last = -1;
};

}  // namespace

// -------------------------------------------------------------- bound_drops
// Column queues are filled by arrivals so that their drops fall in known
// cycles, at every phase of the scrub cycle and with a pick clear holding a
// to-leaf queue. CTB_DROP and TL_DROP are read taking their data exactly
// four cycles after the last drop, IRQ_STATUS is read at offsets of
// -1 to 8 cycles from the first, and the irq pin is followed in every cycle.
// The last trials place the writes around the clear window of a flush, where
// a discarded write is no drop.
bool test_bound_drops(Env& env) {
  DropBench bench(env);
  if (!env.cong()) {
    env.fail("bound_drops needs the full build");
    return env.finish("bound_drops");
  }
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run_release();
  env.program_group(1, spread(env, {3, 11, 19, 27, 35, 43}));
  env.apb_write(reg::kCtrl, 1);
  env.apb_write(reg::kLeafId, env.rand_below(1024));
  env.wait_init_done();
  bench.attach();
  const uint32_t enable = kDropBits;
  env.apb_write(reg::kIrqEnable, enable);
  env.apb_write(reg::kIrqStatus, 0x7FF);
  env.run(4);

  // unused leaves by leaf bank
  std::array<std::vector<uint16_t>, 8> leaves;
  for (int leaf = 0; leaf < asl::kLeaves; leaf++) leaves[leaf & 7].push_back(static_cast<uint16_t>(leaf));
  for (auto& bank : leaves) std::shuffle(bank.begin(), bank.end(), env.rng);
  auto take_leaf = [&](int bank) {
    uint16_t leaf = leaves[bank].back();
    leaves[bank].pop_back();
    return leaf;
  };

  const int kOffsets[] = {-1, 0, 1, 2, 3, 4, 5, 6, 7, 8};
  int exact[3] = {0, 0, 0};
  std::map<int64_t, int> rise_lag;
  std::map<int64_t, std::pair<int, int>> early_seen;  // offset from the first drop: seen, reads
  int64_t quiet_from = env.cycle() + 4;
  const int trials = 72;
  std::array<std::map<int64_t, int>, 2> table_lag;  // irq rise after the drop, by table

  // New entries of one column queue of each table written, per_cycle[i] of
  // them in cycle a+i. In the from-leaf table alone the path tags spread
  // over the to-leaf columns, so that only the from-leaf queue fills.
  auto fill = [&](int table, int64_t a, const std::vector<int>& per_cycle, int bank, int column_from,
                  int column_to, std::map<int64_t, int>& from_in, std::map<int64_t, int>& to_in) {
    std::vector<uint16_t> fill_leaves = {take_leaf(bank), take_leaf(bank)};
    int m = 0;
    for (size_t i = 0; i < per_cycle.size(); i++) {
      const int64_t c = a + static_cast<int64_t>(i);
      for (int lane = 0; lane < per_cycle[i]; lane++, m++) {
        uint16_t leaf = fill_leaves[static_cast<size_t>(m / 8)];
        uint8_t slot  = static_cast<uint8_t>(m % 8);
        uint8_t path_cong = static_cast<uint8_t>(env.rand_below(8));
        uint8_t path_tag;
        if (table == kFromLeaf)
          path_tag = static_cast<uint8_t>(((column_to + lane) % 8) * 8 + env.rand_below(8));
        else
          path_tag = static_cast<uint8_t>(column_to * 8 + slot);
        uint32_t shim = asl::shim_none(leaf, path_tag, path_cong);
        if (table != kToLeaf)
          shim = asl::shim_pair(leaf, path_tag, path_cong, static_cast<uint8_t>(column_from * 8 + slot),
                                static_cast<uint8_t>(env.rand_below(8)));
        bench.arrivals[c].push_back({lane, shim});
      }
      if (table != kToLeaf) from_in[c + 1] = per_cycle[i];
      if (table != kFromLeaf) to_in[c + 1] = per_cycle[i];
    }
  };

  // entry cycle of the second writes, from the init start of a flush
  const int kFlushOffsets[] = {6, 7, 8, 9, kClearTo, kClearTo + 1, kClearTo + 2};
  const int flush_trials    = static_cast<int>(sizeof(kFlushOffsets) / sizeof(kFlushOffsets[0]));
  int64_t init_start        = env.model().last_init();

  for (int k = 0; k < trials + flush_trials; k++) {
    DropTrial trial;
    const bool flush = k >= trials;
    trial.table      = flush ? kBoth : k % 3;
    trial.burst      = !flush && (k / 3) % 4 == 3;
    trial.held       = !flush && trial.table != kFromLeaf && (k / 3) % 2 == 1;
    trial.irq_offset = flush ? 8 : kOffsets[(k / 3 + 3 * (k % 3)) % 10];
    const int bank   = static_cast<int>(env.rand_below(8));
    const int column_from = static_cast<int>(env.rand_below(8));
    const int column_to   = static_cast<int>(env.rand_below(8));
    std::string what = "trial " + std::to_string(k) + " (" + table_name(trial.table) +
                       (trial.burst ? ", burst" : "") + (trial.held ? ", pick clear" : "") + ")";

    // arrival cycles and new entries per cycle
    std::vector<int> per_cycle;
    if (trial.burst) per_cycle = {4, 4, 4};
    else if (flush) per_cycle = {4, 4};
    else per_cycle = {4, 1 + static_cast<int>(env.rand_below(4))};
    trial.a = env.cycle() + 40 + env.rand_below(8);
    int64_t flush_start = -1;
    if (flush) {
      // a flush whose init starts in cycle F, then writes entering in F+o-1 and F+o
      bench.run_until(std::max(env.cycle(), init_start + asl::kInitCycles + 4));
      if (!env.apb_write(reg::kCmd, 1)) env.fail(what + ": flush refused");
      flush_start = env.cycle();
      init_start  = flush_start;
      trial.a     = flush_start + kFlushOffsets[k - trials] - 2;
      what += " at init offset " + std::to_string(kFlushOffsets[k - trials]);
    }
    const int64_t held_cycle = trial.a + 2;
    if (!trial.burst && !flush) {
      // at least one drop in cycle a+2
      const bool scrub = held_cycle % asl::kCtbScrubSpacing == asl::kCtbScrubSpacing - 1;
      const bool blocked = trial.table == kFromLeaf ? scrub : trial.table == kToLeaf ? trial.held
                                                                                    : scrub && trial.held;
      if (!blocked && per_cycle[1] < 2) per_cycle[1] = 2;
    }

    std::map<int64_t, int> from_in, to_in;
    fill(trial.table, trial.a, per_cycle, bank, column_from, column_to, from_in, to_in);

    // a changed entry of another leaf of the bank, picked so that its clear
    // writes the to-leaf column macro in the cycle of the drop
    if (trial.held) {
      uint16_t leaf = take_leaf(bank);
      uint8_t path_cong = static_cast<uint8_t>(env.rand_below(8));
      uint32_t shim     = asl::shim_none(leaf, static_cast<uint8_t>(column_to * 8 + env.rand_below(8)), path_cong);
      bench.arrivals[trial.a - 36].push_back({0, shim});
      trial.pick_cycle = held_cycle - 4;
      bench.picks[trial.pick_cycle].push_back({0, leaf});
    }

    trial.from_drops = queue_drops(
        from_in, [](int64_t c) { return c % asl::kCtbScrubSpacing == asl::kCtbScrubSpacing - 1; },
        flush_start);
    trial.to_drops = queue_drops(
        to_in, [&](int64_t c) { return trial.held && c == held_cycle; }, flush_start);
    for (const auto* drops : {&trial.from_drops, &trial.to_drops})
      for (const auto& one : *drops) {
        if (trial.first < 0 || one.first < trial.first) trial.first = one.first;
        trial.last = std::max(trial.last, one.first);
      }
    const bool dropped = trial.first >= 0;
    if (!dropped && !flush) {
      env.fail(what + ": plan has no drop");
      continue;
    }
    if (!dropped) trial.first = trial.last = trial.a + static_cast<int64_t>(per_cycle.size());

    // planned reads: IRQ_STATUS at the offset, the counter of the trial's
    // table four cycles after the last drop, pushed back where they meet
    const int index_main = trial.table == kToLeaf || (trial.table == kBoth && k % 2 == 1) ? asl::kCntTlDrop
                                                                                           : asl::kCntCtbDrop;
    struct PlannedRead {
      int64_t data;
      uint16_t addr;
      int index;  // counter index, or -1 for IRQ_STATUS
    };
    std::vector<PlannedRead> plan;
    // the IRQ_STATUS offset counts from its setup cycle
    int64_t irq_data   = trial.first + trial.irq_offset + 1;
    int64_t count_data = trial.last + asl::kCountSeen;
    if (std::llabs(irq_data - count_data) < 3) count_data = irq_data + 3;
    plan.push_back({irq_data, reg::kIrqStatus, -1});
    plan.push_back({count_data, counter_addr(index_main), index_main});

    // an earlier read of the same counter, recorded but held only to the range
    const int64_t early_data = trial.first + (k / 3) % asl::kCountSeen;
    bool early = true;
    for (const PlannedRead& read : plan) early = early && std::llabs(read.data - early_data) >= 3;
    if (early) plan.push_back({early_data, counter_addr(index_main), index_main});
    std::sort(plan.begin(), plan.end(),
              [](const PlannedRead& x, const PlannedRead& y) { return x.data < y.data; });
    int64_t next = plan.back().data + 3;
    if (trial.table == kBoth) {
      int other = index_main == asl::kCntTlDrop ? asl::kCntCtbDrop : asl::kCntTlDrop;
      plan.push_back({next, counter_addr(other), other});
      next += 3;
    }

    // run, with the pin low until the event can have set its bit
    for (const PlannedRead& read : plan) {
      uint32_t value = 0;
      if (!bench.read_at(read.data, read.addr, &value)) continue;
      if (read.index < 0) {
        bench.check_irq_read(read.data, value, enable, what);
      } else {
        bool ok = bench.check_count(read.index, read.data, value, what);
        if (ok && dropped && read.data == trial.last + asl::kCountSeen)
          exact[read.index == asl::kCntCtbDrop ? kFromLeaf : kToLeaf]++;
        uint32_t before = 0;
        if (dropped && read.data - trial.first < asl::kCountSeen &&
            env.model().counter_after(read.index, trial.first - 1, &before)) {
          auto& tally = early_seen[read.data - trial.first];
          tally.second++;
          if (value > before) tally.first++;
        }
      }
    }
    bench.run_until(trial.last + 44);
    const int64_t low_to = dropped ? trial.first + 1 : env.cycle() - 1;
    for (int64_t c = quiet_from; c <= low_to; c++) {
      if (bench.irq.at(c) != 0) {
        env.fail(what + ": irq " + std::to_string(bench.irq.at(c)) + " in cycle " + std::to_string(c) +
                 (dropped ? ", before a drop in cycle " + std::to_string(trial.first) + " could have set its bit"
                          : " with no drop"));
        break;
      }
    }
    int64_t rise = -1;
    for (int64_t c = trial.first; dropped && c < env.cycle(); c++)
      if (bench.irq.at(c) == 1) {
        rise = c;
        break;
      }
    if (dropped) rise_lag[rise < 0 ? -1 : rise - trial.first]++;
    if (dropped && rise >= 0 && trial.table != kBoth && !flush) table_lag[trial.table][rise - trial.first]++;

    // the model and the plan must agree on every drop
    for (int index : {asl::kCntCtbDrop, asl::kCntTlDrop}) {
      const auto& drops = index == asl::kCntCtbDrop ? trial.from_drops : trial.to_drops;
      for (int64_t c = trial.a; c <= trial.last + 8; c++) {
        uint32_t before = 0, after = 0;
        if (!env.model().counter_after(index, c - 1, &before) || !env.model().counter_after(index, c, &after))
          continue;
        auto found = drops.find(c);
        uint32_t want = found == drops.end() ? 0u : static_cast<uint32_t>(found->second);
        if (after - before != want)
          env.fail(what + ": model counts " + std::to_string(after - before) + " " + asl::counter_name(index) +
                   " in cycle " + std::to_string(c) + ", plan " + std::to_string(want));
      }
    }
    if (trial.held) {
      const asl::PickTrace* pick = env.model().pick_trace(trial.pick_cycle, 0);
      if (!pick || !pick->cleared) env.fail(what + ": planned pick clear did not write");
    }

    // settled reads, then the bits cleared; each is set up in the current cycle
    int64_t s = env.cycle() + 1;
    uint32_t value = 0;
    bench.read_at(s, reg::kIrqStatus, &value);
    bench.check_irq_read(s, value, enable, what);
    uint32_t want = (trial.from_drops.empty() ? 0u : kBitCtbDrop) | (trial.to_drops.empty() ? 0u : kBitTlDrop);
    if ((value & kDropBits) != want)
      env.fail(what + ": IRQ_STATUS " + hex(value) + " after the drops, expected drop bits " + hex(want));
    for (int index : {asl::kCntCtbDrop, asl::kCntTlDrop}) {
      s = env.cycle() + 1;
      if (bench.read_at(s, counter_addr(index), &value)) bench.check_count(index, s, value, what);
    }
    env.apb_write(reg::kIrqStatus, kDropBits);
    int64_t w = env.cycle() - 1;
    bench.run_until(w + 4);
    if (bench.irq.at(w + 2) != 0)
      env.fail(what + ": irq " + std::to_string(bench.irq.at(w + 2)) + " two cycles after the W1C in cycle " +
               std::to_string(w));
    quiet_from = w + 2;
  }

  // W1C of a drop bit one cycle before, in and one cycle after the cycle that
  // sets it again (section 9.3, the set wins). The set cycle is the irq rise
  // of the trials above less two, because the pin follows the bit of the
  // cycle before.
  for (int table : {kFromLeaf, kToLeaf}) {
    int64_t lag = -1;
    int most    = 0;
    for (const auto& one : table_lag[table])
      if (one.second > most) {
        most = one.second;
        lag  = one.first;
      }
    if (lag < 2) {
      env.fail(std::string("no irq rise measured for ") + table_name(table) + " drops");
      continue;
    }
    const uint32_t bit = table == kFromLeaf ? kBitCtbDrop : kBitTlDrop;
    for (int offset : {-1, 0, 1}) {
      std::string what = std::string("W1C race (") + table_name(table) + ", offset " + std::to_string(offset) + ")";
      const int bank        = static_cast<int>(env.rand_below(8));
      const int column_from = static_cast<int>(env.rand_below(8));
      const int column_to   = static_cast<int>(env.rand_below(8));
      std::map<int64_t, int> from_in, to_in, from_again, to_again;
      const int64_t a = env.cycle() + 8;
      fill(table, a, {4, 2}, bank, column_from, column_to, from_in, to_in);
      fill(table, a + 24, {4, 2}, bank, column_from, column_to, from_again, to_again);
      auto drops = table == kFromLeaf
                       ? queue_drops(
                             from_again,
                             [](int64_t c) { return c % asl::kCtbScrubSpacing == asl::kCtbScrubSpacing - 1; }, -1)
                       : queue_drops(to_again, [](int64_t) { return false; }, -1);
      if (drops.empty()) {
        env.fail(what + ": plan has no drop");
        continue;
      }
      const int64_t x = drops.begin()->first + lag - 2;
      const int64_t w = x + offset;
      bench.run_until(w - 1);
      env.apb_write(reg::kIrqStatus, bit);
      if (env.cycle() - 1 != w) env.fail(what + ": W1C ended in cycle " + std::to_string(env.cycle() - 1));
      bench.run_until(x + 7);
      for (int64_t c = x - 2; c <= x + 5; c++) {
        int level = 1;
        if (offset == -1 && c == x + 1) level = 0;
        if (offset == 1 && c >= x + 3) level = 0;
        if (bench.irq.at(c) != level) {
          env.fail(what + ": irq " + std::to_string(bench.irq.at(c)) + " in cycle " + std::to_string(c) +
                   ", expected " + std::to_string(level) + " with the bit set again in cycle " + std::to_string(x) +
                   " and the W1C in cycle " + std::to_string(w));
          break;
        }
      }
      env.apb_write(reg::kIrqStatus, kDropBits);
      bench.run_until(env.cycle() + 4);
    }
  }

  std::string lags;
  for (const auto& one : rise_lag)
    lags += " " + (one.first < 0 ? std::string("none") : "+" + std::to_string(one.first)) + ":" +
            std::to_string(one.second);
  printf("bound_drops: %d trials and %d around a flush, reads taking their data exactly 4 cycles after the last drop: "
         "CTB_DROP %d, TL_DROP %d\n",
         trials, flush_trials, exact[kFromLeaf], exact[kToLeaf]);
  printf("bound_drops: irq rise after the first drop (cycles:trials)%s\n", lags.c_str());
  for (int table : {kFromLeaf, kToLeaf}) {
    std::string text;
    for (const auto& one : table_lag[table]) text += " +" + std::to_string(one.first) + ":" + std::to_string(one.second);
    printf("bound_drops: irq rise after a %s drop%s\n", table_name(table), text.c_str());
  }
  std::string early_text;
  for (const auto& one : early_seen)
    early_text += " +" + std::to_string(one.first) + ":" + std::to_string(one.second.first) + "/" +
                  std::to_string(one.second.second);
  printf("bound_drops: counter reads taking their data before the fourth cycle that show the first drop "
         "(offset:seen/reads)%s\n", early_text.c_str());
  if (exact[kFromLeaf] < 12 || exact[kToLeaf] < 12)
    env.fail("fewer than 12 reads of a drop counter taking their data exactly 4 cycles after the drop");
  env.apb_write(reg::kIrqEnable, 0);
  return env.finish("bound_drops");
}

// ============================================================================
// Flowlet write distance
// ============================================================================

namespace {

enum ProbeKind { kChain = 0, kCross = 1, kPair = 2, kSleeper = 3, kLapse = 4 };

struct Planned {
  asl::DescIn desc;
  int probe = 0;
};

struct Sleeper {
  Flow    flow;
  int64_t quanta = 0;
};

struct Seen {
  int64_t  t = 0;
  bool     wrote = false;
  int64_t  tq = 0;
};

struct FlowletBench {
  explicit FlowletBench(Env& e) : env(e) {}
  Env& env;

  std::map<std::pair<int64_t, int>, Planned> planned;
  std::array<std::vector<Flow>, kLanes> pool;
  std::array<std::set<uint32_t>, kLanes> reserved;
  std::array<std::deque<Sleeper>, kLanes> sleepers;
  bool collect_sleepers = false;
  double load = 1.0;
  double fresh = 0.25;
  std::vector<uint8_t> groups{1, 2};
  uint8_t probe_group = 1;
  bool fast = false;

  // uplink flaps of probe members
  std::vector<uint8_t> flap_members;
  int64_t flap_until = -1;
  uint8_t flap_uplink = 0;

  // results by write distance, from the model's traces
  std::array<std::map<int64_t, Seen>, kLanes> last_probe;  // by index
  std::array<std::array<uint64_t, 4>, kMaxDistance + 1> after_write{};
  std::array<uint64_t, kMaxDistance + 1> at_gap{};
  std::array<uint64_t, kMaxDistance + 1> across{};
  uint64_t sleeper_packets = 0;
  uint64_t lane_writes = 0;
  int probes[5] = {0, 0, 0, 0, 0};

  uint32_t index_of(const Key& key) const { return asl::hash_h0(env.model().active_seed(0), key) & 0x3FFF; }
  uint32_t tag_of(const Key& key) const { return (asl::hash_h0(env.model().active_seed(0), key) >> 14) & 0x1FFFF; }

  Key free_key(int lane) {
    for (;;) {
      Key key = env.random_key();
      uint32_t index = index_of(key);
      if (reserved[lane].count(index)) continue;
      return key;
    }
  }

  // a key free on every lane given, reserved on them from now
  Key probe_key(const std::vector<int>& lanes) {
    for (;;) {
      Key key = env.random_key();
      uint32_t index = index_of(key);
      bool used = false;
      for (int lane : lanes) used = used || reserved[lane].count(index);
      if (used) continue;
      for (int lane : lanes) reserved[lane].insert(index);
      return key;
    }
  }

  // another key of the same index and another tag
  Key partner_key(const Key& key) {
    const uint32_t index = index_of(key), tag = tag_of(key);
    for (;;) {
      Key other = env.random_key();
      if (index_of(other) == index && tag_of(other) != tag) return other;
    }
  }

  void attach() {
    env.traffic     = [this](Env& e, CycleIn& in) { generate(e, in); };
    env.on_decision = [this](Env&, int lane, const asl::DescTrace& trace, uint8_t, uint8_t) {
      record(lane, trace);
    };
  }

  void generate(Env& e, CycleIn& in) {
    const int64_t c = e.cycle();
    for (int lane = 0; lane < kLanes; lane++) {
      auto found = planned.find({c, lane});
      if (found != planned.end()) {
        in.desc[lane] = found->second.desc;
        planned.erase(found);
        continue;
      }
      if (!e.chance(load)) continue;
      auto& flows = pool[lane];
      Flow flow;
      if (flows.size() >= 256 && !e.chance(fresh)) {
        flow = flows[e.rand_below(static_cast<uint32_t>(flows.size()))];
      } else {
        flow.key   = free_key(lane);
        flow.group = groups[e.rand_below(static_cast<uint32_t>(groups.size()))];
        flow.leaf  = static_cast<uint16_t>(e.rand_below(1024));
        flow.lane  = lane;
        if (collect_sleepers && e.chance(0.1)) {
          reserved[lane].insert(index_of(flow.key));
          sleepers[lane].push_back(Sleeper{flow, e.model().quanta()});
        } else if (flows.size() < 256) {
          flows.push_back(flow);
        } else {
          flows[e.rand_below(256)] = flow;
        }
      }
      in.desc[lane].valid = true;
      in.desc[lane].key   = flow.key;
      in.desc[lane].group = flow.group;
      in.desc[lane].leaf  = flow.leaf;
      in.desc[lane].len   = static_cast<uint16_t>(64 + e.rand_below(9000));
    }

    // a probe member taken down now and then, so that starts rewrite fresh entries
    if (!flap_members.empty()) {
      if (c >= flap_until && e.chance(0.004)) {
        flap_uplink = flap_members[e.rand_below(static_cast<uint32_t>(flap_members.size()))];
        flap_until  = c + 4 + e.rand_below(40);
      }
      in.uplink_up = c < flap_until ? ~(1ull << flap_uplink) : ~0ull;
    }
  }

  // probe packets against the last probe packet of their lane and index
  void record(int lane, const asl::DescTrace& trace) {
    if (trace.wrote) lane_writes++;
    if (!trace.tracked) return;
    const int64_t index = trace.h0 & 0x3FFF;
    auto& last = last_probe[lane];
    auto found = last.find(index);
    if (found != last.end()) {
      int64_t distance = trace.t - found->second.t;
      if (distance >= 1 && distance <= kMaxDistance && found->second.wrote) {
        after_write[static_cast<size_t>(distance)][trace.cls & 3]++;
        if (trace.cls == asl::kClassHit && trace.tq - found->second.tq == static_cast<int64_t>(trace.gap))
          at_gap[static_cast<size_t>(distance)]++;
      }
    } else {
      // first packet on this lane of an index that another lane wrote just before
      for (int other = 0; other < kLanes; other++) {
        if (other == lane) continue;
        auto near = last_probe[other].find(index);
        if (near == last_probe[other].end() || !near->second.wrote) continue;
        int64_t distance = trace.t - near->second.t;
        if (distance >= 1 && distance <= kMaxDistance) across[static_cast<size_t>(distance)]++;
      }
    }
    if (found != last.end() || reserved[lane].count(static_cast<uint32_t>(index)))
      last[index] = Seen{trace.t, trace.wrote, trace.tq};
  }

  bool slots_free(const std::vector<std::pair<int64_t, int>>& slots) const {
    for (const auto& slot : slots)
      if (planned.count(slot)) return false;
    return true;
  }

  // place a probe at the first start from x where its slots are free
  int64_t place(std::vector<std::pair<int64_t, int>> slots, const std::vector<Key>& keys,
                const std::vector<uint8_t>& groups_of, int probe_kind, int64_t x) {
    const int64_t base = slots.front().first;
    for (int shift = 0; shift < 400; shift++) {
      std::vector<std::pair<int64_t, int>> moved;
      for (const auto& slot : slots) moved.push_back({slot.first - base + x + shift, slot.second});
      if (!slots_free(moved)) continue;
      for (size_t i = 0; i < moved.size(); i++) {
        Planned packet;
        packet.desc.valid = true;
        packet.desc.key   = keys[i];
        packet.desc.group = groups_of[i];
        packet.desc.leaf  = static_cast<uint16_t>(env.rand_below(1024));
        packet.desc.len   = static_cast<uint16_t>(64 + env.rand_below(1500));
        packet.probe      = probe_kind;
        planned[moved[i]] = packet;
      }
      probes[probe_kind]++;
      return moved.back().first;
    }
    return -1;
  }

  int64_t chain(int lane, int distance, int count, int64_t x) {
    Key key = probe_key({lane});
    std::vector<std::pair<int64_t, int>> slots;
    for (int i = 0; i < count; i++) slots.push_back({x + static_cast<int64_t>(i) * distance, lane});
    return place(slots, std::vector<Key>(static_cast<size_t>(count), key),
                 std::vector<uint8_t>(static_cast<size_t>(count), probe_group), kChain, x);
  }

  // one flow alternating between two lanes, each lane with its own entry
  int64_t cross(int lane, int distance, int count, int64_t x) {
    int other = (lane + 1 + static_cast<int>(env.rand_below(3))) % kLanes;
    Key key   = probe_key({lane, other});
    std::vector<std::pair<int64_t, int>> slots;
    for (int i = 0; i < count; i++) slots.push_back({x + static_cast<int64_t>(i) * distance, i % 2 ? other : lane});
    return place(slots, std::vector<Key>(static_cast<size_t>(count), key),
                 std::vector<uint8_t>(static_cast<size_t>(count), probe_group), kCross, x);
  }

  // two flows of one index on one lane, alternating
  int64_t pair(int lane, int distance, int count, int64_t x) {
    Key first  = probe_key({lane});
    Key second = partner_key(first);
    std::vector<std::pair<int64_t, int>> slots;
    std::vector<Key> keys;
    for (int i = 0; i < count; i++) {
      slots.push_back({x + static_cast<int64_t>(i) * distance, lane});
      keys.push_back(i % 3 == 1 ? second : first);
    }
    return place(slots, keys, std::vector<uint8_t>(static_cast<size_t>(count), probe_group), kPair, x);
  }

  // A flow, then another flow of its index at age GAP + 1, then one of the
  // two a cycle later. The collision keeps the timestamp, so at one quantum a
  // cycle the last packet finds the entry GAP + 2 old and starts one cycle
  // after a write.
  int64_t lapse(int lane, uint32_t gap, int64_t x) {
    Key owner = probe_key({lane});
    Key other = partner_key(owner);
    Key last  = env.chance(0.5) ? owner : other;
    const int64_t held = static_cast<int64_t>(gap) + 1;
    return place({{x, lane}, {x + held, lane}, {x + held + 1, lane}}, {owner, other, last},
                 std::vector<uint8_t>(3, probe_group), kLapse, x);
  }

  // a flow idle past the clear age returns with a short chain
  int64_t wake(int lane, int distance, int64_t x) {
    Sleeper sleeper = sleepers[lane].front();
    sleepers[lane].pop_front();
    int count = 2 + static_cast<int>(env.rand_below(3));
    std::vector<std::pair<int64_t, int>> slots;
    for (int i = 0; i < count; i++) slots.push_back({x + static_cast<int64_t>(i) * distance, lane});
    sleeper_packets += static_cast<uint64_t>(count);
    return place(slots, std::vector<Key>(static_cast<size_t>(count), sleeper.flow.key),
                 std::vector<uint8_t>(static_cast<size_t>(count), sleeper.flow.group), kSleeper, x);
  }

  // sleepers whose entries are past the clear age
  bool sleeper_due(int lane, uint32_t gap) const {
    if (sleepers[lane].empty()) return false;
    int64_t age   = env.model().quanta() - sleepers[lane].front().quanta;
    int64_t clear = std::max<int64_t>(static_cast<int64_t>(gap) + 1, 2047);
    return age > clear + 2;
  }

  void run_until(int64_t c) {
    while (env.cycle() < c) env.tick();
  }
};

}  // namespace

// -------------------------------------------------------------- bound_flowlet
// Packets of one flow, and of two flows sharing an index, at every distance
// of 1 to 20 cycles on one lane and across lanes, with every lane busy in
// every cycle and the sweeper clearing entries of flows left idle past the
// clear age. In fast windows a quantum lasts one cycle and the gap equals the
// distance, so a hit at that distance comes exactly one gap after the packet
// before it. An entry can be stale one cycle after a write only when that
// write was a collision, which keeps the timestamp, so the lapse probe sends
// another flow at age GAP + 1 and one of the two flows a cycle later. Every
// decision is checked by the model.
bool test_bound_flowlet(Env& env) {
  FlowletBench bench(env);
  if (!env.flowlet()) {
    env.fail("bound_flowlet needs a flowlet build");
    return env.finish("bound_flowlet");
  }
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run_release();
  std::vector<uint8_t> members = {2, 7, 13, 21, 30, 38, 45, 59};
  env.program_group(1, spread(env, members));
  env.program_group(2, spread(env, {4, 50}));
  if (env.cong()) env.apb_write(reg::kCtrl, 1);
  env.apb_write(reg::kGap, 2);
  env.wait_init_done();
  bench.attach();

  // A quantum lasts eight cycles from here and one in the fast windows, so
  // the warm-up's flows reach the clear age within the test. The pass that
  // starts with the init counts from there, so the period is raised only once
  // the init is done. The passes that clear the warm-up's flows under full
  // load can run over their time, and SWEEP_OVR then counts them.
  env.apb_write(reg::kClkPeriod, kPeriodSlow);

  // warm-up: new flows at half load, one in ten left idle as a sleeper
  bench.load             = 0.5;
  bench.fresh            = 1.0;
  bench.collect_sleepers = true;
  int64_t warm_from = env.model().quanta();
  while ((env.model().quanta() - warm_from) < 2100) env.run(64);
  bench.collect_sleepers = false;
  bench.load             = 1.0;
  bench.fresh            = 0.25;
  bench.flap_members     = {members[0], members[3], members[6]};
  size_t sleepers_made = 0;
  for (const auto& lane : bench.sleepers) sleepers_made += lane.size();

  std::vector<int> distances;
  for (int d = 1; d <= kMaxDistance; d++) distances.push_back(d);
  std::shuffle(distances.begin(), distances.end(), env.rng);

  for (int round = 0; round < kMaxDistance; round++) {
    // slow phase: eight cycles a quantum, gap 1 or 2, random distances and
    // returning sleepers
    uint32_t gap = 1 + env.rand_below(2);
    env.apb_write(reg::kGap, gap);
    int64_t end = env.cycle() + 600 + env.rand_below(400);
    while (env.cycle() < end) {
      int64_t x = env.cycle() + 8;
      for (int lane = 0; lane < kLanes; lane++) {
        int d = 1 + static_cast<int>(env.rand_below(kMaxDistance));
        if (bench.sleeper_due(lane, gap)) {
          bench.wake(lane, d, x + env.rand_below(8));
          continue;
        }
        switch (env.rand_below(4)) {
          case 0: bench.chain(lane, d, 3 + static_cast<int>(env.rand_below(4)), x + env.rand_below(8)); break;
          case 1: bench.cross(lane, d, 4, x + env.rand_below(8)); break;
          case 2: bench.pair(lane, d, 5, x + env.rand_below(8)); break;
          default: break;
        }
      }
      env.run(12 + env.rand_below(12));
    }

    // fast window: one cycle a quantum and the gap equal to the distance
    const int d = distances[static_cast<size_t>(round)];
    while (!bench.planned.empty()) env.tick();
    env.apb_write(reg::kGap, static_cast<uint32_t>(d));
    env.apb_write(reg::kClkPeriod, kPeriodFast);
    int64_t x    = env.cycle() + 4;
    int64_t last = x;
    int length   = d <= 2 ? 6 : 8;
    for (int lane = 0; lane < kLanes; lane++) {
      last = std::max(last, bench.chain(lane, d, length, x + lane));
      last = std::max(last, bench.pair(lane, d, length, x + lane + 1));
      last = std::max(last, bench.cross(lane, d, 6, x + lane + 2));
      last = std::max(last, bench.lapse(lane, static_cast<uint32_t>(d), x + lane + 3));
      if (bench.sleeper_due(lane, static_cast<uint32_t>(d))) last = std::max(last, bench.wake(lane, d, x + lane + 4));
    }
    bench.run_until(last + 1);
    env.apb_write(reg::kClkPeriod, kPeriodSlow);
  }
  while (!bench.planned.empty()) env.tick();
  env.apb_write(reg::kGap, 2);
  bench.flap_members.clear();
  env.run(40);

  // coverage of the write distances, counted from the model's traces
  printf("bound_flowlet: %zu sleepers made, %llu sleeper packets, probes chain %d cross %d pair %d sleeper %d "
         "lapse %d\n",
         sleepers_made, static_cast<unsigned long long>(bench.sleeper_packets), bench.probes[kChain],
         bench.probes[kCross], bench.probes[kPair], bench.probes[kSleeper], bench.probes[kLapse]);
  printf("bound_flowlet: distance  hit  start  collision  hit-at-gap  other-lane\n");
  for (int d = 1; d <= kMaxDistance; d++) {
    const auto& row = bench.after_write[static_cast<size_t>(d)];
    printf("bound_flowlet: %8d %4llu %6llu %10llu %11llu %11llu\n", d, (unsigned long long)row[asl::kClassHit],
           (unsigned long long)row[asl::kClassStart], (unsigned long long)row[asl::kClassCollision],
           (unsigned long long)bench.at_gap[static_cast<size_t>(d)],
           (unsigned long long)bench.across[static_cast<size_t>(d)]);
    if (row[asl::kClassHit] == 0 || row[asl::kClassStart] == 0 || row[asl::kClassCollision] == 0 ||
        bench.at_gap[static_cast<size_t>(d)] == 0 || bench.across[static_cast<size_t>(d)] == 0)
      env.fail("distance " + std::to_string(d) + " lacks a hit, start, collision, hit at the gap or other-lane "
               "case after a write");
  }
  // FLT_WRITES less the lane writes and the init clear gives the sweeper's writes
  uint32_t sweep_overruns = env.apb_read(counter_addr(asl::kCntSweepOvr));
  uint32_t writes         = env.apb_read(counter_addr(asl::kCntFltWrites));
  const int64_t init_writes = static_cast<int64_t>(kLanes) * asl::kFltEntries;
  printf("bound_flowlet: SWEEP_OVR=%u FLT_WRITES=%u, lane writes %llu, init writes %lld, rest %lld\n",
         sweep_overruns, writes, static_cast<unsigned long long>(bench.lane_writes),
         static_cast<long long>(init_writes),
         static_cast<long long>(writes) - static_cast<long long>(bench.lane_writes) - init_writes);
  return env.finish("bound_flowlet");
}

}  // namespace tb
