// ============================================================================
// tb_tests.cpp : top-level tests of asl_top
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "asl_timebase.h"
#include "tb_env.h"
#include "tb_tests.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kUplinks;

// -------------------------------------------------------------- group contents
static std::vector<uint8_t> members_to_slots(Env& env, const std::vector<uint8_t>& members) {
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = members[s % members.size()];
  std::shuffle(slots.begin(), slots.end(), env.rng);
  return slots;
}

static std::vector<uint8_t> random_members(Env& env, int count) {
  std::vector<uint8_t> all(kUplinks);
  for (int m = 0; m < kUplinks; m++) all[m] = static_cast<uint8_t>(m);
  std::shuffle(all.begin(), all.end(), env.rng);
  all.resize(static_cast<size_t>(std::max(1, std::min(count, kUplinks))));
  return all;
}

// -------------------------------------------------------------- traffic generator
struct TrafficGen {
  double   load         = 0.9;
  double   continuation = 0.9;
  int      pool_size    = 256;
  uint16_t leaves       = 32;
  std::vector<uint8_t> groups{1};
  std::array<std::vector<Flow>, kLanes> pool;

  double   tx_rate      = 0.0;
  std::vector<double> tx_weight = std::vector<double>(kUplinks, 1.0);
  double   arr_rate     = 0.0;
  double   bad_shim     = 0.02;
  // payload kinds of the arrivals, none, pair, stamp and skew report
  std::array<double, 4> kind_share{0.2, 0.75, 0.05, 0.0};
  uint16_t arr_leaves   = 0;     // source leaves of the arrivals, 0 for leaves
  // A sender's stamp is the receiver's stamp less the leaf's clock offset and
  // the delay of the path's class, with some jitter; a few are random.
  std::vector<uint16_t> leaf_offset;
  std::array<uint16_t, kUplinks> path_delay{};
  int      jitter       = 2;
  double   random_stamp = 0.05;
  double   report_small = 0.8;   // reports of at most 40
  double   report_burst = 0.0;   // cycles whose four arrivals are reports of new leaves
  double   pick_rate    = 0.0;
  double   pick_local   = 0.0;  // share of picks to the arrival leaves
  double   storm_rate   = 0.0;  // picks and arrivals on one leaf and entry
  std::array<std::optional<asl::PickIn>, kLanes> pick_pending;
  int64_t  storm_until  = -1;
  uint16_t storm_leaf   = 0;
  uint8_t  storm_tag    = 0;

  double   flap_rate    = 0.0;
  int      flap_max     = 400;
  int      flap_limit   = 4;
  std::array<int64_t, kUplinks> down_until{};

  void operator()(Env& env, CycleIn& in) {
    for (int lane = 0; lane < kLanes; lane++) {
      if (!env.chance(load)) continue;
      auto& flows = pool[lane];
      Flow flow;
      if (!flows.empty() && env.chance(continuation)) {
        flow = flows[env.rand_below(static_cast<uint32_t>(flows.size()))];
      } else {
        flow = env.new_flow(lane, groups, leaves);
        if (static_cast<int>(flows.size()) < pool_size)
          flows.push_back(flow);
        else if (pool_size > 0)
          flows[env.rand_below(static_cast<uint32_t>(flows.size()))] = flow;
      }
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = flow.key;
      desc.group = flow.group;
      desc.leaf  = flow.leaf;
      desc.len   = static_cast<uint16_t>(64 + env.rand_below(9000));
    }

    for (int lane = 0; lane < kLanes; lane++) {
      if (tx_rate > 0 && env.chance(tx_rate)) {
        std::discrete_distribution<int> pick(tx_weight.begin(), tx_weight.end());
        in.tx[lane].valid  = true;
        in.tx[lane].uplink = static_cast<uint8_t>(pick(env.rng));
        in.tx[lane].bytes  = static_cast<uint16_t>(64 + env.rand_below(16320));
      }
      if (arr_rate > 0 && env.chance(arr_rate)) {
        in.arr[lane].valid = true;
        in.arr[lane].shim  = arrival(env);
      }
    }
    if (report_burst > 0 && env.chance(report_burst)) {
      for (int lane = 0; lane < kLanes; lane++) {
        in.arr[lane].valid = true;
        in.arr[lane].shim  = asl::shim_report(static_cast<uint16_t>(env.rand_below(1024)),
                                              static_cast<uint8_t>(env.rand_below(kUplinks)),
                                              static_cast<uint8_t>(env.rand_below(8)), report_value(env));
      }
    }
    picks(env, in);

    // uplink flaps
    if (flap_rate > 0) {
      int down = 0;
      for (int m = 0; m < kUplinks; m++)
        if (down_until[m] > env.cycle()) down++;
      if (down < flap_limit && env.chance(flap_rate)) {
        int m         = static_cast<int>(env.rand_below(kUplinks));
        down_until[m] = env.cycle() + 1 + env.rand_below(static_cast<uint32_t>(flap_max));
      }
      uint64_t up = ~0ull;
      for (int m = 0; m < kUplinks; m++)
        if (down_until[m] > env.cycle()) up &= ~(1ull << m);
      env.uplink_up = up;
    }
    in.uplink_up = env.uplink_up;
  }

  void picks(Env& env, CycleIn& in);

  uint16_t report_value(Env& env) const {
    if (env.chance(report_small)) return static_cast<uint16_t>(env.rand_below(41));
    return static_cast<uint16_t>(env.rand_below(env.chance(0.75) ? 256 : 512));
  }

  uint32_t arrival(Env& env) {
    uint16_t leaf = static_cast<uint16_t>(env.rand_below(arr_leaves ? arr_leaves : leaves) & 0x3FF);
    uint8_t tag   = static_cast<uint8_t>(env.rand_below(kUplinks));
    uint8_t cong  = static_cast<uint8_t>(env.rand_below(8));
    std::discrete_distribution<int> kinds(kind_share.begin(), kind_share.end());
    uint32_t shim = 0;
    switch (kinds(env.rng)) {
      case asl::kShimNone: shim = asl::shim_none(leaf, tag, cong); break;
      case asl::kShimPair:
        shim = asl::shim_pair(leaf, tag, cong, static_cast<uint8_t>(env.rand_below(kUplinks)),
                              static_cast<uint8_t>(env.rand_below(8)));
        break;
      case asl::kShimStamp: {
        uint16_t sent = static_cast<uint16_t>(env.rand_below(512));
        if (!env.chance(random_stamp)) {
          uint16_t offset = leaf < leaf_offset.size() ? leaf_offset[leaf] : 0;
          uint16_t noise  = static_cast<uint16_t>(env.rand_below(static_cast<uint32_t>(jitter + 1)));
          sent = static_cast<uint16_t>(env.model().stamp_now() - offset - path_delay[tag] - noise);
        }
        shim = asl::shim_stamp(leaf, tag, cong, static_cast<uint16_t>(sent & asl::kStampMask));
        break;
      }
      default: shim = asl::shim_report(leaf, tag, cong, report_value(env)); break;
    }
    if (env.chance(bad_shim)) {
      uint32_t version = (asl::kShimVersion + 1 + env.rand_below(3)) & 3;
      shim = (shim & ~(3u << asl::kShimVersionLsb)) | (version << asl::kShimVersionLsb);
    }
    return shim;
  }
};

// A request stays on its lane until pick_ready takes it. A storm aims
// arrivals and picks at one to-leaf entry for a few cycles, sometimes with
// all four lanes on its leaf.
void TrafficGen::picks(Env& env, CycleIn& in) {
  for (int lane = 0; lane < kLanes; lane++)
    if ((env.pick_accepted() >> lane) & 1) pick_pending[lane].reset();
  if (pick_rate <= 0) return;

  bool storm = env.cycle() < storm_until;
  if (!storm && storm_rate > 0 && env.chance(storm_rate)) {
    storm_until = env.cycle() + 4 + env.rand_below(8);
    storm_leaf  = static_cast<uint16_t>(env.rand_below(leaves));
    storm_tag   = static_cast<uint8_t>(env.rand_below(kUplinks));
    storm       = true;
  }
  bool all_four = storm && env.chance(0.3);

  for (int lane = 0; lane < kLanes; lane++) {
    if (!pick_pending[lane] && (all_four || env.chance(storm ? 0.6 : pick_rate))) {
      asl::PickIn pick;
      pick.valid  = true;
      pick.uplink = static_cast<uint8_t>(env.rand_below(kUplinks));
      if (storm)
        pick.leaf = storm_leaf;
      else if (env.chance(pick_local))
        pick.leaf = static_cast<uint16_t>(env.rand_below(leaves));
      else
        pick.leaf = static_cast<uint16_t>(env.rand_below(1024));
      pick_pending[lane] = pick;
    }
    if (pick_pending[lane]) in.pick[lane] = *pick_pending[lane];
    if (storm && env.chance(0.4)) {
      uint8_t cong  = static_cast<uint8_t>(env.rand_below(8));
      uint32_t shim = env.chance(0.5) ? asl::shim_pair(storm_leaf, storm_tag, cong,
                                                       static_cast<uint8_t>(env.rand_below(kUplinks)),
                                                       static_cast<uint8_t>(env.rand_below(8)))
                                      : asl::shim_none(storm_leaf, storm_tag, cong);
      in.arr[lane].valid = true;
      in.arr[lane].shim  = shim;
    }
  }
}

// -------------------------------------------------------------- bring-up
static void check_identity(Env& env) {
  uint32_t id    = env.apb_read(reg::kId);
  uint32_t build = env.apb_read(reg::kBuild);
  printf("ID=%s BUILD=%s\n", hex(id).c_str(), hex(build).c_str());
}

static void start_block(Env& env) {
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run_release();
  check_identity(env);
}

static void program_random_groups(Env& env, const std::vector<uint8_t>& groups, int max_members) {
  for (uint8_t group : groups) {
    int count = 1 + static_cast<int>(env.rand_below(static_cast<uint32_t>(max_members)));
    env.program_group(group, members_to_slots(env, random_members(env, count)));
  }
}

static void setup_congestion(Env& env, bool randomize) {
  env.apb_write(reg::kCtrl, 1);
  if (!randomize) return;
  env.apb_write(reg::kDreCfg, 2 + env.rand_below(5));
  for (int i = 0; i < 7; i++)
    env.apb_write(static_cast<uint16_t>(reg::kDreThr0 + 4 * i), (i + 1) * (2000 + env.rand_below(6000)));
  for (int i = 0; i < 4; i++) env.apb_write(static_cast<uint16_t>(reg::kSpeed0 + 4 * i), static_cast<uint32_t>(env.rand64()));
  env.apb_write(reg::kAgePeriod, 1 + env.rand_below(3));
  env.apb_write(reg::kLeafId, env.rand_below(1024));
}

// -------------------------------------------------------------- smoke
bool test_smoke(Env& env) {
  start_block(env);
  env.program_group(1, members_to_slots(env, {3}));
  env.program_group(2, members_to_slots(env, {5, 9}));
  env.program_group(3, members_to_slots(env, {0, 1, 2, 3, 4, 5, 6, 7}));
  env.program_group(4, members_to_slots(env, random_members(env, 32)));

  // read back one quad of the shadow
  env.apb_write(reg::kWinAddr, (2u << 8) | 5);
  env.apb_read(reg::kWinData);
  env.apb_read(reg::kWinAddr);

  env.wait_init_done();
  env.apb_write(reg::kCtrl, 1);
  env.apb_read(reg::kStatus);

  auto gen        = std::make_shared<TrafficGen>();
  gen->groups     = {1, 2, 3, 4};
  gen->load       = 1.0;
  gen->pool_size  = 64;
  gen->pick_rate  = 0.2;
  env.traffic     = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };
  env.run(3000);
  return env.finish("smoke");
}

// -------------------------------------------------------------- random
bool test_random(Env& env) {
  start_block(env);
  std::vector<uint8_t> groups;
  for (int g = 0; g < 16; g++) groups.push_back(static_cast<uint8_t>(g * 13 + 1));
  program_random_groups(env, groups, 16);
  setup_congestion(env, true);
  env.apb_write(reg::kGap, 24);
  env.apb_write(reg::kIrqEnable, 0x7FF);

  auto gen          = std::make_shared<TrafficGen>();
  gen->groups       = groups;
  gen->groups.push_back(250);  // never committed
  gen->load         = 0.85;
  gen->continuation = 0.9;
  gen->pool_size    = 200;
  gen->tx_rate      = 0.7;
  for (auto& weight : gen->tx_weight) weight = 0.2 + env.rand_below(100) / 20.0;
  gen->arr_rate     = 0.5;
  gen->pick_rate    = 0.3;
  gen->pick_local   = 0.7;
  gen->storm_rate   = 0.01;
  gen->flap_rate    = 0.01;
  env.traffic       = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };

  env.wait_init_done();
  uint32_t gap = 24;
  int64_t end  = env.cycle() + 60000;
  int flushes  = 0;
  while (env.cycle() < end) {
    uint32_t event = env.rand_below(100);
    if (event < 20) {
      // edit a few slots and commit
      uint8_t group = groups[env.rand_below(static_cast<uint32_t>(groups.size()))];
      env.apb_write(reg::kWinAddr, (static_cast<uint32_t>(group) << 8) | env.rand_below(64));
      for (int i = 0; i < 3; i++) env.apb_write(reg::kWinData, static_cast<uint32_t>(env.rand64()), static_cast<uint8_t>(1 + env.rand_below(15)));
      env.commit(group, 1);
    } else if (event < 25) {
      uint8_t group = groups[env.rand_below(static_cast<uint32_t>(groups.size()))];
      env.commit(group, 2);
      env.run(100 + env.rand_below(400));
      env.commit(group, 1);
    } else if (event < 40) {
      uint64_t mask = 0;
      for (int i = 0; i < 3; i++)
        if (env.chance(0.5)) mask |= 1ull << env.rand_below(kUplinks);
      env.set_admin(mask);
    } else if (event < 45 && gap > 2) {
      gap -= 1 + env.rand_below(std::min<uint32_t>(gap - 1, 4));
      env.apb_write(reg::kGap, gap);
    } else if (event < 47 && flushes < 2) {
      env.apb_write(reg::kSeed0, static_cast<uint32_t>(env.rand64()));
      env.apb_write(reg::kSeed1, static_cast<uint32_t>(env.rand64()));
      env.flush();
      env.flush();  // refused while the init runs
      flushes++;
    } else if (event < 49) {
      env.apb_write(reg::kCmd, 2);
    } else if (event < 55) {
      env.apb_write(reg::kIrqStatus, 0x7FF);
      env.apb_read(reg::kIrqStatus);
    } else if (event < 60) {
      env.apb_read(reg::kStatus);
      env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * env.rand_below(asl::kNumCounters)));
    } else if (event < 62) {
      env.apb_write(reg::kGap, 0);        // out of range
      env.apb_write(reg::kQuantum, 13);   // out of range
      env.apb_write(reg::kId, 0);         // read-only
      env.apb_read(0x0FC);                // unmapped
    } else if (event < 64) {
      env.apb_write(reg::kDreCfg, 2 + env.rand_below(5));
    }
    env.run(100 + env.rand_below(1500));
  }
  env.set_admin(0);
  if (env.stats().stamps_checked == 0) env.fail("random: no dec_stamp compared");
  return env.finish("random");
}

// -------------------------------------------------------------- burst
bool test_burst(Env& env) {
  start_block(env);
  env.program_group(1, members_to_slots(env, random_members(env, 6)));
  env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();

  // bursts of new flows, one per lane at a time
  struct Burst {
    Flow flow;
    int left = 0;
    int spacing = 1;
    int64_t next = 0;
  };
  auto bursts = std::make_shared<std::array<Burst, kLanes>>();
  auto plan   = std::make_shared<std::vector<std::pair<int, int>>>();
  for (int count = 2; count <= 16; count++)
    for (int gap = 0; gap <= 14; gap++) plan->push_back({count, gap});
  auto cursor = std::make_shared<size_t>(0);

  env.traffic = [bursts, plan, cursor](Env& e, CycleIn& in) {
    for (int lane = 0; lane < kLanes; lane++) {
      Burst& burst = (*bursts)[lane];
      if (burst.left == 0 && e.cycle() >= burst.next && *cursor < plan->size()) {
        auto [count, gap] = (*plan)[(*cursor)++];
        burst.flow    = e.new_flow(lane, {1}, 8);
        burst.left    = count;
        burst.spacing = gap + 1;
        burst.next    = e.cycle();
      }
      if (burst.left > 0 && e.cycle() >= burst.next) {
        in.desc[lane].valid = true;
        in.desc[lane].key   = burst.flow.key;
        in.desc[lane].group = 1;
        in.desc[lane].leaf  = burst.flow.leaf;
        in.desc[lane].len   = 64;
        burst.left--;
        burst.next = e.cycle() + (burst.left ? burst.spacing : 24 + lane);
      }
    }
  };
  while (*cursor < plan->size()) env.run(100);
  env.run(100);

  // uplink flaps against bursts of one known flow
  if (!env.flowlet()) return env.finish("burst");
  env.traffic = nullptr;
  std::map<int, uint8_t> seen_path;
  int trials = 0;
  for (int length : {1, 2, 8}) {
    for (int offset = -12; offset <= 26; offset++) {
      Flow flow = env.new_flow(0, {1}, 8);
      int lane  = trials % kLanes;
      trials++;

      // prime the entry and learn its path
      uint8_t path = 0xFF;
      env.on_decision = [&](Env&, int l, const asl::DescTrace& trace, uint8_t uplink, uint8_t) {
        if (l == lane && trace.key == flow.key) path = uplink;
      };
      int64_t sent = env.cycle();
      env.traffic  = [&, sent](Env& e, CycleIn& in) {
        if (e.cycle() == sent) {
          in.desc[lane].valid = true;
          in.desc[lane].key   = flow.key;
          in.desc[lane].group = 1;
          in.desc[lane].leaf  = flow.leaf;
        }
      };
      env.run(24);
      if (path == 0xFF) {
        env.fail("flap trial got no decision for its priming packet");
        continue;
      }

      int64_t start = env.cycle() + 4;
      env.traffic   = [&, start, path, length, offset](Env& e, CycleIn& in) {
        int64_t rel = e.cycle() - start;
        if (rel >= 0 && rel < 8) {
          in.desc[lane].valid = true;
          in.desc[lane].key   = flow.key;
          in.desc[lane].group = 1;
          in.desc[lane].leaf  = flow.leaf;
        }
        bool down    = rel >= offset && rel < offset + length;
        in.uplink_up = down ? ~(1ull << path) : ~0ull;
      };
      env.run(70);
      env.on_decision = nullptr;
    }
  }
  env.traffic = nullptr;
  return env.finish("burst");
}

// -------------------------------------------------------------- commits and failover under traffic
bool test_commit_traffic(Env& env) {
  start_block(env);
  std::vector<uint8_t> groups{2, 7, 40, 41, 99, 200};
  program_random_groups(env, groups, 12);
  env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();

  auto gen          = std::make_shared<TrafficGen>();
  gen->groups       = groups;
  gen->load         = 1.0;
  gen->continuation = 0.95;
  gen->pool_size    = 300;
  env.traffic       = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };

  // whole-group rewrites and one-slot edits under traffic
  for (int i = 0; i < 30; i++) {
    uint8_t group = groups[env.rand_below(static_cast<uint32_t>(groups.size()))];
    if (i % 3 == 0) {
      env.write_group_shadow(group, members_to_slots(env, random_members(env, 1 + static_cast<int>(env.rand_below(10)))));
    } else {
      env.apb_write(reg::kWinAddr, (static_cast<uint32_t>(group) << 8) | env.rand_below(64));
      env.apb_write(reg::kWinData, static_cast<uint32_t>(env.rand64()), 0x1);
    }
    env.commit(group, 1);
    env.run(env.rand_below(300));
  }
  env.wait_commit_idle();

  // T4: a status bit falling at every offset against continuous traffic
  int worst_status = -1, worst_admin = -1;
  int64_t fall     = 0;
  int target       = -1;
  int* worst       = &worst_status;
  env.on_decision  = [&](Env& e, int, const asl::DescTrace&, uint8_t uplink, uint8_t kind) {
    if (target < 0 || uplink != target || kind == asl::kNoPath || e.cycle() < fall) return;
    int late = static_cast<int>(e.cycle() - fall);
    *worst   = std::max(*worst, late);
    if (late > 8) e.fail("T4: decision to uplink " + std::to_string(target) + " " + std::to_string(late) + " cycles after it fell");
  };
  for (int offset = 0; offset < 32; offset++) {
    uint8_t group = groups[offset % groups.size()];
    uint64_t members = env.model().group_members(group);
    if (!members) continue;
    int choice = __builtin_ctzll(members);
    env.run(offset % 16);
    target        = choice;
    fall          = env.cycle();
    env.uplink_up = ~(1ull << choice);
    env.run(60);
    target        = -1;
    env.uplink_up = ~0ull;
    env.run(40);
  }
  worst = &worst_admin;
  for (int offset = 0; offset < 16; offset++) {
    uint8_t group    = groups[offset % groups.size()];
    uint64_t members = env.model().group_members(group);
    if (!members) continue;
    int choice = 63 - __builtin_clzll(members);
    env.run(offset);
    uint16_t addr = choice < 32 ? reg::kAdminLo : reg::kAdminHi;
    env.apb_write(addr, 1u << (choice % 32));
    target = choice;
    fall   = env.cycle();  // ADMIN_DOWN holds from the cycle after the access
    env.run(60);
    target = -1;
    env.apb_write(addr, 0);
    env.run(40);
  }
  env.on_decision = nullptr;
  printf("T4: latest decision to a fallen uplink %d cycles after the fall (status), %d (ADMIN_DOWN), bound 8\n",
         worst_status, worst_admin);
  return env.finish("commit_traffic");
}

// -------------------------------------------------------------- T1 all new flows
bool test_t1(Env& env) {
  start_block(env);
  std::vector<uint8_t> groups;
  for (int g = 0; g < 8; g++) groups.push_back(static_cast<uint8_t>(g + 10));
  for (uint8_t group : groups) env.program_group(group, members_to_slots(env, random_members(env, 16 + 6 * (group % 8))));
  setup_congestion(env, true);
  env.wait_init_done();
  env.apb_write(reg::kCmd, 2);

  auto gen          = std::make_shared<TrafficGen>();
  gen->groups       = groups;
  gen->load         = 1.0;
  gen->continuation = 0.0;
  gen->pool_size    = 0;
  gen->leaves       = 1024;
  gen->tx_rate      = 1.0;
  gen->arr_rate     = 1.0;
  gen->bad_shim     = 0.0;
  env.traffic       = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };
  const int64_t cycles = 20000;
  int64_t begin        = env.cycle();
  env.run(cycles);
  env.traffic = nullptr;
  env.run(40);
  uint64_t decisions = 0;
  for (int lane = 0; lane < kLanes; lane++)
    decisions += env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * lane));
  uint32_t cong = env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * asl::kCntCong));
  uint32_t ovf  = env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * asl::kCntTileOvf));
  printf("T1: %llu decisions in %lld cycles of traffic, %.3f per cycle (target 4), congestion %u, tile overflow %u\n",
         static_cast<unsigned long long>(decisions), static_cast<long long>(cycles),
         static_cast<double>(decisions) / cycles, cong, ovf);
  (void)begin;
  if (decisions != static_cast<uint64_t>(4 * cycles)) env.fail("T1: decision count short of four per cycle");
  return env.finish("t1");
}

// -------------------------------------------------------------- reset
bool test_reset(Env& env) {
  // descriptors and an APB access in cycle 0 after the first reset
  auto gen         = std::make_shared<TrafficGen>();
  gen->groups      = {1, 2};
  gen->load        = 1.0;
  gen->pick_rate   = 0.5;
  gen->arr_rate    = 0.5;
  gen->tx_rate     = 0.5;
  env.traffic      = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };
  env.traffic_in_reset = true;

  for (int round = 0; round < 4; round++) {
    env.reset(1 + round);
    env.run_release();
    if (env.cycle() != 0) env.fail("cycle numbering after reset");
    env.apb_start(true, reg::kGap, 40 + round);  // setup phase in cycle 0
    env.run(3);
    env.apb_read(reg::kGap);
    env.apb_read(reg::kGroupValid0);
    env.apb_write(reg::kWinAddr, 1u << 8);
    env.apb_read(reg::kWinData);  // held while the shadow clears
    env.program_group(1, members_to_slots(env, random_members(env, 4)));
    env.program_group(2, members_to_slots(env, random_members(env, 9)));
    env.apb_write(reg::kCtrl, 1);
    env.run(env.flowlet() ? 2600 + env.rand_below(500) : 500);
    env.check_counters("before reset");

    // reset asserted between edges in mid-traffic
    env.run(env.rand_below(20));
  }
  env.reset(2);
  env.run_release();
  env.apb_start(false, reg::kId, 0);
  env.run(300);
  return env.finish("reset");
}

}  // namespace tb

namespace tb {

// -------------------------------------------------------------- spacing around the gap
// Pairs of packets of one flow spaced from gap - 1 to gap + 3 quanta, at
// every phase within the quantum, for 64 ns and 1.024 us quanta.
bool test_gap_edge(Env& env) {
  start_block(env);
  env.program_group(1, members_to_slots(env, random_members(env, 8)));
  env.wait_init_done();

  struct Pair {
    Flow flow;
    int64_t first = 0;
    int64_t second = 0;
  };
  for (uint32_t quantum : {6u, 10u}) {
    uint32_t gap = quantum == 6 ? 4 : 10;
    env.apb_write(reg::kQuantum, quantum);
    env.apb_write(reg::kGap, gap);
    env.flush();
    env.wait_init_done();
    env.run(static_cast<int64_t>(gap + 2) * (1 << quantum) * 16 / 50 + 100);

    const double cycles_per_quantum = asl::cycles_per_quantum(static_cast<int>(quantum));
    auto pairs = std::make_shared<std::vector<Pair>>();
    int64_t base = env.cycle() + 10;
    for (int i = 0; i < 160; i++) {
      Pair pair;
      pair.flow   = env.new_flow(i % kLanes, {1}, 4);
      pair.first  = base + i * 3 + env.rand_below(static_cast<uint32_t>(cycles_per_quantum));
      double low  = (gap - 1) * cycles_per_quantum;
      double high = (gap + 3) * cycles_per_quantum;
      pair.second = pair.first + static_cast<int64_t>(low + (high - low) * i / 160.0);
      pairs->push_back(pair);
    }
    int64_t end = 0;
    for (const Pair& pair : *pairs) end = std::max(end, pair.second);
    env.traffic = [pairs](Env& e, CycleIn& in) {
      for (const Pair& pair : *pairs) {
        if (pair.first != e.cycle() && pair.second != e.cycle()) continue;
        int lane = pair.flow.lane;
        if (in.desc[lane].valid) continue;  // a collided slot is skipped
        in.desc[lane].valid = true;
        in.desc[lane].key   = pair.flow.key;
        in.desc[lane].group = 1;
        in.desc[lane].leaf  = pair.flow.leaf;
        in.desc[lane].len   = 100;
      }
    };
    env.run(end - env.cycle() + 40);
    env.traffic = nullptr;
  }
  return env.finish("gap_edge");
}

// -------------------------------------------------------------- idle longer than the wrap
// Quantum 64 ns and gap 3072: flows idle for about one wrap of the timestamp
// must start again, while hashed traffic keeps the other entries busy.
bool test_wrap(Env& env) {
  start_block(env);
  env.program_group(1, members_to_slots(env, random_members(env, 12)));
  env.apb_write(reg::kGap, 3072);
  env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();

  auto sleepers = std::make_shared<std::vector<std::pair<Flow, std::vector<int64_t>>>>();
  double wrap = 4096 * 64 / 3.125;
  int64_t base = env.cycle() + 20;
  for (int i = 0; i < 64; i++) {
    Flow flow = env.new_flow(i % kLanes, {1}, 4);
    int64_t first = base + i * 7;
    std::vector<int64_t> times{first, first + static_cast<int64_t>(wrap) - 400 + i * 13};
    sleepers->push_back({flow, times});
  }
  auto gen          = std::make_shared<TrafficGen>();
  gen->groups       = {1};
  gen->load         = 0.9;
  gen->continuation = 0.3;
  gen->pool_size    = 64;
  env.traffic = [gen, sleepers](Env& e, CycleIn& in) {
    (*gen)(e, in);
    for (const auto& sleeper : *sleepers) {
      for (int64_t when : sleeper.second) {
        if (when != e.cycle()) continue;
        int lane = sleeper.first.lane;
        in.desc[lane].valid = true;
        in.desc[lane].key   = sleeper.first.key;
        in.desc[lane].group = 1;
        in.desc[lane].leaf  = sleeper.first.leaf;
        in.desc[lane].len   = 100;
      }
    }
  };
  int64_t end = base + static_cast<int64_t>(wrap) + 1000;
  env.run(end - env.cycle());
  env.apb_read(reg::kStatus);
  return env.finish("wrap");
}

// -------------------------------------------------------------- weights under traffic
namespace {

// a register of random weights, about one field in eight written as 0
uint32_t random_weight_word(Env& env) {
  uint32_t word = 0;
  for (int i = 0; i < asl::kWeightsPerReg; i++) {
    uint32_t field = env.chance(0.12) ? 0u : 1u + env.rand_below(ASL_WEIGHT_MAX);
    word |= field << (4 * i);
  }
  return word;
}

// fields of 0 in the bytes that a write's strobes select
int zero_fields(uint32_t word, uint8_t strb) {
  int zeros = 0;
  for (int i = 0; i < asl::kWeightsPerReg; i++)
    if (((strb >> (i / 2)) & 1) && ((word >> (4 * i)) & 0xF) == 0) zeros++;
  return zeros;
}

asl::Weights random_weights(Env& env) {
  asl::Weights weights{};
  int style = static_cast<int>(env.rand_below(6));
  for (int m = 0; m < kUplinks; m++) {
    if (style == 0)
      weights[m] = ASL_WEIGHT_MAX;
    else if (style == 5)
      weights[m] = ASL_WEIGHT_MIN;
    else if (style == 1)
      weights[m] = static_cast<uint8_t>(1u << env.rand_below(4));  // 100G to 800G
    else if (style == 2)
      weights[m] = static_cast<uint8_t>(env.chance(0.5) ? 1 : ASL_WEIGHT_MAX);
    else
      weights[m] = static_cast<uint8_t>(env.chance(0.1) ? 0 : 1 + env.rand_below(ASL_WEIGHT_MAX));
  }
  return weights;
}

// Writes started from the traffic hook land at random cycles, and a burst
// issues its transfers back to back, one completed access every second cycle.
struct WeightWriter {
  double   rate       = 0.003;
  int      burst_left = 0;
  uint64_t writes = 0, zeros = 0, reads = 0, partial = 0, bursts = 0;

  void operator()(Env& env) {
    if (env.apb_busy()) return;
    if (burst_left == 0) {
      if (!env.chance(rate)) return;
      burst_left = 1 + static_cast<int>(env.rand_below(6));
      if (burst_left > 1) bursts++;
    }
    burst_left--;
    int index = static_cast<int>(env.rand_below(asl::kWeightRegs));
    if (env.chance(0.15)) {
      env.apb_start(false, static_cast<uint16_t>(ASL_REG_WEIGHT(index)), 0);
      reads++;
      return;
    }
    uint32_t word = random_weight_word(env);
    uint8_t strb  = env.chance(0.7) ? 0xF : static_cast<uint8_t>(env.rand_below(16));
    if (strb != 0xF) partial++;
    env.start_weight_write(index, word, strb);
    writes++;
    zeros += static_cast<uint64_t>(zero_fields(word, strb));
  }
};

// Remap by the list of live uplinks, each repeated by its weight, an
// independent form of the member lookup of section 6.3.
int expanded_remap(uint64_t live, uint32_t h1, const asl::Weights& weights) {
  std::vector<uint8_t> expanded;
  for (int m = 0; m < kUplinks; m++)
    if ((live >> m) & 1) expanded.insert(expanded.end(), weights[m], static_cast<uint8_t>(m));
  if (expanded.empty()) return -1;
  return expanded[(h1 >> 16) % expanded.size()];
}

// tie state of section 8.2, kept apart from the model
struct TieCheck {
  std::array<std::array<uint8_t, asl::kGroups>, asl::kTiles> pointer{};
  std::array<std::array<uint8_t, asl::kGroups>, asl::kTiles> run{};
  uint64_t ties = 0, held = 0, moved = 0, heavy = 0;

  std::string step(const asl::DescTrace& trace) {
    uint8_t& p = pointer[trace.tile & 1][trace.group];
    uint8_t& c = run[trace.tile & 1][trace.group];
    if (trace.tie_p_before != p || trace.tie_c_before != c)
      return "tie state before the choice P=" + std::to_string(trace.tie_p_before) + " C=" +
             std::to_string(trace.tie_c_before) + ", test " + std::to_string(p) + " " + std::to_string(c);
    int u = -1;
    for (int i = 0; i < kUplinks && u < 0; i++)
      if ((trace.tied >> ((p + i) % kUplinks)) & 1) u = (p + i) % kUplinks;
    if (u != trace.choice)
      return "tile choice " + std::to_string(trace.choice) + ", test " + std::to_string(u);
    if (__builtin_popcountll(trace.tied) < 2) return "";
    ties++;
    int weight = trace.weight_of(u);
    if (weight > 1) heavy++;
    int next = u == p ? c + 1 : 1;
    if (next >= weight) {
      p = static_cast<uint8_t>((u + 1) % kUplinks);
      c = 0;
      moved++;
    } else {
      p = static_cast<uint8_t>(u);
      c = static_cast<uint8_t>(next);
      held++;
    }
    return "";
  }
};

}  // namespace

bool test_weight_random(Env& env) {
  const char* name = "weight_random";
  start_block(env);

  // every weight register reads its reset value
  for (int i = 0; i < asl::kWeightRegs; i++) env.apb_read(static_cast<uint16_t>(ASL_REG_WEIGHT(i)));

  // groups of every size, one holding all 64 uplinks for the largest W
  std::vector<uint8_t> groups;
  for (int g = 0; g < 14; g++) groups.push_back(static_cast<uint8_t>(g * 17 + 3));
  program_random_groups(env, groups, 12);
  const uint8_t everyone = 251;
  env.program_group(everyone, members_to_slots(env, random_members(env, kUplinks)));
  groups.push_back(everyone);
  setup_congestion(env, true);
  env.apb_write(reg::kGap, 20);
  env.set_weights(random_weights(env));

  auto gen          = std::make_shared<TrafficGen>();
  gen->groups       = groups;
  gen->groups.push_back(250);  // never committed
  gen->load         = 0.85;
  gen->continuation = 0.8;
  gen->pool_size    = 200;
  gen->leaves       = 16;
  gen->tx_rate      = 0.5;
  for (auto& weight : gen->tx_weight) weight = 0.2 + env.rand_below(100) / 20.0;
  gen->arr_rate     = 0.4;
  gen->flap_rate    = 0.02;
  gen->flap_limit   = 8;
  gen->flap_max     = 3000;
  auto writer = std::make_shared<WeightWriter>();
  env.traffic = [gen, writer](Env& e, CycleIn& in) {
    (*gen)(e, in);
    (*writer)(e);
  };

  // independent checks of the model on every decision
  TieCheck ties;
  uint64_t remaps = 0, weighted_remaps = 0, after_change = 0, choices = 0;
  int model_errors = 0;
  env.on_decision = [&](Env& e, int, const asl::DescTrace& trace, uint8_t, uint8_t) {
    auto fail = [&](const std::string& text) {
      if (model_errors++ < 20) e.fail(std::string(name) + ": model " + text + " | " + asl::describe(trace));
    };
    const asl::Weights weights = e.model().weights_at(trace.t + asl::kWeightCycle);
    if (asl::weight_regs_of(weights) != trace.weight) fail("weight vector is not the one of cycle t+7");
    if (e.model().weights_at(trace.t + asl::kWeightCycle - 1) != weights) after_change++;
    const uint64_t live = trace.snap & trace.members;
    // The expanded remap divides over the live vector, which is the rule of
    // a settled lane only.
    if (trace.result.kind == asl::kRemap && trace.settled) {
      remaps++;
      if (static_cast<int>(trace.total_weight) != __builtin_popcountll(live)) weighted_remaps++;
      int want = expanded_remap(live, trace.h1, weights);
      if (want != trace.result.uplink) fail("remap " + std::to_string(trace.result.uplink) + ", test " + std::to_string(want));
    }
    if (trace.choice >= 0) {
      choices++;
      std::string text = ties.step(trace);
      if (!text.empty()) fail(text);
    } else if (trace.granted && live != 0) {
      fail("granted descriptor with live members made no tile choice");
    }
  };

  env.wait_init_done();
  int64_t end  = env.cycle() + 120000;
  int flushes  = 0;
  uint64_t vectors = 1, single = 0, readbacks = 0;
  while (env.cycle() < end) {
    uint32_t event = env.rand_below(100);
    if (event < 14) {
      // edit a few slots and commit
      uint8_t group = groups[env.rand_below(static_cast<uint32_t>(groups.size()))];
      env.apb_write(reg::kWinAddr, (static_cast<uint32_t>(group) << 8) | env.rand_below(64));
      for (int i = 0; i < 3; i++)
        env.apb_write(reg::kWinData, static_cast<uint32_t>(env.rand64()), static_cast<uint8_t>(1 + env.rand_below(15)));
      env.commit(group, 1);
    } else if (event < 22) {
      // a new member set
      uint8_t group = groups[env.rand_below(static_cast<uint32_t>(groups.size()))];
      int count     = 1 + static_cast<int>(env.rand_below(group == everyone ? kUplinks : 24));
      env.write_group_shadow(group, members_to_slots(env, random_members(env, count)));
      env.commit(group, 1);
    } else if (event < 25) {
      uint8_t group = groups[env.rand_below(static_cast<uint32_t>(groups.size()))];
      env.commit(group, 2);
      env.run(50 + env.rand_below(300));
      env.commit(group, 1);
    } else if (event < 36) {
      uint64_t mask = 0;
      int bits      = static_cast<int>(env.rand_below(7));
      for (int i = 0; i < bits; i++) mask |= 1ull << env.rand_below(kUplinks);
      env.set_admin(mask);
    } else if (event < 46) {
      env.set_weights(random_weights(env));
      vectors++;
    } else if (event < 52) {
      env.set_weight(static_cast<int>(env.rand_below(kUplinks)), static_cast<int>(env.rand_below(16)));
      single++;
    } else if (event < 58) {
      for (int i = 0; i < asl::kWeightRegs; i++) env.apb_read(static_cast<uint16_t>(ASL_REG_WEIGHT(i)));
      readbacks++;
    } else if (event < 60) {
      // just past the registers, and unaligned
      env.apb_write(static_cast<uint16_t>(ASL_REG_WEIGHT(asl::kWeightRegs)), 0x12345678);
      env.apb_read(static_cast<uint16_t>(ASL_REG_WEIGHT(asl::kWeightRegs)));
      env.apb_write(static_cast<uint16_t>(ASL_REG_WEIGHT(2) + 2), 0x0);
    } else if (event < 62 && flushes < 1) {
      env.apb_write(reg::kSeed0, static_cast<uint32_t>(env.rand64()));
      env.apb_write(reg::kSeed1, static_cast<uint32_t>(env.rand64()));
      env.flush();
      flushes++;
    } else if (event < 66) {
      env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * asl::kCntRemaps));
      env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * asl::kCntCong));
    }
    env.run(50 + env.rand_below(800));
  }
  env.set_admin(0);
  env.on_decision = nullptr;

  // the stimulus must have reached what the test is for
  auto need = [&](bool met, const std::string& what) {
    if (!met) env.fail(std::string(name) + ": stimulus short of its goal, " + what);
  };
  printf("%s: weight vectors written %llu, single fields %llu, hook writes %llu (%llu partial, %llu fields "
         "of 0), hook reads %llu, bursts %llu, read-backs %llu, changes in the model %zu\n",
         name, static_cast<unsigned long long>(vectors), static_cast<unsigned long long>(single),
         static_cast<unsigned long long>(writer->writes), static_cast<unsigned long long>(writer->partial),
         static_cast<unsigned long long>(writer->zeros), static_cast<unsigned long long>(writer->reads),
         static_cast<unsigned long long>(writer->bursts), static_cast<unsigned long long>(readbacks),
         env.model().weight_history().size() - 1);
  printf("%s: remaps of a settled lane %llu (%llu with W above the live count), decisions right after a weight change %llu, "
         "tile choices %llu, ties %llu (u of weight above 1: %llu, pointer held %llu, moved %llu)\n",
         name, static_cast<unsigned long long>(remaps), static_cast<unsigned long long>(weighted_remaps),
         static_cast<unsigned long long>(after_change), static_cast<unsigned long long>(choices),
         static_cast<unsigned long long>(ties.ties), static_cast<unsigned long long>(ties.heavy),
         static_cast<unsigned long long>(ties.held), static_cast<unsigned long long>(ties.moved));
  need(writer->writes >= 100 && writer->zeros >= 20 && writer->bursts >= 10, "weight writes under traffic");
  need(remaps >= 200 && weighted_remaps >= 100, "weighted remaps");
  need(after_change >= 50, "descriptors right after a weight change");
  if (env.cong()) need(ties.ties >= 200 && ties.held >= 50 && ties.moved >= 50, "weighted tile ties");
  if (model_errors > 20) env.fail(std::string(name) + ": " + std::to_string(model_errors) + " model errors in all");
  return env.finish(name);
}

// -------------------------------------------------------------- adaptive gap under traffic
namespace {

// Feature writes started from the traffic hook land at random cycles: most
// are in range, a few are refused.
struct SkewWriter {
  double   rate = 0.002;
  uint64_t writes = 0, refused = 0, shifts = 0;

  void operator()(Env& env) {
    if (env.apb_busy() || !env.chance(rate)) return;
    writes++;
    switch (env.rand_below(9)) {
      case 0:
        shifts++;
        env.apb_start(true, reg::kStampShift, env.rand_below(3));
        break;
      case 1: env.apb_start(true, reg::kStampEvery, 2u << env.rand_below(4)); break;
      case 2: env.apb_start(true, reg::kSkewWindow, 1 + env.rand_below(3)); break;
      case 3: env.apb_start(true, reg::kSkewClasses, 1 + env.rand_below(3)); break;
      case 4: env.apb_start(true, reg::kSkewAge, 1 + env.rand_below(7)); break;
      case 5: env.apb_start(true, reg::kGapMin, 1 + env.rand_below(24)); break;
      case 6: env.apb_start(true, reg::kGapMargin, env.rand_below(24)); break;
      case 7:
        env.apb_start(true, static_cast<uint16_t>(ASL_REG_PATH_CLASS(env.rand_below(ASL_PATH_CLASS_COUNT))),
                      static_cast<uint32_t>(env.rand64()), static_cast<uint8_t>(1 + env.rand_below(15)));
        break;
      default: {
        refused++;
        static const uint16_t addrs[] = {reg::kStampEvery, reg::kSkewWindow, reg::kSkewClasses,
                                         reg::kSkewAge, reg::kGapMin, reg::kGapMargin};
        static const uint32_t values[] = {3, 0, 9, 0, 3073, 3073};
        int pick = static_cast<int>(env.rand_below(6));
        env.apb_start(true, addrs[pick], values[pick]);
        break;
      }
    }
  }
};

// every register of section 12 read back, then the refused writes
void check_skew_registers(Env& env) {
  for (uint16_t addr = reg::kStampShift; addr <= reg::kSkewInfo; addr = static_cast<uint16_t>(addr + 4))
    env.apb_read(addr);
  for (int i = 0; i < static_cast<int>(ASL_PATH_CLASS_COUNT); i++)
    env.apb_read(static_cast<uint16_t>(ASL_REG_PATH_CLASS(i)));
  env.apb_write(reg::kStampEvery, 6);
  env.apb_write(reg::kStampEvery, 32 | 4);  // bits outside the field are ignored
  env.apb_write(reg::kSkewWindow, 0);
  env.apb_write(reg::kSkewClasses, 0);
  env.apb_write(reg::kSkewClasses, 9);
  env.apb_write(reg::kSkewAge, 0);
  env.apb_write(reg::kGapMin, 0);
  env.apb_write(reg::kGapMin, 3073);
  env.apb_write(reg::kGapMargin, 3073);
  env.apb_write(reg::kSkewInfo, 0);
  env.apb_write(static_cast<uint16_t>(reg::kSkewInfo + 4), 0);  // unmapped
  env.apb_read(static_cast<uint16_t>(reg::kSkewInfo + 4));
  env.apb_write(static_cast<uint16_t>(ASL_REG_PATH_CLASS(3)), 0xFFFFFFFFu);  // bit 3 of each tag reads 0
  env.apb_read(static_cast<uint16_t>(ASL_REG_PATH_CLASS(3)));
  env.apb_write(reg::kStampEvery, ASL_STAMP_EVERY_RESET, 0x2);  // strobe without the field's byte
  for (uint16_t addr = reg::kStampShift; addr <= reg::kSkewLeaf; addr = static_cast<uint16_t>(addr + 4))
    env.apb_read(addr);
}

}  // namespace

bool test_skew_random(Env& env) {
  const char* name = "skew_random";
  start_block(env);
  check_skew_registers(env);

  std::vector<uint8_t> groups;
  for (int g = 0; g < 12; g++) groups.push_back(static_cast<uint8_t>(g * 19 + 2));
  program_random_groups(env, groups, 16);
  setup_congestion(env, true);
  env.apb_write(reg::kAgePeriod, 2 + env.rand_below(3));
  env.apb_write(reg::kGap, 64);
  env.apb_write(reg::kIrqEnable, ASL_IRQ_ALL);

  // fast windows, so reports turn over within the test
  const uint16_t leaves = 24;
  std::array<uint8_t, kUplinks> classes{};
  for (auto& one : classes) one = static_cast<uint8_t>(env.rand_below(asl::kPathClasses));
  env.set_path_classes(classes);
  env.set_stamp_shift(env.rand_below(2));
  env.set_stamp_every(2u << env.rand_below(3));
  env.set_skew_window(1 + env.rand_below(2));
  env.set_skew_classes(1 + env.rand_below(2));
  env.set_skew_age(2 + env.rand_below(4));
  env.set_gap_min(2 + env.rand_below(8));
  env.set_gap_margin(env.rand_below(8));
  env.set_ctrl(true, true, true);
  check_skew_registers(env);

  auto gen          = std::make_shared<TrafficGen>();
  gen->groups       = groups;
  gen->groups.push_back(250);  // never committed
  gen->load         = 0.85;
  gen->continuation = 0.9;
  gen->pool_size    = 160;
  gen->leaves       = leaves;
  gen->tx_rate      = 0.6;
  gen->arr_rate     = 0.6;
  gen->bad_shim     = 0.02;
  gen->kind_share   = {0.1, 0.45, 0.33, 0.12};
  gen->leaf_offset.resize(leaves);
  for (auto& offset : gen->leaf_offset) offset = static_cast<uint16_t>(env.rand_below(512));
  for (int tag = 0; tag < kUplinks; tag++)
    gen->path_delay[tag] = static_cast<uint16_t>(3 * classes[tag] + env.rand_below(4));
  gen->jitter       = 3;
  gen->report_burst = 0.002;
  gen->pick_rate    = 0.35;
  gen->pick_local   = 0.8;
  gen->storm_rate   = 0.01;
  gen->flap_rate    = 0.005;
  auto writer = std::make_shared<SkewWriter>();
  env.traffic = [gen, writer](Env& e, CycleIn& in) {
    (*gen)(e, in);
    (*writer)(e);
  };
  env.wait_init_done();

  // window entry and result faults, each on a leaf with nothing of its own in flight
  uint64_t entry_faults = 0, result_faults = 0, fault_misses = 0, infos = 0;
  int64_t  longest_search = 0;
  auto quiet = [&](uint16_t leaf) {
    const asl::Model& model = env.model();
    return !model.init_busy(env.cycle()) && model.skew_meter().last_sample(leaf) < env.cycle() - 8 &&
           !model.result_waiting(leaf) && !model.pick_in_flight(leaf);
  };

  // A second flip of a word that still carries a fault restores its parity,
  // while the model keeps only a flag, so such a leaf is skipped. A pending
  // result is cleared by the next pick of its leaf, so a result fault goes
  // only to a leaf that holds one.
  auto entry_usable = [&](uint16_t leaf) { return quiet(leaf) && !env.model().skew_meter().entry_bad(leaf); };
  auto result_usable = [&](uint16_t leaf) {
    const asl::Model& model = env.model();
    return quiet(leaf) && (model.pointer_word(leaf) >> 10 & 1) && !model.payload_choice(leaf).stored().result_bad;
  };

  // Few leaves are quiet at this load, so the search goes on cycle by cycle.
  constexpr int64_t kFaultEvery  = 7500;
  constexpr int64_t kFaultSearch = 3000;
  auto inject = [&](bool result) {
    // Without SKEW_EN no result is written, so a result fault waits for it.
    if (result && !env.model().skew_en()) return false;
    const int64_t from = env.cycle();
    for (; env.cycle() < from + kFaultSearch; env.run(1)) {
      uint32_t first = env.rand_below(leaves);
      for (uint32_t step = 0; step < leaves; step++) {
        uint16_t leaf = static_cast<uint16_t>((first + step) % leaves);
        if (!(result ? result_usable(leaf) : entry_usable(leaf))) continue;
        longest_search = std::max(longest_search, env.cycle() - from);
        if (result) return env.inject_skew_result_error(leaf, 11 + static_cast<int>(env.rand_below(12)));
        return env.inject_skew_entry_error(leaf, static_cast<int>(env.rand_below(64)));
      }
    }
    fault_misses++;
    return false;
  };

  int64_t end        = env.cycle() + 150000;
  int64_t entry_due  = env.cycle() + env.rand_below(kFaultEvery);
  int64_t result_due = env.cycle() + env.rand_below(kFaultEvery);
  int flushes = 0;
  while (env.cycle() < end) {
    // one fault of each kind per kFaultEvery cycles, tried again each step until placed
    if (env.cycle() >= entry_due && inject(false)) {
      entry_faults++;
      entry_due = env.cycle() + kFaultEvery;
    }
    if (env.cycle() >= result_due && inject(true)) {
      result_faults++;
      result_due = env.cycle() + kFaultEvery;
    }

    uint32_t event = env.rand_below(100);
    if (event < 10) {
      env.apb_write(reg::kGap, 24 + env.rand_below(80));
    } else if (event < 14) {
      env.set_stamp_shift(env.rand_below(3));
    } else if (event < 22) {
      env.read_skew_info(static_cast<uint16_t>(env.rand_below(leaves + 4)));
      infos++;
    } else if (event < 26) {
      bool adapt = env.chance(0.8), skew = env.chance(0.85);
      env.set_ctrl(true, skew, adapt);
    } else if (event < 32) {
      uint8_t group = groups[env.rand_below(static_cast<uint32_t>(groups.size()))];
      env.apb_write(reg::kWinAddr, (static_cast<uint32_t>(group) << 8) | env.rand_below(64));
      env.apb_write(reg::kWinData, static_cast<uint32_t>(env.rand64()), static_cast<uint8_t>(1 + env.rand_below(15)));
      env.commit(group, 1);
    } else if (event < 35) {
      env.apb_write(reg::kIrqStatus, ASL_IRQ_ALL);
      env.apb_read(reg::kIrqStatus);
    } else if (event < 42) {
      env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * (asl::kCntSkewSamples + env.rand_below(9))));
    } else if (event < 43 && flushes < 2) {
      env.flush();
      flushes++;
    } else if (event < 44) {
      env.apb_write(reg::kCmd, ASL_CMD_CLEAR_CNT_MASK);
    } else if (event < 47) {
      env.set_skew_window(1 + env.rand_below(3));
      env.set_skew_age(1 + env.rand_below(7));
    }
    env.run(50 + env.rand_below(900));
  }
  env.traffic = nullptr;
  env.run(100);
  check_skew_registers(env);

  // the stimulus must have reached what the test is for
  const Stats& stats = env.stats();
  auto counter = [&](int index) { return env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * index)); };
  printf("%s: hook writes %llu (%llu refused, %llu STAMP_SHIFT), SKEW_INFO reads %llu, entry faults %llu, "
         "result faults %llu, fault searches without a usable leaf %llu (longest search %lld cycles), stamps sent %llu, "
         "reports sent %llu, adapted decisions %llu (%llu below GAP), window number %u\n",
         name, static_cast<unsigned long long>(writer->writes), static_cast<unsigned long long>(writer->refused),
         static_cast<unsigned long long>(writer->shifts), static_cast<unsigned long long>(infos),
         static_cast<unsigned long long>(entry_faults), static_cast<unsigned long long>(result_faults),
         static_cast<unsigned long long>(fault_misses), static_cast<long long>(longest_search),
         static_cast<unsigned long long>(stats.stamps_sent), static_cast<unsigned long long>(stats.reports_sent),
         static_cast<unsigned long long>(stats.adapted), static_cast<unsigned long long>(stats.adapted_below),
         env.model().window_number());
  auto need = [&](bool met, const std::string& what) {
    if (!met) env.fail(std::string(name) + ": stimulus short of its goal, " + what);
  };
  need(stats.stamps_sent >= 1000 && stats.reports_sent >= 100, "stamp and report responses");
  need(stats.adapted_below >= 1000, "decisions with an adapted gap below GAP");
  need(writer->writes >= 100 && writer->refused >= 5, "feature writes under traffic");
  need(entry_faults >= 5 && result_faults >= 5, "window entry and result faults");
  need(env.model().skew_results_total() >= 50, "skew results");
  counter(asl::kCntSkewResults);
  return env.finish(name);
}

// Without congestion the registers of section 12 read as zero and ignore
// writes, so dec_stamp keeps a shift of 0 and every response has kind none,
// whatever stamps, reports and feature writes arrive.
bool test_skew_reduced(Env& env) {
  const char* name = "skew_reduced";
  start_block(env);
  std::vector<uint8_t> groups{3, 30, 77};
  program_random_groups(env, groups, 12);
  env.apb_write(reg::kGap, 20);
  env.set_ctrl(true, true, true);
  env.set_stamp_shift(3);
  check_skew_registers(env);

  auto gen        = std::make_shared<TrafficGen>();
  gen->groups     = groups;
  gen->load       = 0.8;
  gen->pool_size  = 100;
  gen->leaves     = 16;
  gen->arr_rate   = 0.5;
  gen->kind_share = {0.2, 0.3, 0.3, 0.2};
  gen->pick_rate  = 0.3;
  auto writer     = std::make_shared<SkewWriter>();
  writer->rate    = 0.01;
  env.traffic     = [gen, writer](Env& e, CycleIn& in) {
    (*gen)(e, in);
    (*writer)(e);
  };
  env.wait_init_done();
  for (int round = 0; round < 40; round++) {
    env.set_stamp_shift(1 + env.rand_below(7));
    env.set_ctrl(true, true, true);
    env.apb_read(reg::kCtrl);
    env.read_skew_info(static_cast<uint16_t>(env.rand_below(1024)));
    env.run(200 + env.rand_below(800));
  }
  env.traffic = nullptr;
  env.run(40);
  check_skew_registers(env);
  const Stats& stats = env.stats();
  if (stats.stamps_checked < 10000 || writer->writes < 50 || stats.picks < 1000)
    env.fail(std::string(name) + ": stimulus short of its goal");
  return env.finish(name);
}

}  // namespace tb
