// ============================================================================
// tb_tile.cpp : cycle of the remote-metric row read
// ============================================================================
#include "tb_tile.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"
#include "tb_review.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kSlots;
using asl::kUplinks;

namespace {

// -------------------------------------------------------------- read cycle
// remote metrics of a descriptor in cycle t come from the row read in t+9
constexpr int kReadCycle = 9;

// -------------------------------------------------------------- timebase
// CLK_PERIOD keeps its reset value. A write of 1 to AGE_PERIOD is taken as 2,
// the smallest period, so every second age tick advances the epoch, counted
// from an advance that the test observes in the model.
constexpr uint64_t kPeriod     = 0x032000;
constexpr int      kAgeTicks   = ASL_AGE_PERIOD_MIN;
constexpr int64_t  kEpochRange = 200000;

uint64_t ns_at(int64_t cycle) { return (static_cast<uint64_t>(cycle) * kPeriod) >> 16; }
bool tick_in(int64_t cycle) { return (ns_at(cycle) >> 10) != (ns_at(cycle + 1) >> 10); }
bool scrub_cycle(int64_t cycle) { return cycle % 8 == 7; }

std::set<int64_t> epoch_ticks;

void find_epoch_ticks(int64_t anchor) {
  epoch_ticks.clear();
  int ticks = 0;
  for (int64_t c = anchor; c < anchor + kEpochRange; c++) {
    if (!tick_in(c)) continue;
    if (ticks++ % kAgeTicks == 0) epoch_ticks.insert(c);
  }
}

bool epoch_in(int64_t cycle) { return epoch_ticks.count(cycle) != 0; }

int ticks_between(int64_t from, int64_t to) {
  int count = 0;
  for (int64_t c = from; c < to; c++) count += epoch_in(c);
  return count;
}

// Macro write of an arrival in cycle a that finds its column queue empty.
int64_t macro_write(int64_t arrival) {
  int64_t cycle = arrival + 2;
  while (scrub_cycle(cycle)) cycle++;
  return cycle;
}

// -------------------------------------------------------------- stimulus plan
struct Write {
  int64_t  arrival = 0;
  uint16_t leaf    = 0;
  uint8_t  uplink  = 0;
  uint8_t  metric  = 0;
};

struct Start {
  int64_t     t    = 0;
  int         lane = 0;
  uint16_t    leaf = 0;
  uint8_t     group = 0;
  Key         key;
  std::string label;
  int         offset = 0;  // cycle after t of the event under test
  bool        probe  = false;
};

struct Outcome {
  bool    seen   = false;
  uint8_t uplink = 0;
  uint8_t kind   = 0;
  bool    granted = false;
  int     tile    = -1;
};

// Remote metric of one entry as a row read in cycle `read` returns it, from
// the writes alone.
uint8_t remote_at(const std::vector<Write>& writes, uint16_t leaf, int uplink, int64_t read) {
  const Write* last = nullptr;
  for (const Write& write : writes) {
    if (write.leaf != leaf || write.uplink != uplink) continue;
    if (macro_write(write.arrival) >= read) continue;
    if (!last || write.arrival > last->arrival) last = &write;
  }
  if (!last) return 0;
  int age = ticks_between(last->arrival + 1, read);
  if (age <= 1) return last->metric;
  return static_cast<uint8_t>(std::max(0, last->metric - (age - 1)));
}

// Choices of tile 0 for the starts in order, every start alone in its cycle.
// Every weight is 1, so a tie of two moves its group's pointer past the
// choice and a single smallest value leaves it.
std::vector<uint8_t> choices(const std::vector<Write>& writes, const std::vector<Start>& starts,
                             uint64_t members, int read_cycle) {
  std::vector<uint8_t> chosen;
  std::map<int, int> pointers;
  for (const Start& start : starts) {
    int& pointer = pointers[start.group];
    std::array<uint8_t, kUplinks> value{};
    uint8_t best = 0xFF;
    for (int m = 0; m < kUplinks; m++) {
      if (!((members >> m) & 1)) continue;
      value[m] = remote_at(writes, start.leaf, m, start.t + read_cycle);
      best     = std::min(best, value[m]);
    }
    int tied = 0;
    for (int m = 0; m < kUplinks; m++)
      if (((members >> m) & 1) && value[m] == best) tied++;
    for (int i = 0; i < kUplinks; i++) {
      int m = (pointer + i) % kUplinks;
      if (((members >> m) & 1) && value[m] == best) {
        if (tied >= 2) pointer = (m + 1) % kUplinks;
        chosen.push_back(static_cast<uint8_t>(m));
        break;
      }
    }
  }
  return chosen;
}

}  // namespace

// -------------------------------------------------------------- remote read cycle
bool test_remote_read_cycle(Env& env) {
  const char* name = "remote_read_cycle";
  env.reset(4);
  env.run_release();
  if (!env.cong()) {
    env.fail(std::string(name) + ": this test needs the full build");
    return env.finish(name);
  }

  // Uplink 20 is the low member and 40 the high one, so a tie taken with the
  // pointer at 21 goes to 40. The tie pointer is kept per group, so every age
  // and init probe has a group of its own with the same members.
  const uint8_t group = 60;
  const uint8_t low   = 20;
  const uint8_t high  = 40;
  const uint64_t members = (1ull << low) | (1ull << high);
  const int probe_groups = 8;
  for (int g = 0; g <= probe_groups; g++)
    env.program_group(group + g, spread_slots(env, {low, high}));
  env.apb_write(reg::kAgePeriod, 1);
  env.apb_read(reg::kAgePeriod);
  env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();
  wait_window_clear(env);

  // the tick that advanced the epoch last
  const int64_t epoch = env.model().epoch();
  while (env.model().epoch() == epoch) env.tick();
  int64_t anchor = env.cycle();
  while (!tick_in(anchor)) anchor--;
  find_epoch_ticks(anchor);

  std::vector<Write> writes;
  std::vector<Start> starts;
  std::array<std::set<uint32_t>, kLanes> used;
  auto fresh_key = [&](int lane) {
    for (;;) {
      Key key        = env.random_key();
      uint32_t index = asl::hash_h0(env.model().active_seed(0), key) & 0x3FFF;
      if (used[lane].insert(index).second) return key;
    }
  };
  auto plan_start = [&](int64_t t, uint8_t in_group, uint16_t leaf, const std::string& label, int offset,
                        bool probe) {
    Start start;
    start.t      = t;
    start.lane   = static_cast<int>(starts.size() % kLanes);
    start.leaf   = leaf;
    start.group  = in_group;
    start.key    = fresh_key(start.lane);
    start.label  = label;
    start.offset = offset;
    start.probe  = probe;
    starts.push_back(start);
  };

  // Update probes. Leaf L holds metric 3 on the low member, and an update
  // sets the high member to 6 with its macro write in cycle t+k of a start
  // to L. Before the read the high member reads 0 and wins, after it the low
  // one does. The scrub variant puts a scrub cycle between the queue entry and
  // the macro write.
  int64_t base   = env.cycle() + 100;
  uint16_t leaf  = 200;
  for (int offset = 5; offset <= 11; offset++) {
    for (bool delayed : {false, true}) {
      writes.push_back({base, leaf, low, 3});
      int64_t t = base + 60;
      while ((t + offset) % 8 != (delayed ? 0 : 3)) t++;
      int64_t write_cycle = t + offset;
      writes.push_back({write_cycle - (delayed ? 3 : 2), leaf, high, 6});
      if (macro_write(writes.back().arrival) != write_cycle)
        env.fail(std::string(name) + ": update plan does not land in t+" + std::to_string(offset));
      plan_start(t, group, leaf, std::string("update lands t+") + std::to_string(offset) +
                              (delayed ? " after a scrub cycle" : ""), offset, true);
      base = t + 40;
      leaf++;
    }
  }

  // Age probes. Leaf L holds metric 2 on the high member from the epoch
  // before tick T' and metric 1 on the low member from the epoch after it,
  // where T' and T are ticks that advance the epoch.
  // A start at t = T - k, where T is the next such tick, reads 2 and 1 before T
  // is seen and a tie of 1 and 1 after it, which the pointer left at 21 by a
  // calibration start gives to the high member. The calibration start reads
  // an unwritten leaf, a tie at 0 that a fresh group gives to the low member.
  std::vector<int64_t> ticks;
  for (int64_t c = base + 400; ticks.size() < 40; c++)
    if (epoch_in(c)) ticks.push_back(c);
  uint16_t calibration = 600;
  uint8_t probe_group  = group + 1;
  leaf                 = 400;
  size_t next          = 0;
  for (int offset = 5; offset <= 11; offset++, next += 2, leaf++, calibration++, probe_group++) {
    int64_t before = ticks[next];
    int64_t tick   = ticks[next + 1];
    writes.push_back({before - 40, leaf, high, 2});
    writes.push_back({before + 20, leaf, low, 1});
    plan_start(tick - 60, probe_group, calibration, "calibration", 0, false);
    plan_start(tick - offset, probe_group, leaf, "age tick in t+" + std::to_string(offset), offset, true);
  }

  // Init probe. A flush queued in cycle c is written in c+1 and starts its
  // init in F = c+2. The start in F-1 is still tracked and its row read must
  // see the old contents (metric 5 on the high member), while a cleared row
  // would tie at 0 and go to the high member.
  const int64_t flush_queued = ticks[next] + 100;
  writes.push_back({flush_queued - 190, leaf, high, 5});
  plan_start(flush_queued - 60, probe_group, calibration, "calibration", 0, false);
  plan_start(flush_queued + 1, probe_group, leaf, "start in F-1, row written before F", kReadCycle - 1, true);
  if (probe_group != group + probe_groups)
    env.fail(std::string(name) + ": the probes use " + std::to_string(probe_group - group) + " groups, " +
             std::to_string(probe_groups) + " programmed");
  std::sort(writes.begin(), writes.end(), [](const Write& a, const Write& b) { return a.arrival < b.arrival; });

  // drive the plan
  std::map<std::pair<int64_t, int>, const Start*> by_cycle;
  for (const Start& start : starts) by_cycle[{start.t, start.lane}] = &start;
  std::map<int64_t, const Write*> arrivals;
  for (const Write& write : writes) {
    if (!arrivals.emplace(write.arrival, &write).second)
      env.fail(std::string(name) + ": two updates planned in cycle " + std::to_string(write.arrival));
  }
  env.traffic = [&](Env& e, CycleIn& in) {
    const int64_t c = e.cycle();
    for (int lane = 0; lane < kLanes; lane++) {
      auto found = by_cycle.find({c, lane});
      if (found == by_cycle.end()) continue;
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = found->second->key;
      desc.group = found->second->group;
      desc.leaf  = found->second->leaf;
      desc.len   = 64;
    }
    if (c == flush_queued) e.apb_start(true, reg::kCmd, 1);
    auto arrival = arrivals.find(c);
    if (arrival != arrivals.end())
      in.arr[c % kLanes] = asl::ArrIn{true, feedback_shim(arrival->second->leaf, arrival->second->uplink,
                                                         arrival->second->metric)};
  };
  std::map<std::pair<int64_t, int>, Outcome> outcome;
  env.on_decision = [&](Env&, int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
    if (!by_cycle.count({trace.t, lane})) return;
    outcome[{trace.t, lane}] = Outcome{true, uplink, kind, trace.granted, trace.tile};
  };

  int64_t last = std::max(starts.back().t, writes.back().arrival);
  if (last <= env.cycle() + 10 || starts.front().t <= env.cycle() || writes.front().arrival <= env.cycle())
    env.fail(std::string(name) + ": plan starts in the past");
  while (env.cycle() < last + asl::kLatency + 8) env.tick();
  env.traffic     = nullptr;
  env.on_decision = nullptr;
  if (env.model().last_init() != flush_queued + 2)
    env.fail(std::string(name) + ": the flush started its init in cycle " + std::to_string(env.model().last_init()) +
             ", planned " + std::to_string(flush_queued + 2));

  // Expected choices for the read cycle of the specification, and for the
  // neighbouring cycles to show that the probes tell them apart.
  std::vector<uint8_t> want = choices(writes, starts, members, kReadCycle);
  bool apart_early = choices(writes, starts, members, kReadCycle - 1) != want;
  bool apart_late  = choices(writes, starts, members, kReadCycle + 1) != want;
  if (!apart_early || !apart_late)
    env.fail(std::string(name) + ": the plan does not separate the read in t+" + std::to_string(kReadCycle) +
             " from t+" + std::to_string(apart_early ? kReadCycle + 1 : kReadCycle - 1));

  int checked = 0, mismatched = 0;
  for (size_t i = 0; i < starts.size() && i < want.size(); i++) {
    const Start& start = starts[i];
    const Outcome& got = outcome[{start.t, start.lane}];
    bool ok = got.seen && got.granted && got.tile == 0 && got.kind == asl::kCong && got.uplink == want[i];
    checked++;
    if (!ok) {
      mismatched++;
      env.fail(std::string(name) + ": " + start.label + ", start t=" + std::to_string(start.t) + " lane " +
               std::to_string(start.lane) + " leaf " + std::to_string(start.leaf) + (got.seen ? "" : " no decision") +
               " granted " + std::to_string(got.granted) + " tile " + std::to_string(got.tile) + " got " +
               std::to_string(got.uplink) + " kind " + std::to_string(got.kind) + ", expected " +
               std::to_string(want[i]) + " kind 1");
    }
    if (start.probe)
      printf("%s: %-36s t=%-6lld read in t+%d, event %s, uplink %u (expected %u)\n", name, start.label.c_str(),
             static_cast<long long>(start.t), kReadCycle, start.offset < kReadCycle ? "seen" : "not seen",
             got.uplink, want[i]);
  }
  printf("%s: %d starts checked, %d mismatched, %zu updates\n", name, checked, mismatched, writes.size());
  return env.finish(name);
}

}  // namespace tb
