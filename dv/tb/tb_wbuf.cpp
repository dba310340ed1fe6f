// ============================================================================
// tb_wbuf.cpp : flowlet write buffer fill and drop tests
// ============================================================================
#include "tb_wbuf.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_review.h"
#include "tb_wbuf_bench.h"

namespace tb {

using namespace wbuf;

namespace {

constexpr uint32_t kGap   = 2000;
constexpr int      kBanks = 8;

}  // namespace

// -------------------------------------------------------------- wbuf_drop
// Writes of new flows on one bank of a lane, one a cycle, keep the lane's
// reads on that bank, so the bank's buffered writes cannot drain. Every
// decision is compared with the model, whose buffer follows section 5.10,
// and after each phase WB_DROP, the WB_DROP bit and the irq pin are checked
// before the bit is cleared. With CONG_EN clear a start takes the flow's
// hash path, so a flow that starts again after a dropped write keeps its
// uplink and only the kind shows the drop.
static bool run_wbuf_drop(Env& env, bool cong_en, const char* name) {
  WbufBench bench(env);
  if (!env.flowlet() || (cong_en && !env.cong())) {
    env.fail(std::string(name) + (cong_en ? " needs the full build" : " needs a flowlet build"));
    return env.finish(name);
  }
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run_release();
  env.program_group(kGroup, spread_slots(env, {2, 9, 17, 26, 33, 41, 50, 58}));
  if (cong_en) env.apb_write(reg::kCtrl, 1);
  env.apb_write(reg::kIrqEnable, kBitWbDrop);
  env.wait_init_done();
  for (int i = 0; i < 200 && (env.apb_read(reg::kStatus) & ASL_STATUS_WINDOW_MASK); i++) env.run(40);
  env.apb_write(reg::kGap, kGap);
  env.apb_write(reg::kIrqStatus, 0x7FF);
  env.run(4);
  bench.attach();
  bench.quiet_from = env.cycle();
  bench.open_phase();

  const int depth = asl::kWbufDepth;

  // hashed traffic, four lanes of new flows over every bank
  {
    int64_t c = bench.next_cycle();
    for (int i = 0; i < 1500; i++)
      for (int lane = 0; lane < kLanes; lane++)
        bench.send(c + i, bench.new_flow(lane, static_cast<int>(env.rand_below(kBanks))));
    bench.close_phase("hashed", false);
  }

  // one lane, bursts around the depth, then every flow once more
  {
    const int lane = static_cast<int>(env.rand_below(kLanes));
    const int bank = static_cast<int>(env.rand_below(kBanks));
    std::vector<int> made;
    int64_t c = bench.next_cycle();
    int planned = 0;
    for (int length : {depth - 1, depth, depth + 1, depth + 2, depth + 4, 2 * depth, 3 * depth + 5}) {
      std::vector<int> one = bench.burst(lane, bank, c, length);
      made.insert(made.end(), one.begin(), one.end());
      planned += burst_drops(length);
      c += length + 40;
    }
    for (int flow : made) {
      bench.send(c, flow);
      c += 3;
    }
    bench.close_phase("one lane", true, planned);
  }

  // bursts with idle cycles and other banks between them
  {
    const int lane = static_cast<int>(env.rand_below(kLanes));
    const int bank = static_cast<int>(env.rand_below(kBanks));
    std::vector<int> made;
    int64_t c = bench.next_cycle();
    for (int round = 0; round < 60; round++) {
      int length = 1 + static_cast<int>(env.rand_below(static_cast<uint32_t>(depth + 3)));
      std::vector<int> one = bench.burst(lane, bank, c, length);
      made.insert(made.end(), one.begin(), one.end());
      c += length;
      int idle = static_cast<int>(env.rand_below(5));
      for (int i = 0; i < idle; i++, c++) {
        const int other = (bank + 1 + static_cast<int>(env.rand_below(7))) % kBanks;
        if (env.chance(0.5))
          bench.send(c, bench.new_flow(lane, other));
        else if (env.chance(0.5))
          bench.send(c, made[env.rand_below(static_cast<uint32_t>(made.size()))]);
      }
    }
    bench.close_phase("gaps", true);
  }

  // Every lane at once, two lanes on one bank number and one lane on two
  // banks in turn. The lane on two banks drains in every cycle the slot
  // pushed two cycles before, so it never fills.
  {
    const int bank = static_cast<int>(env.rand_below(kBanks));
    std::array<std::vector<int>, kLanes> made;
    int64_t c = bench.next_cycle();
    const int length = 3 * depth;
    for (int i = 0; i < length; i++) {
      made[0].push_back(bench.new_flow(0, bank));
      made[1].push_back(bench.new_flow(1, bank));
      made[2].push_back(bench.new_flow(2, (bank + 3) % kBanks));
      made[3].push_back(bench.new_flow(3, (bank + (i & 1)) % kBanks));
      for (int lane = 0; lane < kLanes; lane++) bench.send(c + i, made[lane].back());
    }
    c += length + 30;
    for (int i = 0; i < length; i++)
      for (int lane = 0; lane < kLanes; lane++) bench.send(c + 2 * i, made[lane][static_cast<size_t>(i)]);
    bench.close_phase("lanes", true, 3 * burst_drops(length));
  }

  // two writes to one entry while the first still waits: collisions of a
  // partner flow and hits that move the timestamp to a new quantum
  {
    const int lane = static_cast<int>(env.rand_below(kLanes));
    const int bank = static_cast<int>(env.rand_below(kBanks));
    int64_t c = bench.next_cycle();
    for (int round = 0; round < 6; round++) {
      const int length = 2 * depth + 4;
      std::vector<int> made = bench.burst(lane, bank, c, length);
      int64_t after = c + length;
      for (int i = 0; i < depth; i++) {
        int owner = made[static_cast<size_t>(i)];
        bench.send(after + i, (i & 1) ? owner : bench.partner_flow(owner));
      }
      c = after + depth + 30 + static_cast<int64_t>(env.rand_below(20));
    }
    if (bench.close_phase("same entry", true).merges == 0)
      env.fail("same entry: no write merged into a waiting slot");
  }

  // A dropped write still reaches the packets in flight behind it (rules 1
  // and 2 of section 5.10), and the flow's next packet after them starts
  // again. A repeat 12 cycles behind leaves the bank free in the cycle that
  // frees a slot for the original's own push, so that distance is left out.
  {
    const int lane   = static_cast<int>(env.rand_below(kLanes));
    const int bank   = static_cast<int>(env.rand_below(kBanks));
    const int length = 48;
    const int origin = 30;
    struct Repeat {
      int distance;
      int64_t first, repeat, again;
    };
    std::vector<Repeat> repeats;
    int restarted = 0;
    int64_t c = bench.next_cycle();
    for (int distance : {1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 13}) {
      int kept = -1;
      for (int i = 0; i < length; i++) {
        if (i == origin + distance) {
          bench.send(c + i, kept);
          continue;
        }
        int flow = bench.new_flow(lane, bank);
        if (i == origin) kept = flow;
        bench.send(c + i, flow);
      }
      bench.send(c + length + 20, kept);
      repeats.push_back({distance, c + origin, c + origin + distance, c + length + 20});
      c += length + 60;
    }
    bench.close_phase("in flight", true);
    for (const Repeat& one : repeats) {
      std::string what = "in flight, distance " + std::to_string(one.distance) + ": ";
      if (!env.model().write_dropped(one.first, lane)) env.fail(what + "the plan did not drop the first write");
      if (bench.class_of(one.repeat, lane) != asl::kClassHit)
        env.fail(what + "the packet behind the dropped write was not a hit");
      // A hit in a new quantum writes again, and that write may survive.
      const bool lost  = !bench.wrote(one.repeat, lane) || env.model().write_dropped(one.repeat, lane);
      const int expect = lost ? asl::kClassStart : asl::kClassHit;
      if (bench.class_of(one.again, lane) != expect)
        env.fail(what + "the flow's next packet was class " + std::to_string(bench.class_of(one.again, lane)) +
                 ", expected " + std::to_string(expect));
      if (lost) restarted++;
    }
    printf("in flight: %d of %zu flows started again after the packet behind their dropped write\n", restarted,
           repeats.size());
    if (restarted == 0) env.fail("in flight: no flow started again after a forwarded dropped write");
  }

  // random mix on a hot bank per lane that moves every 200 cycles
  {
    std::array<std::vector<int>, kLanes> made;
    std::array<int, kLanes> hot{};
    int64_t c = bench.next_cycle();
    for (int i = 0; i < 3000; i++) {
      for (int lane = 0; lane < kLanes; lane++) {
        if (i % 200 == 0) hot[lane] = static_cast<int>(env.rand_below(kBanks));
        uint32_t roll = env.rand_below(100);
        int flow      = -1;
        if (roll < 45) flow = bench.new_flow(lane, hot[lane]);
        else if (roll < 65 && !made[lane].empty())
          flow = made[lane][env.rand_below(static_cast<uint32_t>(made[lane].size()))];
        else if (roll < 80) flow = bench.new_flow(lane, static_cast<int>(env.rand_below(kBanks)));
        if (flow < 0) continue;
        if (made[lane].size() < 400) made[lane].push_back(flow);
        bench.send(c + i, flow);
      }
    }
    bench.close_phase("random", true);
  }

  // A flush while two lanes hold full buffers. The pushes of F to F+2 are
  // dropped and counted, the later ones discarded without a count, and the
  // count is read taking its data exactly four cycles after the last drop.
  // The drop of a push counts in the next cycle, so the last one is in F+3.
  {
    const int bank = static_cast<int>(env.rand_below(kBanks));
    const std::array<int, 2> lanes{1, 3};
    const int64_t a = bench.next_cycle() + 20;
    const std::array<int64_t, 2> from{a, a + 2};
    const int64_t flush_start = a + 36;
    int expected = 0;
    for (int i = 0; i < 2; i++) {
      bench.burst(lanes[i], bank, from[i], static_cast<int>(flush_start - from[i]) + 4);
      int64_t first_drop = from[i] + asl::kPushCycle + asl::kWbufDepth;
      expected += static_cast<int>(std::max<int64_t>(0, flush_start + 2 - first_drop + 1));
    }
    bench.run_until(flush_start - 2);
    if (env.apb_busy()) env.fail("flush: APB busy in its planned setup cycle");
    env.apb_start(true, reg::kCmd, 1);
    const int64_t last_drop = flush_start + 3;
    bench.run_until(last_drop + asl::kCountSeen - 1);
    if (env.model().last_init() != flush_start)
      env.fail("flush: init started in cycle " + std::to_string(env.model().last_init()) + ", planned " +
               std::to_string(flush_start));
    int64_t taken  = 0;
    uint32_t count = bench.read_count("flush", &taken);
    if (taken != last_drop + asl::kCountSeen)
      env.fail("flush: WB_DROP read took its data in cycle " + std::to_string(taken) + ", planned " +
               std::to_string(last_drop + asl::kCountSeen));
    const int64_t model_last = bench.drops_by_cycle.empty() ? -1 : bench.drops_by_cycle.rbegin()->first;
    if (expected > 0 && model_last != last_drop)
      env.fail("flush: the model counts its last drop in cycle " + std::to_string(model_last) + ", planned " +
               std::to_string(last_drop));
    if (static_cast<int>(count) != bench.phase_base() + expected)
      env.fail("flush: WB_DROP " + std::to_string(count) + " read taking its data four cycles after the last drop, "
               "expected " + std::to_string(bench.phase_base() + expected) + " (" + std::to_string(expected) +
               " pushes in F to F+2 dropped)");
    bench.close_phase("flush", true, expected);
  }

  // the buffers start empty after the init
  {
    env.wait_init_done();
    const int lane = 1;
    const int bank = static_cast<int>(env.rand_below(kBanks));
    int64_t c = bench.next_cycle();
    std::vector<int> made = bench.burst(lane, bank, c, 2 * depth);
    c += 2 * depth + 30;
    for (int flow : made) {
      bench.send(c, flow);
      c += 2;
    }
    bench.close_phase("after init", true, burst_drops(2 * depth));
  }

  bench.detach();
  printf("%s: depth %d, %d packets, %d drops, %llu merges, %d packets after a dropped write, %d of them starts, "
         "%d on another uplink\n",
         name, depth, bench.total.packets, bench.total.drops, static_cast<unsigned long long>(bench.total.merges),
         bench.total.after_drop, bench.total.restarts, bench.total.moved);
  uint64_t doubles = 0;
  for (int lane = 0; lane < kLanes; lane++) doubles += env.model().wbuf_double_drains(lane);
  printf("%s: most slots held by lane %d %d %d %d, %llu cycles with a drain in both halves\n", name,
         env.model().wbuf_most(0), env.model().wbuf_most(1), env.model().wbuf_most(2), env.model().wbuf_most(3),
         static_cast<unsigned long long>(doubles));
  if (bench.total.restarts == 0) env.fail("no flow started again after a dropped write");
  return env.finish(name);
}

bool test_wbuf_drop(Env& env) { return run_wbuf_drop(env, false, "wbuf_drop"); }

bool test_wbuf_drop_cong(Env& env) { return run_wbuf_drop(env, true, "wbuf_drop_cong"); }

}  // namespace tb
