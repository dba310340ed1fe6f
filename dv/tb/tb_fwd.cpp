// ============================================================================
// tb_fwd.cpp : back-to-back packets of one flow in one lane
// ============================================================================
#include "tb_fwd.h"

#include <zlib.h>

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
using asl::kLatency;

namespace {

// -------------------------------------------------------------- timebase
// CLK_PERIOD, QUANTUM and GAP keep their reset values.
constexpr uint64_t kPeriod  = ASL_CLK_PERIOD_RESET;
constexpr int      kQuantum = ASL_QUANTUM_MIN;
constexpr int64_t  kGap     = ASL_GAP_RESET;

int64_t quanta_at(int64_t cycle) { return static_cast<int64_t>(((static_cast<uint64_t>(cycle) * kPeriod) >> 16) >> kQuantum); }

// -------------------------------------------------------------- hashes
// H0 over the key bytes from key[127:120] down, with zlib's crc32
uint32_t flow_h0(uint32_t seed, const Key& key) {
  unsigned char bytes[16];
  for (int i = 0; i < 16; i++) {
    int low  = 120 - 8 * i;
    bytes[i] = static_cast<unsigned char>(key.word[low / 32] >> (low % 32));
  }
  return static_cast<uint32_t>(crc32(seed, bytes, 16));
}

uint32_t index_of(uint32_t h0) { return h0 & 0x3FFF; }
uint32_t tag_of(uint32_t h0) { return (h0 >> 14) & 0x1FFFF; }

// -------------------------------------------------------------- cases
// The first packet of a case is classified as below, and every later packet
// of the flow is classified against the entry that the one before it left.
enum FirstClass : int {
  kFirstStart = 0,  // empty entry, the next packet hits the installed path
  kFirstHit,        // hit exactly G quanta after the priming packet, the next one is G + 1 after it
  kFirstCollision,  // a second flow with the same index and another tag
  kFirstDown,       // hit on a path that is down, so a start on the other member
  kFirstSwap,       // as kFirstDown, and the new path is down for the next packet
  kFirstCount,
};

const char* first_name(int first) {
  static const char* const names[] = {"start", "hit", "collision", "path down", "path down twice"};
  return names[first];
}

const char* class_name(int cls) {
  static const char* const names[] = {"untracked", "hit", "start", "collision"};
  return names[cls & 3];
}

struct Case {
  int first   = kFirstStart;
  int spacing = 1;
  int packets = 2;
  int lane    = 0;
  Key key;                  // the flow under test
  Key owner;                // the priming flow, the same flow except for a collision
  bool primed  = false;
  int64_t prime = -1;       // cycle of the priming packet
  int64_t start = 0;        // cycle of the first packet under test
};

struct Result {
  bool seen      = false;
  uint8_t cls    = asl::kClassNone;
  uint8_t uplink = 0;
  uint8_t kind   = 0;
  int64_t tq     = 0;
  bool dependent = false;
};

}  // namespace

// -------------------------------------------------------------- spacing test
bool test_fwd_spacing(Env& env) {
  const char* name = "fwd_spacing";
  env.reset(4);
  env.run_release();
  if (!env.flowlet()) {
    env.fail(std::string(name) + ": this test needs a flowlet build");
    return env.finish(name);
  }

  // the testbench hash against the model's
  for (int i = 0; i < 16; i++) {
    Key key       = env.random_key();
    uint32_t seed = static_cast<uint32_t>(env.rand64());
    if (flow_h0(seed, key) != asl::hash_h0(seed, key))
      env.fail(std::string(name) + ": testbench H0 disagrees with the model for seed " + hex(seed));
  }

  // two members a lane, no uplink shared between lanes
  std::array<std::array<uint8_t, 2>, kLanes> members{};
  for (int lane = 0; lane < kLanes; lane++) {
    members[lane] = {static_cast<uint8_t>(16 * lane + 3), static_cast<uint8_t>(16 * lane + 11)};
    env.program_group(20 + lane, spread_slots(env, {members[lane][0], members[lane][1]}));
  }
  env.apb_write(reg::kGap, kGap);
  if (env.cong()) env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();
  wait_window_clear(env);
  const uint32_t seed0 = env.model().active_seed(0);

  // keys, each on an index of its lane not used before
  std::array<std::set<uint32_t>, kLanes> used;
  auto fresh_key = [&](int lane) {
    for (;;) {
      Key key = env.random_key();
      if (used[lane].insert(index_of(flow_h0(seed0, key))).second) return key;
    }
  };
  auto partner_key = [&](const Key& owner) {
    uint32_t h0 = flow_h0(seed0, owner);
    for (;;) {
      Key key     = env.random_key();
      uint32_t h1 = flow_h0(seed0, key);
      if (index_of(h1) == index_of(h0) && tag_of(h1) != tag_of(h0)) return key;
    }
  };

  // every spacing of 1 to 14 for pairs, and runs of 3 to 5 at spacing 1 and 2
  std::vector<Case> cases;
  for (int first = 0; first < kFirstCount; first++) {
    for (int spacing = 1; spacing <= 14; spacing++) cases.push_back(Case{first, spacing, 2});
    for (int spacing = 1; spacing <= 2; spacing++)
      for (int packets = 3; packets <= 5; packets++) cases.push_back(Case{first, spacing, packets});
  }
  for (size_t i = 0; i < cases.size(); i++) {
    Case& item   = cases[i];
    item.lane    = static_cast<int>(i % kLanes);
    item.key     = fresh_key(item.lane);
    item.owner   = item.key;
    item.primed  = item.first != kFirstStart;
    if (item.first == kFirstCollision) item.key = partner_key(item.owner);
  }

  // Rounds of one case a lane. A hit case starts in the last cycle of a
  // quantum and is primed in the quantum G before it, so its first packet
  // rewrites the timestamp, and its second packet is G + 1 quanta after the
  // priming one and hits only through that write.
  const int64_t round_cycles = 520;
  const int64_t lead         = 380;
  int64_t base               = env.cycle() + 40;
  std::map<std::pair<int64_t, int>, std::pair<int, int>> plan;  // (cycle, lane) -> (case, packet or -1)
  for (size_t i = 0; i < cases.size(); i++) {
    Case& item = cases[i];
    if (i > 0 && item.lane == 0) base += round_cycles;
    int64_t start = base + lead + 5 * item.lane;
    if (item.first == kFirstHit) {
      while (quanta_at(start + 1) == quanta_at(start)) start++;
      int64_t prime = base;
      while (quanta_at(prime) < quanta_at(start) - kGap) prime++;
      item.prime = prime;
    } else if (item.primed) {
      item.prime = start - 40;
    }
    item.start = start;
    if (item.primed) plan[{item.prime, item.lane}] = {static_cast<int>(i), -1};
    for (int n = 0; n < item.packets; n++) {
      if (!plan.emplace(std::make_pair(start + n * item.spacing, item.lane), std::make_pair(static_cast<int>(i), n)).second)
        env.fail(std::string(name) + ": two packets planned in one cycle of lane " + std::to_string(item.lane));
    }
  }
  const int64_t last = base + round_cycles;

  // The priming decision names the path that goes down. In a swap case the
  // other member then goes down for the second packet.
  std::vector<std::vector<Result>> results(cases.size());
  std::vector<Result> primes(cases.size());
  for (size_t i = 0; i < cases.size(); i++) results[i].resize(cases[i].packets);
  std::map<int64_t, uint64_t> downs;  // snapshot cycle -> uplinks down
  auto down_for = [&](size_t i) {
    const Case& item = cases[i];
    if (item.first != kFirstDown && item.first != kFirstSwap) return;
    uint8_t path  = primes[i].uplink;
    uint8_t other = path == members[item.lane][0] ? members[item.lane][1] : members[item.lane][0];
    downs[item.start + 7] |= 1ull << path;
    if (item.first == kFirstSwap) downs[item.start + item.spacing + 7] |= 1ull << other;
  };

  env.traffic = [&](Env& e, CycleIn& in) {
    const int64_t c = e.cycle();
    for (int lane = 0; lane < kLanes; lane++) {
      auto found = plan.find({c, lane});
      if (found == plan.end()) continue;
      const Case& item  = cases[found->second.first];
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = found->second.second < 0 ? item.owner : item.key;
      desc.group = static_cast<uint8_t>(20 + lane);
      desc.leaf  = static_cast<uint16_t>(64 * lane + found->second.first % 64);
      desc.len   = static_cast<uint16_t>(64 + (c & 0x3FF));
    }
    auto down  = downs.find(c);
    in.uplink_up = down == downs.end() ? ~0ull : ~down->second;
  };
  env.on_decision = [&](Env&, int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
    auto found = plan.find({trace.t, lane});
    if (found == plan.end()) return;
    size_t i = static_cast<size_t>(found->second.first);
    Result result{true, trace.cls, uplink, kind, trace.tq, trace.dependent};
    if (found->second.second < 0) {
      primes[i] = result;
      down_for(i);
    } else {
      results[i][found->second.second] = result;
    }
  };

  // class counters read between rounds, compared by the model
  const std::array<int, 7> watched{asl::kCntStarts,   asl::kCntHits,    asl::kCntCollisions, asl::kCntInherited,
                                   asl::kCntCong,     asl::kCntWbDrop,  asl::kCntFltWrites};
  int rounds = 0;
  while (env.cycle() < last + kLatency + 8) {
    env.run(round_cycles / 2);
    if (++rounds % 8 == 0)
      for (int index : watched) env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * index));
  }
  env.traffic     = nullptr;
  env.on_decision = nullptr;
  env.uplink_up   = ~0ull;
  for (int index : watched) env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * index));

  // Direct checks of the plan: the first packet takes its intended class, and
  // every later one hits the first one's path or collides again, except the
  // second packet of a swap, which starts on the member that came back up.
  std::array<std::array<int64_t, 4>, kFirstCount> later{};
  std::array<int64_t, 4> second{};
  int checked = 0;
  for (size_t i = 0; i < cases.size(); i++) {
    const Case& item = cases[i];
    const std::vector<Result>& got = results[i];
    std::string label = std::string(first_name(item.first)) + " case, lane " + std::to_string(item.lane) +
                        ", spacing " + std::to_string(item.spacing) + ", " + std::to_string(item.packets) +
                        " packets from t=" + std::to_string(item.start);
    bool complete = !item.primed || primes[i].seen;
    for (const Result& result : got) complete = complete && result.seen;
    if (!complete) {
      env.fail(std::string(name) + ": " + label + ": a decision is missing");
      continue;
    }
    static const uint8_t first_class[] = {asl::kClassStart, asl::kClassHit, asl::kClassCollision,
                                          asl::kClassStart, asl::kClassStart};
    if (got[0].cls != first_class[item.first])
      env.fail(std::string(name) + ": " + label + ": first packet is a " + class_name(got[0].cls));
    if (item.first == kFirstHit &&
        (((got[0].tq - primes[i].tq) & 0xFFF) != kGap || ((got[1].tq - primes[i].tq) & 0xFFF) != kGap + 1))
      env.fail(std::string(name) + ": " + label + ": packets " + std::to_string((got[0].tq - primes[i].tq) & 0xFFF) +
               " and " + std::to_string((got[1].tq - primes[i].tq) & 0xFFF) + " quanta after the priming one, " +
               std::to_string(kGap) + " and " + std::to_string(kGap + 1) + " planned");
    if ((item.first == kFirstDown || item.first == kFirstSwap) && got[0].uplink == primes[i].uplink)
      env.fail(std::string(name) + ": " + label + ": first packet stayed on its down path " +
               std::to_string(got[0].uplink));
    for (int n = 1; n < item.packets; n++) {
      const Result& result = got[n];
      uint8_t want_class   = item.first == kFirstCollision ? asl::kClassCollision : asl::kClassHit;
      uint8_t want_uplink  = got[n - 1].uplink;
      if (item.first == kFirstSwap && n == 1) {
        want_class  = asl::kClassStart;
        want_uplink = primes[i].uplink;
      }
      if (result.cls != want_class || result.uplink != want_uplink)
        env.fail(std::string(name) + ": " + label + ": packet " + std::to_string(n + 1) + " is a " +
                 class_name(result.cls) + " on uplink " + std::to_string(result.uplink) + ", expected a " +
                 class_name(want_class) + " on uplink " + std::to_string(want_uplink));
      later[item.first][result.cls & 3]++;
      if (n == 1) second[result.cls & 3]++;
      checked++;
    }
  }

  for (int first = 0; first < kFirstCount; first++)
    printf("%s: after a first %-16s later packets hit %lld, start %lld, collision %lld\n", name,
           first_name(first), static_cast<long long>(later[first][asl::kClassHit]),
           static_cast<long long>(later[first][asl::kClassStart]),
           static_cast<long long>(later[first][asl::kClassCollision]));
  printf("%s: %zu cases, %d later packets checked, second packets by class: hit %lld, start %lld, collision %lld, "
         "untracked %lld\n",
         name, cases.size(), checked, static_cast<long long>(second[asl::kClassHit]),
         static_cast<long long>(second[asl::kClassStart]), static_cast<long long>(second[asl::kClassCollision]),
         static_cast<long long>(second[asl::kClassNone]));
  return env.finish(name);
}

}  // namespace tb
