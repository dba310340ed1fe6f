// ============================================================================
// tb_corner.cpp : directed corner-case and review-case top-level tests
// ============================================================================
#include "tb_corner.h"

#include <zlib.h>

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <unordered_map>
#include <vector>

#include "asl_shim.h"
#include "asl_timebase.h"
#include "tb_env.h"
#include "tb_vpi.h"
#include "verilated.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kLatency;
using asl::kSlots;
using asl::kUplinks;

namespace {

// -------------------------------------------------------------- timebase
// CLK_PERIOD keeps its reset value in every test of this file.
constexpr uint64_t kPeriod = 0x032000;

uint64_t ns_at(int64_t cycle) { return (static_cast<uint64_t>(cycle) * kPeriod) >> 16; }
int64_t quanta_at(int64_t cycle, int q) { return static_cast<int64_t>(ns_at(cycle) >> q); }
uint32_t stamp_at(int64_t cycle, int q) { return static_cast<uint32_t>(quanta_at(cycle, q) & 0xFFF); }

int64_t first_cycle_with_quanta(int64_t from, int q, int64_t target) {
  while (quanta_at(from, q) < target) from++;
  return from;
}

// -------------------------------------------------------------- hashes
void key_bytes(const Key& key, unsigned char bytes[16]) {
  for (int i = 0; i < 16; i++) {
    int low  = 120 - 8 * i;
    bytes[i] = static_cast<unsigned char>(key.word[low / 32] >> (low % 32));
  }
}

struct Hash {
  uint32_t h0 = 0;
  uint32_t h1 = 0;
  uint32_t index() const { return h0 & 0x3FFF; }
  uint32_t bank() const { return h0 & 0x7; }
  uint32_t tag() const { return (h0 >> 14) & 0x1FFFF; }
  uint32_t slot() const { return h1 & 0xFF; }
  uint32_t dividend() const { return h1 >> 16; }
};

Hash hash_of(const Key& key, uint32_t seed0 = 0, uint32_t seed1 = 0) {
  unsigned char forward[16];
  unsigned char reverse[16];
  key_bytes(key, forward);
  for (int i = 0; i < 16; i++) reverse[i] = forward[15 - i];
  Hash hash;
  hash.h0 = static_cast<uint32_t>(crc32(seed0, forward, 16));
  hash.h1 = static_cast<uint32_t>(crc32(seed1, reverse, 16));
  return hash;
}

Key key_xor(const Key& a, const Key& b) {
  Key out;
  for (int w = 0; w < 4; w++) out.word[w] = a.word[w] ^ b.word[w];
  return out;
}

// A CRC over a fixed length is affine in its input, so two keys that differ
// by one of these differences share H0[30:0] under every seed.
std::vector<Key> low31_differences(Env& env, size_t count) {
  std::vector<Key> found;
  std::unordered_map<uint32_t, Key> seen;
  seen.reserve(1 << 19);
  for (int i = 0; i < (1 << 22) && found.size() < count; i++) {
    Key key      = env.random_key();
    uint32_t low = hash_of(key).h0 & 0x7FFFFFFF;
    auto it      = seen.find(low);
    if (it != seen.end() && !(it->second == key)) {
      found.push_back(key_xor(key, it->second));
      seen.erase(it);
    } else {
      seen[low] = key;
    }
  }
  return found;
}

// -------------------------------------------------------------- paths
struct Path {
  uint8_t uplink = 0;
  uint8_t kind   = asl::kNoPath;
};

int kth_set(uint64_t mask, int k) {
  for (int m = 0; m < kUplinks; m++) {
    if (!((mask >> m) & 1)) continue;
    if (k == 0) return m;
    k--;
  }
  return -1;
}

Path hash_path(uint64_t live, uint8_t slot_member, uint32_t h1) {
  Path path;
  if (live == 0) return path;
  if ((live >> slot_member) & 1) {
    path.uplink = slot_member;
    path.kind   = asl::kHash;
    return path;
  }
  int count   = __builtin_popcountll(live);
  path.uplink = static_cast<uint8_t>(kth_set(live, static_cast<int>((h1 >> 16) % count)));
  path.kind   = asl::kRemap;
  return path;
}

uint64_t mask_of(const std::vector<uint8_t>& uplinks) {
  uint64_t mask = 0;
  for (uint8_t m : uplinks) mask |= 1ull << (m & 63);
  return mask;
}

std::vector<uint8_t> spread(Env& env, const std::vector<uint8_t>& members) {
  std::vector<uint8_t> slots(kSlots);
  for (int s = 0; s < kSlots; s++) slots[s] = members[s % members.size()];
  std::shuffle(slots.begin(), slots.end(), env.rng);
  return slots;
}

const char* kind_name(uint8_t kind) {
  static const char* const names[] = {"keep", "cong", "hash", "remap", "nopath", "kind5", "kind6", "kind7"};
  return names[kind & 7];
}

std::string path_text(uint8_t uplink, uint8_t kind) {
  return std::to_string(uplink) + "/" + kind_name(kind);
}

// -------------------------------------------------------------- tile arbitration and choice
struct TileModel {
  int rotate = 0;
  std::array<std::map<int, int>, 2> pointer;  // per group, every weight 1

  std::array<int, kLanes> grant(unsigned requests) {
    std::array<int, kLanes> tile{-1, -1, -1, -1};
    int next = 0, last = -1;
    for (int i = 0; i < kLanes; i++) {
      int lane = (rotate + i) % kLanes;
      if (!((requests >> lane) & 1)) continue;
      if (next < 2) {
        tile[lane] = next++;
        last       = lane;
      }
    }
    if (last >= 0) rotate = (last + 1) % kLanes;
    return tile;
  }

  // With every weight 1 a tie of two or more moves the group's pointer past
  // the choice, and a single smallest value leaves it.
  int choose(int tile, int group, uint64_t live, const std::array<uint8_t, kUplinks>& value) {
    if (!live) return -1;
    uint8_t best = 0xFF;
    for (int m = 0; m < kUplinks; m++)
      if ((live >> m) & 1) best = std::min(best, value[m]);
    int tied = 0;
    for (int m = 0; m < kUplinks; m++)
      if (((live >> m) & 1) && value[m] == best) tied++;
    int& start = pointer[tile][group];
    for (int i = 0; i < kUplinks; i++) {
      int m = (start + i) % kUplinks;
      if (((live >> m) & 1) && value[m] == best) {
        if (tied >= 2) start = (m + 1) % kUplinks;
        return m;
      }
    }
    return -1;
  }
};

// -------------------------------------------------------------- directed bench
struct Packet {
  int      lane  = 0;
  Key      key;
  uint8_t  group = 0;
  uint16_t leaf  = 0;
  int      flow  = -1;
};

struct Seen {
  int64_t t      = 0;
  int     lane   = 0;
  int     flow   = -1;
  uint8_t uplink = 0;
  uint8_t kind   = 0;
  asl::DescTrace trace;
};

struct Outage {
  int64_t  from;
  int64_t  to;
  uint64_t mask;
};

class Bench {
 public:
  Bench(Env& env_in, const char* name_in) : env(env_in), name(name_in) {}

  Env& env;
  const char* name;
  std::array<std::vector<uint8_t>, asl::kGroups> slots;
  std::array<uint64_t, asl::kGroups> members{};
  std::array<std::set<uint32_t>, kLanes> used;
  uint32_t seed0 = 0;
  uint32_t seed1 = 0;
  std::function<void(Env&, CycleIn&)> background;
  std::function<void(const Seen&)> watch;
  int checks = 0;
  int failed = 0;

  // groups
  void program(int group, const std::vector<uint8_t>& group_slots) {
    env.program_group(group, group_slots);
    slots[group]   = group_slots;
    members[group] = mask_of(group_slots);
  }

  uint8_t slot_member(int group, const Hash& hash) const { return slots[group][hash.slot()]; }

  Path expected_hash(int group, const Hash& hash, uint64_t snap) const {
    return hash_path(snap & members[group], slot_member(group, hash), hash.h1);
  }

  // keys
  Key new_key(int lane, const std::function<bool(const Hash&)>& want = nullptr) {
    for (int i = 0; i < (1 << 24); i++) {
      Key key   = env.random_key();
      Hash hash = hash_of(key, seed0, seed1);
      if (used[lane].count(hash.index())) continue;
      if (want && !want(hash)) continue;
      used[lane].insert(hash.index());
      return key;
    }
    check(false, "no key found for a required hash relation");
    return Key();
  }

  Key partner_key(const Key& owner, const std::function<bool(const Hash&)>& want = nullptr) {
    Hash target = hash_of(owner, seed0, seed1);
    for (int i = 0; i < (1 << 25); i++) {
      Key key   = env.random_key();
      Hash hash = hash_of(key, seed0, seed1);
      if (hash.index() != target.index() || hash.tag() == target.tag()) continue;
      if (want && !want(hash)) continue;
      return key;
    }
    check(false, "no key found sharing an index");
    return Key();
  }

  Hash hash(const Key& key) const { return hash_of(key, seed0, seed1); }

  // stimulus
  void send(int64_t cycle, int lane, const Key& key, uint8_t group, uint16_t leaf, int flow) {
    if (cycle <= env.cycle()) check(false, "packet of flow " + std::to_string(flow) + " planned in the past");
    Packet packet{lane, key, group, leaf, flow};
    if (!plan_.emplace(std::make_pair(cycle, lane), packet).second)
      check(false, "two packets planned on lane " + std::to_string(lane) + " in one cycle");
    last_planned_ = std::max(last_planned_, cycle);
  }

  bool lane_free(int64_t cycle, int lane) const { return plan_.count({cycle, lane}) == 0; }

  void arrive(int64_t cycle, int lane, uint32_t shim) {
    arrivals_[{cycle, lane}] = shim;
    last_planned_            = std::max(last_planned_, cycle);
  }

  void down(int64_t from, int64_t to, uint64_t mask) { outages_.push_back({from, to, mask}); }

  uint64_t status(int64_t cycle) const {
    uint64_t up = ~0ull;
    for (const Outage& outage : outages_)
      if (cycle >= outage.from && cycle < outage.to) up &= ~outage.mask;
    return up;
  }

  void attach() {
    env.traffic = [this](Env& e, CycleIn& in) {
      if (background) background(e, in);
      const int64_t c = e.cycle();
      for (int lane = 0; lane < kLanes; lane++) {
        auto it = plan_.find({c, lane});
        if (it != plan_.end()) {
          asl::DescIn& desc = in.desc[lane];
          desc.valid = true;
          desc.key   = it->second.key;
          desc.group = it->second.group;
          desc.leaf  = it->second.leaf;
          desc.len   = static_cast<uint16_t>(64 + (c & 0x3FF));
        }
        auto arrival = arrivals_.find({c, lane});
        if (arrival != arrivals_.end()) {
          in.arr[lane].valid = true;
          in.arr[lane].shim  = arrival->second;
        }
      }
      in.uplink_up = status(c);
    };
    env.on_decision = [this](Env&, int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
      auto it  = plan_.find({trace.t, lane});
      int flow = it != plan_.end() ? it->second.flow : -1;
      Seen seen;
      seen.t      = trace.t;
      seen.lane   = lane;
      seen.flow   = flow;
      seen.uplink = uplink;
      seen.kind   = kind;
      seen.trace  = trace;
      if (flow >= 0) {
        decided_.insert({trace.t, lane});
        by_flow_[flow].push_back(seen);
      }
      if (watch) watch(seen);
    };
  }

  void detach() {
    env.traffic     = nullptr;
    env.on_decision = nullptr;
    background      = nullptr;
    watch           = nullptr;
  }

  // run until every planned packet has its decision
  void settle() {
    while (env.cycle() <= last_planned_ + kLatency + 4) env.tick();
    for (const auto& entry : plan_) {
      if (entry.first.first < checked_upto_) continue;
      if (!decided_.count(entry.first))
        check(false, "no decision seen for flow " + std::to_string(entry.second.flow) + " at t=" +
                         std::to_string(entry.first.first) + " lane " + std::to_string(entry.first.second));
    }
    checked_upto_ = env.cycle() - kLatency - 1;
  }

  // results
  const Seen* nth(int flow, size_t n) const {
    auto it = by_flow_.find(flow);
    if (it == by_flow_.end() || it->second.size() <= n) return nullptr;
    return &it->second[n];
  }

  const std::vector<Seen>& of(int flow) {
    return by_flow_[flow];
  }

  void check(bool ok, const std::string& text) {
    checks++;
    if (ok) return;
    failed++;
    env.fail(std::string(name) + ": " + text);
  }

  std::string describe(const Seen* seen) const {
    if (!seen) return "no decision";
    return "flow " + std::to_string(seen->flow) + " t=" + std::to_string(seen->t) + " lane " +
           std::to_string(seen->lane) + " got " + path_text(seen->uplink, seen->kind);
  }

  void expect_path(const Seen* seen, Path want, const std::string& what) {
    bool ok = seen && seen->uplink == want.uplink && seen->kind == want.kind;
    check(ok, what + ": " + describe(seen) + ", expected " + path_text(want.uplink, want.kind));
  }

  void expect_keep(const Seen* seen, uint8_t uplink, const std::string& what) {
    expect_path(seen, Path{uplink, asl::kKeep}, what);
  }

  void expect_start(const Seen* seen, uint64_t group_members, const std::string& what) {
    bool ok = seen && (seen->kind == asl::kCong || seen->kind == asl::kHash || seen->kind == asl::kRemap) &&
              ((group_members >> seen->uplink) & 1);
    check(ok, what + ": " + describe(seen) + ", expected a new flowlet on a group member");
  }

  uint32_t counter(int index) { return env.apb_read(static_cast<uint16_t>(reg::kCounters + 4 * index)); }

  bool finish() {
    detach();
    printf("%s: %d direct checks, %d failed\n", name, checks, failed);
    return env.finish(name);
  }

 private:
  std::map<std::pair<int64_t, int>, Packet> plan_;
  std::map<std::pair<int64_t, int>, uint32_t> arrivals_;
  std::set<std::pair<int64_t, int>> decided_;
  std::map<int, std::vector<Seen>> by_flow_;
  std::vector<Outage> outages_;
  int64_t last_planned_ = 0;
  int64_t checked_upto_ = 0;
};

// -------------------------------------------------------------- bring-up
void bring_up(Bench& bench) {
  Env& env = bench.env;
  env.reset(4);
  env.run_release();

  // the hash fields of this file against the model's own hash lanes
  for (int i = 0; i < 16; i++) {
    Key key   = env.random_key();
    Hash hash = hash_of(key, 0x5A5A0000u + i, 0x0000A5A5u + i);
    bench.check(hash.h0 == asl::hash_h0(0x5A5A0000u + i, key) && hash.h1 == asl::hash_h1(0x0000A5A5u + i, key),
                "testbench CRC disagrees with the model hash for key " + hex(key.word[3]));
  }
}

bool need_flowlet(Bench& bench) {
  if (bench.env.flowlet()) return true;
  bench.check(false, "this test needs a flowlet build");
  return false;
}

// APB read that takes its data in the given cycle, so it returns that cycle's
// value; it is set up one cycle before (section 9.1)
uint32_t read_in_cycle(Env& env, uint16_t addr, int64_t cycle) {
  while (env.apb_busy()) env.tick();
  while (env.cycle() < cycle - 1) env.tick();
  return env.apb_read(addr);
}

void wait_window_clear(Env& env) {
  if (!env.flowlet()) return;
  for (int i = 0; i < 2000; i++) {
    if (!(env.apb_read(reg::kStatus) & ASL_STATUS_WINDOW_MASK)) return;
    env.run(40);
  }
  env.fail("STATUS.WINDOW stayed set");
}

uint32_t feedback_shim(uint16_t source_leaf, uint8_t tag, uint8_t metric) {
  return asl::shim_pair(source_leaf, 0, 0, tag, metric);
}

}  // namespace

// -------------------------------------------------------------- review cases
bool test_review_cases(Env& env) {
  Bench bench(env, "review_cases");
  bring_up(bench);
  if (!need_flowlet(bench)) return bench.finish();

  bench.program(1, spread(env, {4, 5, 6, 7}));
  bench.program(2, spread(env, {8, 9, 10, 11}));
  bench.program(3, spread(env, {4, 5, 6, 7, 12}));
  bench.program(4, spread(env, {20, 21}));
  bench.program(5, spread(env, {24, 25, 26, 27}));
  bench.program(6, spread(env, {28, 29, 30, 31}));
  env.apb_write(reg::kGap, 64);
  if (env.cong()) env.apb_write(reg::kCtrl, 1);
  std::vector<Key> differences = low31_differences(env, 2);
  bench.check(differences.size() == 2, "birthday search found fewer than two H0[30:0] differences");
  env.wait_init_done();
  wait_window_clear(env);
  bench.attach();

  // case 1: A1 start, B1 collides one cycle later, A2 right behind
  {
    const int lane = 0;
    Key a   = bench.new_key(lane);
    Key b   = bench.partner_key(a);
    Hash hb = bench.hash(b);
    uint32_t starts     = bench.counter(asl::kCntStarts);
    uint32_t hits       = bench.counter(asl::kCntHits);
    uint32_t collisions = bench.counter(asl::kCntCollisions);
    int64_t t0 = env.cycle() + 10;
    bench.send(t0, lane, a, 1, 5, 101);
    bench.send(t0 + 1, lane, b, 1, 5, 102);
    bench.send(t0 + 2, lane, a, 1, 5, 101);
    bench.send(t0 + 30, lane, a, 1, 5, 101);
    bench.send(t0 + 31, lane, b, 1, 5, 102);
    bench.settle();

    const Seen* a1 = bench.nth(101, 0);
    Path b_path    = bench.expected_hash(1, hb, ~0ull);
    bench.expect_start(a1, bench.members[1], "R2.1 A1 starts");
    bench.expect_path(bench.nth(102, 0), b_path, "R2.1 B1 collides and takes its hash path");
    if (a1) {
      bench.expect_keep(bench.nth(101, 1), a1->uplink, "R2.1 A2 hits A1's install through B1's contended write");
      bench.expect_keep(bench.nth(101, 2), a1->uplink, "R2.1 A3 keeps A1's path");
    }
    bench.expect_path(bench.nth(102, 1), b_path, "R2.1 B2 collides again");
    bench.check(bench.counter(asl::kCntStarts) - starts == 1, "R2.1 STARTS did not grow by 1");
    bench.check(bench.counter(asl::kCntHits) - hits == 2, "R2.1 HITS did not grow by 2");
    bench.check(bench.counter(asl::kCntCollisions) - collisions == 2, "R2.1 COLLISIONS did not grow by 2");
    printf("R2.1: A %s %s %s, B %s %s\n", bench.describe(a1).c_str(), bench.describe(bench.nth(101, 1)).c_str(),
           bench.describe(bench.nth(101, 2)).c_str(), bench.describe(bench.nth(102, 0)).c_str(),
           bench.describe(bench.nth(102, 1)).c_str());
  }

  // case 1 at every spacing up to nine cycles
  {
    struct Triple {
      int lane;
      int d1;
      int d2;
      int owner;
      int other;
      Path other_path;
    };
    std::vector<Triple> triples;
    int64_t t0 = env.cycle() + 20;
    int flow   = 1000;
    for (int d1 = 1; d1 <= 9; d1++) {
      for (int d2 = 1; d2 <= 9; d2++) {
        int lane = static_cast<int>(triples.size()) % kLanes;
        int64_t t = t0 + 8 * static_cast<int64_t>(triples.size());
        Key a = bench.new_key(lane);
        Key b = bench.partner_key(a);
        bench.send(t, lane, a, 1, 5, flow);
        bench.send(t + d1, lane, b, 1, 5, flow + 1);
        bench.send(t + d1 + d2, lane, a, 1, 5, flow);
        triples.push_back({lane, d1, d2, flow, flow + 1, bench.expected_hash(1, bench.hash(b), ~0ull)});
        flow += 2;
      }
    }
    bench.settle();
    for (const Triple& triple : triples) {
      std::string what = "R2.1 sweep B1 " + std::to_string(triple.d1) + " and A2 " + std::to_string(triple.d2) +
                         " cycles later";
      const Seen* a1 = bench.nth(triple.owner, 0);
      bench.expect_start(a1, bench.members[1], what + ", A1");
      bench.expect_path(bench.nth(triple.other, 0), triple.other_path, what + ", B1");
      if (a1) bench.expect_keep(bench.nth(triple.owner, 1), a1->uplink, what + ", A2");
    }
  }

  // case 2: same H0[30:0] across groups
  if (differences.size() == 2) {
    const int lane = 1;
    Key a   = bench.new_key(lane);
    Key b   = key_xor(a, differences[0]);
    Key c   = key_xor(a, differences[1]);
    Hash ha = bench.hash(a), hb = bench.hash(b), hc = bench.hash(c);
    bench.check((ha.h0 & 0x7FFFFFFF) == (hb.h0 & 0x7FFFFFFF) && (ha.h0 & 0x7FFFFFFF) == (hc.h0 & 0x7FFFFFFF),
                "R2.2 keys do not share H0[30:0]");
    int64_t t0 = env.cycle() + 10;
    bench.send(t0, lane, a, 1, 5, 201);
    bench.send(t0 + 10, lane, a, 1, 5, 201);
    bench.send(t0 + 20, lane, b, 2, 5, 202);
    bench.send(t0 + 30, lane, a, 1, 5, 201);
    bench.send(t0 + 40, lane, c, 3, 5, 203);
    bench.send(t0 + 50, lane, b, 2, 5, 202);
    bench.send(t0 + 60, lane, a, 1, 5, 201);
    bench.settle();

    const Seen* a1 = bench.nth(201, 0);
    Path b_path    = bench.expected_hash(2, hb, ~0ull);
    bench.expect_start(a1, bench.members[1], "R2.2 A1 starts in group 1");
    bench.expect_path(bench.nth(202, 0), b_path, "R2.2 B1 of group 2 collides onto its own hash path");
    bench.expect_path(bench.nth(202, 1), b_path, "R2.2 B2 of group 2 collides onto its own hash path");
    if (a1) {
      for (int n = 1; n <= 3; n++) bench.expect_keep(bench.nth(201, n), a1->uplink, "R2.2 A keeps its path");
      bench.expect_keep(bench.nth(203, 0), a1->uplink, "R2.2 C of group 3 (a superset of group 1) hits A's entry");
    }
    printf("R2.2: A %s, B %s %s, C %s\n", bench.describe(a1).c_str(), bench.describe(bench.nth(202, 0)).c_str(),
           bench.describe(bench.nth(202, 1)).c_str(), bench.describe(bench.nth(203, 0)).c_str());
  }

  // case 3: no live member, no write
  {
    const int lane = 2;
    const uint64_t both = mask_of({20, 21});
    Key c = bench.new_key(lane);
    Key d = bench.new_key(lane);
    int64_t t0 = env.cycle() + 30;
    bench.down(t0 - 10, t0 + 15, both);
    bench.send(t0, lane, c, 4, 9, 301);
    bench.send(t0 + 30, lane, c, 4, 9, 301);
    bench.send(t0 + 40, lane, c, 4, 9, 301);
    int64_t t1 = t0 + 100;
    bench.send(t1, lane, d, 4, 9, 302);
    bench.send(t1 + 20, lane, d, 4, 9, 302);
    bench.down(t1 + 40, t1 + 80, both);
    bench.send(t1 + 50, lane, d, 4, 9, 302);
    bench.send(t1 + 100, lane, d, 4, 9, 302);
    bench.settle();

    bench.expect_path(bench.nth(301, 0), Path{0, asl::kNoPath}, "R2.3 C1 with no live member");
    const Seen* c2 = bench.nth(301, 1);
    bench.expect_start(c2, bench.members[4], "R2.3 C2 after recovery starts, C1 wrote nothing");
    if (c2) bench.expect_keep(bench.nth(301, 2), c2->uplink, "R2.3 C3 keeps C2's path");
    const Seen* d1 = bench.nth(302, 0);
    bench.expect_start(d1, bench.members[4], "R2.3 D1 starts");
    bench.expect_path(bench.nth(302, 2), Path{0, asl::kNoPath}, "R2.3 D3 with no live member");
    if (d1) {
      bench.expect_keep(bench.nth(302, 1), d1->uplink, "R2.3 D2 keeps");
      bench.expect_keep(bench.nth(302, 3), d1->uplink, "R2.3 D4 after recovery keeps D1's untouched entry");
    }
    printf("R2.3: C %s %s %s, D %s %s %s\n", bench.describe(bench.nth(301, 0)).c_str(), bench.describe(c2).c_str(),
           bench.describe(bench.nth(301, 2)).c_str(), bench.describe(d1).c_str(),
           bench.describe(bench.nth(302, 2)).c_str(), bench.describe(bench.nth(302, 3)).c_str());
  }

  // case 4: third packet of a new flow finds the path down
  env.apb_write(reg::kCtrl, 0);
  {
    const int lane = 3;
    Key e          = bench.new_key(lane);
    Hash he        = bench.hash(e);
    uint8_t first  = bench.slot_member(5, he);
    Path remap     = bench.expected_hash(5, he, ~(1ull << first));
    int64_t t0     = env.cycle() + 30;
    bench.down(t0 + 9, t0 + 60, 1ull << first);
    for (int i = 0; i < 4; i++) bench.send(t0 + i, lane, e, 5, 3, 401);
    bench.send(t0 + 40, lane, e, 5, 3, 401);
    bench.send(t0 + 100, lane, e, 5, 3, 401);
    bench.settle();

    bench.expect_path(bench.nth(401, 0), Path{first, asl::kHash}, "R2.4 E1 starts on the slot member");
    bench.expect_keep(bench.nth(401, 1), first, "R2.4 E2 hits E1's install");
    bench.expect_path(bench.nth(401, 2), remap, "R2.4 E3 sees its path down and remaps on its own member word");
    for (int n = 3; n <= 5; n++) bench.expect_keep(bench.nth(401, n), remap.uplink, "R2.4 later packets keep E3's path");
    printf("R2.4: E %s %s %s %s, slot member %u, remap %u\n", bench.describe(bench.nth(401, 0)).c_str(),
           bench.describe(bench.nth(401, 1)).c_str(), bench.describe(bench.nth(401, 2)).c_str(),
           bench.describe(bench.nth(401, 3)).c_str(), first, remap.uplink);
  }

  // case 5: a follower of a colliding packet finds its hash path down
  {
    const int lane = 0;
    Key a    = bench.new_key(lane);
    Hash ha  = bench.hash(a);
    uint8_t a_member = bench.slot_member(6, ha);
    Key b    = bench.partner_key(a, [&](const Hash& h) { return bench.slot_member(6, h) != a_member; });
    Hash hb  = bench.hash(b);
    uint8_t b_member = bench.slot_member(6, hb);
    Path b_remap     = bench.expected_hash(6, hb, ~(1ull << b_member));
    int64_t t0       = env.cycle() + 30;
    bench.down(t0 + 28, t0 + 90, 1ull << b_member);
    bench.send(t0, lane, a, 6, 7, 501);
    bench.send(t0 + 20, lane, b, 6, 7, 502);
    bench.send(t0 + 21, lane, b, 6, 7, 502);
    bench.send(t0 + 60, lane, a, 6, 7, 501);
    bench.send(t0 + 100, lane, b, 6, 7, 502);
    bench.send(t0 + 120, lane, a, 6, 7, 501);
    bench.settle();

    bench.expect_path(bench.nth(501, 0), Path{a_member, asl::kHash}, "R2.5 A1 starts");
    bench.expect_path(bench.nth(502, 0), Path{b_member, asl::kHash}, "R2.5 B1 collides");
    bench.expect_path(bench.nth(502, 1), b_remap, "R2.5 B2 collides with its path down");
    bench.expect_keep(bench.nth(501, 1), a_member, "R2.5 A2 finds its own entry");
    bench.expect_path(bench.nth(502, 2), Path{b_member, asl::kHash}, "R2.5 B3 collides after recovery");
    bench.expect_keep(bench.nth(501, 2), a_member, "R2.5 A3 finds its own entry");
    printf("R2.5: A %s %s, B %s %s %s\n", bench.describe(bench.nth(501, 0)).c_str(),
           bench.describe(bench.nth(501, 1)).c_str(), bench.describe(bench.nth(502, 0)).c_str(),
           bench.describe(bench.nth(502, 1)).c_str(), bench.describe(bench.nth(502, 2)).c_str());
  }
  return bench.finish();
}

// -------------------------------------------------------------- idle longer than the timestamp wrap
bool test_idle_wrap(Env& env) {
  Bench bench(env, "idle_wrap");
  bring_up(bench);
  if (!need_flowlet(bench)) return bench.finish();

  bench.program(1, spread(env, {2, 7, 11, 19, 23, 40, 44, 58}));
  env.wait_init_done();
  wait_window_clear(env);
  env.apb_write(reg::kGap, ASL_GAP_MAX);
  if (env.cong()) env.apb_write(reg::kCtrl, 1);
  env.apb_write(reg::kIrqStatus, ASL_IRQ_ALL);

  // X rides an otherwise idle bank of lane 0, the sleepers of lanes 1 to 3 busy banks
  struct Sleeper {
    int lane;
    Key key;
    int wrapped_age;
  };
  std::vector<Sleeper> sleepers;
  sleepers.push_back({0, bench.new_key(0), 40});
  const std::array<int, 5> ages{40, 300, 700, 1100, 1500};
  for (int lane = 1; lane < kLanes; lane++)
    for (size_t i = 0; i < ages.size(); i++)
      sleepers.push_back({lane, bench.new_key(lane), ages[i] + 16 * lane});
  std::array<std::set<uint32_t>, kLanes> excluded;
  for (const Sleeper& sleeper : sleepers) excluded[sleeper.lane].insert(bench.hash(sleeper.key).index());
  const uint32_t x_bank = bench.hash(sleepers[0].key).bank();
  bench.background = [x_bank, excluded](Env& e, CycleIn& in) {
    for (int lane = 0; lane < kLanes; lane++) {
      Key key;
      Hash hash;
      do {
        key  = e.random_key();
        hash = hash_of(key);
      } while ((lane == 0 && hash.bank() == x_bank) || excluded[lane].count(hash.index()));
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = key;
      desc.group = 1;
      desc.leaf  = static_cast<uint16_t>(e.rand_below(1024));
      desc.len   = 64;
    }
  };
  bench.attach();

  const int q = ASL_QUANTUM_MIN;
  int64_t t0  = env.cycle() + 10;
  for (size_t id = 0; id < sleepers.size(); id++) {
    const Sleeper& sleeper = sleepers[id];
    int64_t first = t0 + static_cast<int64_t>(id);
    int64_t last  = first + 40;
    int64_t back  = first_cycle_with_quanta(last, q, quanta_at(last, q) + 4096 + sleeper.wrapped_age) + 5;
    while (!bench.lane_free(back, sleeper.lane) || !bench.lane_free(back + 30, sleeper.lane)) back++;
    bench.send(first, sleeper.lane, sleeper.key, 1, 1, static_cast<int>(id));
    bench.send(last, sleeper.lane, sleeper.key, 1, 1, static_cast<int>(id));
    bench.send(back, sleeper.lane, sleeper.key, 1, 1, static_cast<int>(id));
    bench.send(back + 30, sleeper.lane, sleeper.key, 1, 1, static_cast<int>(id));
  }
  bench.settle();
  bench.background = nullptr;
  env.run(40);

  for (size_t id = 0; id < sleepers.size(); id++) {
    int flow          = static_cast<int>(id);
    std::string label = "sleeper " + std::to_string(id) + " lane " + std::to_string(sleepers[id].lane);
    const Seen* first = bench.nth(flow, 0);
    const Seen* back  = bench.nth(flow, 2);
    bench.expect_start(first, bench.members[1], label + " first packet starts");
    if (first) bench.expect_keep(bench.nth(flow, 1), first->uplink, label + " second packet keeps");
    bench.expect_start(back, bench.members[1], label + " after an idle longer than the wrap starts");
    if (back) bench.expect_keep(bench.nth(flow, 3), back->uplink, label + " keeps the new flowlet");
    const Seen* before = bench.nth(flow, 1);
    if (before && back)
      printf("idle_wrap: %s idle %lld quanta, wrapped age %u, gap %u: %s then %s\n", label.c_str(),
             static_cast<long long>(quanta_at(back->t, q) - quanta_at(before->t, q)),
             (stamp_at(back->t, q) - stamp_at(before->t, q)) & 0xFFF, ASL_GAP_MAX,
             path_text(before->uplink, before->kind).c_str(), path_text(back->uplink, back->kind).c_str());
  }

  uint32_t sweep_ovr = bench.counter(asl::kCntSweepOvr);
  uint32_t irq       = env.apb_read(reg::kIrqStatus);
  uint32_t wb_drop   = bench.counter(asl::kCntWbDrop);
  printf("idle_wrap: SWEEP_OVR=%u IRQ_STATUS=%s WB_DROP=%u\n", sweep_ovr, hex(irq).c_str(), wb_drop);
  bench.check(sweep_ovr == 0, "SWEEP_OVR is " + std::to_string(sweep_ovr) + " under hashed traffic, expected 0");
  bench.check(!(irq & ASL_IRQ_SWEEP_OVR), "IRQ_STATUS.SWEEP_OVR set under hashed traffic");
  return bench.finish();
}

// -------------------------------------------------------------- spacing at the gap edge
bool test_gap_phase(Env& env) {
  Bench bench(env, "gap_phase");
  bring_up(bench);
  if (!need_flowlet(bench)) return bench.finish();

  bench.program(1, spread(env, {3, 14, 15, 26, 37, 48, 59, 61}));
  if (env.cong()) env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();
  bench.attach();

  struct Trial {
    int     flow;
    int64_t first;
    int64_t second;
    int     spacing;
    bool    hit;
  };
  int flow_id = 0;
  for (auto [q, gap] : {std::pair<int, int>{6, 3}, std::pair<int, int>{10, 10}}) {
    env.apb_write(reg::kQuantum, static_cast<uint32_t>(q));
    env.apb_write(reg::kGap, 1);
    bench.check(env.flush(), "flush refused");

    // starts on both sides of the cycle where the post-init window clears
    const int64_t set_cycle = env.cycle() + asl::kInitCycles;
    const uint32_t first_stamp = stamp_at(set_cycle, q);
    int64_t clear_cycle = set_cycle;
    while (((stamp_at(clear_cycle, q) - first_stamp) & 0xFFF) <= 1) clear_cycle++;
    std::vector<std::pair<int64_t, int>> probes;
    for (int k = -3; k <= 3; k++) {
      bench.send(clear_cycle + k, 0, bench.new_key(0), 1, 2, flow_id);
      probes.push_back({clear_cycle + k, flow_id++});
    }
    // a flow first seen one cycle before the init ends, and one first seen as it ends
    const int untracked_flow = flow_id++, tracked_flow = flow_id++;
    Key untracked_key = bench.new_key(1), tracked_key = bench.new_key(2);
    bench.send(set_cycle - 1, 1, untracked_key, 1, 2, untracked_flow);
    bench.send(set_cycle + 9, 1, untracked_key, 1, 2, untracked_flow);
    bench.send(set_cycle, 2, tracked_key, 1, 2, tracked_flow);
    bench.send(set_cycle + 10, 2, tracked_key, 1, 2, tracked_flow);

    std::vector<int64_t> edges = q == 6 ? std::vector<int64_t>{set_cycle - 1, set_cycle + 1} : std::vector<int64_t>{set_cycle};
    for (int64_t when : edges) {
      uint32_t status = read_in_cycle(env, reg::kStatus, when) & (ASL_STATUS_INIT_BUSY_MASK | ASL_STATUS_WINDOW_MASK);
      uint32_t want   = when < set_cycle ? ASL_STATUS_INIT_BUSY_MASK : ASL_STATUS_WINDOW_MASK;
      bench.check(status == want, "STATUS read taking its data in cycle " + std::to_string(when) + " is " + hex(status) +
                                      ", init ends in cycle " + std::to_string(set_cycle) + ", expected " + hex(want));
    }
    std::vector<int64_t> reads = q == 6 ? std::vector<int64_t>{clear_cycle} : std::vector<int64_t>{clear_cycle - 1, clear_cycle + 1};
    for (int64_t when : reads) {
      bool set = (read_in_cycle(env, reg::kStatus, when) & ASL_STATUS_WINDOW_MASK) != 0;
      bench.check(set == (when < clear_cycle), "STATUS.WINDOW read taking its data in cycle " + std::to_string(when) + " is " +
                                                   std::to_string(set) + ", window clears in cycle " +
                                                   std::to_string(clear_cycle));
    }
    bench.settle();
    for (auto [t, flow] : probes) {
      const Seen* seen = bench.nth(flow, 0);
      bool window      = t < clear_cycle;
      std::string what = "q=" + std::to_string(q) + " start at " + std::to_string(t - clear_cycle) +
                         " cycles from the window clear (cycle " + std::to_string(clear_cycle) + ")";
      if (env.cong() && window)
        bench.expect_path(seen, bench.expected_hash(1, bench.hash(bench.nth(flow, 0) ? bench.nth(flow, 0)->trace.key : Key()), ~0ull),
                          what + " takes the hash path");
      else if (env.cong())
        bench.check(seen && seen->kind == asl::kCong, what + " gets a tile: " + bench.describe(seen));
      else
        bench.expect_start(seen, bench.members[1], what);
    }
    const Seen* untracked = bench.nth(untracked_flow, 1);
    bench.check(untracked && untracked->kind == asl::kHash,
                "q=" + std::to_string(q) + " flow first sent one cycle before the init ends has no entry 10 cycles later: " +
                    bench.describe(untracked));
    const Seen* tracked = bench.nth(tracked_flow, 0);
    if (tracked) bench.expect_keep(bench.nth(tracked_flow, 1), tracked->uplink,
                                   "q=" + std::to_string(q) + " flow first sent as the init ends installed its entry");
    wait_window_clear(env);
    env.apb_write(reg::kGap, static_cast<uint32_t>(gap));

    // spacings around gap-1 to gap+2 quanta, in whole cycles
    const double per_quantum = asl::cycles_per_quantum(q, kPeriod);
    std::vector<int> spacings;
    for (int s = gap - 1; s <= gap + 2; s++) {
      int base = static_cast<int>(s * per_quantum);
      for (int j = -1; j <= 2; j++) spacings.push_back(base + j);
    }
    for (double fraction : {0.25, 0.5, 0.75}) spacings.push_back(static_cast<int>((gap + 1 + fraction) * per_quantum));
    if (q == 10 && gap == 10) spacings.push_back(2976);  // 9.3 us at 3.125 ns

    std::vector<Trial> trials;
    int64_t start = env.cycle() + 20;
    int i         = 0;
    for (int phase = 0; phase < 16; phase++) {
      for (int spacing : spacings) {
        int lane      = i % kLanes;
        int64_t first = start + 7 * i;
        while (!bench.lane_free(first, lane) || !bench.lane_free(first + spacing, lane)) first++;
        Key key = bench.new_key(lane);
        int flow = flow_id++;
        bench.send(first, lane, key, 1, 2, flow);
        bench.send(first + spacing, lane, key, 1, 2, flow);
        uint32_t age = (stamp_at(first + spacing, q) - stamp_at(first, q)) & 0xFFF;
        trials.push_back(Trial{flow, first, first + spacing, spacing, age <= static_cast<uint32_t>(gap)});
        i++;
      }
    }
    bench.settle();

    std::map<int, std::array<int, 4>> table;  // expected hit, seen hit, expected start, seen start
    for (const Trial& trial : trials) {
      const Seen* one = bench.nth(trial.flow, 0);
      const Seen* two = bench.nth(trial.flow, 1);
      std::string what = "q=" + std::to_string(q) + " gap=" + std::to_string(gap) + " spacing " +
                         std::to_string(trial.spacing) + " cycles, age " +
                         std::to_string((stamp_at(trial.second, q) - stamp_at(trial.first, q)) & 0xFFF);
      bench.expect_start(one, bench.members[1], what + " first packet");
      auto& row = table[trial.spacing];
      if (trial.hit) {
        row[0]++;
        if (one) bench.expect_keep(two, one->uplink, what + " second packet within the gap");
        if (two && two->kind == asl::kKeep) row[1]++;
      } else {
        row[2]++;
        bench.expect_start(two, bench.members[1], what + " second packet past the gap");
        if (two && two->kind != asl::kKeep) row[3]++;
      }
    }
    printf("gap_phase q=%d (%.2f cycles a quantum) gap=%d:\n", q, per_quantum, gap);
    printf("  spacing  quanta   hits exp/seen  starts exp/seen\n");
    for (const auto& [spacing, row] : table)
      printf("  %7d  %6.2f  %6d/%-6d  %7d/%-6d\n", spacing, spacing / per_quantum, row[0], row[1], row[2], row[3]);
  }
  return bench.finish();
}

// -------------------------------------------------------------- staged seeds and flush
bool test_seed_flush(Env& env) {
  Bench bench(env, "seed_flush");
  bring_up(bench);
  if (!need_flowlet(bench)) return bench.finish();

  std::vector<uint8_t> group_members;
  for (int m = 1; m < kUplinks; m += 4) group_members.push_back(static_cast<uint8_t>(m));
  bench.program(1, spread(env, group_members));
  env.apb_write(reg::kGap, 64);
  const uint32_t seed_a0 = 0x13579BDF, seed_a1 = 0x2468ACE0;
  const uint32_t seed_b0 = 0xC0FFEE11, seed_b1 = 0x0BADF00D;
  env.apb_write(reg::kSeed0, seed_a0);
  env.apb_write(reg::kSeed1, seed_a1);
  env.wait_init_done();
  bench.check(env.flush(), "first flush refused");
  env.wait_init_done();
  wait_window_clear(env);

  // pool of flows, all on one group with every uplink up
  std::array<std::vector<Key>, kLanes> pool;
  int predicted_moves = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    for (int i = 0; i < 48; i++) {
      Key key = env.random_key();
      pool[lane].push_back(key);
      if (bench.slot_member(1, hash_of(key, seed_a0, seed_a1)) != bench.slot_member(1, hash_of(key, seed_b0, seed_b1)))
        predicted_moves++;
    }
  }
  bench.background = [&pool](Env& e, CycleIn& in) {
    for (int lane = 0; lane < kLanes; lane++) {
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = pool[lane][e.rand_below(static_cast<uint32_t>(pool[lane].size()))];
      desc.group = 1;
      desc.leaf  = 17;
      desc.len   = 256;
    }
  };

  int64_t seed_write = INT64_MAX, flush_start = INT64_MAX;
  bool new_epoch     = false;
  std::map<FlowKey, uint8_t> last;
  std::map<FlowKey, std::pair<uint8_t, uint8_t>> paths;  // before and after the flush
  std::array<int64_t, 3> decisions{};
  bench.watch = [&](const Seen& seen) {
    bool after = seen.t >= flush_start;
    if (after && !new_epoch) {
      last.clear();
      new_epoch = true;
    }
    Hash hash      = hash_of(seen.trace.key, 0, after ? seed_b1 : seed_a1);
    uint8_t member = bench.slot_member(1, hash);
    FlowKey flow{seen.lane, seen.trace.key};
    if (seen.kind == asl::kHash) {
      bench.check(seen.uplink == member, "t=" + std::to_string(seen.t) + " hash decision " +
                                             std::to_string(seen.uplink) + ", slot member under the " +
                                             (after ? "new" : "old") + " seed is " + std::to_string(member));
    } else if (seen.kind == asl::kKeep) {
      auto it = last.find(flow);
      bench.check(it != last.end() && it->second == seen.uplink,
                  "t=" + std::to_string(seen.t) + " keep decision " + std::to_string(seen.uplink) +
                      " differs from the flow's path in this init");
    } else {
      bench.check(false, "t=" + std::to_string(seen.t) + " unexpected kind " + kind_name(seen.kind));
    }
    last[flow] = seen.uplink;
    auto& entry = paths[flow];
    if (after) entry.second = seen.uplink;
    else entry.first = seen.uplink;
    decisions[after ? 2 : (seen.t >= seed_write ? 1 : 0)]++;
  };
  bench.attach();

  env.run(2000);
  env.apb_write(reg::kSeed0, seed_b0);
  seed_write = env.cycle();
  env.apb_write(reg::kSeed1, seed_b1);
  env.apb_write(reg::kQuantum, 7);
  env.run(3000);
  bench.check(env.apb_read(reg::kSeed0) == seed_b0, "SEED0 does not read back the staged value");

  bench.check(env.flush(), "second flush refused");
  flush_start = env.cycle();
  bench.check(!env.flush(), "flush during the init was accepted");
  env.wait_init_done();
  wait_window_clear(env);
  env.run(3000);
  bench.background = nullptr;
  env.run(40);

  int observed_moves = 0;
  for (const auto& [flow, pair] : paths)
    if (pair.first != pair.second) observed_moves++;
  printf("seed_flush: decisions before the seed write %lld, between the write and the flush %lld, after the flush %lld\n",
         static_cast<long long>(decisions[0]), static_cast<long long>(decisions[1]),
         static_cast<long long>(decisions[2]));
  printf("seed_flush: flows whose slot member differs under the new seeds %d of %d, flows seen to move %d\n",
         predicted_moves, kLanes * 48, observed_moves);
  bench.check(decisions[1] > 0 && decisions[2] > 0, "no decisions in one of the phases");
  bench.check(observed_moves == predicted_moves, "flows moved across the flush differ from the seed prediction");
  return bench.finish();
}

// -------------------------------------------------------------- shadow survives a flush
bool test_shadow_flush(Env& env) {
  Bench bench(env, "shadow_flush");
  bring_up(bench);

  const int group   = 7;
  const int edited  = 77;
  const uint8_t fresh_member = 12;
  bench.program(group, spread(env, {3, 9, 17, 22, 35, 41, 50, 60}));
  const uint8_t old_member = bench.slots[group][edited];
  env.wait_init_done();
  bench.check(env.flush(), "flush refused");
  env.wait_init_done();
  wait_window_clear(env);

  // the shadow reads back whole after the flush
  env.apb_write(reg::kWinAddr, static_cast<uint32_t>(group) << 8);
  int bad_quads = 0;
  for (int quad = 0; quad < 64; quad++) {
    uint32_t word = env.apb_read(reg::kWinData);
    for (int i = 0; i < 4; i++)
      if (((word >> (8 * i)) & 0xFF) != bench.slots[group][quad * 4 + i]) bad_quads++;
  }
  bench.check(bad_quads == 0, std::to_string(bad_quads) + " shadow slots changed across the flush");

  // flows on other slots and flows on the edited slot
  struct Member {
    Key  key;
    int  lane;
    bool on_edit;
    uint8_t path;
  };
  std::vector<Member> flows;
  for (int i = 0; i < 56; i++) {
    int lane     = i % kLanes;
    bool on_edit = i < 8;
    Key key = bench.new_key(lane, [&](const Hash& h) { return (h.slot() == edited) == on_edit; });
    flows.push_back(Member{key, lane, on_edit, bench.slot_member(group, bench.hash(key))});
  }
  bench.attach();

  auto send_round = [&](int64_t from, int64_t length) {
    for (int64_t c = from; c < from + length; c += 64)
      for (size_t i = 0; i < flows.size(); i++)
        bench.send(c + static_cast<int64_t>(i), flows[i].lane, flows[i].key, group, 4, static_cast<int>(i));
  };
  send_round(env.cycle() + 10, 640);
  bench.settle();

  env.apb_write(reg::kWinAddr, (static_cast<uint32_t>(group) << 8) | (edited / 4));
  env.apb_write(reg::kWinData, static_cast<uint32_t>(fresh_member) << (8 * (edited % 4)),
                static_cast<uint8_t>(1u << (edited % 4)));
  send_round(env.cycle() + 20, 640);
  bench.check(env.commit(group, 1), "commit refused");
  const int64_t commit_cycle = env.cycle() - 1;
  bench.settle();
  env.run(1200);
  const int64_t phase_c = env.cycle() + 10;
  send_round(phase_c, 640);
  bench.settle();

  env.apb_write(reg::kWinAddr, (static_cast<uint32_t>(group) << 8) | (edited / 4));
  uint32_t word = env.apb_read(reg::kWinData);
  bench.check(((word >> (8 * (edited % 4))) & 0xFF) == fresh_member, "edited shadow slot reads " + hex(word));

  int moved = 0, kept = 0;
  for (size_t i = 0; i < flows.size(); i++) {
    const Member& flow = flows[i];
    for (const Seen& seen : bench.of(static_cast<int>(i))) {
      std::string what = std::string(flow.on_edit ? "flow on the edited slot" : "flow on another slot") + " " +
                         bench.describe(&seen);
      bool ok;
      if (!flow.on_edit || seen.t <= commit_cycle) {
        ok = seen.uplink == flow.path && (seen.kind == asl::kHash || seen.kind == asl::kKeep);
      } else if (seen.t >= phase_c || !env.flowlet()) {
        ok = seen.uplink == fresh_member && (seen.kind == asl::kHash || seen.kind == asl::kKeep);
      } else {
        ok = (seen.uplink == flow.path && seen.kind == asl::kKeep) ||
             (seen.uplink == fresh_member && seen.kind == asl::kHash);
      }
      bench.check(ok, what + ", slot member before the edit " + std::to_string(flow.path));
      if (flow.on_edit && seen.t > commit_cycle) (seen.uplink == fresh_member ? moved : kept)++;
    }
  }
  printf("shadow_flush: slot %d edited from uplink %u to %u, commit in cycle %lld; decisions on it after the commit: "
         "%d on the new member, %d kept in their flowlet\n",
         edited, old_member, fresh_member, static_cast<long long>(commit_cycle), moved, kept);
  return bench.finish();
}

// -------------------------------------------------------------- member loss
bool test_member_loss(Env& env) {
  Bench bench(env, "member_loss");
  bring_up(bench);

  const int group = 8;
  bench.program(group, spread(env, {1, 2, 3, 4}));
  env.wait_init_done();
  wait_window_clear(env);
  if (env.flowlet()) env.apb_write(reg::kGap, 200);

  struct Tracked {
    Key  key;
    Hash hash;
    int  lane;
    bool collides;
    bool has_path = false;
    uint8_t path  = 0;
    std::vector<int> sequence;
  };
  std::vector<Tracked> flows;
  auto member_is = [&bench](uint8_t m) { return [&bench, m](const Hash& h) { return bench.slot_member(8, h) == m; }; };
  auto limit_case = [&bench](const Hash& h) { return bench.slot_member(8, h) == 2 && h.dividend() % 6 == 1; };

  // 0: owner O, 1: colliding C, 2: tracked F
  Key owner = bench.new_key(1, member_is(3));
  flows.push_back({owner, bench.hash(owner), 1, false, false, 0, {}});
  Key collider = bench.partner_key(owner, limit_case);
  flows.push_back({collider, bench.hash(collider), 1, true, false, 0, {}});
  Key follower = bench.new_key(0, limit_case);
  flows.push_back({follower, bench.hash(follower), 0, false, false, 0, {}});
  for (int i = 0; i < 40; i++) {
    uint8_t m = i < 24 ? static_cast<uint8_t>(3 + i % 2) : (i < 32 ? 1 : 2);
    int lane  = i % kLanes;
    Key key   = bench.new_key(lane, member_is(m));
    flows.push_back({key, bench.hash(key), lane, false, false, 0, {}});
  }

  const int64_t period = 48;
  const int64_t p0 = env.cycle() + 20, s1 = p0 + 480, s2 = s1 + 480, s3 = s2 + 480, end = s3 + 480;
  bench.down(s1, s3, 1ull << 2);
  bench.down(s2, s3, 1ull << 1);
  for (int64_t c = p0; c < end; c += period)
    for (size_t i = 0; i < flows.size(); i++)
      bench.send(c + static_cast<int64_t>(i), flows[i].lane, flows[i].key, group, 0, static_cast<int>(i));

  bench.watch = [&](const Seen& seen) {
    if (seen.flow < 0) return;
    Tracked& flow = flows[seen.flow];
    uint64_t snap = bench.status(seen.t + 7);
    Path hash     = bench.expected_hash(group, flow.hash, snap);
    Path want     = hash;
    if (env.flowlet() && !flow.collides) {
      if (flow.has_path && ((snap >> flow.path) & 1)) {
        want = Path{flow.path, asl::kKeep};
      } else if (hash.kind != asl::kNoPath) {
        flow.has_path = true;
        flow.path     = hash.uplink;
      }
    }
    bench.expect_path(&seen, want, "snapshot " + hex(~snap & 0x1E) + " down");
    if (flow.sequence.empty() || flow.sequence.back() != seen.uplink) flow.sequence.push_back(seen.uplink);
  };
  bench.attach();
  bench.settle();

  printf("member_loss: uplink 2 down from %lld, uplink 1 down from %lld, both up from %lld\n",
         static_cast<long long>(s1), static_cast<long long>(s2), static_cast<long long>(s3));
  auto sequence = [](const std::vector<int>& uplinks) {
    std::string text;
    for (int uplink : uplinks) text += (text.empty() ? "" : " ") + std::to_string(uplink);
    return text;
  };
  printf("member_loss: colliding flow C (slot member 2, dividend %% 6 = 1) took uplinks %s\n",
         sequence(flows[1].sequence).c_str());
  printf("member_loss: %s flow F (slot member 2, dividend %% 6 = 1) took uplinks %s\n",
         env.flowlet() ? "tracked" : "hashed", sequence(flows[2].sequence).c_str());
  if (!env.flowlet()) {
    bench.check(flows[1].sequence == std::vector<int>{2, 3, 4, 2}, "C did not take uplinks 2 3 4 2");
    bench.check(flows[2].sequence == std::vector<int>{2, 3, 4, 2}, "F did not take uplinks 2 3 4 2");
  } else {
    bench.check(flows[1].sequence == std::vector<int>{2, 3, 4, 2}, "colliding C did not take uplinks 2 3 4 2");
    bench.check(flows[2].sequence == std::vector<int>{2, 3}, "tracked F did not take uplinks 2 3");
  }
  return bench.finish();
}

// -------------------------------------------------------------- collision then inherited install
bool test_collision_inherited(Env& env) {
  Bench bench(env, "collision_inherited");
  bring_up(bench);
  if (!need_flowlet(bench)) return bench.finish();

  bench.program(1, spread(env, {4, 5, 6, 7, 8, 9, 10, 11}));
  env.apb_write(reg::kGap, 32);
  if (env.cong()) env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();
  wait_window_clear(env);
  bench.attach();

  const int lane = 2, q = ASL_QUANTUM_MIN;
  Key owner    = bench.new_key(lane);
  Key collider = bench.partner_key(owner);
  Path owner_hash    = bench.expected_hash(1, bench.hash(owner), ~0ull);
  Path collider_hash = bench.expected_hash(1, bench.hash(collider), ~0ull);

  const std::array<int, 5> watched{asl::kCntStarts, asl::kCntHits, asl::kCntCollisions, asl::kCntInherited, asl::kCntCong};
  std::array<uint32_t, 5> before{};
  for (size_t i = 0; i < watched.size(); i++) before[i] = bench.counter(watched[i]);

  int64_t t0 = env.cycle() + 10;
  bench.send(t0, lane, owner, 1, 6, 1);
  bench.send(t0 + 100, lane, owner, 1, 6, 1);
  bench.send(t0 + 150, lane, collider, 1, 6, 2);
  bench.send(t0 + 300, lane, collider, 1, 6, 2);
  int64_t stale = first_cycle_with_quanta(t0 + 100, q, quanta_at(t0 + 100, q) + 40) + 3;
  bench.send(stale, lane, collider, 1, 6, 2);
  bench.send(stale + 50, lane, collider, 1, 6, 2);
  int64_t again = first_cycle_with_quanta(stale + 50, q, quanta_at(stale + 50, q) + 40) + 3;
  bench.send(again, lane, collider, 1, 6, 2);
  bench.send(again + 50, lane, owner, 1, 6, 1);
  bench.settle();

  const Seen* o1 = bench.nth(1, 0);
  if (env.cong())
    bench.check(o1 && o1->kind == asl::kCong && ((bench.members[1] >> o1->uplink) & 1),
                "O1 starts on a tile: " + bench.describe(o1));
  else
    bench.expect_path(o1, owner_hash, "O1 starts on its hash path");
  if (o1) bench.expect_keep(bench.nth(1, 1), o1->uplink, "O2 keeps");
  bench.expect_path(bench.nth(2, 0), collider_hash, "C1 collides");
  bench.expect_path(bench.nth(2, 1), collider_hash, "C2 collides");
  bench.expect_path(bench.nth(2, 2), collider_hash, "C3 installs its hash path inherited, no tile on a contended entry");
  bench.expect_keep(bench.nth(2, 3), collider_hash.uplink, "C4 keeps the inherited path");
  const Seen* c5 = bench.nth(2, 4);
  if (env.cong())
    bench.check(c5 && c5->kind == asl::kCong, "C5 after its gap starts on a tile: " + bench.describe(c5));
  else
    bench.expect_path(c5, collider_hash, "C5 after its gap starts on its hash path");
  bench.expect_path(bench.nth(1, 2), owner_hash, "O3 now collides with C's entry");

  std::array<uint32_t, 5> want = env.cong() ? std::array<uint32_t, 5>{3, 2, 3, 1, 2}
                                            : std::array<uint32_t, 5>{3, 2, 3, 3, 0};
  for (size_t i = 0; i < watched.size(); i++) {
    uint32_t delta = bench.counter(watched[i]) - before[i];
    bench.check(delta == want[i], std::string(asl::counter_name(watched[i])) + " grew by " +
                                      std::to_string(delta) + ", expected " + std::to_string(want[i]));
  }
  printf("collision_inherited: O %s %s %s, C", bench.describe(o1).c_str(), bench.describe(bench.nth(1, 1)).c_str(),
         bench.describe(bench.nth(1, 2)).c_str());
  for (int n = 0; n < 5; n++) printf(" %s", bench.nth(2, n) ? path_text(bench.nth(2, n)->uplink, bench.nth(2, n)->kind).c_str() : "none");
  printf("\n");
  return bench.finish();
}

// -------------------------------------------------------------- bank conflicts in the write buffer
bool test_bank_conflict(Env& env) {
  Bench bench(env, "bank_conflict");
  bring_up(bench);
  if (!need_flowlet(bench)) return bench.finish();

  bench.program(1, spread(env, {1, 6, 13, 22, 31, 38, 47, 55}));
  if (env.cong()) env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();
  wait_window_clear(env);
  env.apb_write(reg::kGap, 2000);

  const int per_lane = 16;
  std::array<std::vector<Key>, kLanes> flows;
  for (int lane = 0; lane < kLanes; lane++) {
    uint32_t bank = static_cast<uint32_t>(lane * 3 + 1) & 7;
    for (int i = 0; i < per_lane; i++)
      flows[lane].push_back(bench.new_key(lane, [bank](const Hash& h) { return h.bank() == bank; }));
  }
  bench.attach();

  // bursts of one-bank traffic from three active flows a lane, then idle
  int64_t c = env.cycle() + 10;
  int burst = 0, packets = 0;
  for (int round = 0; round < 2; round++) {
    for (int length : {2, 3, 4, 6, 8, 12, 16, 24, 32, 48, 64}) {
      for (int k = 0; k < length; k++, c++) {
        for (int lane = 0; lane < kLanes; lane++) {
          int pick = (burst * 2 + static_cast<int>(env.rand_below(3))) % per_lane;
          bench.send(c, lane, flows[lane][pick], 1, 40, lane * per_lane + pick);
          packets++;
        }
      }
      c += 20;
      burst++;
    }
  }
  bench.settle();
  env.run(40);

  int flows_seen = 0;
  for (int id = 0; id < kLanes * per_lane; id++) {
    const auto& seen = bench.of(id);
    if (seen.empty()) continue;
    flows_seen++;
    bench.expect_start(&seen[0], bench.members[1], "first packet of a one-bank flow");
    for (size_t n = 1; n < seen.size(); n++)
      bench.expect_keep(&seen[n], seen[0].uplink, "packet " + std::to_string(n) + " of a one-bank flow");
  }
  uint32_t wb_drop = bench.counter(asl::kCntWbDrop);
  uint32_t perr    = bench.counter(asl::kCntFltPerr);
  printf("bank_conflict: %d packets of %d flows in %d bursts, WB_DROP=%u FLT_PERR=%u\n", packets, flows_seen, burst,
         wb_drop, perr);
  bench.check(perr == 0, "FLT_PERR counted without an injected error");
  return bench.finish();
}

// -------------------------------------------------------------- congestion cases
bool test_cong_cases(Env& env) {
  Bench bench(env, "cong_cases");
  bring_up(bench);
  if (!env.cong()) {
    bench.check(false, "this test needs the full build");
    return bench.finish();
  }

  env.apb_write(reg::kAgePeriod, 0);
  bench.program(9, spread(env, {10, 11, 12, 13}));
  bench.program(10, spread(env, {5, 17, 33, 50}));
  env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();
  wait_window_clear(env);
  bench.attach();

  TileModel tiles;
  std::map<uint16_t, std::array<uint8_t, kUplinks>> remote;
  std::map<int, Path> expected;
  std::map<int, std::string> label;
  int flow_id = 0, overflow = 0;

  auto feed = [&](std::vector<std::tuple<uint16_t, uint8_t, uint8_t>> writes) {
    int64_t c = env.cycle() + 5;
    for (auto [leaf, tag, metric] : writes) {
      bench.arrive(c, static_cast<int>(c % kLanes), feedback_shim(leaf, tag, metric));
      remote[leaf][tag] = metric;
      c++;
    }
    bench.settle();
    env.run(10);
  };

  // one cycle of starts, (lane, group, leaf) each
  int64_t next = 0;
  auto starts = [&](std::vector<std::tuple<int, uint8_t, uint16_t>> requests, const std::string& what) {
    if (next <= env.cycle() + 4) next = env.cycle() + 5;
    unsigned mask = 0;
    for (auto [lane, group, leaf] : requests) mask |= 1u << lane;
    std::array<int, kLanes> tile = tiles.grant(mask);
    overflow += std::max(0, static_cast<int>(requests.size()) - 2);
    for (auto [lane, group, leaf] : requests) {
      Key key   = bench.new_key(lane);
      Hash hash = bench.hash(key);
      Path want = bench.expected_hash(group, hash, ~0ull);
      if (tile[lane] >= 0) {
        std::array<uint8_t, kUplinks> value = remote[leaf];
        int choice = tiles.choose(tile[lane], group, bench.members[group], value);
        want       = Path{static_cast<uint8_t>(choice), asl::kCong};
      }
      bench.send(next, lane, key, group, leaf, flow_id);
      expected[flow_id] = want;
      label[flow_id]    = what + " lane " + std::to_string(lane) + " leaf " + std::to_string(leaf) +
                       (tile[lane] >= 0 ? " tile " + std::to_string(tile[lane]) : " no tile");
      flow_id++;
    }
    next += 6;
  };
  uint32_t overflow_before = bench.counter(asl::kCntTileOvf);

  // feedback for tags outside the group
  const uint16_t leaf_d = 100;
  feed({{leaf_d, 10, 5}, {leaf_d, 11, 5}, {leaf_d, 12, 5}, {leaf_d, 13, 2}, {leaf_d, 40, 0}, {leaf_d, 41, 1}});
  for (int i = 0; i < 6; i++) starts({{i % kLanes, 9, leaf_d}}, "unique minimum");
  bench.settle();
  feed({{leaf_d, 0, 0}, {leaf_d, 63, 0}, {leaf_d, 14, 0}, {leaf_d, 9, 0}, {leaf_d, 40, 7}});
  for (int i = 0; i < 6; i++) starts({{i % kLanes, 9, leaf_d}}, "outside tags fed");
  bench.settle();
  feed({{leaf_d, 13, 6}});
  for (int i = 0; i < 6; i++) starts({{i % kLanes, 9, leaf_d}}, "three-way tie");
  bench.settle();

  // two starts a cycle to leaves of one leaf bank
  feed({{8, 10, 6}, {8, 11, 6}, {8, 12, 6}, {8, 13, 1}, {16, 10, 1}, {16, 11, 6}, {16, 12, 6}, {16, 13, 6}});
  for (auto [first, second] : std::vector<std::pair<int, int>>{{0, 1}, {2, 3}, {1, 3}, {2, 0}})
    starts({{first, 9, 8}, {second, 9, 16}}, "leaf bank pair");
  for (int i = 0; i < 3; i++) starts({{0, 9, 8}, {1, 9, 16}, {2, 9, 8}, {3, 9, 16}}, "four starts");
  bench.settle();

  // tie rotation with every metric equal
  const uint16_t leaf_e = 300;
  for (int i = 0; i < 8; i++) starts({{(i * 3) % kLanes, 10, leaf_e}}, "tie rotation single");
  for (int i = 0; i < 6; i++) starts({{i % kLanes, 10, leaf_e}, {(i + 1) % kLanes, 10, leaf_e}}, "tie rotation pair");
  bench.settle();
  env.run(20);

  for (int id = 0; id < flow_id; id++) bench.expect_path(bench.nth(id, 0), expected[id], label[id]);
  uint32_t overflow_delta = bench.counter(asl::kCntTileOvf) - overflow_before;
  bench.check(overflow_delta == static_cast<uint32_t>(overflow),
              "TILE_OVF grew by " + std::to_string(overflow_delta) + ", expected " + std::to_string(overflow));
  printf("cong_cases: %d starts checked against arbitration and tile choice, TILE_OVF +%u\n", flow_id, overflow_delta);
  for (int id = 0; id < flow_id; id++)
    if (label[id].rfind("tie rotation", 0) == 0 || label[id].rfind("three-way", 0) == 0)
      printf("  %s -> %s\n", label[id].c_str(), bench.describe(bench.nth(id, 0)).c_str());
  return bench.finish();
}

// -------------------------------------------------------------- class edges
// Phase writes: one flow of lane 0 at ages 0, 1, 2, 1 and 2 of its stored
// timestamp, with FLT_WRITES read between the packets. Phases GAP 6 and GAP
// 3072: a flow back at age G keeps its path and one at G + 1 starts, and a
// flow of the same index and another tag at age GAP collides and at GAP + 1
// starts. At GAP 3072 the sweeper of lane 3 reads one entry at age 3072,
// which it leaves, and another at age 3073, which it clears.
namespace {

constexpr int kLagQuantum = ASL_QUANTUM_MIN;
constexpr int kLagOffset  = 8;  // cycles into a quantum, away from both edges
constexpr int kBitValid   = 37;

// a cycle well inside the quantum that lies age quanta after that of cycle written
int64_t at_age(int64_t written, uint32_t age) {
  return first_cycle_with_quanta(written, kLagQuantum, quanta_at(written, kLagQuantum) + age) + kLagOffset;
}

// the model's class of a decision, by name
const char* class_text(const Seen* seen) {
  static const char* const names[] = {"untracked", "hit", "start", "collision"};
  return seen ? names[seen->trace.cls & 3] : "missing";
}

struct LagCounts {
  uint32_t starts     = 0;
  uint32_t hits       = 0;
  uint32_t collisions = 0;
};

LagCounts lag_counts(Bench& bench) {
  return {bench.counter(asl::kCntStarts), bench.counter(asl::kCntHits), bench.counter(asl::kCntCollisions)};
}

// A flow back at G and G + 1, and a second flow of the same index at GAP
// and GAP + 1, on lanes 0 to 2. other_starts counts the starts of
// packets planned elsewhere in the span. Returns the next free flow id.
int lag_edges(Bench& bench, uint32_t gap, int flow_id, uint32_t other_starts) {
  Env& env = bench.env;
  const std::string label = "GAP " + std::to_string(gap);
  const LagCounts before  = lag_counts(bench);
  const int64_t start     = env.cycle() + 40;

  // flows and their partners
  const int keep = flow_id++, late = flow_id++;
  const int owner_near = flow_id++, partner_near = flow_id++;
  const int owner_far = flow_id++, partner_far = flow_id++;
  const Key keep_key       = bench.new_key(0);
  const Key late_key       = bench.new_key(1);
  const Key owner_near_key = bench.new_key(2);
  const Key owner_far_key  = bench.new_key(0);
  const Key partner_near_key = bench.partner_key(owner_near_key);
  const Key partner_far_key  = bench.partner_key(owner_far_key);

  // first packets, each one quantum apart so the ages are exact
  const int64_t keep_first = at_age(start, 0);
  const int64_t late_first = at_age(start, 1);
  const int64_t near_first = at_age(start, 2);
  const int64_t far_first  = at_age(start, 3);
  bench.send(keep_first, 0, keep_key, 1, 5, keep);
  bench.send(late_first, 1, late_key, 1, 5, late);
  bench.send(near_first, 2, owner_near_key, 1, 5, owner_near);
  bench.send(far_first, 0, owner_far_key, 1, 5, owner_far);

  // returns at the edges; the owners follow their partners in the same quantum
  bench.send(at_age(keep_first, gap), 0, keep_key, 1, 5, keep);
  bench.send(at_age(late_first, gap + 1), 1, late_key, 1, 5, late);
  const int64_t near_back = at_age(near_first, gap) - 4;
  bench.send(near_back, 2, partner_near_key, 1, 5, partner_near);
  bench.send(near_back + 6, 2, owner_near_key, 1, 5, owner_near);
  const int64_t far_back = at_age(far_first, gap + 1) - 4;
  bench.send(far_back, 0, partner_far_key, 1, 5, partner_far);
  bench.send(far_back + 6, 0, owner_far_key, 1, 5, owner_far);
  bench.send(far_back + 11, 0, partner_far_key, 1, 5, partner_far);
  while (env.cycle() < far_back + 11 + kLatency + 4) {
    if (env.cycle() + 300 < far_back) env.run(256);
    else env.tick();
  }
  bench.settle();

  auto expect_gap = [&](const Seen* seen, const std::string& what) {
    bench.check(seen && seen->trace.gap == gap && seen->trace.gap_reg == gap && !seen->trace.adapted,
                label + " " + what + ": G " + std::to_string(seen ? seen->trace.gap : 0) + ", expected GAP");
  };
  auto expect_age = [&](const Seen* seen, uint32_t age, const std::string& what) {
    bench.check(seen && seen->trace.age == age, label + " " + what + ": model age " +
                                                    std::to_string(seen ? seen->trace.age : 0) + ", planned " +
                                                    std::to_string(age));
  };
  auto expect_class = [&](const Seen* seen, uint8_t cls, const std::string& what) {
    static const char* const names[] = {"untracked", "hit", "start", "collision"};
    bench.check(seen && seen->trace.cls == cls,
                label + " " + what + ": model class " + class_text(seen) + ", expected " + names[cls & 3]);
  };

  // G: kept, and the hit rewrites the timestamp
  const Seen* keep_one = bench.nth(keep, 0);
  const Seen* keep_two = bench.nth(keep, 1);
  bench.expect_start(keep_one, bench.members[1], label + " first packet of the kept flow");
  if (keep_one) bench.expect_keep(keep_two, keep_one->uplink, label + " flow back at age G");
  expect_class(keep_two, asl::kClassHit, "flow back at age G");
  expect_age(keep_two, gap, "flow back at age G");
  expect_gap(keep_two, "flow back at age G");
  bench.check(keep_two && keep_two->trace.wrote, label + " hit at age G wrote no timestamp in the model");

  // G + 1: a new flowlet
  const Seen* late_two = bench.nth(late, 1);
  bench.expect_start(late_two, bench.members[1], label + " flow back at age G + 1");
  expect_class(late_two, asl::kClassStart, "flow back at age G + 1");
  expect_age(late_two, gap + 1, "flow back at age G + 1");
  expect_gap(late_two, "flow back at age G + 1");

  // GAP, another tag: a collision on the hash path, the owner keeps its entry
  const Seen* near_owner   = bench.nth(owner_near, 0);
  const Seen* near_partner = bench.nth(partner_near, 0);
  bench.expect_path(near_partner, bench.expected_hash(1, bench.hash(partner_near_key), ~0ull),
                    label + " other flow of the index at age GAP takes its hash path");
  expect_class(near_partner, asl::kClassCollision, "other flow of the index at age GAP");
  expect_age(near_partner, gap, "other flow of the index at age GAP");
  if (near_owner)
    bench.expect_keep(bench.nth(owner_near, 1), near_owner->uplink, label + " owner back after the collision");

  // GAP + 1, another tag: a start that takes the entry over
  const Seen* far_owner   = bench.nth(owner_far, 1);
  const Seen* far_partner = bench.nth(partner_far, 0);
  bench.expect_start(far_partner, bench.members[1], label + " other flow of the index at age GAP + 1");
  expect_class(far_partner, asl::kClassStart, "other flow of the index at age GAP + 1");
  expect_age(far_partner, gap + 1, "other flow of the index at age GAP + 1");
  bench.expect_path(far_owner, bench.expected_hash(1, bench.hash(owner_far_key), ~0ull),
                    label + " owner back after the takeover collides");
  expect_class(far_owner, asl::kClassCollision, "owner back after the takeover");
  if (far_partner)
    bench.expect_keep(bench.nth(partner_far, 1), far_partner->uplink, label + " new owner keeps its flowlet");

  // class counters: six starts, three hits, two collisions
  const LagCounts after = lag_counts(bench);
  const uint32_t starts = after.starts - before.starts - other_starts, hits = after.hits - before.hits;
  const uint32_t collisions = after.collisions - before.collisions;
  bench.check(starts == 6 && hits == 3 && collisions == 2,
              label + " STARTS +" + std::to_string(starts) + ", HITS +" + std::to_string(hits) + ", COLLISIONS +" +
                  std::to_string(collisions) + ", expected +6, +3 and +2");
  printf("class_edge GAP %u: G %s, G + 1 %s, other tag at GAP %s then owner %s, at GAP + 1 %s then owner %s\n",
         gap, bench.describe(keep_two).c_str(), bench.describe(late_two).c_str(),
         bench.describe(near_partner).c_str(), bench.describe(bench.nth(owner_near, 1)).c_str(),
         bench.describe(far_partner).c_str(), bench.describe(far_owner).c_str());
  return flow_id;
}

// the cycle of the model's next read of a sweeper row, or -1
int64_t next_row_read(Env& env, int lane, uint32_t index, int64_t limit) {
  const int bank = static_cast<int>(index & 7), row = static_cast<int>(index >> 3);
  auto reading   = [&]() {
    return env.model().sweep_reading(lane, bank) && env.model().sweep_row(lane, bank) == row;
  };
  bool before = reading();
  while (env.cycle() < limit) {
    env.tick();
    const bool now = reading();
    if (before && !now && env.model().sweep_row(lane, bank) == row) return env.cycle() - 1;
    before = now;
  }
  env.fail("class_edge: no sweeper read of lane " + std::to_string(lane) + " index " + std::to_string(index) +
           " by cycle " + std::to_string(limit));
  return -1;
}

bool entry_valid(Bench& bench, int lane, uint32_t index) {
  uint64_t word = 0;
  if (!read_word(flt_ram(lane, static_cast<int>(index & 7)), static_cast<int>(index >> 3), word)) {
    bench.check(false, "no VPI access to " + flt_ram(lane, static_cast<int>(index & 7)));
    return false;
  }
  return (word >> kBitValid) & 1;
}

}  // namespace

bool test_class_edge(Env& env) {
  Bench bench(env, "class_edge");
  bring_up(bench);
  if (!need_flowlet(bench)) return bench.finish();

  bench.program(1, spread(env, {4, 9, 17, 22, 31, 36, 47, 53}));
  if (env.cong()) env.apb_write(reg::kCtrl, ASL_CTRL_CONG_EN_MASK);
  env.apb_write(reg::kGap, 6);
  env.wait_init_done();
  wait_window_clear(env);
  bench.attach();
  int flow_id = 0;

  // writes
  {
    const int flow = flow_id++;
    const Key key  = bench.new_key(0);
    const int64_t first = first_cycle_with_quanta(env.cycle() + 40, kLagQuantum,
                                                  quanta_at(env.cycle() + 40, kLagQuantum) + 1) + 1;
    // every hit in a new quantum writes, so each age is taken from the packet before
    const std::array<uint32_t, 5> ages{0, 1, 2, 1, 2};
    const std::array<bool, 5> writes{false, true, true, true, true};
    std::array<int64_t, 6> sent{};
    sent[0] = first;
    sent[1] = first + 2;
    for (int i = 1; i < 5; i++) sent[i + 1] = at_age(sent[i], ages[i]) - 2;
    for (int64_t t : sent) bench.send(t, 0, key, 1, 3, flow);

    // FLT_WRITES before the flow and after each hit. A write of a packet
    // in t drains in t+17 on a quiet lane and is read from t+22, and the
    // start and the hit at age 0 are read together.
    const uint16_t writes_addr = static_cast<uint16_t>(reg::kCounters + 4 * asl::kCntFltWrites);
    auto writes_in = [&](int64_t cycle) {
      bench.check(env.cycle() < cycle - 2, "writes: FLT_WRITES read for cycle " + std::to_string(cycle) + " is late");
      return read_in_cycle(env, writes_addr, cycle);
    };
    const uint32_t base = writes_in(first - 4);
    std::array<uint32_t, 5> seen{};
    for (int i = 0; i < 5; i++) seen[i] = writes_in(sent[i + 1] + 23);
    bench.settle();

    const Seen* start = bench.nth(flow, 0);
    bench.expect_start(start, bench.members[1], "writes: first packet");
    bench.check(start && start->trace.wrote, "writes: the start wrote no entry in the model");
    std::string row;
    for (int i = 0; i < 5; i++) {
      const Seen* seen_packet = bench.nth(flow, static_cast<size_t>(i + 1));
      const std::string what  = "writes: packet at age " + std::to_string(ages[i]) + " (t=" + std::to_string(sent[i + 1]) + ")";
      if (start) bench.expect_keep(seen_packet, start->uplink, what);
      bench.check(seen_packet && seen_packet->trace.cls == asl::kClassHit && seen_packet->trace.age == ages[i],
                  what + ": model class " + class_text(seen_packet) + " age " +
                      std::to_string(seen_packet ? seen_packet->trace.age : 0));
      bench.check(seen_packet && seen_packet->trace.wrote == writes[i],
                  what + ": model write " + std::to_string(seen_packet ? seen_packet->trace.wrote : -1) +
                      ", expected " + std::to_string(writes[i]));
      row += " " + std::to_string(ages[i]) + (seen_packet && seen_packet->trace.wrote ? "w" : "-");
    }
    const std::array<uint32_t, 5> want{1, 2, 3, 4, 5};
    std::string counts;
    for (int i = 0; i < 5; i++) {
      counts += " " + std::to_string(seen[i] - base);
      bench.check(seen[i] - base == want[i], "writes: FLT_WRITES +" + std::to_string(seen[i] - base) +
                                                 " after the hit at age " + std::to_string(ages[i]) + " (t=" +
                                                 std::to_string(sent[i + 1]) + "), expected +" + std::to_string(want[i]));
    }
    printf("class_edge writes: ages of the hits (w a write in the model):%s, FLT_WRITES after each hit:%s\n",
           row.c_str(), counts.c_str());
  }

  // GAP 6
  flow_id = lag_edges(bench, 6, flow_id, 0);

  // GAP 3072, on a cleared table so that no older entry expires meanwhile
  bench.check(env.flush(), "flush refused");
  env.wait_init_done();
  wait_window_clear(env);
  env.apb_write(reg::kGap, ASL_GAP_MAX);

  // sweeper rows of lane 3, read every pass at a fixed cycle while the lane is quiet
  const int lane = 3;
  // A = max(GAP, 2047) from section 5.8, not from the model
  const uint32_t clear_age = std::max<uint32_t>(ASL_GAP_MAX, asl::kClearAgeMin);
  struct Planted {
    uint32_t index;
    uint32_t age;
    int      flow;
    int64_t  read = -1;  // planned read cycle
    int64_t  sent = -1;
  };
  std::array<Planted, 2> planted{Planted{8 * 700 + 5, clear_age, flow_id++}, Planted{8 * 1400 + 5, clear_age + 1, flow_id++}};
  std::array<Key, 2> planted_key;
  const int64_t watch_limit = env.cycle() + 3 * 4200;
  const int64_t one_read    = next_row_read(env, lane, planted[0].index, watch_limit);
  const int64_t two_read    = next_row_read(env, lane, planted[0].index, watch_limit);
  const int64_t other_read  = next_row_read(env, lane, planted[1].index, watch_limit);
  const int64_t pass        = one_read >= 0 && two_read >= 0 && other_read >= 0 ? two_read - one_read : 0;
  const int64_t earliest    = env.cycle() + 2500;
  for (size_t i = 0; i < planted.size() && pass > 0; i++) {
    Planted& entry = planted[i];
    planted_key[i] = bench.new_key(lane, [&](const Hash& hash) { return hash.index() == entry.index; });
    const int64_t seen_read = i == 0 ? two_read : other_read;
    for (int64_t k = 1; entry.read < 0; k++) {
      // a planned read well inside its quantum, with room for a few cycles of delay
      const int64_t read = seen_read + k * pass;
      const int64_t q    = quanta_at(read, kLagQuantum);
      if (quanta_at(read - 3, kLagQuantum) != q || quanta_at(read + 6, kLagQuantum) != q) continue;
      const int64_t sent = first_cycle_with_quanta(earliest, kLagQuantum, q - entry.age) + kLagOffset;
      if (quanta_at(sent, kLagQuantum) != q - entry.age || sent < earliest) continue;
      entry.read = read;
      entry.sent = sent;
    }
  }
  bench.check(pass > 0, "sweeper: no pass time measured on lane 3");

  // the edge flows of lanes 0 to 2 run while the planted entries age
  for (size_t i = 0; i < planted.size() && pass > 0; i++)
    bench.send(planted[i].sent, lane, planted_key[i], 1, 3, planted[i].flow);
  flow_id = lag_edges(bench, ASL_GAP_MAX, flow_id, pass > 0 ? static_cast<uint32_t>(planted.size()) : 0u);

  // visits in the order of their planned reads
  std::array<size_t, 2> order{0, 1};
  if (planted[1].read < planted[0].read) std::swap(order[0], order[1]);
  for (size_t i : order) {
    if (pass <= 0) break;
    Planted& entry   = planted[i];
    const Seen* sent = bench.nth(entry.flow, 0);
    bench.check(sent && sent->trace.wrote && sent->trace.cls == asl::kClassStart,
                "sweeper: planted entry " + std::to_string(entry.index) + " was not written by a start");
    if (env.cycle() > entry.read - 40) {
      bench.check(false, "sweeper: planned read of index " + std::to_string(entry.index) + " in cycle " +
                             std::to_string(entry.read) + " already passed");
      continue;
    }
    while (env.cycle() < entry.read - 30) env.tick();
    const uint16_t writes_addr = static_cast<uint16_t>(reg::kCounters + 4 * asl::kCntFltWrites);
    const uint32_t writes_before = env.apb_read(writes_addr);
    const int64_t read = next_row_read(env, lane, entry.index, entry.read + 40);
    if (read < 0) continue;
    while (env.cycle() < read + 8) env.tick();
    const uint32_t age  = (stamp_at(read, kLagQuantum) - static_cast<uint32_t>(sent ? sent->trace.tq : 0)) & 0xFFF;
    const bool valid    = entry_valid(bench, lane, entry.index);
    const uint32_t writes = read_in_cycle(env, writes_addr, read + 12) - writes_before;
    const bool cleared  = entry.age > clear_age;
    printf("class_edge sweeper: index %u written at t=%lld, read in cycle %lld (planned %lld) at age %u, clear age %u, "
           "valid after the visit %d, FLT_WRITES +%u\n",
           entry.index, static_cast<long long>(sent ? sent->t : -1), static_cast<long long>(read),
           static_cast<long long>(entry.read), age, clear_age, valid, writes);
    if (age != entry.age) {
      bench.check(false, "sweeper: index " + std::to_string(entry.index) + " read at age " + std::to_string(age) +
                             ", planned " + std::to_string(entry.age) + ", so the plan missed its case");
      continue;
    }
    bench.check(valid != cleared, "sweeper: entry read at age " + std::to_string(age) + " is " +
                                      (valid ? "still valid" : "cleared") + ", clear age " + std::to_string(clear_age));
    bench.check(writes == (cleared ? 1u : 0u), "sweeper: FLT_WRITES +" + std::to_string(writes) + " over the visit at age " +
                                                   std::to_string(age));
  }

  bench.check(bench.counter(asl::kCntSweepOvr) == 0, "SWEEP_OVR is not zero");
  return bench.finish();
}

// -------------------------------------------------------------- T3 activity figures
// The power build links dv/gate/power_saif.cpp, which records the switching
// activity of the counted span. The test builds have no trace, so the hooks
// are weak and stay null there.
extern "C" bool asl_power_open(const char* path) __attribute__((weak));
extern "C" void asl_power_sample(int64_t cycles) __attribute__((weak));
extern "C" bool asl_power_close() __attribute__((weak));

bool test_t3(Env& env) {
  Bench bench(env, "t3");
  VerilatedContext* context = Verilated::threadContextp();

  // load in percent of lane cycles that carry a descriptor
  int load = 100;
  if (const char* arg = context->commandArgsPlusMatch("load=")) {
    if (*arg) load = std::atoi(arg + 6);
  }
  std::string saif;
  if (const char* arg = context->commandArgsPlusMatch("saif=")) {
    if (*arg) saif = arg + 6;
  }
  bring_up(bench);
  if (!env.cong()) {
    bench.check(false, "this test needs the full build");
    return bench.finish();
  }
  if (load < 1 || load > 100) {
    bench.check(false, "+load must be 1 to 100, got " + std::to_string(load));
    return bench.finish();
  }
  if (!saif.empty() && !asl_power_open) {
    bench.check(false, "+saif needs the power build, this build has no activity trace");
    return bench.finish();
  }

  std::vector<uint8_t> groups;
  for (int g = 0; g < 8; g++) {
    uint8_t group = static_cast<uint8_t>(20 + g);
    std::vector<uint8_t> all(kUplinks);
    for (int m = 0; m < kUplinks; m++) all[m] = static_cast<uint8_t>(m);
    std::shuffle(all.begin(), all.end(), env.rng);
    all.resize(16);
    bench.program(group, spread(env, all));
    groups.push_back(group);
  }
  env.apb_write(reg::kCtrl, 1);
  env.wait_init_done();
  wait_window_clear(env);

  // Each lane interleaves four live flows in turn and opens exactly one new
  // flow in every 20 descriptors, in place of its oldest, at a phase of its
  // own so that no two starts share a cycle. Keys have unused indices, so
  // every new flow is a clean start and every other descriptor continues a
  // flow a few descriptors behind its last packet. Below full load a lane
  // sends in evenly spaced cycles, and its tx events and feedback arrivals
  // are drawn only in those cycles, so they scale with the load too.
  const int period = 20;
  const int active = 4;
  std::array<std::vector<Flow>, kLanes> live;
  std::array<int, kLanes> turn{}, oldest{};
  auto fresh_flow = [&](int lane) {
    Flow flow = env.new_flow(lane, groups, 1024);
    flow.key  = bench.new_key(lane);
    return flow;
  };
  auto sends = [&](int64_t t, int lane) { return (t + 5 * lane) * load % 100 < load; };
  auto starts_flow = [&](int64_t t, int lane) {
    return sends(t, lane) && (t + 5 * lane) * load / 100 % period == 0;
  };
  for (int lane = 0; lane < kLanes; lane++)
    for (int i = 0; i < active; i++) live[lane].push_back(fresh_flow(lane));
  bench.background = [&](Env& e, CycleIn& in) {
    const int64_t c = e.cycle();
    for (int lane = 0; lane < kLanes; lane++) {
      if (!sends(c, lane)) continue;
      int pick = turn[lane];
      if (starts_flow(c, lane)) {
        pick         = oldest[lane];
        oldest[lane] = (oldest[lane] + 1) % active;
        live[lane][pick] = fresh_flow(lane);
      } else {
        turn[lane] = (turn[lane] + 1) % active;
      }
      const Flow& flow  = live[lane][pick];
      asl::DescIn& desc = in.desc[lane];
      desc.valid = true;
      desc.key   = flow.key;
      desc.group = flow.group;
      desc.leaf  = flow.leaf;
      desc.len   = static_cast<uint16_t>(64 + e.rand_below(1400));
      if (e.chance(0.5)) {
        in.tx[lane].valid  = true;
        in.tx[lane].uplink = static_cast<uint8_t>(e.rand_below(kUplinks));
        in.tx[lane].bytes  = static_cast<uint16_t>(64 + e.rand_below(1400));
      }
      if (e.chance(0.25))
        in.arr[lane] = asl::ArrIn{true, feedback_shim(static_cast<uint16_t>(e.rand_below(1024)),
                                                      static_cast<uint8_t>(e.rand_below(kUplinks)),
                                                      static_cast<uint8_t>(e.rand_below(8)))};
    }
  };

  // The counters are cleared in cycle W and count the grants of descriptors
  // from cycle W-8, whose grants come in t+9.
  int64_t span_from = INT64_MAX, span_to = INT64_MAX;
  std::set<int64_t> granted_cycles;
  uint64_t descriptors = 0, new_flows = 0, granted_starts = 0, lane_writes = 0;
  bench.watch = [&](const Seen& seen) {
    if (seen.t < span_from || seen.t >= span_to) return;
    bool scheduled = starts_flow(seen.t, seen.lane);
    descriptors++;
    if (scheduled) new_flows++;
    if (seen.trace.wrote) lane_writes++;
    if (scheduled) bench.check(seen.trace.cls == asl::kClassStart && seen.trace.request,
                               "new flow at t=" + std::to_string(seen.t) + " lane " + std::to_string(seen.lane) +
                                   " did not request a tile as a start");
    if (!seen.trace.granted) return;
    granted_cycles.insert(seen.t);
    if (seen.trace.cls == asl::kClassStart && scheduled) granted_starts++;
    else bench.check(false, "tile granted to a descriptor that continues its flow at t=" + std::to_string(seen.t) +
                                " lane " + std::to_string(seen.lane));
  };
  bench.attach();

  // warm-up to steady state
  // The sweeper clears a flow's entry more than A quanta after its last
  // packet, and at most one pass later. The count starts only when the flows
  // that ended early in the run have been cleared, so clears keep pace with
  // the flows that end and FLT_WRITES holds both shares.
  const uint32_t gap          = env.apb_read(reg::kGap);
  const int64_t  warm_quanta  = static_cast<int64_t>(asl::sweep_clear_age(gap)) + asl::sweep_limit(gap) + 1;
  const int64_t  warm_from    = env.model().quanta();
  const int64_t  warm_started = env.cycle();
  while (env.model().quanta() - warm_from < warm_quanta) env.run(64);
  const int64_t warm_cycles = env.cycle() - warm_started;
  const int64_t warm_run    = env.model().quanta() - warm_from;

  const int64_t cycles = 30000;
  env.apb_write(reg::kCmd, ASL_CMD_CLEAR_CNT_MASK);
  span_from = env.cycle() - 1 - 8;
  span_to   = span_from + cycles;
  int64_t sweeps_before = 0;
  for (int lane = 0; lane < kLanes; lane++) sweeps_before += env.model().sweep_writes(lane);

  // activity window, from the counter clear to the last loaded cycle
  const int64_t window_from = env.cycle();
  if (!saif.empty() && !asl_power_open(saif.c_str())) {
    bench.check(false, "cannot open activity file " + saif);
    return bench.finish();
  }
  while (env.cycle() < span_to) {
    env.tick();
    if (!saif.empty()) asl_power_sample(env.cycle() - window_from);
  }
  if (!saif.empty()) {
    bench.check(asl_power_close(), "activity file " + saif + " was not written");
    printf("T3: activity window from cycle %lld to %lld, %lld cycles, in %s\n",
           static_cast<long long>(window_from), static_cast<long long>(span_to),
           static_cast<long long>(span_to - window_from), saif.c_str());
  }
  int64_t sweeps = -sweeps_before;
  for (int lane = 0; lane < kLanes; lane++) sweeps += env.model().sweep_writes(lane);
  bench.background = nullptr;
  env.run(40);

  // keys of unused indices for every new flow
  size_t most_used = 0;
  for (int lane = 0; lane < kLanes; lane++) most_used = std::max(most_used, bench.used[lane].size());
  bench.check(most_used < static_cast<size_t>(asl::kFltEntries),
              "the key pool of a lane ran out of unused indices (" + std::to_string(most_used) + ")");

  uint32_t row_reads  = bench.counter(asl::kCntRowReads);
  uint32_t flt_writes = bench.counter(asl::kCntFltWrites);
  uint32_t tile_use   = bench.counter(asl::kCntTileUse);
  uint32_t starts     = bench.counter(asl::kCntStarts);
  uint32_t hits       = bench.counter(asl::kCntHits);

  // every tile enable must belong to a start that the test scheduled
  bench.check(tile_use == granted_starts && row_reads == granted_starts && granted_starts == new_flows,
              "TILE_USE " + std::to_string(tile_use) + ", ROW_READS " + std::to_string(row_reads) +
                  ", granted starts of the model " + std::to_string(granted_starts) + ", new flows " +
                  std::to_string(new_flows));

  double packets           = static_cast<double>(descriptors);
  double continuation      = 1.0 - static_cast<double>(new_flows) / packets;
  double reads_per_packet  = row_reads / packets;
  double writes_per_packet = flt_writes / packets;
  double selector_use      = static_cast<double>(tile_use) / (2.0 * cycles);
  double tile_per_start    = new_flows ? static_cast<double>(tile_use) / new_flows : 0.0;
  double any_tile          = static_cast<double>(granted_cycles.size()) / cycles;
  double planned_use       = kLanes * load / 100.0 / period / 2.0;
  // The targets apply at full rate. At a lower +load the workload differs,
  // so its figures are printed against the same targets and not judged.
  const bool judged     = load == 100;
  const bool reads_met  = descriptors > 0 && uint64_t{row_reads} * 100 <= 8 * descriptors;
  const bool writes_met = descriptors > 0 && uint64_t{flt_writes} * 4 <= descriptors;
  const bool use_met    = uint64_t{tile_use} * 10 <= 2 * static_cast<uint64_t>(cycles);
  auto verdict = [judged](bool met) { return met ? "met" : judged ? "missed" : "missed, not judged"; };
  printf("T3: %llu descriptors in %lld cycles at %d%% load, %d live flows a lane, %llu new flows, "
         "continuation %.4f, STARTS %u, HITS %u\n",
         static_cast<unsigned long long>(descriptors), static_cast<long long>(cycles), load, active,
         static_cast<unsigned long long>(new_flows), continuation, starts, hits);
  printf("T3: counted after a warm-up of %lld cycles (%lld quanta, clear age %u plus pass limit %d of GAP %u), "
         "%zu of %d indices used on the busiest lane\n",
         static_cast<long long>(warm_cycles), static_cast<long long>(warm_run),
         asl::sweep_clear_age(gap), asl::sweep_limit(gap), gap, most_used, asl::kFltEntries);
  printf("T3: row reads per packet      %.4f (ROW_READS %u, target <= 0.08) %s\n", reads_per_packet, row_reads,
         verdict(reads_met));
  printf("T3: flowlet writes per packet %.4f (FLT_WRITES %u, target <= 0.25) %s\n", writes_per_packet, flt_writes,
         verdict(writes_met));
  printf("T3: selector use              %.2f%% (TILE_USE %u over 2 x cycles, target <= 10%%) %s, "
         "continuation %.4f, tile cycles per start %.3f\n",
         100.0 * selector_use, tile_use, verdict(use_met), continuation, tile_per_start);
  printf("T3: selector use of the workload %.2f%% (one tile cycle for each of %d lanes x %d%% load / %d)\n",
         100.0 * planned_use, kLanes, load, period);
  printf("T3: cycles with any tile enabled %.2f%% (grants of the reference model, no target)\n", 100.0 * any_tile);
  printf("T3: descriptor writes of the reference model %.4f a packet, the rest of FLT_WRITES is sweeper writes\n",
         lane_writes / packets);
  printf("T3: sweeper share of FLT_WRITES %.4f a packet (FLT_WRITES less descriptor writes %lld, "
         "sweep writes of the reference model %lld)\n",
         (static_cast<double>(flt_writes) - static_cast<double>(lane_writes)) / packets,
         static_cast<long long>(flt_writes) - static_cast<long long>(lane_writes), static_cast<long long>(sweeps));
  if (judged) {
    bench.check(reads_met, "T3 row reads per packet " + std::to_string(reads_per_packet) + " above 0.08");
    bench.check(writes_met, "T3 flowlet writes per packet " + std::to_string(writes_per_packet) + " above 0.25");
    bench.check(use_met, "T3 selector use " + std::to_string(100.0 * selector_use) + "% above 10%");
  } else {
    printf("T3: %d%% load is not the full-rate workload of the targets, so the figures above are not judged\n",
           load);
  }
  return bench.finish();
}

}  // namespace tb
