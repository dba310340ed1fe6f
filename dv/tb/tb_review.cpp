// ============================================================================
// tb_review.cpp : top-level tests of the later design review findings
// ============================================================================
#include "tb_review.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <set>
#include <string>
#include <vector>

#include "asl_shim.h"
#include "tb_env.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kSlots;
using asl::kUplinks;

// -------------------------------------------------------------- shared test steps
std::vector<uint8_t> spread_slots(Env& env, const std::vector<uint8_t>& members) {
  std::vector<uint8_t> slots(kSlots);
  for (int s = 0; s < kSlots; s++) slots[s] = members[s % members.size()];
  std::shuffle(slots.begin(), slots.end(), env.rng);
  return slots;
}

void wait_window_clear(Env& env) {
  for (int i = 0; i < 2000; i++) {
    if (!(env.apb_read(reg::kStatus) & ASL_STATUS_WINDOW_MASK)) return;
    env.run(40);
  }
  env.fail("STATUS.WINDOW stayed set");
}

uint32_t feedback_shim(uint16_t source_leaf, uint8_t tag, uint8_t metric) {
  return asl::shim_pair(source_leaf, 0, 0, tag, metric);
}

namespace {

// -------------------------------------------------------------- helpers
std::vector<uint8_t> random_members(Env& env, int count) {
  std::vector<uint8_t> all(kUplinks);
  for (int m = 0; m < kUplinks; m++) all[m] = static_cast<uint8_t>(m);
  std::shuffle(all.begin(), all.end(), env.rng);
  all.resize(static_cast<size_t>(count));
  return all;
}

// member macro of a key under the active H1 seed (slot bits 7:5)
int member_macro(Env& env, const Key& key) {
  return static_cast<int>((asl::hash_h1(env.model().active_seed(1), key) & 0xFF) >> 5);
}

Key key_in_macro(Env& env, int macro, std::set<uint32_t>& used_index) {
  for (;;) {
    Key key        = env.random_key();
    uint32_t index = asl::hash_h0(env.model().active_seed(0), key) & 0x3FFF;
    if (member_macro(env, key) != macro || used_index.count(index)) continue;
    used_index.insert(index);
    return key;
  }
}

// The cycle watchdog of a test that waits on the design: a hang ends the run
// here, as the environment's own watchdog would, with the cause in the log.
[[noreturn]] void watchdog_expired(Env& env, const std::string& what) {
  printf("ERROR cycle %lld: cycle watchdog expired, %s\n", static_cast<long long>(env.cycle()), what.c_str());
  printf("TEST FAIL watchdog\n");
  fflush(stdout);
  std::exit(1);
}

}  // namespace

// -------------------------------------------------------------- commit under repeated member reads
bool test_commit_elephant(Env& env) {
  const char* name = "commit_elephant";
  env.reset(4);
  env.run_release();

  // one group a lane for the elephants, one group committed under them
  const std::array<uint8_t, kLanes> lane_group{30, 31, 32, 33};
  const uint8_t target    = 40;
  const int64_t hang      = 20000;
  for (uint8_t group : lane_group) env.program_group(group, spread_slots(env, random_members(env, 8)));
  env.program_group(target, spread_slots(env, random_members(env, 8)));
  env.wait_init_done();
  wait_window_clear(env);

  std::set<uint32_t> used_index[kLanes];
  std::array<std::array<Key, 2>, kLanes> elephant;
  bool alternate = false;
  bool probe     = false;
  int64_t probes = 0;
  env.traffic = [&](Env& e, CycleIn& in) {
    for (int lane = 0; lane < kLanes; lane++) {
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.len   = static_cast<uint16_t>(64 + e.rand_below(1400));
      if (probe) {
        desc.key   = e.random_key();
        desc.group = target;
        probes++;
      } else {
        desc.key   = elephant[lane][alternate ? (e.cycle() & 1) : 0];
        desc.group = lane_group[lane];
      }
      desc.leaf = static_cast<uint16_t>(lane);
    }
  };

  // Every lane repeats one flow, so each macro is free from C+1 and busy
  // ends in C+9. With two flows in two macros, taken in turn by every lane
  // on the same parity, the macro read in C+1 is free from C+2 and busy
  // ends in C+10. N is 1 and 2, and busy is set from C+1 to C+N+8.
  int worst = 0;
  int rounds = 0;
  for (int round = 0; round < 16; round++) {
    int macro = round % 8;
    alternate = round >= 8;
    int span  = alternate ? 2 : 1;
    for (int lane = 0; lane < kLanes; lane++) {
      elephant[lane][0] = key_in_macro(env, macro, used_index[lane]);
      elephant[lane][1] = key_in_macro(env, (macro + 1) % 8, used_index[lane]);
    }
    env.run(40);
    env.write_group_shadow(target, spread_slots(env, random_members(env, 1 + env.rand_below(12))));
    uint32_t wait_before = env.apb_read(ASL_REG_CNT_COMMIT_WAIT);

    if (!env.apb_write(reg::kCommit, target | (ASL_COMMIT_OP_COMMIT << ASL_COMMIT_OP_SHIFT))) {
      env.fail(std::string(name) + ": commit of group " + std::to_string(target) + " refused in round " +
               std::to_string(round));
      continue;
    }
    const int64_t commit = env.model().last_commit_cycle();

    // Poll in the phase that lands the data cycle of a read, one cycle after
    // its setup cycle, on C+N+9, the first cycle in which busy must be clear.
    // Back-to-back reads take three cycles each.
    while ((env.cycle() + 1 - (commit + span + 9)) % 3 != 0) env.run(1);
    int64_t last_busy = -1;
    for (;;) {
      int64_t taken = env.cycle() + 1;
      bool busy     = env.apb_read(reg::kCommitStat) & ASL_COMMIT_STAT_BUSY_MASK;
      if (busy) last_busy = taken;
      if (busy && taken >= commit + span + 9)
        env.fail(std::string(name) + ": COMMIT_STAT.busy in cycle C+" + std::to_string(taken - commit) +
                 ", bound C+" + std::to_string(span + 8) + " with each macro free once in " +
                 std::to_string(span) + " cycles (round " + std::to_string(round) + ", macro " +
                 std::to_string(macro) + ")");
      if (!busy && taken <= commit + span + 8)
        env.fail(std::string(name) + ": COMMIT_STAT.busy clear in cycle C+" + std::to_string(taken - commit) +
                 ", expected set up to C+" + std::to_string(span + 8));
      if (!busy) break;
      if (taken > commit + hang)
        watchdog_expired(env, "COMMIT_STAT.busy still set " + std::to_string(taken - commit) +
                                  " cycles after the commit of group " + std::to_string(target) +
                                  " under one flow a lane in member macro " + std::to_string(macro));
    }
    worst = std::max(worst, static_cast<int>(last_busy - commit));
    rounds++;

    // commit wait cycles: F - C - 1
    env.run(4);
    uint32_t waited = env.apb_read(ASL_REG_CNT_COMMIT_WAIT) - wait_before;
    if (waited != static_cast<uint32_t>(span - 1))
      env.fail(std::string(name) + ": COMMIT_WAIT grew by " + std::to_string(waited) + " in round " +
               std::to_string(round) + ", expected " + std::to_string(span - 1));

    // new flows of the committed group, checked by the model against the new slots
    probe = true;
    env.run(8);
    probe = false;
  }
  env.traffic = nullptr;
  printf("%s: %d commits under one flow a lane in one member macro and under two flows in two macros, "
         "last busy read at C+%d (busy to C+9 and C+10), %lld probe descriptors\n",
         name, rounds, worst, static_cast<long long>(probes));
  return env.finish(name);
}

// -------------------------------------------------------------- scrub of a saturated from-leaf column
bool test_scrub_saturate(Env& env) {
  const char* name = "scrub_saturate";
  env.reset(4);
  env.run_release();
  if (!env.cong()) {
    env.fail(std::string(name) + ": this test needs the full build");
    return env.finish(name);
  }

  // Leaf bank 5 and uplink column 2 (uplinks 16 to 23). The victim leaf holds
  // metric 7 on seven uplinks of the column and is never written again, while
  // arrivals fill the rest of the column in every cycle.
  const int bank           = 5;
  const int column         = 2;
  const uint16_t victim    = static_cast<uint16_t>(bank + 8 * 9);
  const uint8_t group      = 50;
  const uint32_t period    = 2;
  const int64_t epochs_run = 26;
  std::vector<uint8_t> members;
  for (int m = 0; m < 8; m++) members.push_back(static_cast<uint8_t>(8 * column + m));
  env.program_group(group, spread_slots(env, members));
  env.apb_write(reg::kAgePeriod, period);
  env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();
  wait_window_clear(env);

  std::vector<uint16_t> rows;
  for (int row = 0; row < 128; row++)
    if (bank + 8 * row != victim) rows.push_back(static_cast<uint16_t>(bank + 8 * row));

  int64_t victim_count = 0;
  bool saturate        = false;
  int64_t next_write   = 0;
  int64_t probe_id     = 0;
  env.traffic = [&](Env& e, CycleIn& in) {
    const int64_t c = e.cycle();
    if (victim_count < 7) {
      in.arr[c % kLanes] = asl::ArrIn{true, feedback_shim(victim, static_cast<uint8_t>(8 * column + victim_count), 7)};
      victim_count++;
    } else if (saturate) {
      // consecutive writes name different entries, so none merges
      int64_t i      = next_write++;
      uint16_t leaf  = rows[i % rows.size()];
      uint8_t tag    = static_cast<uint8_t>(8 * column + (i / static_cast<int64_t>(rows.size())) % 8);
      in.arr[c % kLanes] = asl::ArrIn{true, feedback_shim(leaf, tag, static_cast<uint8_t>((i * 5) % 8))};
    }

    // a new flow to the victim leaf every 40 cycles, to a saturated leaf every 40
    if (saturate && c % 20 == 0) {
      int lane          = static_cast<int>((c / 20) % kLanes);
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = e.random_key();
      desc.group = group;
      desc.leaf  = (c / 20) % 2 ? rows[e.rand_below(static_cast<uint32_t>(rows.size()))] : victim;
      desc.len   = 64;
      probe_id++;
    }
  };

  // Congestion choices for the victim leaf, by the victims' age in epochs.
  // A wrapped stamp reads them as metric 1 to 7 at ages 16 to 23. The age is
  // taken when the decision leaves, up to one epoch after its row read, and
  // from an epoch count that may lead the victims' stamp by one, so only
  // ages 17 to 22 are judged.
  const int64_t wrap_first = 17, wrap_last = 22;
  const uint8_t unwritten  = static_cast<uint8_t>(8 * column + 7);
  int64_t victim_epoch = -1;
  std::set<int> chosen_in_wrap;
  int64_t wrap_choices = 0, wrap_unwritten = 0, choices = 0;
  env.on_decision = [&](Env& e, int, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
    if (trace.leaf != victim || kind != asl::kCong || victim_epoch < 0) return;
    choices++;
    int64_t age = e.model().epoch() - victim_epoch;
    if (age >= wrap_first && age <= wrap_last) {
      wrap_choices++;
      wrap_unwritten += uplink == unwritten;
      chosen_in_wrap.insert(uplink);
    }
  };

  env.run(20);
  victim_epoch = env.model().epoch();
  uint32_t scrub_before = env.apb_read(ASL_REG_CNT_SCRUB_OVR);
  uint32_t drop_before  = env.apb_read(ASL_REG_CNT_CTB_DROP);
  saturate = true;
  int64_t from = env.cycle();
  while (env.model().epoch() - victim_epoch < epochs_run) env.run(64);
  saturate = false;
  int64_t cycles = env.cycle() - from;
  env.run(40);
  uint32_t scrub_overruns = env.apb_read(ASL_REG_CNT_SCRUB_OVR) - scrub_before;
  uint32_t drops          = env.apb_read(ASL_REG_CNT_CTB_DROP) - drop_before;
  env.on_decision = nullptr;
  env.traffic     = nullptr;

  // Every metric of the column reads 0 at these ages, so the tie pointer
  // spreads the choices over the eight members. Old metrics read as fresh
  // would send them all to the one uplink never written.
  std::string ages = std::to_string(wrap_first) + " to " + std::to_string(wrap_last);
  if (wrap_choices < 16)
    env.fail(std::string(name) + ": " + std::to_string(wrap_choices) + " congestion choices for the victim leaf at ages " +
             ages + " epochs, at least 16 needed");
  else if (2 * wrap_unwritten > wrap_choices)
    env.fail(std::string(name) + ": " + std::to_string(wrap_unwritten) + " of " + std::to_string(wrap_choices) +
             " choices for the victim leaf at ages " + ages + " epochs took uplink " + std::to_string(unwritten) +
             ", so its old metrics read as fresh");
  if (scrub_overruns != 0)
    env.fail(std::string(name) + ": SCRUB_OVR grew by " + std::to_string(scrub_overruns));
  printf("%s: %lld cycles of one arrival a cycle to leaf bank %d column %d over %lld epochs (AGE_PERIOD %u), "
         "%lld writes, CTB_DROP +%u, SCRUB_OVR +%u, %lld choices for the victim leaf, %lld at ages %s "
         "over %zu uplinks, %lld of them to uplink %u\n",
         name, static_cast<long long>(cycles), bank, column, static_cast<long long>(epochs_run), period,
         static_cast<long long>(next_write), drops, scrub_overruns, static_cast<long long>(choices),
         static_cast<long long>(wrap_choices), ages.c_str(), chosen_in_wrap.size(),
         static_cast<long long>(wrap_unwritten), unwritten);
  return env.finish(name);
}

}  // namespace tb
