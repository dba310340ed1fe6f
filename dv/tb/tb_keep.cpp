// ============================================================================
// tb_keep.cpp : flow paths kept through dropped writes and sweeps
// ============================================================================
#include "tb_keep.h"

#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_review.h"
#include "tb_sweep_bench.h"
#include "tb_vpi.h"
#include "tb_wbuf_bench.h"

namespace tb {

namespace reg = asl::reg;

namespace {

// -------------------------------------------------------------- settings
constexpr uint8_t  kGroup      = 0;
constexpr uint32_t kGapDrop    = 400;
constexpr uint32_t kGapStale   = 3;     // quanta, so a refresh that is lost leaves the entry stale
constexpr int      kSpacing    = 50;    // cycles between packets of a continuing flow, under kGapStale
constexpr uint32_t kGapWrap    = 1000;
constexpr int      kLoadQuanta = 870;
constexpr int      kHoldQuanta = 750;
constexpr int      kReturn     = 100;   // cycles from a visit to the flow's next packet
constexpr int      kPassWait   = 3 * 4200;
constexpr int      kBitValid   = 37;

// uplinks 0 to count-1 taken in turn over the group's slots
std::vector<uint8_t> in_turn(int count) {
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = static_cast<uint8_t>(s % count);
  return slots;
}

// reset, group 0, the post-init window closed, then GAP
void start_keep(Env& env, int members, uint32_t gap, uint32_t irq_bits) {
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run_release();
  env.program_group(kGroup, in_turn(members));
  if (env.cong()) env.apb_write(reg::kCtrl, 1);
  env.apb_write(reg::kIrqEnable, irq_bits);
  env.wait_init_done();
  wait_window_clear(env);
  env.apb_write(reg::kGap, gap);
  env.apb_write(reg::kIrqStatus, 0x3FFF);
  env.run(4);
}

// drop phase setup, full build only
bool open_drop_phase(Env& env, const char* name, wbuf::WbufBench& bench) {
  if (!env.cong() || !env.flowlet()) {
    env.fail(std::string(name) + " needs the full build");
    return false;
  }
  bench.group = kGroup;
  bench.leaf  = 0;
  start_keep(env, 13, kGapDrop, wbuf::kBitWbDrop);
  bench.attach();
  bench.quiet_from = env.cycle();
  bench.open_phase();
  return true;
}

// -------------------------------------------------------------- repeated flows
// Each flow is sent in cycle first[i] and again in cycle second[i]. The
// second packet must take the uplink of the first, and the phase must drop
// writes.
void repeat_flows(wbuf::WbufBench& bench, const std::string& name, int lane, int bank,
                  const std::vector<int64_t>& first, const std::vector<int64_t>& second) {
  Env& env = bench.env;
  std::vector<int> flows;
  for (size_t i = 0; i < first.size(); i++) {
    flows.push_back(bench.new_flow(lane, bank));
    bench.send(first[i], flows.back());
  }
  for (size_t i = 0; i < second.size(); i++) bench.send(second[i], flows[i]);
  const wbuf::Figures done = bench.close_phase(name, true);

  int moved = 0, model_moved = 0, uncovered = 0, fallback = 0, dropped = 0;
  for (size_t i = 0; i < flows.size(); i++) {
    const auto* one = bench.seen(first[i], lane);
    const auto* two = bench.seen(second[i], lane);
    if (!one || !two) {
      env.fail(name + ": no decision of flow " + std::to_string(i));
      continue;
    }
    uncovered += one->trace.covered ? 0 : 1;
    fallback += two->trace.fallback ? 1 : 0;
    dropped += env.model().write_dropped(first[i], lane) ? 1 : 0;

    // the model must keep the flow too, or the rules of section 5.11 do not hold
    if (two->trace.result.uplink != one->trace.result.uplink) {
      model_moved++;
      env.fail(name + ": the model moves flow " + std::to_string(i) + " | " + asl::describe(two->trace));
    }
    if (two->uplink == one->uplink) continue;
    moved++;
    env.fail(name + ": flow " + std::to_string(i) + " at index " + std::to_string(bench.flows[flows[i]].index) +
             " took uplink " + std::to_string(one->uplink) + " at t=" + std::to_string(first[i]) + " and " +
             std::to_string(two->uplink) + " at t=" + std::to_string(second[i]) + " | " +
             asl::describe(two->trace));
  }
  printf("%s: %zu flows of bank %d on lane %d, WB_DROP %d in the phase, %d first packets not covered, %d first "
         "writes dropped, %d second packets classified by the fallback, %d flows moved (model %d)\n",
         name.c_str(), flows.size(), bank, lane, done.drops, uncovered, dropped, fallback, moved, model_moved);
}

// line rate: 14 descriptors in every 15 cycles from c
std::vector<int64_t> line_rate(int64_t c, int count) {
  std::vector<int64_t> cycles;
  for (int64_t k = 0; static_cast<int>(cycles.size()) < count; k++)
    if (k % 15 != 14) cycles.push_back(c + k);
  return cycles;
}

}  // namespace

// -------------------------------------------------------------- keep_drop
// One lane, 40 new flows of one bank in 40 cycles, then the same 40 flows
// again. The first 16 writes fill the buffer while the lookups hold the
// bank, so the later writes are dropped. Every second packet must take the
// uplink of the first.
bool test_keep_drop(Env& env) {
  const char* name = "keep_drop";
  wbuf::WbufBench bench(env);
  if (!open_drop_phase(env, name, bench)) return env.finish(name);

  const int64_t c = bench.next_cycle();
  std::vector<int64_t> first, second;
  for (int i = 0; i < 40; i++) {
    first.push_back(c + i);
    second.push_back(c + 40 + i);
  }
  repeat_flows(bench, name, 0, 2, first, second);
  bench.detach();
  return env.finish(name);
}

// -------------------------------------------------------------- keep_drop_line
// Phase repeat: 60 new flows of one bank at line rate on one lane, then the
// same 60. Phase continue: GAP of 3 quanta, eight flows on bank 1 that send
// a packet every 50 cycles, and new flows of bank 5 at line rate in the
// other cycles, which keep the buffer full. A hit in a new quantum writes
// its timestamp, that write is dropped, and the entry in the bank goes
// stale before the flow's next packet, which must keep the flow's uplink.
bool test_keep_drop_line(Env& env) {
  const char* name = "keep_drop_line";
  wbuf::WbufBench bench(env);
  if (!open_drop_phase(env, name, bench)) return env.finish(name);

  // repeat
  {
    std::vector<int64_t> cycles = line_rate(bench.next_cycle(), 120);
    std::vector<int64_t> first(cycles.begin(), cycles.begin() + 60);
    std::vector<int64_t> second(cycles.begin() + 60, cycles.end());
    repeat_flows(bench, "keep_drop_line repeat", 0, 5, first, second);
  }

  // continue
  {
    const int lane   = 0;
    const int rounds = 32;
    const int count  = 8;
    env.apb_write(reg::kGap, kGapStale);
    env.run(4);
    const int64_t base = bench.next_cycle() + 20;
    const int64_t load = base + 2 * kSpacing;
    const int64_t end  = base + static_cast<int64_t>(rounds) * kSpacing;
    std::vector<int> kept;
    std::vector<std::vector<int64_t>> sent(count);
    std::set<int64_t> taken;
    for (int j = 0; j < count; j++) {
      kept.push_back(bench.new_flow(lane, 1));
      for (int k = 0; k < rounds; k++) {
        const int64_t c = base + static_cast<int64_t>(k) * kSpacing + 6 * j;
        bench.send(c, kept.back());
        sent[static_cast<size_t>(j)].push_back(c);
        taken.insert(c);
      }
    }
    for (int64_t c = load; c < end; c++)
      if (!taken.count(c) && (c - load) % 15 != 14) bench.send(c, bench.new_flow(lane, 5));
    const wbuf::Figures done = bench.close_phase("keep_drop_line continue", true);

    int moved = 0, model_moved = 0, refresh_drops = 0, fallback_hits = 0;
    for (int j = 0; j < count; j++) {
      const auto& cycles = sent[static_cast<size_t>(j)];
      const auto* head   = bench.seen(cycles.front(), lane);
      if (!head) {
        env.fail("continue: no decision of flow " + std::to_string(j));
        continue;
      }
      bool flow_moved = false, model_flow_moved = false;
      for (int64_t c : cycles) {
        const auto* one = bench.seen(c, lane);
        if (!one) continue;
        if (one->trace.result.uplink != head->trace.result.uplink && !model_flow_moved) {
          model_flow_moved = true;
          env.fail("continue: the model moves flow " + std::to_string(j) + " | " + asl::describe(one->trace));
        }
        if (one->trace.cls == asl::kClassHit && one->trace.wrote && env.model().write_dropped(c, lane))
          refresh_drops++;
        if (one->trace.fallback && one->trace.cls == asl::kClassHit) fallback_hits++;
        if (one->uplink != head->uplink && !flow_moved) {
          flow_moved = true;
          env.fail("continue: flow " + std::to_string(j) + " took uplink " + std::to_string(head->uplink) +
                   " at t=" + std::to_string(cycles.front()) + " and " + std::to_string(one->uplink) + " at t=" +
                   std::to_string(c) + " | " + asl::describe(one->trace));
        }
      }
      moved += flow_moved ? 1 : 0;
      model_moved += model_flow_moved ? 1 : 0;
    }
    printf("keep_drop_line continue: GAP %u, %d flows every %d cycles for %d rounds, WB_DROP %d in the phase, %d "
           "timestamp writes of hits dropped, %d fallback hits, %d flows moved (model %d)\n",
           kGapStale, count, kSpacing, rounds, done.drops, refresh_drops, fallback_hits, moved, model_moved);
    if (refresh_drops == 0) env.fail("continue: the model drops no timestamp write of a hit, so the plan missed its case");
    if (fallback_hits == 0) env.fail("continue: the model finds no hit by the fallback, so the plan missed its case");
  }

  bench.detach();
  return env.finish(name);
}

namespace {

// -------------------------------------------------------------- sweeper visits
struct Visit {
  int64_t  read  = -1;  // cycle of the engine's read
  uint32_t age   = 0;   // age of the entry in the Check cycle
  bool     valid = false;  // valid bit of the bank word after the visit
};

class VisitWatch {
 public:
  VisitWatch(sweep::SweepBench& b, int lane, uint32_t index) : bench(b), lane_(lane), index_(index) {}

  sweep::SweepBench& bench;
  uint32_t ts = 0;  // timestamp the entry holds

  int bank() const { return static_cast<int>(index_ & 7); }
  int row() const { return static_cast<int>(index_ >> 3); }

  bool reading() const {
    const asl::Model& model = bench.env.model();
    return model.sweep_reading(lane_, bank()) && model.sweep_row(lane_, bank()) == row();
  }

  bool checking() const {
    const asl::Model& model = bench.env.model();
    return !model.sweep_reading(lane_, bank()) && model.sweep_row(lane_, bank()) == row();
  }

  // runs to the engine's next read of the row and returns its cycle, or -1
  int64_t next_read() {
    Env& env              = bench.env;
    const int64_t give_up = env.cycle() + kPassWait;
    bool before           = reading();
    while (env.cycle() < give_up) {
      env.tick();
      const bool now = reading();
      if (before && !now && checking()) return env.cycle() - 1;
      before = now;
    }
    env.fail("lane " + std::to_string(lane_) + " bank " + std::to_string(bank()) + ": no read of row " +
             std::to_string(row()) + " by cycle " + std::to_string(give_up));
    return -1;
  }

  // the next visit, with the bank word read once the sweep write is due
  Visit visit() {
    Visit one;
    one.read = next_read();
    if (one.read < 0) return one;
    bench.run_until(one.read + 8);
    one.age = (bench.stamp_at(one.read + 1) - ts) & 0xFFF;
    uint64_t word = 0;
    if (!read_word(flt_ram(lane_, bank()), row(), word)) bench.env.fail("no VPI access to " + flt_ram(lane_, bank()));
    one.valid = (word >> kBitValid) & 1;
    return one;
  }

 private:
  int      lane_;
  uint32_t index_;
};

// Sends the flow just after the engine reads its row, so every later read
// of the row sees an age near a whole number of pass times.
int64_t plant_after_read(VisitWatch& watch, int lane, const Key& key) {
  const int64_t read = watch.next_read();
  const int64_t t    = watch.bench.send(watch.bench.env.cycle() + 1, lane, key);
  watch.bench.run_until(t + asl::kLatency + 2);
  const asl::DescTrace* trace = watch.bench.trace_of(t, lane);
  if (!trace || !trace->wrote) {
    watch.bench.env.fail("lane " + std::to_string(lane) + ": the planted packet at t=" + std::to_string(t) +
                         " wrote no entry");
    return -1;
  }
  watch.ts = static_cast<uint32_t>(trace->tq & 0xFFF);
  printf("sweep_wrap_pass: lane %d index %u written by t=%lld, %lld cycles after the read of its row\n", lane,
         static_cast<unsigned>(trace->h0 & 0x3FFF), static_cast<long long>(t), static_cast<long long>(t - read));
  return t;
}

// A dropped write of another index with the same bits [10:3] would mark the
// planted entry and send its next packet through the fallback, so the load
// keeps off those indices.
void reserve_mark_aliases(sweep::SweepBench& bench, int lane, uint32_t index) {
  const uint32_t bits = index & 0x7F8;
  for (uint32_t high = 0; high < 8; high++)
    for (uint32_t bank = 0; bank < 8; bank++) bench.reserved[lane].insert((high << 11) | bits | bank);
}

// background load of new flows on one bank of a lane for a number of quanta
void hold_bank(sweep::SweepBench& bench, int lane, int bank, int quanta) {
  const int64_t until = bench.env.model().quanta() + quanta;
  bench.busy_lane     = lane;
  bench.busy_bank     = bank;
  while (bench.env.model().quanta() < until) bench.env.tick();
  bench.busy_lane = -1;
}

// runs until the engine of a lane and bank tests row 2046, three cycles
// before the restart when every other engine is done
bool wait_last_rows(sweep::SweepBench& bench, int lane, int bank) {
  Env& env              = bench.env;
  const int64_t give_up = env.cycle() + kPassWait;
  while (env.cycle() < give_up) {
    if (!env.model().sweep_reading(lane, bank) && env.model().sweep_row(lane, bank) == asl::kBankRows - 2)
      return true;
    env.tick();
  }
  env.fail("lane " + std::to_string(lane) + " bank " + std::to_string(bank) + ": row " +
           std::to_string(asl::kBankRows - 2) + " not reached");
  return false;
}

}  // namespace

// -------------------------------------------------------------- sweep_wrap_pass
// CLK_PERIOD 3.125 ns, 64 ns quanta and GAP 1000, so the clear age is 2047
// and the pass limit 1024 quanta. Phase wrap: flow X at index 0 of lane 0 is
// written just after the engine reads its row and is then visited about
// every 200 quanta. The first visit past the clear age must clear it. Lane
// 0 then carries a new flow of bank 0 in every cycle for 870 quanta, idles
// to the end of the pass, carries the same load from three cycles before the
// restart, and idles again. X's next packet, 100 cycles after the next visit
// of its row, must start a flowlet. Phase two passes: entry Y on lane 1 is
// visited just under the clear age early in a pass, the pass is held to
// about 950 quanta by a load on another bank, and the next pass holds Y's
// bank for 750 quanta, so the next visit falls late in that pass, near
// A + 2L, and must clear Y. Phase mark: entry Z on lane 2 is visited past
// the clear age while its index is marked by a dropped write, and must be
// cleared all the same, so its next packet starts on the hash path by the
// fallback. The design's bank words are read
// after each visit, and every decision, SWEEP_OVR and FLT_WRITES are
// compared with the model.
bool test_sweep_wrap_pass(Env& env) {
  const char* name = "sweep_wrap_pass";
  if (!env.flowlet()) {
    env.fail("sweep_wrap_pass needs a flowlet build");
    return env.finish(name);
  }
  sweep::SweepBench bench(env);
  bench.group      = kGroup;
  bench.quiet_mask = (1 << asl::kLanes) - 1;
  start_keep(env, 8, kGapWrap, sweep::kBitSweep);
  env.apb_write(reg::kClkPeriod, ASL_CLK_PERIOD_RESET);
  env.apb_write(reg::kQuantum, 6);
  const uint32_t clear_age = asl::sweep_clear_age(kGapWrap);
  const int      limit     = asl::sweep_limit(kGapWrap);
  bench.attach();
  env.run(2 * asl::kCountSeen);
  bench.read_writes();
  const uint32_t overruns_start = bench.read_overruns("start");

  // wrap
  {
    const int lane = 0;
    VisitWatch watch(bench, lane, 0);
    const Key key = bench.key_at(lane, 0);
    reserve_mark_aliases(bench, lane, 0);
    if (plant_after_read(watch, lane, key) < 0) return env.finish(name);

    // visits up to the one the old pass limit let through at age 2401
    bool cleared   = false;
    Visit last;
    std::string ages;
    while (last.age < 2350 || last.read < 0) {
      last = watch.visit();
      if (last.read < 0) return env.finish(name);
      ages += " " + std::to_string(last.age) + (last.valid ? "v" : "-");
      if (!cleared && last.age > clear_age) {
        cleared = true;
        if (last.valid)
          env.fail("wrap: X still valid in the bank after the visit in cycle " + std::to_string(last.read) +
                   " at age " + std::to_string(last.age) + ", past the clear age " + std::to_string(clear_age));
      } else if (!cleared && !last.valid) {
        env.fail("wrap: X cleared by the visit in cycle " + std::to_string(last.read) + " at age " +
                 std::to_string(last.age) + ", not past the clear age " + std::to_string(clear_age));
      }
    }
    printf("sweep_wrap_pass wrap: X ages at the visits of its row (v valid after it):%s\n", ages.c_str());

    // two long passes, the second held from its restart
    const int64_t passes = env.model().sweep_passes(lane);
    hold_bank(bench, lane, 0, kLoadQuanta);
    if (!wait_last_rows(bench, lane, 0)) return env.finish(name);
    const int64_t restart = env.cycle() + 3;
    hold_bank(bench, lane, 0, kLoadQuanta);
    const Visit after = watch.visit();
    if (after.read < 0) return env.finish(name);
    const int64_t back = bench.send(after.read + kReturn, lane, key);
    bench.settle();
    const asl::DescTrace* trace = bench.trace_of(back, lane);
    printf("sweep_wrap_pass wrap: restart planned in cycle %lld, %lld passes of lane 0 over the loads, next visit "
           "in cycle %lld at wrapped age %u, X back at t=%lld class %d (model) kind %d, sweep overruns of lane 0 "
           "%lld\n",
           static_cast<long long>(restart), static_cast<long long>(env.model().sweep_passes(lane) - passes),
           static_cast<long long>(after.read), after.age, static_cast<long long>(back), bench.class_of(back, lane),
           bench.kind_of(back, lane), static_cast<long long>(env.model().sweep_overs(lane)));
    if (!trace || trace->cls != asl::kClassStart)
      env.fail("wrap: X's return at t=" + std::to_string(back) + " is class " +
               std::to_string(bench.class_of(back, lane)) + " in the model, expected a start after its clear");
  }

  // two passes
  {
    const int lane   = 1;
    const int bank   = 3;
    const int other  = 6;
    const uint32_t index = bank;
    VisitWatch watch(bench, lane, index);
    const Key key = bench.key_at(lane, index);
    reserve_mark_aliases(bench, lane, index);
    const int64_t overs = env.model().sweep_overs(lane);
    if (plant_after_read(watch, lane, key) < 0) return env.finish(name);

    // the visit just under the clear age
    Visit first;
    while (first.read < 0 || first.age <= clear_age - 210) {
      first = watch.visit();
      if (first.read < 0) return env.finish(name);
      if (first.age > clear_age) {
        env.fail("two passes: no visit between " + std::to_string(clear_age - 210) + " and " +
                 std::to_string(clear_age) + " quanta, so the plan missed its case");
        return env.finish(name);
      }
    }
    const int64_t pass_start = env.model().sweep_passes(lane);
    hold_bank(bench, lane, other, kHoldQuanta);
    if (!wait_last_rows(bench, lane, other)) return env.finish(name);
    hold_bank(bench, lane, bank, kHoldQuanta);
    const Visit second = watch.visit();
    if (second.read < 0) return env.finish(name);
    const int64_t back = bench.send(second.read + kReturn, lane, key);
    bench.settle();
    const int64_t passes = env.model().sweep_passes(lane) - pass_start;
    printf("sweep_wrap_pass two passes: Y visited at age %u in cycle %lld and at age %u in cycle %lld, %lld "
           "restarts between, A %u, L %d, A + 2L %u, valid after the second visit %d, Y back at t=%lld class %d\n",
           first.age, static_cast<long long>(first.read), second.age, static_cast<long long>(second.read),
           static_cast<long long>(passes), clear_age, limit, clear_age + 2 * limit, second.valid,
           static_cast<long long>(back), bench.class_of(back, lane));
    if (env.model().sweep_overs(lane) != overs)
      env.fail("two passes: the model counts a pass of lane 1 over its time, so the plan missed its case");
    if (second.age <= clear_age + static_cast<uint32_t>(limit))
      env.fail("two passes: second visit at age " + std::to_string(second.age) + ", not past A + L, so the plan "
               "missed its case");
    if (second.valid)
      env.fail("two passes: Y still valid after the visit at age " + std::to_string(second.age));
    if (bench.class_of(back, lane) != asl::kClassStart)
      env.fail("two passes: Y's return is class " + std::to_string(bench.class_of(back, lane)) +
               " in the model, expected a start");
  }

  // mark
  {
    const int lane       = 2;
    const int bank       = 5;
    const int other      = 6;
    const uint32_t index = 8 + bank;
    const uint32_t alias = ((index >> 3) + 256) * 8 + other;  // same bits [10:3]
    VisitWatch watch(bench, lane, index);
    const Key key    = bench.key_at(lane, index);
    const Key marker = bench.key_at(lane, alias);
    if (plant_after_read(watch, lane, key) < 0) return env.finish(name);

    Visit last;
    while (last.read < 0 || last.age <= clear_age - 210) {
      last = watch.visit();
      if (last.read < 0) return env.finish(name);
    }
    if (last.age > clear_age) {
      env.fail("mark: no visit just under the clear age, so the plan missed its case");
      return env.finish(name);
    }

    // a burst of 40 new flows on another bank drops the writes of its
    // descriptors 16 to 27, the marker among them
    const int64_t burst = last.read + 2000;
    int64_t marked_t    = -1;
    for (int i = 0; i < 40; i++) {
      if (i == 20)
        marked_t = bench.send(burst + i, lane, marker);
      else
        bench.send(burst + i, lane, bench.key_on(lane, other));
    }
    const size_t expiries = env.model().sweep_marked_expiries(lane).size();
    const Visit next      = watch.visit();
    if (next.read < 0) return env.finish(name);
    const bool marked  = env.model().marked(lane, index);
    const int64_t back = bench.send(next.read + kReturn, lane, key);
    bench.settle();
    bool expired = false;
    for (size_t i = expiries; i < env.model().sweep_marked_expiries(lane).size(); i++)
      if (env.model().sweep_marked_expiries(lane)[i].second == index) expired = true;
    const asl::DescTrace* trace = bench.trace_of(back, lane);
    printf("sweep_wrap_pass mark: marker dropped %d, Z visited at age %u in cycle %lld, model expiry while marked "
           "%d, valid after the visit %d, Z back at t=%lld class %d fallback %d kind %d, model kind %d\n",
           env.model().write_dropped(marked_t, lane), next.age, static_cast<long long>(next.read), expired,
           next.valid, static_cast<long long>(back), bench.class_of(back, lane), trace ? trace->fallback : -1,
           bench.kind_of(back, lane), trace ? trace->result.kind : -1);
    if (!env.model().write_dropped(marked_t, lane))
      env.fail("mark: the model keeps the marker's write, so the plan missed its case");
    if (next.age <= clear_age || !expired || !marked)
      env.fail("mark: the model did not find Z expired and marked at the visit, so the plan missed its case");
    if (next.valid)
      env.fail("mark: Z still valid after the visit in cycle " + std::to_string(next.read) + " at age " +
               std::to_string(next.age) + ", past the clear age, because its index is marked");
    if (!trace || trace->cls != asl::kClassStart || !trace->fallback)
      env.fail("mark: Z's return at t=" + std::to_string(back) + " is not a start by the fallback in the model");
    if (bench.kind_of(back, lane) != asl::kHash)
      env.fail("mark: Z's return at t=" + std::to_string(back) + " took kind " +
               std::to_string(bench.kind_of(back, lane)) + ", expected a start on the hash path");
  }

  const uint32_t overruns = bench.read_overruns("end");
  printf("sweep_wrap_pass: SWEEP_OVR +%u, FLT_WRITES %u\n", overruns - overruns_start, bench.read_writes());
  bench.detach();
  return env.finish(name);
}

}  // namespace tb
