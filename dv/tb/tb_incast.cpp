// ============================================================================
// tb_incast.cpp : incast and line-rate top-level tests
// ============================================================================
#include "tb_incast.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_review.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kUplinks;

namespace {

// -------------------------------------------------------------- counter reads under traffic
// A read set up in cycle s shows every event up to s-4 and none after s.
uint32_t read_counter(Env& env, const char* name, int index) {
  uint32_t value = env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * index));
  int64_t setup  = env.cycle() - 2;
  uint32_t low = 0, high = 0;
  if (!env.model().counter_after(index, setup - asl::kCountSeen, &low) ||
      !env.model().counter_after(index, setup, &high)) {
    env.fail(std::string(name) + ": no model history for " + asl::counter_name(index) + " read in cycle " +
             std::to_string(setup));
    return value;
  }
  if (value < low || value > high)
    env.fail(std::string(name) + ": " + asl::counter_name(index) + " read " + std::to_string(value) +
             " in cycle " + std::to_string(setup) + ", model " + std::to_string(low) + " to " +
             std::to_string(high));
  return value;
}

// -------------------------------------------------------------- scrub overruns
// The environment compares every SCRUB_OVR read with the model while the
// bound of section 8.4 holds. The incast periods must keep that bound.
uint32_t read_scrub_overruns(Env& env, const char* name) {
  uint32_t value = env.apb_read(ASL_REG_CNT_SCRUB_OVR);
  if (!env.model().scrub_predicted())
    env.fail(std::string(name) + ": three age periods ended within " + std::to_string(asl::kScrubPassCycles) +
             " cycles at cycle " + std::to_string(env.model().scrub_open_at()) + ", so SCRUB_OVR " +
             std::to_string(value) + " was not compared");
  return value;
}

[[noreturn]] void watchdog_expired(Env& env, const std::string& what) {
  printf("ERROR cycle %lld: cycle watchdog expired, %s\n", static_cast<long long>(env.cycle()), what.c_str());
  printf("TEST FAIL watchdog\n");
  fflush(stdout);
  std::exit(1);
}

// -------------------------------------------------------------- incast
// Members 4i + (i mod 4) give two members in every column macro. Member i of
// incast leaf j is fed metric 1 + (i + 3j) mod 7, except two members that
// are never written and read 0.
constexpr int kIncastMembers = 16;

uint8_t incast_member(int i) { return static_cast<uint8_t>(4 * i + (i & 3)); }

bool incast_written(int leaf_index, int i) {
  int first = (14 + 2 * leaf_index) % kIncastMembers;
  return i != first && i != (first + 1) % kIncastMembers;
}

uint8_t incast_metric(int leaf_index, int i) { return static_cast<uint8_t>(1 + (i + 3 * leaf_index) % 7); }

// -------------------------------------------------------------- scrub edge
// CLK_PERIOD that puts three age periods of two ticks (6,144 ns) at about
// kEdgeSpan cycles, just above the 1,040-cycle pass bound of section 8.4.
constexpr int      kEdgeSpan      = 1048;
constexpr uint32_t kEdgeClkPeriod = static_cast<uint32_t>((6ull * 1024 << 16) / kEdgeSpan);
constexpr int64_t  kEdgeSpanMost  = kEdgeSpan + 8;

// Lanes 1 to 3 keep columns 1 to 3 of the incast bank writing, cycling over
// the eight entries of one leaf in each, while one entry of every other row
// in those columns holds metric 7 and ages past the point where it reads 0.
constexpr int kSaturateRow   = 64;
constexpr int kFirstColumn   = 1;
constexpr int kAgedTag       = 7;
constexpr int kBankRowsCtb   = 128;

struct IncastLoad {
  uint32_t clk_period = 0;  // 0 keeps the reset value
  bool     saturate   = false;
};

struct AgeWindow {
  int64_t first = 0;
  int64_t last  = 0;
  int64_t choices = 0;
  int64_t unwritten = 0;
  std::array<int64_t, kIncastMembers> chosen{};

  int64_t fewest() const { return *std::min_element(chosen.begin(), chosen.end()); }
};

bool run_incast(Env& env, const char* name, int leaf_count, uint32_t period_written, int64_t fed_epochs,
                const IncastLoad& load = IncastLoad()) {
  env.reset(4);
  env.run_release();
  if (!env.cong()) {
    env.fail(std::string(name) + ": this test needs the full build");
    return env.finish(name);
  }
  if (load.clk_period != 0) env.apb_write(reg::kClkPeriod, load.clk_period);

  // leaves of bank 3, group 60 over sixteen members
  const int bank        = 3;
  const uint8_t group   = 60;
  const std::array<uint16_t, 2> rows{37, 90};
  std::vector<uint16_t> incast;
  for (int j = 0; j < leaf_count; j++) incast.push_back(static_cast<uint16_t>(bank + 8 * rows[j]));
  std::vector<uint8_t> members;
  for (int i = 0; i < kIncastMembers; i++) members.push_back(incast_member(i));
  env.program_group(group, spread_slots(env, members));
  env.apb_write(reg::kAgePeriod, period_written);
  const uint32_t period = env.apb_read(reg::kAgePeriod);
  if (period != env.model().reg_value(reg::kAgePeriod))
    env.fail(std::string(name) + ": AGE_PERIOD written " + std::to_string(period_written) + " reads back " +
             std::to_string(period) + ", model " + std::to_string(env.model().reg_value(reg::kAgePeriod)));
  env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();
  wait_window_clear(env);

  auto incast_index = [&](uint16_t leaf) {
    for (int j = 0; j < leaf_count; j++)
      if (incast[j] == leaf) return j;
    return -1;
  };

  // feedback pairs of the incast leaves, taken in turn
  std::vector<std::pair<int, int>> pairs;
  for (int j = 0; j < leaf_count; j++)
    for (int i = 0; i < kIncastMembers; i++)
      if (incast_written(j, i)) pairs.push_back({j, i});

  // rows of the aged entries, and the leaf that keeps their columns writing
  const uint16_t saturate_leaf = static_cast<uint16_t>(bank + 8 * kSaturateRow);
  std::vector<uint16_t> aged;
  for (int row = 0; row < kBankRowsCtb; row++) {
    uint16_t leaf = static_cast<uint16_t>(bank + 8 * row);
    if (incast_index(leaf) < 0 && leaf != saturate_leaf) aged.push_back(leaf);
  }

  // 0 no traffic, 1 incast with feedback, 2 incast with the incast feedback
  // stopped, 3 aged entries written in every second cycle
  int phase            = 0;
  size_t next_pair     = 0;
  size_t next_aged     = 0;
  int64_t incast_feeds = 0;
  int64_t other_feeds  = 0;
  int64_t saturating   = 0;
  env.traffic = [&](Env& e, CycleIn& in) {
    if (phase == 0) return;
    const int64_t c = e.cycle();
    if (phase == 3) {
      if (c % 2 != 0 || next_aged >= aged.size()) return;
      for (int lane = 1; lane < kLanes; lane++) {
        uint8_t tag  = static_cast<uint8_t>(8 * (kFirstColumn + lane - 1) + kAgedTag);
        in.arr[lane] = asl::ArrIn{true, feedback_shim(aged[next_aged], tag, 7)};
      }
      next_aged++;
      return;
    }
    for (int lane = 0; lane < kLanes; lane++) {
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = e.random_key();
      desc.group = group;
      desc.leaf  = incast[(c + lane) % leaf_count];
      desc.len   = static_cast<uint16_t>(64 + e.rand_below(1437));
    }
    if (phase == 1 && e.chance(0.5)) {
      auto [j, i] = pairs[next_pair++ % pairs.size()];
      in.arr[0]   = asl::ArrIn{true, feedback_shim(incast[j], incast_member(i), incast_metric(j, i))};
      incast_feeds++;
    }
    for (int lane = 1; lane < kLanes && load.saturate; lane++) {
      uint8_t tag  = static_cast<uint8_t>(8 * (kFirstColumn + lane - 1) + c % 8);
      in.arr[lane] = asl::ArrIn{true, feedback_shim(saturate_leaf, tag, static_cast<uint8_t>(e.rand_below(8)))};
      saturating++;
    }
    for (int lane = 1; lane < kLanes && !load.saturate; lane++) {
      if (!e.chance(0.3)) continue;
      uint16_t leaf;
      do {
        leaf = static_cast<uint16_t>(e.chance(0.5) ? bank + 8 * e.rand_below(128) : e.rand_below(1024));
      } while (incast_index(leaf) >= 0);
      in.arr[lane] = asl::ArrIn{true, feedback_shim(leaf, static_cast<uint8_t>(e.rand_below(kUplinks)),
                                                    static_cast<uint8_t>(e.rand_below(8)))};
      other_feeds++;
    }
  };

  // Congestion choices for the incast leaves. While fed, only the two unwritten
  // members read 0. Ages are counted from the epoch in which the feedback
  // stopped, and the last write of a member may carry the epoch before or
  // after it, so the age of a row read lies up to two epochs below and one
  // above. A written member then reads 0 only once its metric is at most the
  // age, and it can be chosen only then, because an unwritten member always
  // reads 0. Ages 10 to 14 read every written member as 0, and ages 18 to 23
  // are past a wrap of the 4-bit stamp.
  int64_t stop_epoch = -1;
  int64_t fed_from   = -1;
  int64_t fed_choices = 0;
  int64_t decay_choices = 0;
  int64_t decay_written = 0;
  std::array<AgeWindow, 2> windows{};
  windows[0].first = 10;
  windows[0].last  = 14;
  windows[1].first = 18;
  windows[1].last  = 23;
  env.on_decision = [&](Env& e, int, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
    int j = incast_index(trace.leaf);
    if (j < 0 || kind != asl::kCong) return;
    int i = -1;
    for (int k = 0; k < kIncastMembers; k++)
      if (incast_member(k) == uplink) i = k;
    if (i < 0) {
      e.fail(std::string(name) + ": congestion choice " + std::to_string(uplink) + " is not a member");
      return;
    }
    if (phase == 1 && fed_from >= 0 && trace.t >= fed_from) {
      fed_choices++;
      if (incast_written(j, i))
        e.fail(std::string(name) + ": leaf " + std::to_string(incast[j]) + " chose uplink " +
               std::to_string(uplink) + " with fed metric " + std::to_string(incast_metric(j, i)) +
               " over an unwritten member | " + asl::describe(trace));
    }
    if (phase != 2 || stop_epoch < 0) return;
    int64_t age = e.model().epoch() - stop_epoch;
    if (age < windows[0].first) {
      decay_choices++;
      decay_written += incast_written(j, i);
      if (incast_written(j, i) && incast_metric(j, i) > age)
        e.fail(std::string(name) + ": leaf " + std::to_string(incast[j]) + " chose uplink " +
               std::to_string(uplink) + " with metric " + std::to_string(incast_metric(j, i)) + " at age " +
               std::to_string(age) + " epochs, before it can read 0 | " + asl::describe(trace));
    }
    for (AgeWindow& window : windows) {
      if (age < window.first || age > window.last) continue;
      window.choices++;
      window.unwritten += !incast_written(j, i);
      window.chosen[i]++;
    }
  };

  // aged entries, written before the incast so that they age under it
  if (load.saturate) {
    phase = 3;
    while (next_aged < aged.size()) env.run(64);
    env.run(64);
  }

  // feedback for at least three scrub passes
  read_scrub_overruns(env, name);
  phase               = 1;
  int64_t start       = env.cycle();
  int64_t start_epoch = env.model().epoch();
  fed_from            = start + 200;
  while (env.model().epoch() - start_epoch < fed_epochs) env.run(64);
  read_counter(env, name, asl::kCntTileUse);
  read_counter(env, name, asl::kCntTileOvf);
  read_counter(env, name, asl::kCntTileRsv);
  read_counter(env, name, asl::kCntRowReads);

  // stop the incast feedback and let its metrics age past a stamp wrap
  phase      = 2;
  stop_epoch = env.model().epoch();
  int64_t stop = env.cycle();
  while (env.model().epoch() - stop_epoch <= windows[1].last) {
    env.run(512);
    read_scrub_overruns(env, name);
    read_counter(env, name, asl::kCntTileRsv);
    read_counter(env, name, asl::kCntTileOvf);
  }
  int64_t end          = env.cycle();
  int64_t epochs       = env.model().epoch() - start_epoch;
  uint32_t tile_rsv    = read_counter(env, name, asl::kCntTileRsv);
  uint32_t tile_ovf    = read_counter(env, name, asl::kCntTileOvf);
  uint32_t tile_use    = read_counter(env, name, asl::kCntTileUse);
  uint32_t ctb_drop    = read_counter(env, name, asl::kCntCtbDrop);
  uint32_t scrub_after = read_scrub_overruns(env, name);
  phase           = 0;
  env.on_decision = nullptr;
  env.traffic     = nullptr;

  // Nearly every cycle of the incast has two or more requests for one bank,
  // so tile 1 is refused once in six cycles, and never more often.
  int64_t cycles = end - start;
  if (static_cast<int64_t>(tile_rsv) * 7 < cycles || static_cast<int64_t>(tile_rsv) * 6 > cycles + 6)
    env.fail(std::string(name) + ": TILE_RSV " + std::to_string(tile_rsv) + " after " + std::to_string(cycles) +
             " cycles of incast, one refusal in six cycles expected");
  const int64_t span = env.model().shortest_scrub_span();
  if (load.clk_period != 0 && (span < 0 || span > kEdgeSpanMost))
    env.fail(std::string(name) + ": shortest three age periods " + std::to_string(span) +
             " cycles, not within " + std::to_string(kEdgeSpanMost) + " cycles of the edge");
  if (decay_written == 0)
    env.fail(std::string(name) + ": no written member chosen in " + std::to_string(decay_choices) +
             " choices before age " + std::to_string(windows[0].first) + ", so no metric was seen decaying");
  if (fed_choices < 100)
    env.fail(std::string(name) + ": only " + std::to_string(fed_choices) + " congestion choices while fed");
  for (const AgeWindow& window : windows) {
    std::string ages = std::to_string(window.first) + " to " + std::to_string(window.last);
    if (window.choices < 64)
      env.fail(std::string(name) + ": " + std::to_string(window.choices) + " congestion choices at ages " + ages);
    else if (window.fewest() * 2 * kIncastMembers < window.choices || 2 * window.unwritten > window.choices)
      env.fail(std::string(name) + ": at ages " + ages + " epochs the least chosen member took " +
               std::to_string(window.fewest()) + " and the unwritten members " + std::to_string(window.unwritten) +
               " of " + std::to_string(window.choices) + " choices, so old metrics read above 0");
  }
  printf("%s: %d leaves of bank %d, %lld cycles (%lld with feedback), %lld epochs at AGE_PERIOD %u "
         "(written %u), CLK_PERIOD 0x%06x, %lld incast, %lld other and %lld saturating feedback arrivals, "
         "%zu aged entries, CTB_DROP %u, TILE_USE %u TILE_OVF %u TILE_RSV %u "
         "(one in %.2f cycles), SCRUB_OVR %u (three age periods at least %lld cycles), %lld choices while "
         "fed, %lld while decaying (%lld to written members), %lld at ages %lld to %lld (fewest %lld a member), "
         "%lld at ages %lld to %lld (fewest %lld a member)\n",
         name, leaf_count, bank, static_cast<long long>(cycles), static_cast<long long>(stop - start),
         static_cast<long long>(epochs), period, period_written, env.model().reg_value(reg::kClkPeriod),
         static_cast<long long>(incast_feeds), static_cast<long long>(other_feeds),
         static_cast<long long>(saturating), load.saturate ? aged.size() * (kLanes - 1) : size_t{0}, ctb_drop,
         tile_use, tile_ovf, tile_rsv, tile_rsv ? static_cast<double>(cycles) / tile_rsv : 0.0, scrub_after,
         static_cast<long long>(span),
         static_cast<long long>(fed_choices), static_cast<long long>(decay_choices),
         static_cast<long long>(decay_written), static_cast<long long>(windows[0].choices),
         static_cast<long long>(windows[0].first), static_cast<long long>(windows[0].last),
         static_cast<long long>(windows[0].fewest()), static_cast<long long>(windows[1].choices),
         static_cast<long long>(windows[1].first), static_cast<long long>(windows[1].last),
         static_cast<long long>(windows[1].fewest()));
  return env.finish(name);
}

// -------------------------------------------------------------- line-rate descriptor timing
// Each lane carries 200 Gb/s. A frame of b bytes on the wire takes 40b ps
// and its descriptor is in the cycle in which the frame has arrived.
constexpr int64_t kCyclePs     = 3125;
constexpr int64_t kPsPerByte   = 40;
constexpr int     kWireMinimum = 84;

struct Wire {
  int64_t next_ps = 0;
  bool due(int64_t cycle) const { return next_ps < (cycle + 1) * kCyclePs; }
};

struct MacroUse {
  bool    valid = false;
  uint8_t group = 0;
  int     macro = 0;
};

// Lane macro m is free in cycle t for a commit of group g (section 6.2).
bool macro_free(const MacroUse& use, const MacroUse& prev, int m, uint8_t g) {
  if (!use.valid || use.macro != m || use.group == g) return true;
  return prev.valid && prev.group == use.group && prev.macro == use.macro;
}

}  // namespace

bool test_incast(Env& env) { return run_incast(env, "incast", 1, 2, 5); }
bool test_incast_pair(Env& env) { return run_incast(env, "incast_pair", 2, 2, 5); }

// A write of 1 stores 2, so this runs at the smallest period in force, fed
// for 18 epochs and then aged for 24.
bool test_incast_age1(Env& env) { return run_incast(env, "incast_age1", 1, 1, 18); }

// Incast at AGE_PERIOD 2 with three periods just over 1,040 cycles, both
// tiles on the bank and three of its columns writing in every cycle, while
// entries left in every row of those columns need the scrub.
bool test_incast_scrub_edge(Env& env) {
  IncastLoad load;
  load.clk_period = kEdgeClkPeriod;
  load.saturate   = true;
  return run_incast(env, "incast_scrub_edge", 1, 2, 5, load);
}

// -------------------------------------------------------------- commit wait at line rate
bool test_commit_line_rate(Env& env) {
  const char* name = "commit_line_rate";
  env.reset(4);
  env.run_release();

  // Groups 70 and 71 alternate on lane 0 with slots in one member macro, so
  // lane 0 frees that macro only in its idle cycles. The other lanes carry
  // groups 70 to 73 with random keys.
  const uint8_t first  = 70;
  const uint8_t second = 71;
  const uint8_t target = 72;
  const uint8_t other  = 73;
  const int macro      = 5;
  const int commits    = 48;
  const int64_t hang   = 20000;
  std::vector<uint8_t> all(kUplinks);
  for (int m = 0; m < kUplinks; m++) all[m] = static_cast<uint8_t>(m);
  auto members = [&](int count) {
    std::shuffle(all.begin(), all.end(), env.rng);
    return std::vector<uint8_t>(all.begin(), all.begin() + count);
  };
  for (uint8_t group : {first, second, target, other}) env.program_group(group, spread_slots(env, members(8)));
  env.wait_init_done();

  // lane 0 keys with their slot in the shared macro, one flowlet index each
  std::vector<Key> keys;
  std::set<uint32_t> indices;
  while (keys.size() < 32) {
    Key key        = env.random_key();
    uint32_t h1    = asl::hash_h1(env.model().active_seed(1), key);
    uint32_t index = asl::hash_h0(env.model().active_seed(0), key) & 0x3FFF;
    if (static_cast<int>((h1 & 0xFF) >> 5) != macro || indices.count(index)) continue;
    indices.insert(index);
    keys.push_back(key);
  }

  // stimulus record for the free-cycle checks
  constexpr int kRecord = 1 << 14;
  std::vector<std::array<MacroUse, kLanes>> record(kRecord);
  std::array<Wire, kLanes> wire{};
  for (auto& lane_wire : wire) lane_wire.next_ps = env.cycle() * kCyclePs;
  bool running          = false;
  int64_t lane0_frames  = 0;
  int64_t lane0_cycles  = 0;
  int64_t alternation   = 0;
  std::array<std::array<int64_t, 8>, kLanes> run{};
  int64_t longest_run   = 0;
  env.traffic = [&](Env& e, CycleIn& in) {
    const int64_t c = e.cycle();
    std::array<MacroUse, kLanes>& now = record[c & (kRecord - 1)];
    now = std::array<MacroUse, kLanes>{};
    if (!running) return;
    lane0_cycles++;
    for (int lane = 0; lane < kLanes; lane++) {
      Wire& lane_wire = wire[lane];
      if (!lane_wire.due(c)) continue;
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      int bytes  = kWireMinimum;
      if (lane == 0) {
        desc.group = (alternation++ & 1) ? second : first;
        desc.key   = keys[e.rand_below(static_cast<uint32_t>(keys.size()))];
        lane0_frames++;
        // a short pause on the wire now and then
        if (e.chance(0.01)) lane_wire.next_ps += kPsPerByte * kWireMinimum * (1 + e.rand_below(3));
      } else {
        const uint8_t groups[] = {first, second, target, other};
        desc.group = groups[e.rand_below(4)];
        desc.key   = e.random_key();
        if (e.chance(0.05)) bytes += static_cast<int>(e.rand_below(1500));
      }
      desc.leaf = static_cast<uint16_t>(e.rand_below(1024));
      desc.len  = static_cast<uint16_t>(bytes - 20);
      lane_wire.next_ps += kPsPerByte * bytes;
      now[lane] = MacroUse{true, desc.group,
                           static_cast<int>((asl::hash_h1(e.model().active_seed(1), desc.key) & 0xFF) >> 5)};
    }

    // longest stretch in which a lane keeps a macro from the target group
    const std::array<MacroUse, kLanes>& prev = record[(c - 1) & (kRecord - 1)];
    for (int lane = 0; lane < kLanes; lane++)
      for (int m = 0; m < 8; m++) {
        run[lane][m] = macro_free(now[lane], prev[lane], m, target) ? 0 : run[lane][m] + 1;
        longest_run  = std::max(longest_run, run[lane][m]);
      }
  };

  auto first_free = [&](int64_t commit, uint8_t group, int64_t upto) -> int64_t {
    int64_t latest = commit + 1;
    for (int lane = 0; lane < kLanes; lane++)
      for (int m = 0; m < 8; m++) {
        int64_t t = commit + 1;
        for (; t < upto; t++) {
          const MacroUse& use  = record[t & (kRecord - 1)][lane];
          const MacroUse& prev = record[(t - 1) & (kRecord - 1)][lane];
          if (macro_free(use, prev, m, group)) break;
        }
        if (t >= upto) return -1;
        latest = std::max(latest, t);
      }
    return latest;
  };

  running = true;
  env.run(200);
  int worst_busy = 0, worst_free = 0, done = 0;
  int64_t wait_total = 0;
  for (int round = 0; round < commits; round++) {
    uint8_t group = round % 4 == 3 ? (round % 8 == 3 ? first : second) : target;
    env.write_group_shadow(group, spread_slots(env, members(1 + env.rand_below(12))));
    env.run(env.rand_below(24));
    uint32_t wait_before = read_counter(env, name, asl::kCntCommitWait);
    if (!env.apb_write(reg::kCommit, group | (ASL_COMMIT_OP_COMMIT << ASL_COMMIT_OP_SHIFT))) {
      env.fail(std::string(name) + ": commit of group " + std::to_string(group) + " refused in round " +
               std::to_string(round));
      continue;
    }
    const int64_t commit = env.model().last_commit_cycle();

    // busy from C+1 to F+8 and clear from F+9
    int64_t free_cycle = -1;
    int64_t last_busy  = -1;
    for (;;) {
      bool busy     = env.apb_read(reg::kCommitStat) & ASL_COMMIT_STAT_BUSY_MASK;
      // the read took its data two cycles before it returned (section 9.1)
      int64_t taken = env.cycle() - 2;
      if (free_cycle < 0) free_cycle = first_free(commit, group, taken + 1);
      bool expect = free_cycle < 0 || taken <= free_cycle + 8;
      if (busy != expect)
        env.fail(std::string(name) + ": COMMIT_STAT.busy " + std::to_string(busy) + " in cycle C+" +
                 std::to_string(taken - commit) + ", free cycle " +
                 (free_cycle < 0 ? std::string("not yet reached") : "C+" + std::to_string(free_cycle - commit)) +
                 " (round " + std::to_string(round) + ", group " + std::to_string(group) + ")");
      if (busy) last_busy = taken;
      if (!busy) break;
      if (taken > commit + hang)
        watchdog_expired(env, "COMMIT_STAT.busy still set " + std::to_string(taken - commit) +
                                  " cycles after the commit of group " + std::to_string(group));
    }
    if (free_cycle != env.model().commit_free_cycle())
      env.fail(std::string(name) + ": first free cycle C+" + std::to_string(free_cycle - commit) +
               " from the stimulus, C+" + std::to_string(env.model().commit_free_cycle() - commit) +
               " in the model");
    if (free_cycle > commit + longest_run + 1)
      env.fail(std::string(name) + ": first free cycle C+" + std::to_string(free_cycle - commit) +
               " beyond the stimulus bound C+" + std::to_string(longest_run + 1));
    worst_busy = std::max(worst_busy, static_cast<int>(last_busy - commit));
    worst_free = std::max(worst_free, static_cast<int>(free_cycle - commit));

    // COMMIT_WAIT grows by F-C-1, against the model and the stimulus
    env.run(48);
    uint32_t waited = read_counter(env, name, asl::kCntCommitWait) - wait_before;
    if (free_cycle >= 0 && waited != static_cast<uint32_t>(free_cycle - commit - 1))
      env.fail(std::string(name) + ": COMMIT_WAIT grew by " + std::to_string(waited) + " in round " +
               std::to_string(round) + ", free cycle C+" + std::to_string(free_cycle - commit));
    wait_total += waited;
    done++;
  }
  running = false;
  env.traffic = nullptr;

  // A lane at 200 Gb/s with frames of 84 bytes or more leaves no more than
  // 14 cycles in a row busy, so N is at most 15.
  int bound = static_cast<int>(longest_run) + 1;
  if (bound > 15)
    env.fail(std::string(name) + ": the stimulus kept a macro busy " + std::to_string(longest_run) +
             " cycles in a row, more than the line allows");
  printf("%s: %d commits, lane 0 at %.4f descriptors a cycle (%lld in %lld cycles), every lane frees every "
         "macro at least once in %d cycles, first free cycle at most C+%d, last busy read at C+%d "
         "(bound C+%d), COMMIT_WAIT +%lld\n",
         name, done, lane0_cycles ? static_cast<double>(lane0_frames) / lane0_cycles : 0.0,
         static_cast<long long>(lane0_frames), static_cast<long long>(lane0_cycles), bound, worst_free,
         worst_busy, bound + 8, static_cast<long long>(wait_total));
  return env.finish(name);
}

}  // namespace tb
