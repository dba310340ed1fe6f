// ============================================================================
// tb_mark.cpp : drop mark ages, class rule and dropped remap installs
// ============================================================================
#include "tb_mark.h"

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
#include "tb_vpi.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kLatency;

namespace {

// -------------------------------------------------------------- timebase
// CLK_PERIOD keeps its reset value and the quantum is 64 ns, so the
// timestamp of a cycle follows from its number (section 5.6).
constexpr uint64_t kPeriod    = ASL_CLK_PERIOD_RESET;
constexpr int      kQuantum   = 6;
constexpr int      kBitValid  = 37;
constexpr int      kBurst     = 66;
constexpr int      kAliasFirst = 35;  // burst descriptors 35 to 42 share X's mark bit
constexpr int      kAliases   = 8;

int64_t quanta_at(int64_t c) { return static_cast<int64_t>(((static_cast<uint64_t>(c) * kPeriod) >> 16) >> kQuantum); }

int64_t first_cycle_of(int64_t q) {
  int64_t c = std::max<int64_t>(0, static_cast<int64_t>((static_cast<uint64_t>(q) << (kQuantum + 16)) / kPeriod) - 2);
  while (quanta_at(c) < q) c++;
  return c;
}

int64_t last_cycle_of(int64_t q) { return first_cycle_of(q + 1) - 1; }

const char* kind_name(int kind) {
  static const char* const names[] = {"keep", "cong", "hash", "remap", "nopath", "kind5", "kind6", "kind7"};
  return kind < 0 ? "missing" : names[kind & 7];
}

const char* class_name(int cls) {
  static const char* const names[] = {"untracked", "hit", "start", "collision"};
  return cls < 0 ? "missing" : names[cls & 3];
}

// uplinks 0 to count-1 taken in turn over the slots
std::vector<uint8_t> in_turn(int count) {
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = static_cast<uint8_t>(s % count);
  return slots;
}

// member m on slots 32m to 32m+31
std::vector<uint8_t> by_macro() {
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = static_cast<uint8_t>(s / 32);
  return slots;
}

// -------------------------------------------------------------- bench
struct Seen {
  uint8_t uplink = 0;
  uint8_t kind   = 0;
  asl::DescTrace trace;
};

class MarkBench {
 public:
  MarkBench(Env& e, const char* n) : env(e), name(n) {}

  Env& env;
  const char* name;
  uint8_t group = 0;
  std::array<std::set<uint32_t>, kLanes> used;
  int checks = 0;
  int failed = 0;

  void check(bool ok, const std::string& text) {
    checks++;
    if (ok) return;
    failed++;
    env.fail(std::string(name) + ": " + text);
  }

  // reset, group 0, CTRL, GAP, and the post-init window closed
  bool open(uint32_t gap, bool cong_en, uint64_t up, const std::vector<uint8_t>& slots) {
    env.reset(4);
    env.run_release();
    if (!env.flowlet()) {
      check(false, "this test needs a flowlet build");
      return false;
    }
    env.uplink_up = up;
    env.program_group(group, slots);
    if (env.cong()) env.apb_write(reg::kCtrl, cong_en ? ASL_CTRL_CONG_EN_MASK : 0u);
    env.apb_write(reg::kGap, gap);
    env.wait_init_done();
    wait_window_clear(env);
    check(env.model().quantum() == kQuantum && env.model().quanta() == quanta_at(env.cycle()),
          "timebase of cycle " + std::to_string(env.cycle()) + " is " + std::to_string(env.model().quanta()) +
              " quanta of 2^" + std::to_string(env.model().quantum()) + " ns, planned " +
              std::to_string(quanta_at(env.cycle())) + " quanta of 64 ns");
    attach();
    return true;
  }

  // keys
  uint32_t h0(const Key& key) const { return asl::hash_h0(env.model().active_seed(0), key); }
  uint32_t h1(const Key& key) const { return asl::hash_h1(env.model().active_seed(1), key); }

  Key key_where(int lane, const std::function<bool(uint32_t, uint32_t)>& want, bool reuse = false) {
    for (int i = 0; i < (1 << 26); i++) {
      Key key            = env.random_key();
      const uint32_t a   = h0(key);
      const uint32_t idx = a & 0x3FFF;
      if (!reuse && used[lane].count(idx)) continue;
      if (!want(a, h1(key))) continue;
      used[lane].insert(idx);
      return key;
    }
    check(false, "no key found for a required hash relation");
    return Key();
  }

  Key key_at(int lane, uint32_t index, bool reuse = false) {
    return key_where(lane, [index](uint32_t a, uint32_t) { return (a & 0x3FFF) == index; }, reuse);
  }

  // stimulus
  void send(int64_t c, int lane, const Key& key) {
    if (c <= env.cycle()) check(false, "packet planned in the past at cycle " + std::to_string(c));
    if (!plan_.emplace(std::make_pair(c, lane), key).second)
      check(false, "two packets planned on lane " + std::to_string(lane) + " in cycle " + std::to_string(c));
    last_planned_ = std::max(last_planned_, c);
  }

  // 66 new flows of bank 1 on one lane in 66 cycles from c. Descriptors 35
  // to 42 are flows of rows 0, 256, ..., 1792, whose index bits [10:3] are
  // 0, and the others keep off those bits. Returns the cycles of the eight.
  std::vector<int64_t> mark_burst(int lane, int64_t c) {
    std::vector<int64_t> aliases;
    for (int i = 0; i < kBurst; i++) {
      if (i >= kAliasFirst && i < kAliasFirst + kAliases) {
        const uint32_t row = static_cast<uint32_t>(256 * (i - kAliasFirst));
        send(c + i, lane, key_at(lane, row * 8 + 1, true));
        aliases.push_back(c + i);
      } else {
        send(c + i, lane, key_where(lane, [](uint32_t a, uint32_t) { return (a & 7) == 1 && ((a >> 3) & 0xFF) != 0; }));
      }
    }
    return aliases;
  }

  // the aliases' writes must be dropped, or the plan missed its case
  void expect_dropped(const std::vector<int64_t>& aliases, int lane, const std::string& what) {
    int dropped = 0;
    for (int64_t t : aliases) dropped += env.model().write_dropped(t, lane) ? 1 : 0;
    printf("%s: %s, %d of the %zu writes of rows 0 to 1792 of bank 1 dropped in the model\n", name, what.c_str(),
           dropped, aliases.size());
    check(dropped == static_cast<int>(aliases.size()),
          what + ": the model drops " + std::to_string(dropped) + " of the " + std::to_string(aliases.size()) +
              " alias writes, so the plan missed its case");
  }

  void attach() {
    env.traffic = [this](Env& e, CycleIn& in) {
      const int64_t c = e.cycle();
      for (int lane = 0; lane < kLanes; lane++) {
        auto it = plan_.find({c, lane});
        if (it == plan_.end()) continue;
        asl::DescIn& desc = in.desc[lane];
        desc.valid = true;
        desc.key   = it->second;
        desc.group = group;
        desc.leaf  = static_cast<uint16_t>(e.rand_below(asl::kLeaves));
        desc.len   = static_cast<uint16_t>(64 + e.rand_below(1400));
      }
    };
    env.on_decision = [this](Env&, int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
      if (plan_.count({trace.t, lane})) seen_[{trace.t, lane}] = Seen{uplink, kind, trace};
    };
  }

  void detach() {
    env.traffic     = nullptr;
    env.on_decision = nullptr;
  }

  void run_until(int64_t c) {
    while (env.cycle() < c) env.tick();
  }

  void settle() {
    run_until(last_planned_ + kLatency + 48);
    for (const auto& entry : plan_)
      if (!seen_.count(entry.first))
        check(false, "no decision seen at t=" + std::to_string(entry.first.first) + " lane " +
                         std::to_string(entry.first.second));
  }

  const Seen* seen(int64_t t, int lane) {
    auto it = seen_.find({t, lane});
    if (it == seen_.end()) check(false, "no decision of the packet at t=" + std::to_string(t));
    return it == seen_.end() ? nullptr : &it->second;
  }

  // timestamp of the model's trace against the planned one
  void expect_quanta(const Seen* one, int64_t q, const std::string& what) {
    check(one && (one->trace.tq & 0xFFF) == (q & 0xFFF),
          what + ": timestamp " + std::to_string(one ? one->trace.tq & 0xFFF : -1) + ", planned " +
              std::to_string(q & 0xFFF));
  }

  std::string text(const Seen* one) const {
    if (!one) return "no decision";
    return "t=" + std::to_string(one->trace.t) + " uplink " + std::to_string(one->uplink) + " kind " +
           kind_name(one->kind) + ", model class " + class_name(one->trace.cls) + " age " +
           std::to_string(one->trace.age) + (one->trace.marked ? " marked" : "") +
           (one->trace.fallback ? " fallback" : "");
  }

  uint32_t counter(int index) { return env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * index)); }

  // a counter once its last event is old enough for every read to show it
  uint32_t settled(int index) {
    while (env.cycle() - env.model().counter_event(index) <= 48) env.tick();
    return counter(index);
  }

  bool entry_valid(int lane, uint32_t index) {
    uint64_t word = 0;
    const std::string ram = flt_ram(lane, static_cast<int>(index & 7));
    if (!read_word(ram, static_cast<int>(index >> 3), word)) {
      check(false, "no VPI access to " + ram);
      return true;
    }
    return (word >> kBitValid) & 1;
  }

  int64_t next_cycle() const { return std::max(env.cycle(), last_planned_) + 20; }

  bool finish() {
    detach();
    printf("%s: %d direct checks, %d failed\n", name, checks, failed);
    return env.finish(name);
  }

 private:
  std::map<std::pair<int64_t, int>, Key> plan_;
  std::map<std::pair<int64_t, int>, Seen> seen_;
  int64_t last_planned_ = 0;
};

// X's packet after idling with its mark bit set by a later drop: the
// fallback must judge its age and start a flowlet on the hash path.
void expect_fresh_start(MarkBench& bench, const Seen* back, const std::string& what) {
  bench.check(back && back->trace.marked,
              what + ": X's index is not marked for its packet in the model, so the plan missed its case (" +
                  bench.text(back) + ")");
  bench.check(back && back->trace.cls == asl::kClassStart,
              what + ": X's packet is class " + class_name(back ? back->trace.cls : -1) + " in the model, expected start");
  bench.check(back && back->kind == asl::kHash,
              what + ": X's packet took kind " + kind_name(back ? back->kind : -1) + " on uplink " +
                  std::to_string(back ? back->uplink : 0) + ", expected a start on the hash path");
}

}  // namespace

// -------------------------------------------------------------- mark_idle
// GAP 400, 64 ns quanta. Flow X at index 0 of lane 0 sends once and idles.
// About 1,200 quanta later lane 0 takes 66 new flows of bank 1 in 66
// cycles, and the writes of descriptors 35 to 42, of X's mark bit, are
// dropped. X comes back 1,300 quanta after its packet, far past its gap,
// while its index is marked.
bool test_mark_idle(Env& env) {
  MarkBench bench(env, "mark_idle");
  if (!bench.open(400, true, ~0ull, in_turn(8))) return bench.finish();
  const int lane = 0;

  const Key x         = bench.key_at(lane, 0);
  const int64_t first = bench.next_cycle();
  const int64_t tx    = quanta_at(first);
  bench.send(first, lane, x);
  const std::vector<int64_t> aliases = bench.mark_burst(lane, first_cycle_of(tx + 1200) + 5);
  const int64_t back = first_cycle_of(tx + 1300) + 5;
  bench.send(back, lane, x);
  bench.settle();

  const Seen* one = bench.seen(first, lane);
  const Seen* two = bench.seen(back, lane);
  bench.expect_dropped(aliases, lane, "burst at X's age 1200");
  bench.expect_quanta(two, tx + 1300, "X's return");
  bench.check(one && one->trace.wrote, "X's first packet wrote no entry in the model");
  expect_fresh_start(bench, two, "X back at age 1300");
  printf("mark_idle: X first %s, back %s\n", bench.text(one).c_str(), bench.text(two).c_str());
  return bench.finish();
}

// -------------------------------------------------------------- mark_wrap
// GAP 1000, so A = 2047 and L = 1024. Flow X at index 0 of lane 0 sends
// once and idles, and the burst of mark_idle comes at X's ages of about
// 1,900, 2,750 and 3,600 quanta, so its index stays marked from before its
// clear age to past the wrap. X's bank word must be cleared before the
// wrap, its packet at age 4,246 (150 after the wrap) must start a flowlet,
// and SWEEP_OVR must stay zero.
bool test_mark_wrap(Env& env) {
  MarkBench bench(env, "mark_wrap");
  if (!bench.open(1000, true, ~0ull, in_turn(8))) return bench.finish();
  const int lane = 0;

  const Key x         = bench.key_at(lane, 0);
  const int64_t first = bench.next_cycle();
  const int64_t tx    = quanta_at(first);
  bench.send(first, lane, x);
  std::vector<std::vector<int64_t>> bursts;
  for (int64_t age : {1900, 2750, 3600}) bursts.push_back(bench.mark_burst(lane, first_cycle_of(tx + age) + 5));
  const int64_t back = first_cycle_of(tx + 4246) + 5;
  bench.send(back, lane, x);

  // X's bank word just before the wrap
  bench.run_until(first_cycle_of(tx + 4090));
  const bool valid_before_wrap = bench.entry_valid(lane, 0);
  bench.settle();

  const Seen* one = bench.seen(first, lane);
  const Seen* two = bench.seen(back, lane);
  const char* ages[] = {"burst at X's age 1900", "burst at X's age 2750", "burst at X's age 3600"};
  for (size_t i = 0; i < bursts.size(); i++) bench.expect_dropped(bursts[i], lane, ages[i]);
  bench.expect_quanta(two, tx + 4246, "X's return");
  bench.check(one && one->trace.wrote, "X's first packet wrote no entry in the model");
  bench.check(!valid_before_wrap, "X's entry still valid in the bank at age 4090, past the clear age 2047");
  expect_fresh_start(bench, two, "X back at age 4246");
  const uint32_t overruns = bench.settled(asl::kCntSweepOvr);
  bench.check(overruns == 0, "SWEEP_OVR " + std::to_string(overruns));
  printf("mark_wrap: X first %s, valid at age 4090 %d, back %s, SWEEP_OVR %u\n", bench.text(one).c_str(),
         valid_before_wrap, bench.text(two).c_str(), overruns);
  return bench.finish();
}

// -------------------------------------------------------------- gap_rule
// CONG_EN clear, 64 ns quanta. At GAP 1 and at GAP 4, 24 new flows of lane
// 0 each send in the first cycle of a quantum T1 and again in the last
// cycle of T1 + GAP + 1, so the second packet finds the entry GAP + 1
// quanta old and must start on the hash path. Then 24 new flows send twice
// one quantum apart: each second packet is a hit that rewrites the
// timestamp, so FLT_WRITES must grow by 48.
bool test_gap_rule(Env& env) {
  MarkBench bench(env, "gap_rule");
  if (!bench.open(1, false, ~0ull, in_turn(8))) return bench.finish();
  const int lane  = 0;
  const int flows = 24;

  for (uint32_t gap : {1u, 4u}) {
    const std::string label = "GAP " + std::to_string(gap);
    env.apb_write(reg::kGap, gap);
    env.run(4);

    // stale at GAP + 1
    std::vector<Key> keys;
    std::vector<int64_t> first, second;
    const int64_t q0 = quanta_at(bench.next_cycle()) + 1;
    for (int i = 0; i < flows; i++) {
      keys.push_back(bench.key_where(lane, [](uint32_t, uint32_t) { return true; }));
      first.push_back(first_cycle_of(q0 + i));
      second.push_back(last_cycle_of(q0 + i + gap + 1));
      bench.send(first.back(), lane, keys.back());
      bench.send(second.back(), lane, keys.back());
    }
    bench.settle();
    int kept = 0, started = 0;
    for (int i = 0; i < flows; i++) {
      const Seen* one = bench.seen(first[i], lane);
      const Seen* two = bench.seen(second[i], lane);
      const std::string what = label + " flow " + std::to_string(i);
      bench.expect_quanta(one, q0 + i, what + " first packet");
      bench.expect_quanta(two, q0 + i + gap + 1, what + " second packet");
      bench.check(one && one->trace.cls == asl::kClassStart && one->kind == asl::kHash,
                  what + " first packet: " + bench.text(one) + ", expected a start on the hash path");
      bench.check(two && two->trace.age == gap + 1, what + " second packet: model age " +
                                                        std::to_string(two ? two->trace.age : 0) + ", planned " +
                                                        std::to_string(gap + 1));
      if (two && two->kind == asl::kKeep) kept++;
      if (two && two->kind == asl::kHash && two->trace.cls == asl::kClassStart) started++;
      bench.check(two && two->kind == asl::kHash && two->trace.cls == asl::kClassStart,
                  what + " second packet at age GAP + 1: " + bench.text(two) + ", expected a start on the hash path");
    }
    printf("gap_rule %s: %d flows back at age GAP + 1 in the last cycle of the quantum, %d kept, %d started\n",
           label.c_str(), flows, kept, started);

    // hits one quantum apart
    const uint32_t writes_before = bench.settled(asl::kCntFltWrites);
    const int64_t q1 = quanta_at(bench.next_cycle()) + 1;
    first.clear();
    second.clear();
    keys.clear();
    for (int i = 0; i < flows; i++) {
      keys.push_back(bench.key_where(lane, [](uint32_t, uint32_t) { return true; }));
      first.push_back(first_cycle_of(q1 + i) + 3);
      second.push_back(first_cycle_of(q1 + i + 1) + 10);
      bench.send(first.back(), lane, keys.back());
      bench.send(second.back(), lane, keys.back());
    }
    bench.settle();
    const uint32_t writes = bench.settled(asl::kCntFltWrites) - writes_before;
    int hits_written = 0;
    for (int i = 0; i < flows; i++) {
      const Seen* one = bench.seen(first[i], lane);
      const Seen* two = bench.seen(second[i], lane);
      const std::string what = label + " flow " + std::to_string(i) + " one quantum later";
      bench.check(two && one && two->kind == asl::kKeep && two->uplink == one->uplink && two->trace.age == 1,
                  what + ": " + bench.text(two) + ", expected a hit at age 1 on uplink " +
                      std::to_string(one ? one->uplink : 0));
      if (two && two->trace.wrote) hits_written++;
    }
    printf("gap_rule %s: %d starts and %d hits one quantum later, FLT_WRITES +%u, %d hit writes in the model\n",
           label.c_str(), flows, flows, writes, hits_written);
    bench.check(writes == 2u * flows, label + ": FLT_WRITES +" + std::to_string(writes) + " over " +
                                          std::to_string(flows) + " starts and " + std::to_string(flows) +
                                          " hits one quantum later, expected +" + std::to_string(2 * flows));
  }
  return bench.finish();
}

// -------------------------------------------------------------- remap_drop
// Group 0 with member m on slots 32m to 32m+31 and uplink 0 down from the
// start, GAP 400. Lane 0 takes 40 new flows of bank 2 in 40 cycles whose
// slots lie on member 0, so each starts on its remap path, and the later
// installs are dropped. Uplink 6 falls five cycles after the last of them,
// and the same 40 flows follow from 60 cycles after the first. A flow whose
// first uplink stays up must keep it.
bool test_remap_drop(Env& env) {
  MarkBench bench(env, "remap_drop");
  const uint64_t up = ~1ull;
  if (!bench.open(400, true, up, by_macro())) return bench.finish();
  const int lane  = 0;
  const int flows = 40;
  const int fall  = 6;

  std::vector<Key> keys;
  for (int i = 0; i < flows; i++)
    keys.push_back(bench.key_where(lane, [](uint32_t a, uint32_t b) { return (a & 7) == 2 && ((b >> 5) & 7) == 0; }));
  const int64_t t = bench.next_cycle();
  const uint32_t drops_before = env.model().counter(asl::kCntWbDrop);
  for (int i = 0; i < flows; i++) bench.send(t + i, lane, keys[i]);
  for (int i = 0; i < flows; i++) bench.send(t + 60 + i, lane, keys[i]);
  bench.run_until(t + 45);
  env.uplink_up = up & ~(1ull << fall);
  bench.settle();
  env.uplink_up = up;

  int stayed = 0, moved = 0, moved_remap = 0, dropped = 0, dropped_moved = 0;
  for (int i = 0; i < flows; i++) {
    const Seen* one = bench.seen(t + i, lane);
    const Seen* two = bench.seen(t + 60 + i, lane);
    if (!one || !two) continue;
    const bool lost = env.model().write_dropped(t + i, lane);
    dropped += lost ? 1 : 0;
    bench.check(one->kind == asl::kRemap || one->kind == asl::kCong,
                "flow " + std::to_string(i) + " first packet: " + bench.text(one) + ", expected a start off uplink 0");
    if (one->uplink == fall) continue;
    stayed++;
    if (two->uplink == one->uplink) continue;
    moved++;
    moved_remap += two->kind == asl::kRemap ? 1 : 0;
    dropped_moved += lost ? 1 : 0;
    bench.check(false, "flow " + std::to_string(i) + " moved from uplink " + std::to_string(one->uplink) + " to " +
                           std::to_string(two->uplink) + " with its path up (first " + bench.text(one) + ", second " +
                           bench.text(two) + (lost ? ", first write dropped" : "") + ")");
  }
  const uint32_t drops = env.model().counter(asl::kCntWbDrop) - drops_before;
  printf("remap_drop: %d flows, WB_DROP +%u in the model, %d first writes dropped, %d flows whose first uplink "
         "stayed up, %d of them moved (%d of kind remap, %d after a dropped install)\n",
         flows, drops, dropped, stayed, moved, moved_remap, dropped_moved);
  bench.check(dropped > 0, "the model drops no install, so the plan missed its case");
  return bench.finish();
}

// -------------------------------------------------------------- mark_refresh
// GAP 400 and CONG_EN set. Flow X of bank 2 on slot member 7 starts on lane
// 0 and its install lands. From 40 cycles later lane 0 takes a new flow of
// bank 2 in every cycle, over the other rows of the bank in turn and then
// again with new keys, and X comes back in place of one of them every 100
// quanta, 24 times. The first 16 writes of the new flows fill the write
// buffer. Their rows, and 16 more, are not visited again, so every lookup
// of a new flow reads bank 2 and no new flow drains or refreshes those
// slots. X's hit writes are dropped until those slots expire, and a later
// one then takes an expired slot (section 5.10), so X must keep its first
// path as a hit every time, up to 2,400 quanta after its start.
bool test_mark_refresh(Env& env) {
  MarkBench bench(env, "mark_refresh");
  env.watchdog = 400000;
  if (!bench.open(400, true, ~0ull, in_turn(8))) return bench.finish();
  const int lane    = 0;
  const int member  = 7;
  const int returns = 24;
  const int every   = 2048;  // 100 quanta of 64 ns
  const int lead    = 40;
  const int parked  = 32;

  const Key x = bench.key_where(lane, [member](uint32_t a, uint32_t b) {
    return (a & 7) == 2 && static_cast<int>((b & 0xFF) % 8) == member;
  });
  const uint32_t x_row        = (bench.h0(x) & 0x3FFF) >> 3;
  const uint32_t drops_before = bench.settled(asl::kCntWbDrop);
  const int64_t t             = bench.next_cycle();
  const int64_t end           = t + static_cast<int64_t>(returns) * every + lead;

  // rows of the new flows, the first sweep over every row but X's and the
  // later ones without the parked rows
  std::vector<uint32_t> rows;
  for (uint32_t r = 0; r < asl::kBankRows; r++)
    if (r != x_row) rows.push_back(r);
  const std::vector<uint32_t> later(rows.begin() + parked, rows.end());
  std::vector<std::pair<int64_t, uint32_t>> visits;
  std::vector<size_t> need(asl::kBankRows, 0);
  size_t position = 0;
  bool first_sweep = true;
  for (int64_t c = t + lead; c <= end; c++) {
    if ((c - t) % every == 0) continue;
    const std::vector<uint32_t>& sweep = first_sweep ? rows : later;
    const uint32_t row = sweep[position];
    if (++position == sweep.size()) {
      position    = 0;
      first_sweep = false;
    }
    visits.push_back({c, row});
    need[row]++;
  }

  // a new key for every visit, with a tag of its own in its row
  std::vector<std::vector<Key>> pool(asl::kBankRows);
  std::set<uint32_t> taken;
  size_t missing = visits.size();
  while (missing > 0) {
    const Key key      = env.random_key();
    const uint32_t a   = bench.h0(key);
    const uint32_t row = (a & 0x3FFF) >> 3;
    if ((a & 7) != 2 || pool[row].size() >= need[row] || !taken.insert(a & 0x7FFFFFFF).second) continue;
    pool[row].push_back(key);
    missing--;
  }
  for (const auto& visit : visits) {
    bench.send(visit.first, lane, pool[visit.second].back());
    pool[visit.second].pop_back();
  }
  std::vector<int64_t> back;
  bench.send(t, lane, x);
  for (int j = 1; j <= returns; j++) {
    back.push_back(t + static_cast<int64_t>(j) * every);
    bench.send(back.back(), lane, x);
  }
  bench.settle();
  const uint32_t drops = bench.settled(asl::kCntWbDrop) - drops_before;

  // X's start
  const int64_t tx = quanta_at(t);
  const Seen* one  = bench.seen(t, lane);
  if (env.cong())
    bench.check(one && one->kind == asl::kCong,
                "X's first packet: " + bench.text(one) + ", expected the congestion choice");
  else
    bench.check(one && one->kind == asl::kHash && one->uplink == member,
                "X's first packet: " + bench.text(one) + ", expected its hash path on uplink " +
                    std::to_string(member));
  bench.check(one && one->trace.wrote && !env.model().write_dropped(t, lane),
              "X's install did not land in the model, so the plan missed its case");
  const int path = one ? one->uplink : -1;

  // X's returns
  int kept = 0, early_drops = 0, hit_drops = 0;
  int64_t first_lost = -1;
  for (int j = 1; j <= returns; j++) {
    const Seen* two    = bench.seen(back[j - 1], lane);
    const int64_t age  = quanta_at(back[j - 1]) - tx;
    const bool dropped = env.model().write_dropped(back[j - 1], lane);
    hit_drops += dropped ? 1 : 0;
    early_drops += (dropped && j <= 4) ? 1 : 0;
    bench.expect_quanta(two, tx + 100 * j, "X's return " + std::to_string(j));
    const bool ok = two && two->kind == asl::kKeep && two->uplink == path;
    kept += ok ? 1 : 0;
    if (!ok && first_lost < 0) first_lost = age;
    bench.check(ok, "X's return " + std::to_string(j) + " at age " + std::to_string(age) + ": " +
                        bench.text(two) + ", expected a hit on its first uplink " + std::to_string(path) +
                        (dropped ? " (its write dropped in the model)" : ""));
  }
  printf("mark_refresh: X first %s, %d of %d returns kept uplink %d as keep, first lost at age %lld, %d of X's "
         "hit writes dropped in the model, WB_DROP +%u\n",
         bench.text(one).c_str(), kept, returns, path, static_cast<long long>(first_lost), hit_drops, drops);
  bench.check(early_drops > 0, "the model drops none of X's hit writes before the slots expire, so the plan "
                               "missed its case");
  return bench.finish();
}

// -------------------------------------------------------------- mark_stale
// GAP 400 and CONG_EN set. Flow X at index 0 of lane 0 sends once and
// idles. From 10 quanta later lane 0 takes a new flow of bank 1 in every
// cycle at random rows, so writes are dropped, those of rows whose index
// bits [10:3] are 0 among them. X comes back during that traffic 1,300
// quanta after its packet. Those drops are of starts and collisions, which
// set no run (section 5.11), so the fallback judges X by G and GAP and X
// must start a flowlet on its hash path.
bool test_mark_stale(Env& env) {
  MarkBench bench(env, "mark_stale");
  env.watchdog = 400000;
  if (!bench.open(400, true, ~0ull, in_turn(8))) return bench.finish();
  const int lane = 0;

  const Key x         = bench.key_at(lane, 0);
  const int member    = static_cast<int>((bench.h1(x) & 0xFF) % 8);
  const int64_t first = bench.next_cycle();
  const int64_t tx    = quanta_at(first);
  const int64_t from  = first_cycle_of(tx + 10);
  const int64_t back  = first_cycle_of(tx + 1300) + 5;
  const int64_t end   = back + 200;
  bench.send(first, lane, x);

  // new flows of bank 1, no two with the same index and tag
  std::set<uint32_t> taken;
  std::vector<int64_t> aliases;
  for (int64_t c = from; c <= end; c++) {
    if (c == back) {
      bench.send(c, lane, x);
      continue;
    }
    const Key key = bench.key_where(
        lane, [&taken](uint32_t a, uint32_t) { return (a & 7) == 1 && taken.insert(a & 0x7FFFFFFF).second; }, true);
    if (((bench.h0(key) >> 3) & 0xFF) == 0) aliases.push_back(c);
    bench.send(c, lane, key);
  }
  bench.settle();

  const Seen* one = bench.seen(first, lane);
  const Seen* two = bench.seen(back, lane);
  bench.check(one && (one->kind == asl::kCong || one->kind == asl::kHash),
              "X's first packet: " + bench.text(one) + ", expected a start");
  bench.check(one && one->trace.wrote && !env.model().write_dropped(first, lane),
              "X's install did not land in the model, so the plan missed its case");

  // drops of X's mark bit, the first while X's entry was fresh
  int dropped = 0;
  int64_t first_drop = -1, last_drop = -1;
  for (int64_t c : aliases) {
    if (!env.model().write_dropped(c, lane)) continue;
    dropped++;
    if (first_drop < 0) first_drop = c;
    last_drop = c;
  }
  printf("mark_stale: %zu new flows on X's mark bit, %d of their writes dropped in the model, the first at X's "
         "age %lld and the last at %lld\n",
         aliases.size(), dropped, static_cast<long long>(first_drop < 0 ? -1 : quanta_at(first_drop) - tx),
         static_cast<long long>(last_drop < 0 ? -1 : quanta_at(last_drop) - tx));
  bench.check(dropped > 0 && quanta_at(first_drop) - tx < 400,
              "no write on X's mark bit dropped in the model while X's entry was fresh, so the plan missed its "
              "case");

  bench.expect_quanta(two, tx + 1300, "X's return");
  expect_fresh_start(bench, two, "X back at age 1300");
  bench.check(two && two->uplink == member, "X back at age 1300: " + bench.text(two) +
                                                ", expected its slot member, uplink " + std::to_string(member));
  printf("mark_stale: X first %s, back %s\n", bench.text(one).c_str(), bench.text(two).c_str());
  return bench.finish();
}

}  // namespace tb
