// ============================================================================
// tb_repair.cpp : paths kept through reserve levels, runs and held slots
// ============================================================================
#include "tb_repair.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"
#include "tb_review.h"
#include "tb_wbuf_bench.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using wbuf::FlowInfo;

namespace {

// -------------------------------------------------------------- settings
constexpr uint64_t kPeriod  = ASL_CLK_PERIOD_RESET;
constexpr int      kQuantum = 6;
constexpr int      kLane    = 0;
constexpr int      kBank    = 2;
constexpr int      kMembers = 8;
constexpr uint16_t kLength  = 64;
constexpr int      kFlows   = 40;
constexpr int      kPause   = 48;    // cycles of a flood pause
constexpr int      kHundred = 2048;  // cycles of 100 quanta of 64 ns
constexpr int      kFifty   = 1024;

// -------------------------------------------------------------- timebase
// CLK_PERIOD keeps its reset value and the quantum is 64 ns, so the
// timestamp of a cycle follows from its number (section 5.6).
int64_t quanta_at(int64_t c) { return static_cast<int64_t>(((static_cast<uint64_t>(c) * kPeriod) >> 16) >> kQuantum); }

int64_t first_cycle_of(int64_t q) {
  int64_t c = std::max<int64_t>(0, static_cast<int64_t>((static_cast<uint64_t>(q) << (kQuantum + 16)) / kPeriod) - 2);
  while (quanta_at(c) < q) c++;
  return c;
}

int64_t last_cycle_of(int64_t q) { return first_cycle_of(q + 1) - 1; }

// -------------------------------------------------------------- names
const char* kind_name(int kind) {
  static const char* const names[] = {"keep", "cong", "hash", "remap", "nopath", "kind5", "kind6", "kind7"};
  return kind < 0 ? "missing" : names[kind & 7];
}

const char* class_name(int cls) {
  static const char* const names[] = {"untracked", "hit", "start", "collision"};
  return cls < 0 ? "missing" : names[cls & 3];
}

// -------------------------------------------------------------- groups and keys
// member i mod 8 on slot i, so the slot member is H1[2:0]
std::vector<uint8_t> in_turn() {
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = static_cast<uint8_t>(s % kMembers);
  return slots;
}

// member m on slots 32m to 32m+31, so the slot member is H1[7:5]
std::vector<uint8_t> by_macro() {
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = static_cast<uint8_t>(s / 32);
  return slots;
}

uint32_t index_of(uint32_t h0) { return h0 & 0x3FFF; }
uint32_t mark_bit(uint32_t h0) { return (h0 >> 3) & 0xFF; }
uint32_t bank_of(uint32_t h0) { return h0 & 7; }

// run key of section 5.11, the fold of H0[30:0] to 8 bits
uint32_t run_key(uint32_t h0) { return (h0 ^ (h0 >> 8) ^ (h0 >> 16) ^ ((h0 >> 24) & 0x7F)) & 0xFF; }

// -------------------------------------------------------------- bench
using Seen = wbuf::WbufBench::Seen;

// The write buffer bench with keys chosen by their hashes, descriptors of
// 64 bytes, and packets that may name a group of their own.
class RepairBench : public wbuf::WbufBench {
 public:
  RepairBench(Env& e, const std::string& n) : WbufBench(e), name(n) {}

  std::string name;
  int checks = 0;
  int failed = 0;

  void check(bool ok, const std::string& text) {
    checks++;
    if (ok) return;
    failed++;
    env.fail(name + ": " + text);
  }

  // reset, group 0, CTRL, the post-init window closed, then GAP
  bool open(uint32_t gap, bool cong_en, uint64_t up, const std::vector<uint8_t>& slots) {
    env.reset(4);
    env.run_release();
    if (!env.flowlet()) {
      check(false, "this test needs a flowlet build");
      return false;
    }
    group         = 0;
    env.uplink_up = up;
    env.program_group(group, slots);
    if (env.cong()) env.apb_write(reg::kCtrl, cong_en ? ASL_CTRL_CONG_EN_MASK : 0u);
    env.apb_write(reg::kIrqEnable, wbuf::kBitWbDrop);
    env.wait_init_done();
    wait_window_clear(env);
    env.apb_write(reg::kGap, gap);
    env.apb_write(reg::kIrqStatus, (1u << asl::kNumIrq) - 1);
    env.run(4);
    check(env.model().quantum() == kQuantum && env.model().quanta() == quanta_at(env.cycle()),
          "timebase of cycle " + std::to_string(env.cycle()) + " is " + std::to_string(env.model().quanta()) +
              " quanta of 2^" + std::to_string(env.model().quantum()) + " ns, planned " +
              std::to_string(quanta_at(env.cycle())) + " quanta of 64 ns");

    attach();
    const Env::Traffic planned = env.traffic;
    env.traffic = [this, planned](Env& e, CycleIn& in) {
      planned(e, in);
      for (int lane = 0; lane < kLanes; lane++) {
        if (!in.desc[lane].valid) continue;
        in.desc[lane].len = kLength;
        auto other = other_group_.find({e.cycle(), lane});
        if (other != other_group_.end()) in.desc[lane].group = other->second;
      }
    };
    quiet_from = env.cycle();
    open_phase();
    drops_open_ = read_count(name + " open");
    return true;
  }

  uint32_t h0(const Key& key) const { return asl::hash_h0(env.model().active_seed(0), key); }
  uint32_t h1(const Key& key) const { return asl::hash_h1(env.model().active_seed(1), key); }
  uint32_t h0_of(int flow) const { return h0(flows[flow].key); }
  uint32_t h1_of(int flow) const { return h1(flows[flow].key); }

  int add(const Key& key) {
    const uint32_t a = h0(key);
    flows.push_back(FlowInfo{key, kLane, index_of(a), (a >> 14) & 0x1FFFF});
    return static_cast<int>(flows.size()) - 1;
  }

  // a new flow of lane 0, at an index of its own unless reuse is set
  int flow_where(const std::function<bool(uint32_t, uint32_t)>& want, bool reuse = false) {
    for (int i = 0; i < (1 << 26); i++) {
      const Key key    = env.random_key();
      const uint32_t a = h0(key);
      if (!reuse && used[kLane].count(index_of(a))) continue;
      if (!want(a, h1(key))) continue;
      used[kLane].insert(index_of(a));
      return add(key);
    }
    check(false, "no key found for a required hash relation");
    return -1;
  }

  // a packet whose descriptor names another group
  void send_as(int64_t c, int flow, uint8_t other) {
    send(c, flow);
    other_group_[{c, kLane}] = other;
  }

  const Seen* one(int64_t t) {
    const Seen* found = seen(t, kLane);
    if (!found) check(false, "no decision of the packet at t=" + std::to_string(t));
    return found;
  }

  std::string text(const Seen* found) const {
    if (!found) return "no decision";
    const asl::DescTrace& trace = found->trace;
    return "t=" + std::to_string(trace.t) + " uplink " + std::to_string(found->uplink) + " kind " +
           kind_name(found->kind) + ", model class " + class_name(trace.cls) + " age " + std::to_string(trace.age) +
           (trace.covered ? "" : " uncovered") + (trace.marked ? " marked" : "") +
           (trace.fallback ? " fallback" : "") + (trace.settled ? " settled" : "");
  }

  bool dropped(int64_t t) const { return env.model().write_dropped(t, kLane); }

  // WB_DROP as read through APB since the bench opened
  uint32_t drops_read() { return read_count(name + " close") - drops_open_; }

  void run_to(int64_t c) {
    while (env.cycle() < c) env.tick();
  }

  bool finish() {
    detach();
    printf("%s: %d direct checks, %d failed\n", name.c_str(), checks, failed);
    return env.finish(name.c_str());
  }

 private:
  std::map<std::pair<int64_t, int>, uint8_t> other_group_;
  uint32_t drops_open_ = 0;
};

}  // namespace

// -------------------------------------------------------------- remap_level
// Group 0 with member m on slots 32m to 32m+31, GAP 400 and CONG_EN set.
// Uplinks 2 to 7 are down while lane 0 settles. 40 new flows of bank 2 leave
// the lane unsettled with B and U of {0, 1, 8..63}. Uplinks 4 and 6 come up
// and 0 and 1 go down, so group 0 has no standing member, and 40 flows on
// slot member 0 take 4 or 6 from the reserve. Then 4 and 6 go down and 2
// and 3 come up, and the set F of 40 flows on slot member 0 takes 2 or 3.
// Uplink 0 comes up and F is sent again in the same order. Every flow of F
// must keep its uplink (sections 5.11 and 6.4).
bool test_remap_level(Env& env) {
  RepairBench bench(env, "remap_level");
  env.watchdog            = 200000;
  const uint64_t reserve  = (1ull << 4) | (1ull << 6);
  const uint64_t late     = (1ull << 2) | (1ull << 3);
  const uint64_t standing = 3;
  const uint64_t up       = ~0xFCull;
  if (!bench.open(400, true, up, by_macro())) return bench.finish();

  auto on_bank     = [](uint32_t a, uint32_t) { return bank_of(a) == kBank; };
  auto on_member_0 = [](uint32_t a, uint32_t b) { return bank_of(a) == kBank && ((b >> 5) & 7) == 0; };
  std::vector<int> early, stranded, set_f;
  for (int i = 0; i < kFlows; i++) early.push_back(bench.flow_where(on_bank));
  for (int i = 0; i < kFlows; i++) stranded.push_back(bench.flow_where(on_member_0));
  for (int i = 0; i < kFlows; i++) set_f.push_back(bench.flow_where(on_member_0));

  const int64_t t = bench.next_cycle();
  for (int i = 0; i < kFlows; i++) {
    bench.send(t + i, early[i]);
    bench.send(t + 100 + i, stranded[i]);
    bench.send(t + 180 + i, set_f[i]);
    bench.send(t + 260 + i, set_f[i]);
  }

  // status steps
  const std::pair<int, uint64_t> steps[] = {
      {60, up | reserve},
      {80, (up | reserve) & ~standing},
      {160, (up & ~standing) | late},
      {240, (up & ~standing) | late | 1},
  };
  for (const auto& step : steps) {
    bench.run_to(t + step.first);
    env.uplink_up = step.second;
  }
  bench.close_phase("remap_level", true);
  const uint32_t drops = bench.drops_read();

  // plan
  const Seen* first = bench.one(t);
  bench.check(first && first->trace.settled,
              "lane 0 not settled for the first new flow, so the plan missed its case (" + bench.text(first) + ")");
  int early_dropped = 0;
  for (int i = 0; i < kFlows; i++) early_dropped += bench.dropped(t + i) ? 1 : 0;
  bench.check(early_dropped > 0, "no install of the first 40 flows dropped in the model, so the plan missed its case");

  // no standing member: 4 or 6 from the reserve
  int on_reserve = 0;
  for (int i = 0; i < kFlows; i++) {
    const Seen* got = bench.one(t + 100 + i);
    if (!got) continue;
    const bool kind_ok = got->kind == asl::kRemap || (env.cong() && got->kind == asl::kCong);
    const bool ok      = kind_ok && ((reserve >> got->uplink) & 1);
    on_reserve += ok ? 1 : 0;
    bench.check(ok, "flow " + std::to_string(i) + " with no standing member: " + bench.text(got) +
                        ", expected uplink 4 or 6 as remap" + (env.cong() ? " or congestion" : ""));
    bench.check(!got->trace.settled, "flow " + std::to_string(i) + " with no standing member: " + bench.text(got) +
                                         ", the lane is settled, so the plan missed its case");
  }

  // F, and F again after uplink 0 came up
  int f_dropped = 0, moved = 0, moved_to_0 = 0, moved_remap = 0, kept = 0;
  int kinds[8] = {}, first_kinds[8] = {};
  for (int i = 0; i < kFlows; i++) {
    const Seen* a = bench.one(t + 180 + i);
    const Seen* b = bench.one(t + 260 + i);
    if (!a || !b) continue;
    const bool lost = bench.dropped(t + 180 + i);
    f_dropped += lost ? 1 : 0;
    first_kinds[a->kind & 7]++;
    kinds[b->kind & 7]++;
    const std::string what = "F flow " + std::to_string(i);
    const bool kind_ok     = a->kind == asl::kRemap || (env.cong() && a->kind == asl::kCong);
    bench.check(kind_ok && ((late >> a->uplink) & 1), what + " first: " + bench.text(a) +
                                                         ", expected uplink 2 or 3 as remap" +
                                                         (env.cong() ? " or congestion" : ""));
    const bool same = b->uplink == a->uplink;
    kept += same ? 1 : 0;
    if (!same) {
      moved++;
      moved_to_0 += b->uplink == 0 ? 1 : 0;
      moved_remap += b->kind == asl::kRemap ? 1 : 0;
    }
    bench.check(same && (b->kind == asl::kKeep || b->kind == asl::kRemap),
                what + " after uplink 0 came up: " + bench.text(b) + ", expected to keep uplink " +
                    std::to_string(a->uplink) + " as keep or remap" + (lost ? " (install dropped in the model)" : ""));
  }
  bench.check(f_dropped > 0, "no install of F dropped in the model, so the plan missed its case");
  printf("remap_level: %d of 40 flows on uplink 4 or 6 with no standing member; F: first kinds remap %d cong %d, "
         "%d installs dropped in the model, %d kept, %d moved (%d to uplink 0, %d of kind remap), later kinds keep %d "
         "remap %d cong %d hash %d; WB_DROP +%u\n",
         on_reserve, first_kinds[asl::kRemap], first_kinds[asl::kCong], f_dropped, kept, moved, moved_to_0,
         moved_remap, kinds[asl::kKeep], kinds[asl::kRemap], kinds[asl::kCong], kinds[asl::kHash], drops);
  return bench.finish();
}

// -------------------------------------------------------------- run_long
// GAP 400, CONG_EN set and group 0 with member i mod 8 on slot i. Flow X of
// bank 2 on slot member 7 starts on lane 0 with a congestion choice and its
// install lands. From 240 cycles later lane 0 takes a flow of bank 2 in
// every cycle, and X comes back in place of one of them every 100 quanta.
// The flood reads bank 2 in every cycle and keeps the write buffer full of
// entries younger than GAP, so X's hit writes are dropped. X must keep its
// first uplink as keep at every packet (section 5.11). The flood is either
// new flows over the other rows of bank 2 in turn, with pauses of 48 cycles
// at 25 and 75 quanta of every 100 in which the buffer drains, or 2,047
// continuing flows, 16 of which hold the slots through their hit writes.
// A third run lasts past 4,096 quanta. In the last one X's first dropped
// hit write comes 350 quanta after its install and GAP is then written from
// 400 to 200, so the stored entry is older than r + G for any run age taken
// from the start of the run.
namespace {

struct RunVariant {
  const char* label;
  bool continuing;         // 2,047 continuing flows, else new flows with pauses
  int returns;             // packets of X after its install
  int64_t first_return;    // cycles from the install to the first of them
  int64_t gap_falls;       // cycles from the install to the GAP write, or -1
  uint32_t low_gap;
};

struct RunTally {
  int returns = 0;
  int kept    = 0;
  int x_drops = 0;
};

void run_long_variant(Env& env, const RunVariant& variant, RunTally& tally, int& checks, int& failed) {
  RepairBench bench(env, std::string("run_long ") + variant.label);
  const uint32_t gap = 400;
  if (!env.cong()) {
    bench.check(false, "this test needs the full build");
    checks += bench.checks;
    failed += bench.failed;
    return;
  }
  if (bench.open(gap, true, ~0ull, in_turn())) {
    const int x = bench.flow_where([](uint32_t a, uint32_t b) { return bank_of(a) == kBank && (b & 7) == 7; });
    const uint32_t x_row = bench.flows[x].index >> 3;
    const int64_t t      = bench.next_cycle();
    const int64_t tx     = quanta_at(t);
    std::vector<int64_t> back;
    for (int j = 0; j < variant.returns; j++)
      back.push_back(t + variant.first_return + static_cast<int64_t>(j) * kHundred);
    const int64_t from = t + 240;
    const int64_t end  = back.back() + 200;
    const std::set<int64_t> x_cycles(back.begin(), back.end());

    // flood cycles, with pauses at 25 and 75 quanta after each 100
    std::vector<int64_t> cycles;
    for (int64_t c = from; c <= end; c++) {
      if (x_cycles.count(c)) continue;
      if (!variant.continuing && (c - t) % kFifty >= kFifty / 2 && (c - t) % kFifty < kFifty / 2 + kPause) continue;
      cycles.push_back(c);
    }
    std::vector<uint32_t> rows;
    for (uint32_t r = 0; r < asl::kBankRows; r++)
      if (r != x_row) rows.push_back(r);

    // keys: one continuing flow per row, or a new flow at every visit
    std::vector<size_t> need(asl::kBankRows, 0);
    for (size_t i = 0; i < (variant.continuing ? rows.size() : cycles.size()); i++) need[rows[i % rows.size()]]++;
    std::vector<std::vector<int>> pool(asl::kBankRows);
    std::set<uint32_t> taken{bench.h0_of(x) & 0x7FFFFFFF};
    size_t missing = variant.continuing ? rows.size() : cycles.size();
    while (missing > 0) {
      const Key key      = env.random_key();
      const uint32_t a   = bench.h0(key);
      const uint32_t row = index_of(a) >> 3;
      if (bank_of(a) != kBank || pool[row].size() >= need[row] || !taken.insert(a & 0x7FFFFFFF).second) continue;
      pool[row].push_back(bench.add(key));
      missing--;
    }
    for (size_t i = 0; i < cycles.size(); i++) {
      const uint32_t row = rows[i % rows.size()];
      const size_t pick  = variant.continuing ? 0 : (i / rows.size());
      bench.send(cycles[i], pool[row][pick]);
    }
    bench.send(t, x);
    for (int64_t c : back) bench.send(c, x);

    // X's drops as they come, because the model keeps only the latest
    // 65,536 of them, and the GAP write between two of X's packets
    const int64_t pushed = asl::kPushCycle + 4;
    std::vector<bool> x_lost;
    bool written = variant.gap_falls < 0;
    bench.run_to(t + pushed);
    const bool install_lost = bench.dropped(t);
    for (int64_t c : back) {
      if (!written && c + pushed > t + variant.gap_falls) {
        bench.run_to(t + variant.gap_falls);
        env.apb_write(reg::kGap, variant.low_gap);
        written = true;
      }
      bench.run_to(c + pushed);
      x_lost.push_back(bench.dropped(c));
    }
    bench.close_phase(bench.name, true);
    const uint32_t drops = bench.drops_read();

    // X's start
    const Seen* first = bench.one(t);
    bench.check(first && first->kind == asl::kCong,
                "X's first packet: " + bench.text(first) + ", expected the congestion choice");
    bench.check(first && first->trace.wrote && !install_lost,
                "X's install did not land in the model, so the plan missed its case");
    bench.check(first && first->uplink != 7, "X's congestion choice is its slot member 7, so a move to the hash path "
                                             "cannot show and the plan missed its case");
    const int path = first ? first->uplink : -1;

    // X's returns
    int kept = 0, x_drops = 0, hit_drops_fresh = 0, lowered = 0, flood_hits = 0;
    int64_t first_lost = -1;
    for (size_t j = 0; j < back.size(); j++) {
      const Seen* got    = bench.one(back[j]);
      const int64_t age  = quanta_at(back[j]) - tx;
      const bool lost    = x_lost[j];
      x_drops += lost ? 1 : 0;
      hit_drops_fresh += (lost && age <= gap) ? 1 : 0;
      lowered += (got && got->trace.gap_reg == variant.low_gap) ? 1 : 0;
      const bool ok = got && got->kind == asl::kKeep && got->uplink == path;
      kept += ok ? 1 : 0;
      if (!ok && first_lost < 0) first_lost = age;
      bench.check(ok, "X at age " + std::to_string(age) + ": " + bench.text(got) + ", expected keep on uplink " +
                          std::to_string(path) + (lost ? " (write dropped in the model)" : ""));
    }
    for (int64_t c : cycles) {
      const Seen* got = bench.seen(c, kLane);
      flood_hits += (got && got->trace.cls == asl::kClassHit) ? 1 : 0;
    }
    bench.check(hit_drops_fresh > 0,
                "no hit write of X dropped while its entry was fresh, so the plan missed its case");
    if (variant.gap_falls >= 0)
      bench.check(lowered == variant.returns - 1,
                  std::to_string(lowered) + " of X's packets after the first took GAP " +
                      std::to_string(variant.low_gap) + ", expected " + std::to_string(variant.returns - 1));
    const std::string lost_at = first_lost < 0 ? "none lost" : "first lost at age " + std::to_string(first_lost);
    printf("run_long %s: X first %s; %d of %d packets up to age %lld kept uplink %d as keep, %s, %d of X's writes "
           "dropped in the model; %zu flood packets, %d of them hits; WB_DROP +%u\n",
           variant.label, bench.text(first).c_str(), kept, variant.returns,
           static_cast<long long>(quanta_at(back.back()) - tx), path, lost_at.c_str(), x_drops, cycles.size(),
           flood_hits, drops);
    tally.returns += variant.returns;
    tally.kept += kept;
    tally.x_drops += x_drops;
  }
  bench.detach();
  checks += bench.checks;
  failed += bench.failed;
}

}  // namespace

bool test_run_long(Env& env) {
  env.watchdog = 400000;
  const RunVariant variants[] = {
      {"pauses", false, 24, kHundred, -1, 0},
      {"continuing", true, 24, kHundred, -1, 0},
      {"past 4096", false, 43, kHundred, -1, 0},
      {"gap falls", false, 9, 7 * kFifty, 8 * kFifty, 200},
  };
  RunTally tally;
  int checks = 0, failed = 0;
  for (const RunVariant& variant : variants) run_long_variant(env, variant, tally, checks, failed);
  printf("run_long: %d of %d packets of X kept their uplink, %d of X's writes dropped in the model\n", tally.kept,
         tally.returns, tally.x_drops);
  printf("run_long: %d direct checks, %d failed\n", checks, failed);
  return env.finish("run_long");
}

// -------------------------------------------------------------- run_alias
// GAP 400 and group 0 with member i mod 8 on slot i, congestion off. Flow X
// at index 0 sends once and idles. Flows Z1 to Z4 at indices 2048k + 2 share
// X's mark bit and not its run key, and their installs land. From 10 quanta
// on lane 0 takes a new flow of bank 2 off mark bit 0 in every cycle, with a
// pause of 48 cycles every 50 quanta, and from 19 quanta one of Z1 to Z4
// comes every 50 quanta with its hit write dropped. X comes back 1,300
// quanta after its packet and must start a flowlet on its hash path
// (requirement 2, section 5.11).
bool test_run_alias(Env& env) {
  RepairBench bench(env, "run_alias");
  env.watchdog = 400000;
  if (!bench.open(400, false, ~0ull, in_turn())) return bench.finish();

  const int x          = bench.flow_where([](uint32_t a, uint32_t) { return index_of(a) == 0; });
  const uint32_t x_key = run_key(bench.h0_of(x));
  const int x_member   = static_cast<int>(bench.h1_of(x) & 7);
  std::vector<int> z;
  for (uint32_t k = 1; k <= 4; k++)
    z.push_back(bench.flow_where([k, x_key](uint32_t a, uint32_t) {
      return index_of(a) == 2048 * k + 2 && run_key(a) != x_key;
    }));

  const int64_t first = bench.next_cycle();
  const int64_t tx    = quanta_at(first);
  const int64_t from  = first_cycle_of(tx + 10);
  const int64_t back  = first_cycle_of(tx + 1300) + 5;
  const int64_t end   = back + 200;
  bench.send(first, x);
  for (int k = 0; k < 4; k++) bench.send(first + 40 + 8 * k, z[k]);

  // Z returns every 50 quanta from 19, pauses at 35 quanta of every 50
  std::map<int64_t, int> z_at;
  for (int j = 0;; j++) {
    const int64_t c = first_cycle_of(tx + 19 + 50 * j) + 5;
    if (c > end) break;
    z_at[c] = j % 4;
  }
  std::set<uint32_t> taken;
  for (int k = 0; k < 4; k++) taken.insert(bench.h0_of(z[k]) & 0x7FFFFFFF);
  taken.insert(bench.h0_of(x) & 0x7FFFFFFF);
  int flood = 0;
  for (int64_t c = from; c <= end; c++) {
    const int64_t into = (quanta_at(c) - tx) % 50;
    const int64_t pause_from = first_cycle_of(quanta_at(c) - into + 35);
    if (c == back) {
      bench.send(c, x);
    } else if (z_at.count(c)) {
      bench.send(c, z[z_at[c]]);
    } else if (!(into >= 35 && c < pause_from + kPause)) {
      bench.send(c, bench.flow_where(
                        [&taken](uint32_t a, uint32_t) {
                          return bank_of(a) == kBank && mark_bit(a) != 0 && taken.insert(a & 0x7FFFFFFF).second;
                        },
                        true));
      flood++;
    }
  }
  bench.close_phase("run_alias", true);
  const uint32_t drops = bench.drops_read();

  // X's start and the Z installs
  const Seen* one = bench.one(first);
  bench.check(one && one->trace.cls == asl::kClassStart && one->trace.wrote && !bench.dropped(first),
              "X's first packet: " + bench.text(one) + ", expected a start whose install lands");
  std::vector<int> z_path(4, -1);
  for (int k = 0; k < 4; k++) {
    const Seen* got = bench.one(first + 40 + 8 * k);
    if (got) z_path[k] = got->uplink;
    bench.check(got && got->trace.cls == asl::kClassStart && !bench.dropped(first + 40 + 8 * k),
                "Z" + std::to_string(k + 1) + " first packet: " + bench.text(got) +
                    ", expected a start whose install lands");
  }

  // Z returns: kept, with their hit writes dropped. A Z hit write may take
  // an expired slot instead, for example one that a flood flow's collision
  // with a stale entry of a Z run key refilled with that entry (section
  // 5.11), so only the spacing of the drops is required.
  int z_kept = 0, z_dropped = 0, z_returns = 0;
  int64_t first_drop = -1, last_drop = -1, widest = 0;
  for (const auto& entry : z_at) {
    const Seen* got = bench.one(entry.first);
    if (!got) continue;
    const int k     = entry.second;
    const bool lost = bench.dropped(entry.first);
    z_returns++;
    z_dropped += lost ? 1 : 0;
    if (lost && first_drop < 0) first_drop = entry.first;
    if (lost && last_drop >= 0) widest = std::max(widest, quanta_at(entry.first) - quanta_at(last_drop));
    if (lost) last_drop = entry.first;
    const bool ok = got->kind == asl::kKeep && got->uplink == z_path[k];
    z_kept += ok ? 1 : 0;
    bench.check(ok, "Z" + std::to_string(k + 1) + " again: " + bench.text(got) + ", expected keep on uplink " +
                        std::to_string(z_path[k]));
  }
  bench.check(first_drop >= 0 && quanta_at(first_drop) - tx < 400,
              "no Z hit write dropped while X's entry was fresh, so the plan missed its case");
  if (last_drop >= 0 && last_drop < back) widest = std::max(widest, quanta_at(back) - quanta_at(last_drop));
  bench.check(last_drop >= 0 && widest < 400, "dropped Z hit writes up to X's return are up to " +
                                                  std::to_string(widest) +
                                                  " quanta apart, not less than GAP, so the plan missed its case");

  // X back
  const Seen* two = bench.one(back);
  bench.check(two && two->trace.marked, "X's index is not marked for its return in the model, so the plan missed its "
                                        "case (" + bench.text(two) + ")");
  bench.check(two && two->trace.cls == asl::kClassStart && two->kind == asl::kHash && two->uplink == x_member,
              "X back at age " + std::to_string(two ? quanta_at(back) - tx : -1) + ": " + bench.text(two) +
                  ", expected a start on its hash path, uplink " + std::to_string(x_member));
  printf("run_alias: X run key %u, Z run keys %u %u %u %u; X first %s; %d of %d Z returns kept, %d Z hit writes "
         "dropped in the model, the first at X's age %lld, at most %lld quanta apart; %d flood packets; X back %s; "
         "WB_DROP +%u\n",
         x_key, run_key(bench.h0_of(z[0])), run_key(bench.h0_of(z[1])), run_key(bench.h0_of(z[2])),
         run_key(bench.h0_of(z[3])), bench.text(one).c_str(), z_kept, z_returns, z_dropped,
         static_cast<long long>(first_drop < 0 ? -1 : quanta_at(first_drop) - tx), static_cast<long long>(widest),
         flood, bench.text(two).c_str(), drops);
  return bench.finish();
}

// -------------------------------------------------------------- wbuf_pin
// GAP 16, CONG_EN set and group 0 with member i mod 8 on slot i. Flows Y, A
// and X of bank 2 start in quantum T0, and X takes a congestion choice. From
// 15 cycles on, descriptors of the uncommitted group 9 read bank 2 in every
// other cycle, so only one slot ever drains. 14 flows fill the buffer in
// T0+15. In the last cycles of T0+16, N starts, Y hits its bank entry at age
// 16 and X hits its slot at age 16. X's lookup frees a bank cycle for N's
// install, and X's slot is past GAP when Y's hit write is pushed, but X's
// own write is still in flight, so the slot must not be replaced (section
// 5.10). X comes back in T0+19, T0+21 and T0+23 and must keep its uplink.
bool test_wbuf_pin(Env& env) {
  RepairBench bench(env, "wbuf_pin");
  env.watchdog          = 200000;
  const uint8_t foreign = 9;
  const int fills       = 14;
  if (!env.cong()) {
    bench.check(false, "this test needs the full build");
    return bench.finish();
  }
  if (!bench.open(16, true, ~0ull, in_turn())) return bench.finish();

  // named flows on rows and mark bits of their own
  std::set<uint32_t> marks;
  auto own_row = [&marks](uint32_t a) { return bank_of(a) == kBank && !marks.count(mark_bit(a)); };
  auto named   = [&](const std::function<bool(uint32_t, uint32_t)>& want) {
    const int flow = bench.flow_where([&](uint32_t a, uint32_t b) { return own_row(a) && want(a, b); });
    if (flow >= 0) marks.insert(mark_bit(bench.h0_of(flow)));
    return flow;
  };
  auto any     = [](uint32_t, uint32_t) { return true; };
  auto on_bank = [](uint32_t h, uint32_t) { return bank_of(h) == kBank; };
  const int y = named(any);
  const int a = named(any);
  const int x = named([](uint32_t, uint32_t b) { return (b & 7) == 7; });
  const int n = named(any);
  std::vector<int> fill;
  for (int i = 0; i < fills; i++) fill.push_back(bench.flow_where(on_bank));
  std::vector<int> other;
  for (int i = 0; i < 64; i++) other.push_back(bench.flow_where(on_bank));

  const int64_t t0 = quanta_at(bench.next_cycle()) + 2;
  const int64_t c0 = first_cycle_of(t0);
  const int64_t e  = last_cycle_of(t0 + 16);
  std::map<int64_t, int> plan;
  plan[c0]     = y;
  plan[c0 + 2] = a;
  plan[c0 + 3] = x;
  const int64_t fill_from = first_cycle_of(t0 + 15);
  for (int i = 0; i < fills; i++) plan[fill_from + i] = fill[i];
  plan[e - 13] = n;
  plan[e - 3]  = y;
  plan[e - 1]  = x;
  std::vector<int64_t> later;
  for (int q : {19, 21, 23}) {
    later.push_back(first_cycle_of(t0 + q) + 5);
    plan[later.back()] = x;
  }
  const int64_t end = later.back() + 40;
  int foreign_sent  = 0;
  for (int64_t c = c0; c <= end; c++) {
    auto it = plan.find(c);
    if (it != plan.end()) {
      bench.send(c, it->second);
    } else if (c >= c0 + 15) {
      bench.send_as(c, other[static_cast<size_t>(foreign_sent) % other.size()], foreign);
      foreign_sent++;
    }
  }
  bench.close_phase("wbuf_pin", true);
  const uint32_t drops = bench.drops_read();

  // starts
  const Seen* x_first = bench.one(c0 + 3);
  bench.check(x_first && x_first->kind == asl::kCong && x_first->uplink != 7,
              "X's first packet: " + bench.text(x_first) + ", expected a congestion choice off its slot member 7");
  for (const auto& entry : plan) {
    if (entry.first > fill_from + fills) break;
    bench.check(!bench.dropped(entry.first), "the install at t=" + std::to_string(entry.first) +
                                                 " was dropped in the model, so the plan missed its case");
  }
  bench.check(!bench.dropped(e - 13), "N's install was dropped in the model, so the plan missed its case");
  const int path = x_first ? x_first->uplink : -1;

  // hits at age 16 in the last cycles of T0+16
  const Seen* y_hit = bench.one(e - 3);
  const Seen* x_hit = bench.one(e - 1);
  bench.check(y_hit && y_hit->kind == asl::kKeep && y_hit->trace.age == 16,
              "Y in the last cycles of T0+16: " + bench.text(y_hit) + ", expected a hit at age 16");
  bench.check(x_hit && x_hit->kind == asl::kKeep && x_hit->uplink == path && x_hit->trace.age == 16,
              "X in the last cycles of T0+16: " + bench.text(x_hit) + ", expected a hit at age 16 on uplink " +
                  std::to_string(path));

  // X later
  int kept = 0;
  for (size_t i = 0; i < later.size(); i++) {
    const Seen* got = bench.one(later[i]);
    const bool ok   = got && got->kind == asl::kKeep && got->uplink == path;
    kept += ok ? 1 : 0;
    bench.check(ok, "X in T0+" + std::to_string(19 + 2 * i) + ": " + bench.text(got) + ", expected keep on uplink " +
                        std::to_string(path));
  }
  printf("wbuf_pin: X first %s; Y's hit write at age 16 %s, X's %s in the model; %d of %zu later packets of X kept "
         "uplink %d; %d group 9 packets; WB_DROP +%u\n",
         bench.text(x_first).c_str(), bench.dropped(e - 3) ? "dropped" : "stored",
         bench.dropped(e - 1) ? "dropped" : "stored", kept, later.size(), path, foreign_sent, drops);
  return bench.finish();
}

}  // namespace tb
