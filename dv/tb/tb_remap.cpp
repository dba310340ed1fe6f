// ============================================================================
// tb_remap.cpp : remap paths through member changes on an unsettled lane
// ============================================================================
#include "tb_remap.h"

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

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kLatency;

namespace {

// -------------------------------------------------------------- timebase
// CLK_PERIOD keeps its reset value and the quantum is 64 ns (section 5.6).
constexpr uint64_t kPeriod  = ASL_CLK_PERIOD_RESET;
constexpr int      kQuantum = 6;
constexpr int      kMembers = 8;

int64_t quanta_at(int64_t c) { return static_cast<int64_t>(((static_cast<uint64_t>(c) * kPeriod) >> 16) >> kQuantum); }

int64_t first_cycle_of(int64_t q) {
  int64_t c = std::max<int64_t>(0, static_cast<int64_t>((static_cast<uint64_t>(q) << (kQuantum + 16)) / kPeriod) - 2);
  while (quanta_at(c) < q) c++;
  return c;
}

const char* kind_name(int kind) {
  static const char* const names[] = {"keep", "cong", "hash", "remap", "nopath", "kind5", "kind6", "kind7"};
  return kind < 0 ? "missing" : names[kind & 7];
}

// member m on slots 32m to 32m+31
std::vector<uint8_t> by_macro() {
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = static_cast<uint8_t>(s / 32);
  return slots;
}

constexpr uint64_t kGroupMembers = (1ull << kMembers) - 1;

int slot_member(uint32_t h1) { return static_cast<int>((h1 >> 5) & 7); }

std::string uplinks(uint64_t vector) {
  std::string text;
  for (int m = 0; m < asl::kUplinks; m++)
    if ((vector >> m) & 1) text += (text.empty() ? "" : ",") + std::to_string(m);
  return "{" + text + "}";
}

// -------------------------------------------------------------- hash path
// Section 6.3 with every weight at its reset value of 1.
struct Path {
  int uplink = 0;
  int kind   = asl::kNoPath;
};

Path hash_path(uint32_t h1, uint64_t base, uint64_t standing, uint64_t live, uint64_t members) {
  const int s         = slot_member(h1);
  const uint64_t bm   = base & members;
  const uint64_t um   = standing & members;
  const uint64_t l    = live & members;
  if ((standing >> s) & 1) return Path{s, asl::kHash};
  if (!l) return Path{0, asl::kNoPath};

  int start = s;
  if (bm) {
    int k = static_cast<int>((h1 >> 16) % static_cast<uint32_t>(__builtin_popcountll(bm)));
    for (int m = 0; m < asl::kUplinks; m++)
      if (((bm >> m) & 1) && k-- == 0) {
        start = m;
        break;
      }
  }
  const uint64_t walk  = um ? um : l;
  const uint64_t above = walk & (~0ull << start);
  return Path{__builtin_ctzll(above ? above : walk), asl::kRemap};
}

// -------------------------------------------------------------- bench
// A decision as the design gave it and as the model gave it.
struct Seen {
  uint8_t uplink = 0;
  uint8_t kind   = 0;
  asl::DescTrace trace;
  Path view(bool model) const {
    return model ? Path{trace.result.uplink, trace.result.kind} : Path{uplink, kind};
  }
};

const char* const kViews[] = {"design", "model"};

class RemapBench {
 public:
  RemapBench(Env& e, const char* n) : env(e), name(n) {}

  Env& env;
  const char* name;
  uint8_t group = 0;
  std::set<uint32_t> used;
  int checks = 0;
  int failed = 0;

  void check(bool ok, const std::string& text) {
    checks++;
    if (ok) return;
    failed++;
    env.fail(std::string(name) + ": " + text);
  }

  // reset, group 0, CTRL, GAP, and the post-init window closed
  bool open(uint32_t gap, bool cong_en, uint64_t up) {
    env.reset(4);
    env.run_release();
    plan_.clear();
    seen_.clear();
    used.clear();
    last_planned_ = 0;
    if (!env.flowlet()) {
      check(false, "this test needs a flowlet build");
      return false;
    }
    env.uplink_up = up;
    env.program_group(group, by_macro());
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

  uint32_t h0(const Key& key) const { return asl::hash_h0(env.model().active_seed(0), key); }
  uint32_t h1(const Key& key) const { return asl::hash_h1(env.model().active_seed(1), key); }

  // a new flow of lane 0 at an unused index
  Key key_where(const std::function<bool(uint32_t, uint32_t)>& want) {
    for (int i = 0; i < (1 << 26); i++) {
      Key key            = env.random_key();
      const uint32_t a   = h0(key);
      const uint32_t idx = a & 0x3FFF;
      if (used.count(idx)) continue;
      if (!want(a, h1(key))) continue;
      used.insert(idx);
      return key;
    }
    check(false, "no key found for a required hash relation");
    return Key();
  }

  void send(int64_t c, int lane, const Key& key) {
    if (c <= env.cycle()) check(false, "packet planned in the past at cycle " + std::to_string(c));
    if (!plan_.emplace(std::make_pair(c, lane), key).second)
      check(false, "two packets planned on lane " + std::to_string(lane) + " in cycle " + std::to_string(c));
    last_planned_ = std::max(last_planned_, c);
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

  const Seen* seen(int64_t t, int lane = 0) {
    auto it = seen_.find({t, lane});
    if (it == seen_.end()) check(false, "no decision of the packet at t=" + std::to_string(t));
    return it == seen_.end() ? nullptr : &it->second;
  }

  std::string text(const Seen* one) const {
    if (!one) return "no decision";
    return "t=" + std::to_string(one->trace.t) + " design uplink " + std::to_string(one->uplink) + " kind " +
           kind_name(one->kind) + ", model uplink " + std::to_string(one->trace.result.uplink) + " kind " +
           kind_name(one->trace.result.kind) + (one->trace.covered ? "" : " uncovered") +
           (one->trace.marked ? " marked" : "") + (one->trace.fallback ? " fallback" : "");
  }

  int64_t next_cycle() const { return std::max(env.cycle(), last_planned_) + 20; }

  // a counter once its last event is old enough for every read to show it
  uint32_t settled_counter(int index) {
    while (env.cycle() - env.model().counter_event(index) <= 48) env.tick();
    return env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * index));
  }

  bool finish() {
    env.traffic     = nullptr;
    env.on_decision = nullptr;
    printf("%s: %d direct checks, %d failed\n", name, checks, failed);
    return env.finish(name);
  }

 private:
  std::map<std::pair<int64_t, int>, Key> plan_;
  std::map<std::pair<int64_t, int>, Seen> seen_;
  int64_t last_planned_ = 0;
};

// -------------------------------------------------------------- rounds
// One round is the 40 flows of lane 0 in 40 cycles, in the given order.
constexpr int kFlows = 40;

// Round 1 drops the writes at positions 16 to 27 and round 2, in reverse
// order, those at positions 8 to 11 and 20 to 23. Flows 28 to 31 therefore
// keep their round 1 install and lose their round 2 one.
constexpr int kLeadFirst = 28;

struct Round {
  int64_t start = 0;
  std::vector<int> order;
  std::vector<int64_t> cycle;  // per flow
  uint64_t snapshot = 0;       // S of every descriptor of the round
};

Round plan_round(int64_t start, bool reverse, uint64_t snapshot) {
  Round round;
  round.start    = start;
  round.snapshot = snapshot;
  round.cycle.resize(kFlows);
  for (int i = 0; i < kFlows; i++) round.order.push_back(reverse ? kFlows - 1 - i : i);
  for (int i = 0; i < kFlows; i++) round.cycle[round.order[i]] = start + i;
  return round;
}

void send_round(RemapBench& bench, const Round& round, const std::vector<Key>& keys) {
  for (int f = 0; f < kFlows; f++) bench.send(round.cycle[f], 0, keys[f]);
}

// Status steps of a variant: the snapshot of round r + 1 is applied ten
// cycles after the last descriptor of round r, past its snapshot.
struct Variant {
  const char* label;
  uint64_t initial;
  std::vector<uint64_t> later;  // snapshot of rounds 2, 3, ...
  int avoid_start = -1;         // a first path that no flow may take
  bool reverse_second = false;  // round 2 in reverse order
  int lead_start = -1;          // the first path of flows 28 to 35
};

struct Tally {
  int flows_up = 0;   // flows whose previous uplink is still up
  int moved    = 0;
  int to_back  = 0;   // moved to a member that came back up
  int kinds[8] = {};
  int dropped  = 0;   // previous writes dropped
};

// One variant of the return and fall cases. Every decision is checked in
// both views against the path that sections 5.11, 6.3 and 6.4 give.
void run_variant(RemapBench& bench, Env& env, const Variant& variant, uint32_t gap) {
  if (!bench.open(gap, false, variant.initial)) return;
  const std::string label = variant.label;
  const uint64_t drops_before = env.model().counter(asl::kCntWbDrop);

  std::vector<Key> keys;
  for (int i = 0; i < kFlows; i++)
    keys.push_back(bench.key_where([&variant, i](uint32_t a, uint32_t b) {
      if ((a & 7) != 2 || slot_member(b) != 0) return false;
      const Path first = hash_path(b, variant.initial, variant.initial, variant.initial, kGroupMembers);
      if (i >= kLeadFirst && i < kLeadFirst + 8 && variant.lead_start >= 0 && first.uplink != variant.lead_start)
        return false;
      return first.uplink != variant.avoid_start;
    }));

  // rounds 60 cycles apart
  std::vector<Round> rounds;
  int64_t start = bench.next_cycle();
  rounds.push_back(plan_round(start, false, variant.initial));
  for (size_t r = 0; r < variant.later.size(); r++) {
    start += 60;
    rounds.push_back(plan_round(start, r == 0 && variant.reverse_second, variant.later[r]));
  }
  for (const Round& round : rounds) send_round(bench, round, keys);
  for (size_t r = 1; r < rounds.size(); r++) {
    bench.run_until(rounds[r - 1].start + kFlows + 10);
    env.uplink_up = rounds[r].snapshot;
  }
  bench.settle();

  // round 1: settled, so the hash path follows the snapshot
  uint64_t standing = variant.initial;
  for (int f = 0; f < kFlows; f++) {
    const Seen* one = bench.seen(rounds[0].cycle[f]);
    if (!one) continue;
    const uint32_t h1 = bench.h1(keys[f]);
    const Path want   = hash_path(h1, variant.initial, variant.initial, variant.initial, kGroupMembers);
    for (int v = 0; v < 2; v++) {
      const Path got = one->view(v == 1);
      bench.check(got.kind == asl::kRemap && got.uplink == want.uplink,
                  label + " round 1 flow " + std::to_string(f) + " " + kViews[v] + ": " + bench.text(one) +
                      ", expected remap on uplink " + std::to_string(want.uplink));
    }
  }

  // later rounds: the lane is not settled, so B is the first snapshot and U
  // the uplinks up in every snapshot since
  for (size_t r = 1; r < rounds.size(); r++) {
    standing &= rounds[r].snapshot;
    const uint64_t live = rounds[r].snapshot;
    const uint64_t came_back = live & ~standing;
    Tally tally[2];
    for (int f = 0; f < kFlows; f++) {
      const Seen* before = bench.seen(rounds[r - 1].cycle[f]);
      const Seen* now    = bench.seen(rounds[r].cycle[f]);
      if (!before || !now) continue;
      const bool lost   = env.model().write_dropped(rounds[r - 1].cycle[f], 0);
      const uint32_t h1 = bench.h1(keys[f]);
      const Path path   = hash_path(h1, variant.initial, standing, live, kGroupMembers);
      bench.check(!now->trace.settled, label + " round " + std::to_string(r + 1) + " flow " + std::to_string(f) +
                                           ": " + bench.text(now) + ", the model has the lane settled, so the plan "
                                           "missed its case");
      for (int v = 0; v < 2; v++) {
        Tally& t          = tally[v];
        const Path prev   = before->view(v == 1);
        const Path got    = now->view(v == 1);
        const bool prev_up = (live >> prev.uplink) & 1;
        const std::string what = label + " round " + std::to_string(r + 1) + " flow " + std::to_string(f) + " " +
                                 kViews[v] + " (previous uplink " + std::to_string(prev.uplink) +
                                 (lost ? ", previous write dropped" : "") + ")";
        t.kinds[got.kind & 7]++;
        t.dropped += lost ? 1 : 0;
        bench.check(!((came_back >> got.uplink) & 1) || got.kind == asl::kKeep,
                    what + ": " + bench.text(now) + ", took uplink " + std::to_string(got.uplink) +
                        " that came back up while the lane is not settled");
        if (prev_up) {
          t.flows_up++;
          if (got.uplink != prev.uplink) {
            t.moved++;
            t.to_back += (came_back >> got.uplink) & 1;
          }
          bench.check(got.uplink == prev.uplink && (got.kind == asl::kKeep || got.kind == asl::kRemap),
                      what + ": " + bench.text(now) + ", expected to keep uplink " + std::to_string(prev.uplink) +
                          " as keep or remap");
          bench.check(got.kind == asl::kKeep || got.uplink == path.uplink,
                      what + ": " + bench.text(now) + ", hash path from B " + uplinks(variant.initial) + " U " +
                          uplinks(standing) + " is uplink " + std::to_string(path.uplink));
        } else {
          bench.check(got.kind == path.kind && got.uplink == path.uplink,
                      what + ": " + bench.text(now) + ", its uplink is down and the hash path from B " +
                          uplinks(variant.initial) + " U " + uplinks(standing) + " is " + kind_name(path.kind) +
                          " on uplink " + std::to_string(path.uplink));
        }
      }
    }
    for (int v = 0; v < 2; v++) {
      const Tally& t = tally[v];
      printf("%s: %s round %zu %s, status %s: %d previous writes dropped, %d flows with the previous uplink up, "
             "%d moved (%d to a member that came back), kinds keep %d hash %d remap %d nopath %d\n",
             bench.name, label.c_str(), r + 1, kViews[v], uplinks(live & kGroupMembers).c_str(), t.dropped,
             t.flows_up, t.moved, t.to_back, t.kinds[asl::kKeep], t.kinds[asl::kHash], t.kinds[asl::kRemap],
             t.kinds[asl::kNoPath]);
    }
    bench.check(tally[1].dropped > 0, label + " round " + std::to_string(r) +
                                          ": the model drops no write of the round, so the plan missed its case");
  }
  for (size_t r = 0; r < rounds.size(); r++) {
    std::string positions;
    for (int i = 0; i < kFlows; i++)
      if (env.model().write_dropped(rounds[r].start + i, 0)) positions += " " + std::to_string(i);
    printf("%s: %s round %zu writes dropped at positions%s\n", bench.name, label.c_str(), r + 1, positions.c_str());
  }

  // the lead flows kept round 1 and lost round 2
  if (variant.lead_start >= 0) {
    int stale = 0;
    for (int f = kLeadFirst; f < kLeadFirst + 8; f++)
      stale += !env.model().write_dropped(rounds[0].cycle[f], 0) && env.model().write_dropped(rounds[1].cycle[f], 0);
    printf("%s: %s, %d of the 8 flows first on uplink %d kept their round 1 install and lost their round 2 one\n",
           bench.name, label.c_str(), stale, variant.lead_start);
    bench.check(stale > 0, label + ": no flow kept its round 1 install and lost its round 2 one in the model, so the "
                                   "plan missed its case");
  }
  const uint32_t drops = env.model().counter(asl::kCntWbDrop) - drops_before;
  printf("%s: %s WB_DROP +%u in the model\n", bench.name, label.c_str(), drops);
  env.uplink_up = ~0ull;
}

}  // namespace

// -------------------------------------------------------------- remap_return
// Group 0 with member m on slots 32m to 32m+31, GAP 400 and CONG_EN clear.
// Lane 0 takes 40 new flows of bank 2 whose slot member is uplink 0, one a
// cycle, so each starts on its remap path and the later installs are
// dropped. Ten cycles after the round the status changes and the same 40
// flows follow. In each variant a flow whose uplink is still up must keep
// it, and no flow may take an uplink that came back up.
bool test_remap_return(Env& env) {
  RemapBench bench(env, "remap_return");
  env.watchdog = 400000;
  const uint64_t up = ~1ull;
  const std::vector<Variant> variants = {
      {"slot member returns", up, {~0ull}, -1, false},
      {"member off every path returns", up & ~(1ull << 5), {up}, -1, false},
      {"member off every path falls", up, {up & ~(1ull << 7)}, 7, false},
      {"member on a path falls and returns", up, {up & ~(1ull << 3), up}, -1, false},
  };
  for (const Variant& variant : variants) run_variant(bench, env, variant, 400);
  return bench.finish();
}

// -------------------------------------------------------------- remap_back
// As the last case of remap_return, with flows 28 to 35 on uplink 3 and
// the second round in reverse order: those flows install uplink 3 in round
// 1 and send early in round 2, where their move to uplink 4 is dropped,
// and uplink 3 returns before round 3. Each flow must keep its round 2
// uplink in round 3 (sections 5.5 and 5.11).
bool test_remap_back(Env& env) {
  RemapBench bench(env, "remap_back");
  env.watchdog = 200000;
  const uint64_t up = ~1ull;
  run_variant(bench, env, {"member on a path falls and returns", up, {up & ~(1ull << 3), up}, -1, true, 3}, 400);
  return bench.finish();
}

// -------------------------------------------------------------- remap_settle
// The slot member return of remap_return, then lane 0 idles. The last drop
// of cycle d marks its index until the second roll-over after d, in cycle
// r2, so the lane is settled from cycle r2 + 9, and the first descriptor
// to take B and U of a settled cycle is the one of cycle r2 + 2. New flows
// whose slot member is uplink 0 are sent every two cycles around it: they
// take their remap path before and kind hash on uplink 0 from then on.
bool test_remap_settle(Env& env) {
  RemapBench bench(env, "remap_settle");
  env.watchdog = 300000;
  const uint32_t gap = 400;
  const uint64_t up  = ~1ull;
  const Variant variant{"slot member returns", up, {~0ull}, -1, false};
  run_variant(bench, env, variant, gap);

  // last drop of lane 0, from the model's write buffer
  int64_t last_drop = -1;
  for (int64_t t = 0; t <= env.cycle() - kLatency; t++)
    if (env.model().write_dropped(t, 0)) last_drop = t + kLatency;
  bench.check(last_drop > 0, "the model drops no write, so the plan missed its case");

  // roll-overs, by section 5.11 with GAP constant since the window closed:
  // the test holds in the first cycle of quantum R + GAP + 1, the roll-over
  // follows in the next cycle and takes that cycle's timestamp as R
  const int64_t now_q = quanta_at(env.cycle());
  int64_t rolled      = now_q - ((now_q - env.model().mark_rollover(0)) & 0xFFF);
  while (first_cycle_of(rolled) + 1 > last_drop) rolled -= gap + 1;
  const int64_t r1 = first_cycle_of(rolled + gap + 1) + 1;
  const int64_t r2 = first_cycle_of(rolled + 2 * (gap + 1)) + 1;
  const int64_t first_hash = r2 + 2;
  printf("remap_settle: last drop in cycle %lld, roll-overs in cycles %lld and %lld, settled from cycle %lld, "
         "first descriptor on the settled vectors %lld\n",
         static_cast<long long>(last_drop), static_cast<long long>(r1), static_cast<long long>(r2),
         static_cast<long long>(r2 + 9), static_cast<long long>(first_hash));
  // probes every two cycles from r2 - 40 to r2 + 40
  std::vector<std::pair<int64_t, Key>> probes;
  for (int64_t t = first_hash - 40; t <= first_hash + 40; t += 2)
    probes.push_back({t, bench.key_where([](uint32_t, uint32_t b) { return slot_member(b) == 0; })});
  for (const auto& probe : probes) bench.send(probe.first, 0, probe.second);

  // the model's roll-over timestamp at r1 + 1 and r2 + 1
  bench.run_until(r1 + 1);
  const uint32_t seen_r1 = env.model().mark_rollover(0);
  bench.run_until(r2 + 1);
  const uint32_t seen_r2 = env.model().mark_rollover(0);
  bench.check(seen_r1 == static_cast<uint32_t>(quanta_at(r1 - 1) & 0xFFF) &&
                  seen_r2 == static_cast<uint32_t>(quanta_at(r2 - 1) & 0xFFF),
              "model roll-over timestamps " + std::to_string(seen_r1) + " and " + std::to_string(seen_r2) +
                  ", planned " + std::to_string(quanta_at(r1 - 1) & 0xFFF) + " and " +
                  std::to_string(quanta_at(r2 - 1) & 0xFFF));
  bench.settle();

  int before_remap = 0, after_hash = 0;
  for (const auto& probe : probes) {
    const Seen* one = bench.seen(probe.first);
    if (!one) continue;
    const uint32_t h1   = bench.h1(probe.second);
    const bool settled  = probe.first >= first_hash;
    const Path want     = settled ? Path{0, asl::kHash} : hash_path(h1, up, up, ~0ull, kGroupMembers);
    bench.check(one->trace.covered, "probe " + bench.text(one) + " is not covered, so the plan missed its case");
    bench.check(one->trace.settled == settled, "probe " + bench.text(one) + ": the model has the lane " +
                                                   (one->trace.settled ? "settled" : "not settled") + " in cycle " +
                                                   std::to_string(probe.first + 7) + ", planned " +
                                                   (settled ? "settled" : "not settled"));
    for (int v = 0; v < 2; v++) {
      const Path got = one->view(v == 1);
      if (v == 0 && got.kind == want.kind && got.uplink == want.uplink) (settled ? after_hash : before_remap)++;
      bench.check(got.kind == want.kind && got.uplink == want.uplink,
                  std::string("probe ") + kViews[v] + " " + bench.text(one) + ", expected " + kind_name(want.kind) +
                      " on uplink " + std::to_string(want.uplink) + (settled ? " on the settled lane" : " before the lane settles"));
    }
  }
  printf("remap_settle: %zu probes, %d before cycle %lld on their remap path, %d from it on uplink 0 kind hash\n",
         probes.size(), before_remap, static_cast<long long>(first_hash), after_hash);
  return bench.finish();
}

// -------------------------------------------------------------- remap_flap
// GAP 40 and CONG_EN set. Lane 0 runs in periods of 4,000 cycles: 2,200
// crowded cycles of back-to-back bursts on bank 2 or bank 5 with lighter
// spells between, then a light spell long enough for the marks to expire,
// so the lane settles again. The other lanes carry light traffic. Uplinks
// 0 to 5 of group 0 fall and come back at random, about five changes in a
// thousand cycles, while 6 and 7 stay up so that U never loses every
// member, the one case of section 5.11 that moves a flow and that the
// reorder check does not excuse.
bool test_remap_flap(Env& env) {
  RemapBench bench(env, "remap_flap");
  env.watchdog       = 200000;
  const uint32_t gap = 40;
  const int64_t span = 40000;
  if (!bench.open(gap, true, ~0ull)) return bench.finish();
  bench.check(env.model().gap() == gap, "GAP is " + std::to_string(env.model().gap()));

  // traffic
  constexpr int kPool      = 48;
  constexpr int kCrowd     = 2200;
  constexpr int kPeriod    = 4000;
  const int banks[2]       = {2, 5};
  std::array<std::vector<Key>, 2> crowd;
  std::array<std::vector<Key>, kLanes> light;
  std::vector<uint64_t> snapshots;
  std::vector<int64_t> changes;
  std::array<std::vector<int64_t>, kMembers> falls;
  const int64_t begin = env.cycle() + 1;
  const int64_t end   = begin + span;
  int64_t burst_left = 0, rest_left = 0;
  int burst_bank = 0;
  int new_flows = 0, status_changes = 0;
  const uint32_t seed0 = env.model().active_seed(0);

  auto pool_key = [&env](std::vector<Key>& pool, double fresh, const std::function<Key()>& make, int& count) {
    if (pool.size() < 4 || env.chance(fresh)) {
      const Key key = make();
      count++;
      if (pool.size() < kPool)
        pool.push_back(key);
      else
        pool[env.rand_below(kPool)] = key;
      return key;
    }
    return pool[env.rand_below(static_cast<uint32_t>(pool.size()))];
  };

  env.traffic = [&](Env& e, CycleIn& in) {
    const int64_t c = e.cycle();
    if (c < begin) return;
    if (c < end && e.chance(0.005)) {
      const int m = static_cast<int>(e.rand_below(6));
      if ((e.uplink_up >> m) & 1) falls[m].push_back(c);
      e.uplink_up ^= 1ull << m;
      status_changes++;
    }
    in.uplink_up = e.uplink_up;
    if (snapshots.empty() || snapshots.back() != e.uplink_up) changes.push_back(c);
    snapshots.resize(static_cast<size_t>(c - begin + 1), e.uplink_up);
    if (c >= end) return;

    // lane 0
    const int64_t phase = (c - begin) % kPeriod;
    double rate = 0.05;
    int bank    = static_cast<int>(e.rand_below(2));
    if (phase < kCrowd) {
      if (burst_left == 0 && rest_left == 0) {
        burst_left = 30 + e.rand_below(50);
        rest_left  = 20 + e.rand_below(80);
        burst_bank = static_cast<int>(e.rand_below(2));
      }
      if (burst_left > 0) {
        burst_left--;
        rate = 1.0;
        bank = burst_bank;
      } else {
        rest_left--;
        rate = 0.3;
      }
    }
    if (e.chance(rate)) {
      const int b = banks[bank];
      const Key key = pool_key(crowd[bank], 0.25, [&e, b, seed0]() {
        for (;;) {
          const Key k = e.random_key();
          if ((asl::hash_h0(seed0, k) & 7) == static_cast<uint32_t>(b)) return k;
        }
      }, new_flows);
      asl::DescIn& desc = in.desc[0];
      desc.valid = true;
      desc.key   = key;
      desc.group = 0;
      desc.leaf  = static_cast<uint16_t>(e.rand_below(asl::kLeaves));
      desc.len   = static_cast<uint16_t>(64 + e.rand_below(1400));
    }

    // other lanes
    for (int lane = 1; lane < kLanes; lane++) {
      if (!e.chance(0.08)) continue;
      const Key key = pool_key(light[lane], 0.2, [&e]() { return e.random_key(); }, new_flows);
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = key;
      desc.group = 0;
      desc.leaf  = static_cast<uint16_t>(e.rand_below(asl::kLeaves));
      desc.len   = static_cast<uint16_t>(64 + e.rand_below(1400));
    }
  };

  // decisions of lane 0
  struct Last {
    int64_t t;
    uint8_t uplink;
    uint8_t kind;
  };
  std::map<FlowKey, Last> last;
  int64_t decisions = 0, remaps = 0, unsettled_remaps = 0, model_unsettled = 0, drop_pairs = 0, remap_drop_pairs = 0;
  int64_t kept = 0, moved = 0, moved_keep = 0, slot_returns = 0;
  auto snapshot_at = [&](int64_t c) { return c < begin ? ~0ull : snapshots[static_cast<size_t>(c - begin)]; };
  auto changed_between = [&](int64_t from, int64_t to) {
    auto it = std::upper_bound(changes.begin(), changes.end(), from);
    return it != changes.end() && *it <= to;
  };
  auto fell_between = [&](int m, int64_t from, int64_t to) {
    if (m >= kMembers) return false;
    auto it = std::lower_bound(falls[m].begin(), falls[m].end(), from);
    return it != falls[m].end() && *it <= to;
  };

  env.on_decision = [&](Env& e, int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
    if (lane != 0) return;
    decisions++;
    if (kind == asl::kRemap) {
      remaps++;
      if ((trace.snap >> trace.slot_member) & 1) unsettled_remaps++;
      if (!trace.settled) model_unsettled++;
    }
    const FlowKey flow{0, trace.key};
    auto found = last.find(flow);
    if (found != last.end()) {
      const Last& prev = found->second;
      const int64_t apart_ns = (trace.t - prev.t) * 3125 / 1000;
      const bool within      = apart_ns + 64 < static_cast<int64_t>(trace.gap) * 64;
      const bool usable      = prev.kind != asl::kNoPath && kind != asl::kNoPath;
      const bool path_up     = ((snapshot_at(trace.t + 7) >> prev.uplink) & 1) &&
                           !fell_between(prev.uplink, prev.t + 7, trace.t + 7);
      // A slot member that fell and came back is not standing until the
      // lane settles, so its flows take the remap path (section 6.4).
      if (usable && prev.kind == asl::kHash && kind == asl::kRemap &&
          ((snapshot_at(trace.t + 7) >> prev.uplink) & 1)) {
        slot_returns++;
        bench.check(fell_between(prev.uplink, prev.t + 7, trace.t + 7),
                    "flow left its slot member " + std::to_string(prev.uplink) +
                        " for a remap path with the member up throughout | " + asl::describe(trace));
      }
      if (usable && within && path_up && e.model().write_dropped(prev.t, 0) &&
          changed_between(prev.t + 7, trace.t + 7)) {
        drop_pairs++;
        remap_drop_pairs += prev.kind == asl::kRemap ? 1 : 0;
        if (uplink == prev.uplink) {
          kept++;
        } else {
          moved++;
          moved_keep += kind == asl::kKeep ? 1 : 0;
          bench.check(false, "flow moved from uplink " + std::to_string(prev.uplink) + " kind " +
                                 kind_name(prev.kind) + " (t=" + std::to_string(prev.t) +
                                 ", write dropped) to uplink " + std::to_string(uplink) + " kind " + kind_name(kind) +
                                 " across a status change with its path up | " + asl::describe(trace));
        }
      }
    }
    last[flow] = Last{trace.t, uplink, kind};
  };

  const uint32_t drops_before = env.model().counter(asl::kCntWbDrop);
  bench.run_until(end + kLatency + 48);
  const uint32_t drops = env.model().counter(asl::kCntWbDrop) - drops_before;
  env.traffic     = nullptr;
  env.on_decision = nullptr;

  printf("remap_flap: %lld cycles, %d new flows, %d status changes, lane 0 %lld decisions, %lld remap of which "
         "%lld with the slot member up (unsettled remap), WB_DROP +%u in the model\n",
         static_cast<long long>(span), new_flows, status_changes, static_cast<long long>(decisions),
         static_cast<long long>(remaps), static_cast<long long>(unsettled_remaps), drops);
  printf("remap_flap: %lld packets inside the gap after a dropped write of their flow and across a status change "
         "with the path up (%lld after a remap), %lld kept the path, %lld moved (%lld of them kind keep)\n",
         static_cast<long long>(drop_pairs), static_cast<long long>(remap_drop_pairs), static_cast<long long>(kept),
         static_cast<long long>(moved), static_cast<long long>(moved_keep));
  printf("remap_flap: %lld remap decisions of lane 0 on an unsettled lane in the model\n",
         static_cast<long long>(model_unsettled));
  printf("remap_flap: %lld packets left their slot member for a remap path after it fell and came back\n",
         static_cast<long long>(slot_returns));
  bench.check(drops > 0, "the model drops no write, so the plan missed its case");
  bench.check(remap_drop_pairs >= 20, "only " + std::to_string(remap_drop_pairs) +
                                          " remap flows crossed a status change after a dropped write, so the plan "
                                          "missed its case");
  bench.check(unsettled_remaps > 0, "no remap decision with its slot member up, so no lane was left unsettled");
  return bench.finish();
}

// -------------------------------------------------------------- remap_weight
// Group 0 with member m on slots 32m to 32m+31, uplink 0 down from the
// start, GAP 400 and CONG_EN set. Lane 0 takes 40 new flows of bank 2 whose
// slot member is uplink 0, one a cycle, and the later installs are dropped.
// WEIGHT0 then gives uplink 6 a weight of 4 while the lane is unsettled, and
// the same 40 flows follow in the same order. The remap start takes the
// base weights of the last settled cycle (section 6.5), so every flow must
// keep its uplink.
bool test_remap_weight(Env& env) {
  RemapBench bench(env, "remap_weight");
  env.watchdog          = 200000;
  const uint64_t up     = ~1ull;
  const uint32_t weight = 0x14111111;
  if (!bench.open(400, true, up)) return bench.finish();

  std::vector<Key> keys;
  for (int i = 0; i < kFlows; i++)
    keys.push_back(bench.key_where([](uint32_t a, uint32_t b) { return (a & 7) == 2 && slot_member(b) == 0; }));
  const uint32_t drops_before = bench.settled_counter(asl::kCntWbDrop);
  const int64_t t    = bench.next_cycle();
  const Round first  = plan_round(t, false, up);
  const Round second = plan_round(t + 62, false, up);
  send_round(bench, first, keys);
  send_round(bench, second, keys);

  // WEIGHT0 between the weight vectors of the two visits
  bench.run_until(t + 45);
  env.apb_write(reg::kWeight0, weight);
  const int64_t weighted = env.cycle();
  bench.check(weighted > first.cycle[kFlows - 1] + asl::kWeightCycle && weighted <= second.start + asl::kWeightCycle,
              "WEIGHT0 holds its new value from cycle " + std::to_string(weighted) + ", outside cycles " +
                  std::to_string(first.cycle[kFlows - 1] + asl::kWeightCycle + 1) + " to " +
                  std::to_string(second.start + asl::kWeightCycle) + ", so the plan missed its case");
  bench.settle();
  const uint32_t drops = bench.settled_counter(asl::kCntWbDrop) - drops_before;
  bench.check(drops > 0, "WB_DROP +0 over both visits, expected dropped installs");

  int moved = 0, lost = 0, lost_moved = 0, unsettled = 0;
  int kinds[8] = {};
  for (int f = 0; f < kFlows; f++) {
    const Seen* one = bench.seen(first.cycle[f]);
    const Seen* two = bench.seen(second.cycle[f]);
    if (!one || !two) continue;
    const Path want    = hash_path(bench.h1(keys[f]), up, up, up, kGroupMembers);
    const bool dropped = env.model().write_dropped(first.cycle[f], 0);
    const std::string what = "flow " + std::to_string(f);
    lost += dropped ? 1 : 0;
    unsettled += two->trace.settled ? 0 : 1;
    const bool cong_ok = env.cong() && one->kind == asl::kCong && (((up & kGroupMembers) >> one->uplink) & 1);
    bench.check((one->kind == asl::kRemap && one->uplink == want.uplink) || cong_ok,
                what + " first packet: " + bench.text(one) + ", expected remap on uplink " +
                    std::to_string(want.uplink) + (env.cong() ? " or a congestion choice of a live member" : ""));
    kinds[two->kind & 7]++;
    if (two->uplink != one->uplink) {
      moved++;
      lost_moved += dropped ? 1 : 0;
    }
    bench.check(two->uplink == one->uplink && (two->kind == asl::kKeep || two->kind == asl::kRemap),
                what + " after the WEIGHT write: " + bench.text(two) + ", expected to keep uplink " +
                    std::to_string(one->uplink) + " as keep or remap" +
                    (dropped ? " (its install was dropped in the model)" : ""));
  }
  printf("remap_weight: WEIGHT0 %s from cycle %lld, WB_DROP +%u, %d of %d installs dropped in the model, "
         "%d flows moved (%d after a dropped install), kinds after the write keep %d remap %d hash %d cong %d\n",
         hex(weight).c_str(), static_cast<long long>(weighted), drops, lost, kFlows, moved, lost_moved,
         kinds[asl::kKeep], kinds[asl::kRemap], kinds[asl::kHash], kinds[asl::kCong]);
  bench.check(lost > 0, "the model drops no install of the 40 flows, so the plan missed its case");
  bench.check(unsettled == kFlows, std::to_string(kFlows - unsettled) +
                                       " packets after the write on a settled lane in the model, so the plan missed "
                                       "its case");
  return bench.finish();
}

// -------------------------------------------------------------- remap_reserve
// Group 0 as in remap_weight, GAP 400 and CONG_EN set, with only uplinks 0
// and 1 of its members up while the lane settles. 40 new flows of bank 2
// leave lane 0 unsettled with B and U of {0, 1}. Uplinks 4 and 6 rise, then
// 0 and 1 fall, so U holds no member, and 40 new flows of bank 2 on slot
// member 0 take the reserve {4, 6} as standing set and remap to uplink 4.
// Uplink 2 rises and the same 40 flows come again. The reserve closed at
// its first use (section 6.4), so every flow must keep uplink 4.
bool test_remap_reserve(Env& env) {
  RemapBench bench(env, "remap_reserve");
  env.watchdog      = 200000;
  const uint64_t up = ~(kGroupMembers & ~3ull);
  const int target  = 4;
  const int other   = 6;
  const int late    = 2;
  if (!bench.open(400, true, up)) return bench.finish();

  std::vector<Key> unsettle, keys;
  for (int i = 0; i < kFlows; i++)
    unsettle.push_back(bench.key_where([](uint32_t a, uint32_t) { return (a & 7) == 2; }));
  for (int i = 0; i < kFlows; i++)
    keys.push_back(bench.key_where([](uint32_t a, uint32_t b) { return (a & 7) == 2 && slot_member(b) == 0; }));
  const int64_t t      = bench.next_cycle();
  const Round early    = plan_round(t, false, up);
  const Round stranded = plan_round(t + 100, false, up);
  const Round again    = plan_round(t + 180, false, up);
  send_round(bench, early, unsettle);
  send_round(bench, stranded, keys);
  send_round(bench, again, keys);

  // status steps
  bench.run_until(t + 60);
  env.uplink_up |= (1ull << target) | (1ull << other);
  bench.run_until(t + 80);
  env.uplink_up &= ~3ull;
  bench.run_until(t + 160);
  env.uplink_up |= 1ull << late;
  bench.settle();
  env.uplink_up = ~0ull;

  int unsettling = 0;
  for (int f = 0; f < kFlows; f++) unsettling += env.model().write_dropped(early.cycle[f], 0) ? 1 : 0;

  int remapped = 0, chosen = 0, lost = 0, unsettled = 0, moved = 0, moved_late = 0;
  int kinds[8] = {};
  for (int f = 0; f < kFlows; f++) {
    const Seen* one = bench.seen(stranded.cycle[f]);
    const Seen* two = bench.seen(again.cycle[f]);
    if (!one || !two) continue;
    const bool dropped = env.model().write_dropped(stranded.cycle[f], 0);
    const std::string what = "flow " + std::to_string(f);
    lost += dropped ? 1 : 0;
    unsettled += one->trace.settled ? 0 : 1;
    const bool remap_ok = one->kind == asl::kRemap && one->uplink == target;
    const bool cong_ok  = env.cong() && one->kind == asl::kCong && (one->uplink == target || one->uplink == other);
    remapped += remap_ok ? 1 : 0;
    chosen += cong_ok ? 1 : 0;
    bench.check(remap_ok || cong_ok, what + " with no standing member: " + bench.text(one) +
                                         ", expected remap on uplink " + std::to_string(target) +
                                         (env.cong() ? " or a congestion choice of uplink 4 or 6" : ""));
    kinds[two->kind & 7]++;
    if (two->uplink != one->uplink) {
      moved++;
      moved_late += two->uplink == late ? 1 : 0;
    }
    bench.check(two->uplink == one->uplink && (two->kind == asl::kKeep || two->kind == asl::kRemap),
                what + " after uplink 2 rose: " + bench.text(two) + ", expected to keep uplink " +
                    std::to_string(one->uplink) + " as keep or remap" +
                    (dropped ? " (its install was dropped in the model)" : ""));
  }
  printf("remap_reserve: %d of %d writes of the first flows dropped in the model; with no standing member %d remap "
         "on uplink %d, %d congestion choices, %d installs dropped in the model; after uplink %d rose %d moved "
         "(%d to uplink %d), kinds keep %d remap %d hash %d cong %d\n",
         unsettling, kFlows, remapped, target, chosen, lost, late, moved, moved_late, late, kinds[asl::kKeep],
         kinds[asl::kRemap], kinds[asl::kHash], kinds[asl::kCong]);
  bench.check(unsettling > 0, "the model drops no write of the first 40 flows, so the plan missed its case");
  bench.check(lost > 0, "the model drops no install of the flows without a standing member, so the plan "
                        "missed its case");
  bench.check(unsettled == kFlows, std::to_string(kFlows - unsettled) +
                                       " packets without a standing member on a settled lane in the model, so "
                                       "the plan missed its case");
  return bench.finish();
}

}  // namespace tb
