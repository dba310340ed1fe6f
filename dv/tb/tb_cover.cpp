// ============================================================================
// tb_cover.cpp : coverage-directed top-level tests
// ============================================================================
#include "tb_cover.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "asl_shim.h"
#include "tb_env.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kUplinks;

// -------------------------------------------------------------- cover counters
// Printed as "cover <name> <count>" lines, read by dv/cov/cov.py.
struct Cover {
  std::map<std::string, uint64_t> hits;
  void hit(const std::string& name, uint64_t n = 1) { hits[name] += n; }
  void print() const {
    for (const auto& item : hits)
      printf("cover %s %llu\n", item.first.c_str(), static_cast<unsigned long long>(item.second));
  }
};

// -------------------------------------------------------------- traffic
struct CovTraffic {
  double load = 0.8;
  double continuation = 0.8;
  double tx_rate = 0.5;
  double arr_rate = 0.3;
  double bad_shim = 0.05;
  double pick_rate = 0.2;
  uint16_t leaves = 64;
  std::vector<uint8_t> groups{1};
  std::array<std::vector<Flow>, kLanes> pool;

  void operator()(Env& env, CycleIn& in) {
    for (int lane = 0; lane < kLanes; lane++) {
      if (env.chance(load)) {
        auto& flows = pool[lane];
        Flow flow;
        if (!flows.empty() && env.chance(continuation)) {
          flow = flows[env.rand_below(static_cast<uint32_t>(flows.size()))];
        } else {
          flow = env.new_flow(lane, groups, leaves);
          if (flows.size() < 128)
            flows.push_back(flow);
          else
            flows[env.rand_below(128)] = flow;
        }
        in.desc[lane].valid = true;
        in.desc[lane].key   = flow.key;
        in.desc[lane].group = flow.group;
        in.desc[lane].leaf  = flow.leaf;
        in.desc[lane].len   = static_cast<uint16_t>(64 + env.rand_below(9000));
      }
      if (env.chance(tx_rate)) {
        in.tx[lane].valid  = true;
        in.tx[lane].uplink = static_cast<uint8_t>(env.rand_below(kUplinks));
        in.tx[lane].bytes  = static_cast<uint16_t>(env.rand_below(16384));
      }
      if (env.chance(arr_rate)) {
        static const uint32_t kBadVersions[] = {0, 1, 3};
        uint32_t version = env.chance(bad_shim) ? kBadVersions[env.rand_below(3)] : asl::kShimVersion;
        uint16_t leaf    = static_cast<uint16_t>(env.rand_below(leaves) & 0x3FF);
        uint8_t metric   = static_cast<uint8_t>(env.rand_below(8));
        uint8_t ftag     = static_cast<uint8_t>(env.rand_below(kUplinks));
        uint8_t kind     = env.chance(0.8) ? asl::kShimPair : asl::kShimNone;
        uint8_t cong     = static_cast<uint8_t>(env.rand_below(8));
        uint8_t tag      = static_cast<uint8_t>(env.rand_below(kUplinks));
        uint16_t payload = kind == asl::kShimPair ? asl::pair_payload(ftag, metric) : 0;
        uint32_t shim    = asl::shim_word(leaf, tag, cong, kind, payload, version);
        in.arr[lane].valid = true;
        in.arr[lane].shim  = shim;
      }
      if (env.chance(pick_rate)) {
        in.pick[lane].valid  = true;
        in.pick[lane].leaf   = static_cast<uint16_t>(env.rand_below(1024));
        in.pick[lane].uplink = static_cast<uint8_t>(env.rand_below(kUplinks));
      }
    }
    in.uplink_up = env.uplink_up;
  }
};

static std::vector<uint8_t> spread_slots(Env& env, int members) {
  std::vector<uint8_t> all(kUplinks);
  for (int m = 0; m < kUplinks; m++) all[m] = static_cast<uint8_t>(m);
  std::shuffle(all.begin(), all.end(), env.rng);
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = all[s % members];
  return slots;
}

static void bring_up(Env& env, const std::vector<uint8_t>& groups) {
  env.reset(3);
  env.run_release();
  for (uint8_t group : groups) env.program_group(group, spread_slots(env, 2 + group % 9));
  env.wait_init_done();
}

// -------------------------------------------------------------- register sweep
// Every offset read, every writable field written with each strobe pattern,
// read-only and out-of-range writes, commands while busy, and each quantum and
// clock period used under traffic. Read data and PSLVERR are checked by the model.
bool test_cov_regs(Env& env) {
  // a commit while the shadow is still being cleared after reset
  env.reset(3);
  env.run_release();
  env.apb_write(reg::kCommit, 4u | (1u << 8));
  env.wait_commit_idle();
  for (uint8_t group : {1, 2}) env.program_group(group, spread_slots(env, 2 + group));
  env.wait_init_done();
  auto gen    = std::make_shared<CovTraffic>();
  gen->groups = {1, 2, 3};  // group 3 stays uncommitted
  env.traffic = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };

  for (uint16_t addr = 0; addr < 0x200; addr += 4) env.apb_read(addr);
  for (uint16_t addr : {0x7FC, 0xFFC}) {
    env.apb_read(addr);
    env.apb_write(addr, static_cast<uint32_t>(env.rand64()));
  }

  // read-only registers
  for (uint16_t addr : {reg::kId, reg::kBuild, reg::kStatus, reg::kCommitStat, reg::kGroupValid0,
                        static_cast<uint16_t>(reg::kGroupValid0 + 28), reg::kCounters,
                        static_cast<uint16_t>(reg::kCounters + 4 * 27)})
    env.apb_write(addr, 0xFFFFFFFFu);

  // VERSION
  bool version_err = false;
  uint32_t version = env.apb_read(reg::kVersion, &version_err);
  if (version != ASL_VERSION_VALUE || version_err)
    env.fail("cov_regs: VERSION reads " + hex(version) + " with pslverr " + std::to_string(version_err) + ", expected " +
             hex(ASL_VERSION_VALUE));
  if (env.apb_write(reg::kVersion, ~ASL_VERSION_VALUE)) env.fail("cov_regs: write to the read-only VERSION accepted");
  env.apb_read(reg::kVersion);

  // An AGE_PERIOD field of 1 after the strobe merge stores 2.
  struct AgeWrite {
    uint32_t data;
    uint8_t  strb;
    uint32_t stored;
  };
  if (env.cong()) {
    for (const AgeWrite& write : {AgeWrite{1, 0xF, ASL_AGE_PERIOD_MIN}, AgeWrite{0x0101, 0xF, 0x0101},
                                  AgeWrite{0, 0x2, ASL_AGE_PERIOD_MIN}, AgeWrite{0x0300, 0x3, 0x0300}}) {
      env.apb_write(reg::kAgePeriod, write.data, write.strb);
      uint32_t period = env.apb_read(reg::kAgePeriod);
      uint32_t model  = env.model().reg_value(reg::kAgePeriod);
      if (model != write.stored || period != model)
        env.fail("cov_regs: AGE_PERIOD reads " + std::to_string(period) + " after writing " + hex(write.data) +
                 " with strobes " + hex(write.strb) + ", model " + std::to_string(model) + ", stored value " +
                 std::to_string(write.stored));
    }
  }

  // read-write fields with every strobe pattern, with descriptors held off
  // while the partial writes land
  env.traffic = nullptr;
  env.run(20);
  std::vector<uint16_t> rw = {
      reg::kLeafId,  reg::kSeed0,  reg::kSeed1,      reg::kAdminLo,
      reg::kAdminHi,  reg::kDreCfg,  reg::kDreThr0, static_cast<uint16_t>(reg::kDreThr0 + 24),
      reg::kSpeed0,   static_cast<uint16_t>(reg::kSpeed0 + 12), reg::kAgePeriod, reg::kIrqEnable,
      reg::kWinAddr};
  if (env.cong()) rw.push_back(reg::kCtrl);
  for (uint16_t addr : rw) {
    for (uint8_t strb : {0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0xF}) {
      env.apb_write(addr, static_cast<uint32_t>(env.rand64()), strb);
      env.apb_read(addr);
    }
  }
  env.set_admin(0);
  env.run(10);
  env.traffic = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };

  // range checks after the strobe merge
  env.apb_write(reg::kGap, 16);
  for (uint32_t value : {0u, 1u, 3072u, 3073u, 4095u, 0x12345C00u}) env.apb_write(reg::kGap, value);
  env.apb_write(reg::kGap, 0x0C00, 0x2);  // 0x0C00 | low byte
  env.apb_write(reg::kGap, 0x0000, 0x2);  // high byte cleared
  env.apb_write(reg::kGap, 0x0000, 0x1);  // low byte cleared, may be 0
  env.apb_write(reg::kGap, 24);
  for (uint32_t value : {0u, 5u, 6u, 12u, 13u, 15u, 0xF7u}) env.apb_write(reg::kQuantum, value);
  env.apb_write(reg::kQuantum, 0x3, 0x2);
  env.apb_write(reg::kQuantum, 6);
  for (uint32_t value : {0u, 0x1000000u, 0xFFFFFFu, 0x8000u, 0x032000u}) env.apb_write(reg::kClkPeriod, value);
  env.apb_write(reg::kClkPeriod, 0, 0x1);
  env.apb_write(reg::kClkPeriod, 0, 0x7);  // all field bytes zero: out of range
  env.apb_write(reg::kClkPeriod, 0x040000, 0x4);
  env.apb_write(reg::kClkPeriod, 0x032000);

  // commands
  env.apb_write(reg::kCmd, 0);
  env.apb_write(reg::kCmd, 2);
  env.apb_write(reg::kCmd, 3);       // flush and clear
  env.apb_write(reg::kCmd, 3);       // refused while the init runs, clear dropped
  env.apb_write(reg::kCmd, 2);       // clear alone during the init
  env.apb_write(reg::kCmd, 1, 0x0);  // commands act on PWDATA as written
  env.wait_init_done();
  env.apb_write(reg::kCmd, 0xFFFFFFFCu);

  // commit operations
  for (uint32_t op : {0u, 3u}) env.apb_write(reg::kCommit, 1u | (op << 8));
  env.wait_commit_idle();
  env.apb_write(reg::kCommit, 1u | (1u << 8));
  env.apb_write(reg::kCommit, 2u | (1u << 8));  // refused while busy
  env.wait_commit_idle();
  env.apb_write(reg::kCommit, 2u | (1u << 8), 0x1);  // commands ignore PSTRB
  env.wait_commit_idle();
  env.apb_write(reg::kCommit, 2u | (1u << 8), 0x2);
  env.wait_commit_idle();

  // window: partial strobes, wrap of the quad, reads
  env.apb_write(reg::kWinAddr, (2u << 8) | 62, 0x1);
  env.apb_write(reg::kWinAddr, (2u << 8) | 1, 0x2);
  for (int i = 0; i < 70; i++) {
    if (i % 3 == 0)
      env.apb_read(reg::kWinData);
    else
      env.apb_write(reg::kWinData, static_cast<uint32_t>(env.rand64()), static_cast<uint8_t>(env.rand_below(16)));
  }
  env.commit(2, 1);
  env.wait_commit_idle();

  // interrupts
  env.apb_write(reg::kIrqEnable, 0x1FF);
  for (uint8_t strb : {0x1, 0x2, 0x3, 0xF}) {
    env.run(200);
    env.apb_read(reg::kIrqStatus);
    env.apb_write(reg::kIrqStatus, 0xFFFFFFFFu, strb);
  }

  // congestion registers in use
  if (env.cong()) {
    env.apb_write(reg::kCtrl, 1);
    env.apb_write(reg::kDreCfg, 1);
    for (int i = 0; i < 7; i++)
      env.apb_write(static_cast<uint16_t>(reg::kDreThr0 + 4 * i), static_cast<uint32_t>(200 + 300 * i));
    for (int i = 0; i < 4; i++)
      env.apb_write(static_cast<uint16_t>(reg::kSpeed0 + 4 * i), static_cast<uint32_t>(env.rand64()));
    env.apb_write(reg::kAgePeriod, 1);
  }

  // each quantum and two clock periods under traffic
  for (uint32_t q = 6; q <= 12; q++) {
    env.apb_write(reg::kQuantum, q);
    env.apb_write(reg::kGap, 1 + env.rand_below(40));
    env.flush();
    env.wait_init_done();
    env.run(1500);
  }
  // periods near the real one: the model's unwrapped freshness holds only
  // while the sweeper keeps its visit interval
  for (uint32_t period : {0x028000u, 0x040000u, 0x032000u}) {
    env.apb_write(reg::kClkPeriod, period);
    env.run(3000);
  }
  if (env.cong()) {
    env.apb_write(reg::kAgePeriod, 0);
    env.run(500);
    env.apb_write(reg::kAgePeriod, 3);
    env.run(500);
  }
  // byte counts driven to saturation: slowest decay, every lane sending the
  // largest event to one uplink
  if (env.cong()) {
    env.apb_write(reg::kDreCfg, 15);
    auto saturate = [](Env& e, CycleIn& in) {
      for (int lane = 0; lane < kLanes; lane++) {
        in.tx[lane].valid  = true;
        in.tx[lane].uplink = static_cast<uint8_t>(lane < 2 ? 9 : 9 + e.rand_below(2));
        in.tx[lane].bytes  = 0x3FFF;
      }
      in.uplink_up = e.uplink_up;
    };
    env.traffic = saturate;
    env.run(900);
    env.apb_write(reg::kDreCfg, 1);
    env.traffic = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };
    env.run(300);
  }
  env.apb_write(reg::kIrqStatus, 0x1FF);
  return env.finish("cov_regs");
}

// -------------------------------------------------------------- register edges
// Unaligned addresses, which section 9.1 makes unmapped, and CTRL in a build
// without congestion, which reads as zero and ignores writes.
bool test_cov_reg_edges(Env& env) {
  bring_up(env, {1});
  for (uint16_t addr : {0x001, 0x002, 0x003, 0x00D, 0x06D, 0x105, 0xFFF}) {
    env.apb_read(addr);
    env.apb_write(addr, static_cast<uint32_t>(env.rand64()));
    env.apb_read(static_cast<uint16_t>(addr & ~3u));
  }
  env.apb_write(reg::kCtrl, 1);
  env.apb_read(reg::kCtrl);
  env.apb_write(reg::kCtrl, 0);
  return env.finish("cov_reg_edges");
}

// -------------------------------------------------------------- test-plan cover points
// Each scenario counts itself only when the design accepted it as intended
// (no PSLVERR on the accepted writes, PSLVERR on the refused one).
bool test_cov_points(Env& env) {
  Cover cover;
  const std::vector<uint8_t> groups{1, 2, 3};
  bring_up(env, groups);
  if (env.cong()) {
    env.apb_write(reg::kCtrl, 1);
    env.apb_write(reg::kDreCfg, 2);
  }
  auto gen    = std::make_shared<CovTraffic>();
  gen->groups = groups;
  gen->load   = 0.9;
  env.traffic = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };
  env.run(500);

  // commit under traffic, disable and recommit
  env.write_group_shadow(2, spread_slots(env, 5));
  if (env.commit(2, 1)) cover.hit("commit_under_traffic");
  env.wait_commit_idle();
  bool disabled = env.commit(3, 2);
  env.run(300);
  if (disabled && env.commit(3, 1)) cover.hit("disable_recommit");
  env.wait_commit_idle();

  // seeds changed at a flush, then a flush refused while the init runs
  env.apb_write(reg::kSeed0, static_cast<uint32_t>(env.rand64()));
  env.apb_write(reg::kSeed1, static_cast<uint32_t>(env.rand64()));
  if (env.flush()) cover.hit("seeds_changed_at_flush");
  env.run(20);
  if (!env.flush()) cover.hit("flush_refused_busy");
  env.wait_init_done();
  env.run(2500);

  // from-leaf writes: four entries of one column queue in one cycle, then the
  // last two again while they still wait, and one entry from two lanes at once
  env.traffic = nullptr;
  for (int i = 0; i < 64; i++) {
    uint32_t bank = env.rand_below(8), column = env.rand_below(8), base = env.rand_below(120);
    int64_t start = env.cycle() + 1;
    env.traffic = [bank, column, base, start](Env& e, CycleIn& in) {
      int64_t rel = e.cycle() - start;
      if (rel < 0 || rel > 2) return;
      for (int lane = 0; lane < kLanes; lane++) {
        uint32_t row = base + static_cast<uint32_t>(rel == 0 ? lane : (rel == 1 ? 3 - lane % 2 : 0));
        uint32_t leaf = ((row & 0x7F) << 3) | bank;
        uint32_t tag  = (column << 3) | (row & 7);
        in.arr[lane].valid = true;
        uint8_t metric     = static_cast<uint8_t>(e.rand_below(8));
        uint8_t path_tag   = static_cast<uint8_t>(e.rand_below(kUplinks));
        in.arr[lane].shim  = asl::shim_pair(static_cast<uint16_t>(leaf), path_tag, 0,
                                            static_cast<uint8_t>(tag), metric);
      }
    };
    env.run(8);
    cover.hit("queue_merge_stimulus");
  }
  env.traffic = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };

  // from-leaf writes to distinct entries of one column queue from every lane
  // in every cycle, more than it drains
  if (env.cong()) {
    int64_t start = env.cycle() + 1;
    env.traffic = [start](Env& e, CycleIn& in) {
      int64_t rel = e.cycle() - start;
      if (rel < 0 || rel >= 40) return;
      for (int lane = 0; lane < kLanes; lane++) {
        uint32_t leaf = (static_cast<uint32_t>((rel * kLanes + lane) & 0x7F) << 3) | 3u;
        uint32_t tag  = (2u << 3) | e.rand_below(8);
        in.arr[lane].valid = true;
        uint8_t metric     = static_cast<uint8_t>(e.rand_below(8));
        uint8_t path_tag   = static_cast<uint8_t>(e.rand_below(kUplinks));
        in.arr[lane].shim  = asl::shim_pair(static_cast<uint16_t>(leaf), path_tag, 0,
                                            static_cast<uint8_t>(tag), metric);
      }
    };
    env.run(50);
    cover.hit("ctb_queue_overflow_stimulus");
    env.traffic = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };
  }

  // bad shim versions
  gen->bad_shim = 0.5;
  env.run(300);
  gen->bad_shim = 0.05;
  cover.hit("bad_shim_stimulus");

  // uplink flap inside a burst of one primed flow
  if (env.flowlet()) {
    env.traffic = nullptr;
    env.run(40);
    for (int trial = 0; trial < 12; trial++) {
      Flow flow = env.new_flow(trial % kLanes, {1}, 8);
      int lane  = flow.lane;
      uint8_t path = 0xFF;
      env.on_decision = [&](Env&, int l, const asl::DescTrace& trace, uint8_t uplink, uint8_t) {
        if (l == lane && trace.key == flow.key) path = uplink;
      };
      int64_t start = env.cycle();
      env.traffic = [&flow, lane, start](Env& e, CycleIn& in) {
        int64_t rel = e.cycle() - start;
        if (rel == 0 || (rel >= 30 && rel < 38)) {
          in.desc[lane].valid = true;
          in.desc[lane].key   = flow.key;
          in.desc[lane].group = 1;
          in.desc[lane].leaf  = flow.leaf;
          in.desc[lane].len   = 64;
        }
        in.uplink_up = e.uplink_up;
      };
      env.run(26);
      if (path != 0xFF) {
        env.uplink_up = ~0ull;
        env.run(4 + trial % 4);
        env.uplink_up = ~(1ull << path);
        env.run(1 + trial % 3);
        env.uplink_up = ~0ull;
        cover.hit("uplink_flap_in_burst");
      }
      env.run(40);
      env.on_decision = nullptr;
    }
    env.traffic = [gen](Env& e, CycleIn& in) { (*gen)(e, in); };
  }

  // a status bit and an ADMIN_DOWN bit falling under traffic
  for (int i = 0; i < 4; i++) {
    uint64_t members = env.model().group_members(1);
    if (!members) break;
    int member = __builtin_ctzll(members);
    env.uplink_up = ~(1ull << member);
    env.run(50);
    env.uplink_up = ~0ull;
    cover.hit("status_fall");
    uint16_t addr = member < 32 ? reg::kAdminLo : reg::kAdminHi;
    if (env.apb_write(addr, 1u << (member % 32))) cover.hit("admin_down_fall");
    env.run(50);
    env.apb_write(addr, 0);
    env.run(50);
  }

  // reset under traffic and an access in cycle 0
  for (int round = 0; round < 2; round++) {
    env.run(env.rand_below(30));
    env.reset(1 + round);
    cover.hit("reset_under_traffic");
    env.run_release();
    if (env.cycle() == 0) {
      env.apb_start(false, reg::kStatus, 0);
      cover.hit("access_in_cycle0");
    }
    env.run(4);
    for (uint8_t group : groups) env.program_group(group, spread_slots(env, 3 + group));
    if (env.cong()) env.apb_write(reg::kCtrl, 1);
    env.wait_init_done();
    env.run(3000);
  }
  cover.print();
  return env.finish("cov_points");
}

}  // namespace tb
