// ============================================================================
// tb_weight.cpp : weighted group tests
// ============================================================================
#include "tb_weight.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <limits>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"
#include "tb_weight_util.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kSlots;
using asl::kUplinks;

namespace {

// -------------------------------------------------------------- sizes
constexpr int      kSnapCycle   = 7;  // status and weights of a descriptor (section 3.2)
constexpr int      kTiles       = 2;
constexpr uint32_t kWeightMax   = ASL_WEIGHT_MAX;
constexpr long     kSearchLimit = 40000000;

using namespace weighted;

// unweighted remap: the k-th set bit of L, k = dividend mod popcount(L)
int kth_live(uint64_t live, uint32_t dividend) {
  if (live == 0) return -1;
  uint32_t k    = dividend % static_cast<uint32_t>(__builtin_popcountll(live));
  uint64_t rest = live;
  for (uint32_t i = 0; i < k; i++) rest &= rest - 1;
  return __builtin_ctzll(rest);
}

KeySource fresh_keys(Env& env) {
  return KeySource(env, kSearchLimit, [&env](long tries) {
    env.fail("no key found for the requested hash within " + std::to_string(tries) + " tries");
  });
}

// -------------------------------------------------------------- decision predictor
struct Desc {
  int      lane  = 0;
  Key      key;
  uint8_t  group = 0;
  uint16_t leaf  = 0;
};

struct Record {
  int64_t  t           = 0;
  int      lane        = 0;
  uint8_t  group       = 0;
  uint32_t h1          = 0;
  uint8_t  slot_member = 0;
  uint64_t live        = 0;
  uint32_t total       = 0;  // W of the live members
  int      tile        = -1;
  uint8_t  uplink      = 0;
  uint8_t  kind        = 0;
  bool     seen        = false;
  uint8_t  seen_uplink = 0;
  uint8_t  seen_kind   = 0;
};

// Expected decision of every descriptor from sections 6.3, 8.1 and 8.2 with
// the status, weights and group contents that the test drove. Congestion is
// never raised, so every live member ties in the tile.
class Predictor {
 public:
  Predictor(Env& env, const char* name) : env_(env), name_(name) {
    env_.traffic     = [this](Env& e, CycleIn& in) { drive(e, in); };
    env_.on_decision = [this](Env&, int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
      check(lane, trace, uplink, kind);
    };
  }

  ~Predictor() {
    env_.traffic     = nullptr;
    env_.on_decision = nullptr;
  }

  std::function<void(Env&, CycleIn&, std::array<std::optional<Desc>, kLanes>&)> source;
  uint64_t up_mask = ~0ull;

  History<uint64_t> up{~0ull};
  History<uint64_t> admin{0};
  History<Weights>  weights{all_weights(1)};
  History<bool>     requests{false};

  // registers, blocking
  bool write_now(uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    while (env_.apb_busy()) env_.tick();
    const int64_t setup = env_.cycle();
    note_write(addr, data, strb, setup + 2);
    bool ok = env_.apb_write(addr, data, strb);
    if (env_.cycle() != setup + 2) fail("write to " + hex(addr) + " set up in " + std::to_string(setup) +
                                        " ended in " + std::to_string(env_.cycle() - 1));
    if (!ok) fail("write to " + hex(addr) + " data " + hex(data) + " strb " + hex(strb) + " raised PSLVERR");
    return ok;
  }

  void set_weights(const Weights& target) {
    for (int r = 0; r < kWeightRegs; r++)
      if (pack(weights.last(), r) != pack(target, r)) write_now(weight_addr(r), pack(target, r));
  }

  void set_admin(uint64_t mask) {
    write_now(reg::kAdminLo, static_cast<uint32_t>(mask));
    write_now(reg::kAdminHi, static_cast<uint32_t>(mask >> 32));
  }

  // Reads every WEIGHT register and compares it with the value in the cycle
  // after the setup cycle.
  int check_weight_regs(const char* where) {
    int wrong = 0;
    for (int r = 0; r < kWeightRegs; r++) {
      while (env_.apb_busy()) env_.tick();
      const int64_t setup = env_.cycle();
      bool err            = false;
      uint32_t value      = env_.apb_read(weight_addr(r), &err);
      uint32_t want       = pack(weights.at(setup + 1), r);
      if (err || value != want) {
        wrong++;
        fail(std::string(where) + ": WEIGHT" + std::to_string(r) + " read " + hex(value) + (err ? " with PSLVERR" : "") +
             ", expected " + hex(want));
      }
    }
    return wrong;
  }

  // A write started from the traffic hook in cycle c has its access end in c+1.
  void plan_write(int64_t setup, uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    if (!planned_.emplace(setup, RegWrite{addr, data, strb}).second)
      fail("two writes planned for setup cycle " + std::to_string(setup));
  }

  bool writes_planned() const { return !planned_.empty(); }

  void commit_now(int group, const Slots& slots) {
    env_.write_group_shadow(group, std::vector<uint8_t>(slots.begin(), slots.end()));
    env_.wait_commit_idle();
    while (env_.apb_busy()) env_.tick();
    const int64_t setup = env_.cycle();
    bool ok = env_.apb_write(reg::kCommit, static_cast<uint32_t>(group) | (ASL_COMMIT_OP_COMMIT << ASL_COMMIT_OP_SHIFT));
    if (!ok) {
      fail("commit of group " + std::to_string(group) + " refused");
      return;
    }
    // the access ends in setup + 1, the C of section 6.2
    group_history(group).set(setup + 2, Group{true, slots});
  }

  // Runs until every descriptor driven so far has its decision.
  void drain() {
    int64_t last = pending_.empty() ? env_.cycle() : pending_.rbegin()->first;
    while (env_.cycle() <= last + asl::kLatency + 2) env_.tick();
  }

  // Fails every descriptor that got no decision.
  void close() {
    settle_through(std::numeric_limits<int64_t>::max());
    for (const auto& entry : results_) {
      const Record& record = log_[entry.second];
      if (!record.seen)
        fail("descriptor t=" + std::to_string(record.t) + " lane " + std::to_string(record.lane) + " got no decision");
    }
  }

  // Closes the test and prints the count of the own check.
  bool finish(const char* name) {
    close();
    printf("%s: %llu decisions checked by own computation, %d mismatched\n", name,
           static_cast<unsigned long long>(checked()), mismatches());
    return env_.finish(name);
  }

  std::vector<Record> take_log() {
    settle_through(env_.cycle() - asl::kLatency - 1);
    std::vector<Record> taken;
    std::vector<Record> kept;
    for (const Record& record : log_) (record.seen ? taken : kept).push_back(record);
    log_ = kept;
    results_.clear();
    for (size_t i = 0; i < log_.size(); i++) results_[{log_[i].t, log_[i].lane}] = i;
    return taken;
  }

  const Tie& tie(int tile, int group) const { return tie_[tile][group]; }
  int mismatches() const { return mismatches_; }
  uint64_t checked() const { return checked_; }

  void fail(const std::string& text) { env_.fail(std::string(name_) + ": " + text); }

 private:
  History<Group>& group_history(int group) {
    auto found = groups_.find(group);
    if (found == groups_.end()) found = groups_.emplace(group, History<Group>(Group())).first;
    return found->second;
  }

  Group group_at(int group, int64_t t) {
    auto found = groups_.find(group);
    return found == groups_.end() ? Group() : found->second.at(t);
  }

  void note_write(uint16_t addr, uint32_t data, uint8_t strb, int64_t from) {
    if (is_weight_addr(addr))
      weights.set(from, merge(weights.last(), weight_index(addr), data, strb));
    else if (addr == reg::kAdminLo || addr == reg::kAdminHi)
      admin.set(from, admin_after(admin.last(), addr, data, strb));
  }

  void drive(Env& e, CycleIn& in) {
    const int64_t c = e.cycle();

    // planned register writes
    if (c == write_idle_at_ && e.apb_busy()) fail("a planned write did not end in cycle " + std::to_string(c - 1));
    auto planned = planned_.find(c);
    if (planned != planned_.end()) {
      if (e.apb_busy()) {
        fail("planned write to " + hex(planned->second.addr) + " in cycle " + std::to_string(c) + " met a busy APB");
      } else {
        e.apb_start(true, planned->second.addr, planned->second.data, planned->second.strb);
        note_write(planned->second.addr, planned->second.data, planned->second.strb, c + 2);
        write_idle_at_ = c + 2;
      }
      planned_.erase(planned);
    }

    std::array<std::optional<Desc>, kLanes> lanes;
    if (source) source(e, in, lanes);
    in.uplink_up = up_mask;
    e.uplink_up  = up_mask;
    if (up.last() != up_mask) up.set(c, up_mask);
    for (int lane = 0; lane < kLanes; lane++) {
      if (!lanes[lane]) continue;
      put_desc(in.desc[lane], lanes[lane]->key, lanes[lane]->group, lanes[lane]->leaf);
      lanes[lane]->lane = lane;
      pending_[c][lane] = lanes[lane];
    }
  }

  void settle_through(int64_t t) {
    while (!pending_.empty() && pending_.begin()->first <= t) {
      settle(pending_.begin()->first, pending_.begin()->second);
      pending_.erase(pending_.begin());
    }
  }

  // tile arbitration of the requests of cycle t in cycle t+9
  std::array<int, kLanes> arbitrate(int64_t t, const std::array<std::optional<Desc>, kLanes>& row) {
    std::array<int, kLanes> bank{-1, -1, -1, -1};
    for (int lane = 0; lane < kLanes; lane++)
      if (row[lane]) bank[lane] = row[lane]->leaf & 7;
    return arbiter_.arbitrate(t, bank);
  }

  // tie rule of section 8.2
  uint8_t choose(int tile, int group, uint64_t tied, const Weights& w) {
    Tie& state  = tie_[tile][group];
    const int u = tie_choice(state, tied);
    state       = tie_next(state, tied, u, w[u]);
    return static_cast<uint8_t>(u);
  }

  void settle(int64_t t, const std::array<std::optional<Desc>, kLanes>& row) {
    const uint64_t snap = up.at(t + kSnapCycle) & ~admin.at(t + kSnapCycle);
    const Weights& w    = weights.at(t + kSnapCycle);
    std::array<int, kLanes> tile{-1, -1, -1, -1};
    if (requests.at(t)) tile = arbitrate(t, row);

    for (int lane = 0; lane < kLanes; lane++) {
      if (!row[lane]) continue;
      const Desc& desc = *row[lane];
      Group group = group_at(desc.group, t);
      Record record;
      record.t     = t;
      record.lane  = lane;
      record.group = desc.group;
      record.h1    = h1_of(desc.key);
      record.tile  = tile[lane];
      if (group.committed) {
        record.slot_member = group.slots[slot_of(record.h1)];
        record.live        = snap & members_of(group.slots);
        record.total       = live_total(record.live, w);
      }
      if (!group.committed || record.live == 0) {
        record.uplink = 0;
        record.kind   = asl::kNoPath;
      } else if (record.tile >= 0) {
        record.uplink = choose(record.tile, desc.group, record.live, w);
        record.kind   = asl::kCong;
      } else if ((snap >> record.slot_member) & 1) {
        record.uplink = record.slot_member;
        record.kind   = asl::kHash;
      } else {
        record.uplink = static_cast<uint8_t>(weighted_remap(record.live, w, dividend_of(record.h1)));
        record.kind   = asl::kRemap;
      }
      results_[{t, lane}] = log_.size();
      log_.push_back(record);
      keys_[{t, lane}] = desc.key;
    }
  }

  void check(int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
    settle_through(trace.t);
    auto found = results_.find({trace.t, lane});
    if (found == results_.end()) {
      fail("decision for t=" + std::to_string(trace.t) + " lane " + std::to_string(lane) + " that the test did not drive");
      return;
    }
    Record& record     = log_[found->second];
    record.seen        = true;
    record.seen_uplink = uplink;
    record.seen_kind   = kind;
    checked_++;
    if (!(keys_[{trace.t, lane}] == trace.key)) fail("trace key differs from the driven key");
    keys_.erase({trace.t, lane});
    if (uplink == record.uplink && kind == record.kind) return;
    mismatches_++;
    fail("own check: t=" + std::to_string(record.t) + " lane " + std::to_string(lane) + " group " +
         std::to_string(record.group) + " slot " + std::to_string(slot_of(record.h1)) + " member " +
         std::to_string(record.slot_member) + " dividend " + std::to_string(dividend_of(record.h1)) + " L=" +
         hex(record.live) + " W=" + std::to_string(record.total) + " tile " + std::to_string(record.tile) +
         ": expected uplink " + std::to_string(record.uplink) + " kind " + std::to_string(record.kind) +
         ", design uplink " + std::to_string(uplink) + " kind " + std::to_string(kind));
  }

  Env& env_;
  const char* name_;
  std::map<int, History<Group>> groups_;
  std::map<int64_t, std::array<std::optional<Desc>, kLanes>> pending_;
  std::map<std::pair<int64_t, int>, size_t> results_;
  std::map<std::pair<int64_t, int>, Key> keys_;
  std::vector<Record> log_;
  std::map<int64_t, RegWrite> planned_;
  int64_t write_idle_at_ = -1;
  std::array<std::array<Tie, asl::kGroups>, kTiles> tie_{};
  TileArbiter arbiter_;
  int mismatches_ = 0;
  uint64_t checked_ = 0;
};

// -------------------------------------------------------------- group setup
struct WeightedGroup {
  uint8_t id = 0;
  std::vector<uint8_t> members;
  std::vector<uint8_t> weights;

  uint64_t mask() const {
    uint64_t value = 0;
    for (uint8_t m : members) value |= bit(m);
    return value;
  }
};

// Member m gets about 256 w[m] / Sw slots, and at least one.
Slots weighted_slots(Env& env, const std::vector<uint8_t>& members, const std::vector<uint8_t>& weights) {
  uint32_t sum = 0;
  for (uint8_t w : weights) sum += w;
  std::vector<uint8_t> list;
  for (size_t i = 0; i < members.size(); i++) {
    int share = std::max<int>(1, static_cast<int>(kSlots * weights[i] / sum));
    for (int n = 0; n < share; n++) list.push_back(members[i]);
  }
  for (size_t i = 0; list.size() < kSlots; i = (i + 1) % members.size()) list.push_back(members[i]);
  list.resize(kSlots);
  std::shuffle(list.begin(), list.end(), env.rng);
  Slots slots;
  std::copy(list.begin(), list.end(), slots.begin());
  return slots;
}

Weights with_group(Weights base, const WeightedGroup& group) {
  for (size_t i = 0; i < group.members.size(); i++) base[group.members[i]] = group.weights[i];
  return base;
}

// Congestion requests need CONG_EN, a finished init and a clear window.
void enable_requests(Env& env, Predictor& predictor) {
  predictor.write_now(reg::kCtrl, ASL_CTRL_CONG_EN_MASK);
  if (!wait_window(env)) predictor.fail("STATUS.WINDOW stayed set");
  predictor.requests.set(env.cycle(), true);
}

std::string share_line(uint8_t uplink, uint32_t weight, uint64_t count, uint64_t total, uint32_t weight_sum) {
  char text[160];
  snprintf(text, sizeof(text), "uplink %2u w %2u  %6llu of %6llu  share %.4f  w/sum %.4f", uplink, weight,
           static_cast<unsigned long long>(count), static_cast<unsigned long long>(total),
           total ? static_cast<double>(count) / static_cast<double>(total) : 0.0,
           weight_sum ? static_cast<double>(weight) / weight_sum : 0.0);
  return text;
}

// -------------------------------------------------------------- tie shares
struct Start {
  int64_t  t     = 0;
  int      lane  = 0;
  uint8_t  group = 0;
  uint16_t leaf  = 0;
  Key      key;
};

void play(Env& env, Predictor& predictor, const std::vector<Start>& starts) {
  std::multimap<int64_t, const Start*> by_cycle;
  for (const Start& start : starts) by_cycle.emplace(start.t, &start);
  predictor.source = [&](Env& e, CycleIn&, std::array<std::optional<Desc>, kLanes>& lanes) {
    auto range = by_cycle.equal_range(e.cycle());
    for (auto it = range.first; it != range.second; ++it)
      lanes[it->second->lane] = Desc{it->second->lane, it->second->key, it->second->group, it->second->leaf};
  };
  int64_t last = starts.empty() ? env.cycle() : starts.back().t;
  for (const Start& start : starts) last = std::max(last, start.t);
  while (env.cycle() <= last) env.tick();
  predictor.drain();
  predictor.source = nullptr;
}

// Congestion decisions of one group per uplink, compared with whole turns.
bool tally_turns(Predictor& predictor, const std::vector<Record>& log, const WeightedGroup& group, const char* phase,
                 bool whole) {
  std::map<uint8_t, uint64_t> count;
  uint64_t total = 0;
  for (const Record& record : log) {
    if (record.group != group.id || record.seen_kind != asl::kCong) continue;
    count[record.seen_uplink]++;
    total++;
  }
  uint32_t sum = 0;
  for (uint8_t w : group.weights) sum += w;
  bool ok = true;
  printf("weight_ties: %s, group %u, %llu congestion decisions, turn %u\n", phase, group.id,
         static_cast<unsigned long long>(total), sum);
  for (size_t i = 0; i < group.members.size(); i++) {
    uint8_t m = group.members[i];
    printf("weight_ties:   %s\n", share_line(m, group.weights[i], count[m], total, sum).c_str());
  }
  for (const auto& entry : count) {
    if (!((group.mask() >> entry.first) & 1)) {
      predictor.fail(std::string(phase) + ": group " + std::to_string(group.id) + " chose non-member " +
                     std::to_string(entry.first));
      ok = false;
    }
  }
  if (!whole) return ok;
  if (total % sum != 0) {
    predictor.fail(std::string(phase) + ": group " + std::to_string(group.id) + " has " + std::to_string(total) +
                   " congestion decisions, not whole turns of " + std::to_string(sum));
    return false;
  }
  for (size_t i = 0; i < group.members.size(); i++) {
    uint64_t want = total / sum * group.weights[i];
    if (count[group.members[i]] != want) {
      predictor.fail(std::string(phase) + ": group " + std::to_string(group.id) + " uplink " +
                     std::to_string(group.members[i]) + " took " + std::to_string(count[group.members[i]]) +
                     " ties, exact share " + std::to_string(want));
      ok = false;
    }
  }
  return ok;
}

}  // namespace

// -------------------------------------------------------------- weight_ties
bool test_weight_ties(Env& env) {
  const char* name = "weight_ties";
  start_block(env);
  if (!env.cong()) {
    env.fail(std::string(name) + ": this test needs the full build");
    return env.finish(name);
  }
  Predictor predictor(env, name);
  KeySource keys = fresh_keys(env);

  // Group 30 shares uplink 3 with group 10 and wraps from 63 to 3.
  const WeightedGroup first{10, {0, 1, 2, 3}, {1, 2, 4, 8}};
  const WeightedGroup equal{20, {16, 17, 18, 19}, {5, 5, 5, 5}};
  const WeightedGroup other{30, {3, 24, 40, 63}, {8, 3, 15, 6}};
  Weights weights = all_weights(1);
  for (const WeightedGroup* group : {&first, &equal, &other}) {
    weights = with_group(weights, *group);
    predictor.commit_now(group->id, weighted_slots(env, group->members, group->weights));
  }
  predictor.set_weights(weights);
  env.wait_commit_idle();
  predictor.check_weight_regs("after setup");
  enable_requests(env, predictor);

  auto turn = [](const WeightedGroup& group) {
    uint32_t sum = 0;
    for (uint8_t w : group.weights) sum += w;
    return static_cast<int>(sum);
  };
  auto lined_up = [&](const std::vector<uint8_t>& order, uint16_t leaf) {
    std::vector<Start> starts;
    int64_t t = env.cycle() + 20;
    for (size_t i = 0; i < order.size(); i++) {
      Start start;
      start.t     = t + static_cast<int64_t>(i);
      start.lane  = static_cast<int>(i % kLanes);
      start.group = order[i];
      start.leaf  = leaf;
      start.key   = keys.any(start.lane);
      starts.push_back(start);
    }
    return starts;
  };

  // one group alone, one start a cycle, all in tile 0
  std::vector<uint8_t> order(static_cast<size_t>(20 * turn(first)), first.id);
  play(env, predictor, lined_up(order, 5));
  std::vector<Record> log = predictor.take_log();
  tally_turns(predictor, log, first, "alone", true);

  // other groups interleaved at random in tile 0
  order.assign(static_cast<size_t>(20 * turn(first)), first.id);
  order.insert(order.end(), static_cast<size_t>(20 * turn(equal)), equal.id);
  order.insert(order.end(), static_cast<size_t>(10 * turn(other)), other.id);
  std::shuffle(order.begin(), order.end(), env.rng);
  play(env, predictor, lined_up(order, 5));
  log = predictor.take_log();
  tally_turns(predictor, log, first, "interleaved", true);
  tally_turns(predictor, log, equal, "interleaved", true);
  tally_turns(predictor, log, other, "interleaved", true);

  // two groups in strict alternation in tile 0, 480 starts each (32 and 15 turns)
  order.clear();
  for (int i = 0; i < 480; i++) {
    order.push_back(first.id);
    order.push_back(other.id);
  }
  play(env, predictor, lined_up(order, 5));
  log = predictor.take_log();
  tally_turns(predictor, log, first, "alternating", true);
  tally_turns(predictor, log, other, "alternating", true);

  // Both tiles: two starts a cycle on random lanes. Both leaves lie in bank 5,
  // so tile 1 is refused after five cycles of both tiles on the bank.
  std::vector<Start> starts;
  const int64_t base = env.cycle() + 20;
  const std::array<uint8_t, 3> ids{first.id, equal.id, other.id};
  for (int i = 0; i < 600; i++) {
    int lane_a = static_cast<int>(env.rand_below(kLanes));
    int lane_b = (lane_a + 1 + static_cast<int>(env.rand_below(kLanes - 1))) % kLanes;
    for (int lane : {lane_a, lane_b}) {
      Start start;
      start.t     = base + i;
      start.lane  = lane;
      start.group = ids[env.rand_below(3)];
      start.leaf  = env.chance(0.5) ? 5 : 13;
      start.key   = keys.any(lane);
      starts.push_back(start);
    }
  }
  play(env, predictor, starts);
  log = predictor.take_log();
  for (int tile = 0; tile < kTiles; tile++) {
    std::vector<Record> in_tile;
    for (const Record& record : log)
      if (record.tile == tile) in_tile.push_back(record);
    std::string phase = "two tiles, tile " + std::to_string(tile);
    for (const WeightedGroup* group : {&first, &equal, &other})
      tally_turns(predictor, in_tile, *group, phase.c_str(), false);
  }
  uint64_t refused = 0;
  for (const Record& record : log) refused += record.tile < 0;
  printf("weight_ties: two tiles, %llu starts without a tile\n", static_cast<unsigned long long>(refused));

  predictor.close();
  printf("weight_ties: %llu decisions checked by own computation, %d mismatched\n",
         static_cast<unsigned long long>(predictor.checked()), predictor.mismatches());
  return env.finish(name);
}

// -------------------------------------------------------------- weight_remap
namespace {

// Fresh flows on every lane in every cycle, most on a down slot member.
void flow_burst(Env& env, Predictor& predictor, KeySource& keys, const WeightedGroup& group, const Slots& slots,
                std::function<bool(uint8_t member)> wanted, int cycles, double load = 1.0) {
  int64_t end      = env.cycle() + cycles;
  predictor.source = [&, end](Env& e, CycleIn&, std::array<std::optional<Desc>, kLanes>& lanes) {
    if (e.cycle() >= end) return;
    for (int lane = 0; lane < kLanes; lane++) {
      if (load < 1.0 && !e.chance(load)) continue;
      bool down = e.chance(0.85);
      Key key   = keys.draw(lane, [&](uint32_t h1) { return wanted(slots[slot_of(h1)]) == down; });
      lanes[lane] = Desc{lane, key, group.id, static_cast<uint16_t>(e.rand_below(64))};
    }
  };
  while (env.cycle() < end) env.tick();
  predictor.drain();
  predictor.source = nullptr;
}

// Share of each survivor among the remap decisions of a phase.
void remap_shares(const char* name, const char* phase, const std::vector<Record>& log, const WeightedGroup& group,
                  const Weights& weights, uint64_t live) {
  std::map<uint8_t, uint64_t> count;
  uint64_t total = 0, hashed = 0;
  for (const Record& record : log) {
    if (record.group != group.id) continue;
    if (record.seen_kind == asl::kHash) hashed++;
    if (record.seen_kind != asl::kRemap) continue;
    count[record.seen_uplink]++;
    total++;
  }
  uint32_t sum = live_total(live, weights);
  printf("%s: %s, L=%s W=%u, %llu remap decisions, %llu on a live slot member\n", name, phase, hex(live).c_str(), sum,
         static_cast<unsigned long long>(total), static_cast<unsigned long long>(hashed));
  for (uint8_t m : group.members) {
    if (!((live >> m) & 1)) {
      printf("%s:   uplink %2u down, %llu remap decisions\n", name, m, static_cast<unsigned long long>(count[m]));
      continue;
    }
    printf("%s:   %s\n", name, share_line(m, weights[m], count[m], total, sum).c_str());
  }
}

}  // namespace

bool test_weight_remap(Env& env) {
  const char* name = "weight_remap";
  start_block(env);
  Predictor predictor(env, name);
  KeySource keys = fresh_keys(env);

  const WeightedGroup group{50, {2, 7, 13, 21, 34, 45, 52, 60}, {1, 2, 4, 8, 15, 3, 6, 1}};
  const Slots slots = weighted_slots(env, group.members, group.weights);
  predictor.commit_now(group.id, slots);
  Weights weights = with_group(all_weights(1), group);
  predictor.set_weights(weights);
  env.wait_commit_idle();
  predictor.check_weight_regs("after setup");

  // one member down on the port
  predictor.up_mask = ~bit(21);
  env.run(20);
  flow_burst(env, predictor, keys, group, slots, [](uint8_t m) { return m == 21; }, 600);
  std::vector<Record> log = predictor.take_log();
  remap_shares(name, "uplink 21 down", log, group, weights, group.mask() & ~bit(21));

  // and a second one down by ADMIN_DOWN
  predictor.set_admin(bit(45));
  env.run(20);
  flow_burst(env, predictor, keys, group, slots, [](uint8_t m) { return m == 21 || m == 45; }, 600);
  log = predictor.take_log();
  remap_shares(name, "uplinks 21 and 45 down", log, group, weights, group.mask() & ~bit(21) & ~bit(45));

  // other weights on the same two survivors sets
  weights[34] = 2;
  weights[60] = 15;
  weights[2]  = 9;
  predictor.set_weights(weights);
  env.run(20);
  flow_burst(env, predictor, keys, group, slots, [](uint8_t m) { return m == 21 || m == 45; }, 400);
  log = predictor.take_log();
  remap_shares(name, "new weights, uplinks 21 and 45 down", log, group, weights, group.mask() & ~bit(21) & ~bit(45));

  predictor.set_admin(0);
  predictor.up_mask = ~0ull;
  predictor.drain();
  return predictor.finish(name);
}

// -------------------------------------------------------------- weight_max
bool test_weight_max(Env& env) {
  const char* name = "weight_max";
  start_block(env);
  Predictor predictor(env, name);
  KeySource keys = fresh_keys(env);

  // Every uplink is a member, and uplink 5 holds 193 of the 256 slots so that
  // most keys land on it.
  const uint8_t group = 70;
  const uint8_t heavy = 5;
  std::vector<uint8_t> list;
  for (int m = 0; m < kUplinks; m++)
    if (m != heavy) list.push_back(static_cast<uint8_t>(m));
  while (list.size() < kSlots) list.push_back(heavy);
  std::shuffle(list.begin(), list.end(), env.rng);
  Slots slots;
  std::copy(list.begin(), list.end(), slots.begin());
  predictor.commit_now(group, slots);
  env.wait_commit_idle();

  struct Target {
    std::string label;
    std::function<bool(uint32_t dividend)> accept;
    bool slot_down = true;
  };
  auto exact = [](uint32_t value) {
    return Target{"edge dividend", [value](uint32_t d) { return d == value; }, true};
  };
  auto residue = [](uint32_t w, uint32_t k) {
    return Target{"k = " + std::to_string(k), [w, k](uint32_t d) { return d % w == k; }, true};
  };

  struct Case {
    std::string label;
    Weights weights;
    uint64_t up;
    std::vector<Target> targets;
  };
  std::vector<Case> cases;

  // W = 945: 63 live members of weight 15, the most a remap can have because
  // its slot member is down.
  Case top{"63 live of weight 15", all_weights(kWeightMax), ~bit(heavy), {}};
  for (uint32_t d : {65204u, 64259u, 944u, 1889u, 0u, 945u, 65205u, 65535u, 65534u, 65533u, 32768u, 472u})
    top.targets.push_back(exact(d));
  for (int i = 0; i < 4; i++) top.targets.push_back(residue(945, 944));
  for (int i = 0; i < 4; i++) top.targets.push_back(residue(945, 0));
  cases.push_back(top);

  // W = 512, so the largest dividend gives k = W - 1
  Case pow2{"W of 512", all_weights(8), ~bit(heavy), {}};
  pow2.weights[heavy] = 15;
  pow2.weights[20]    = 12;
  pow2.weights[63]    = 12;
  for (uint32_t d : {65535u, 65534u, 65024u, 65023u, 0u, 511u, 512u}) pow2.targets.push_back(exact(d));
  cases.push_back(pow2);

  // a single live member of weight 15, every k
  Case single{"single live member 40 of weight 15", all_weights(kWeightMax), bit(40), {}};
  for (uint32_t k = 0; k < kWeightMax; k++) single.targets.push_back(residue(15, k));
  for (uint32_t d : {65535u, 65534u, 0u}) single.targets.push_back(exact(d));
  single.targets.push_back(Target{"slot member 40", [](uint32_t) { return true; }, false});
  cases.push_back(single);

  // a single live member of weight 1
  Case lone{"single live member 0 of weight 1", all_weights(kWeightMax), bit(0), {}};
  lone.weights[0] = 1;
  for (uint32_t d : {65535u, 0u, 1u, 30000u}) lone.targets.push_back(exact(d));
  cases.push_back(lone);

  // the weight 15 member at the top of the range
  Case last{"63 live, uplink 63 of weight 15, others 1", all_weights(1), ~bit(heavy), {}};
  last.weights[63] = 15;
  for (uint32_t d : {76u, 75u, 61u, 62u, 65535u}) last.targets.push_back(exact(d));
  cases.push_back(last);

  for (const Case& item : cases) {
    predictor.set_weights(item.weights);
    predictor.up_mask = item.up;
    env.run(20);
    printf("%s: %s, W=%u\n", name, item.label.c_str(), live_total(item.up, item.weights));

    std::vector<Start> starts;
    int64_t t = env.cycle() + 10;
    for (size_t i = 0; i < item.targets.size(); i++) {
      const Target& target = item.targets[i];
      Start start;
      start.t     = t + static_cast<int64_t>(i / kLanes);
      start.lane  = static_cast<int>(i % kLanes);
      start.group = group;
      start.key   = keys.draw(start.lane, [&](uint32_t h1) {
        bool down = !((item.up >> slots[slot_of(h1)]) & 1);
        return down == target.slot_down && target.accept(dividend_of(h1));
      });
      starts.push_back(start);
    }
    play(env, predictor, starts);
    std::vector<Record> log = predictor.take_log();
    for (const Record& record : log) {
      size_t i = static_cast<size_t>((record.t - t) * kLanes + record.lane);
      printf("%s:   %-14s dividend %5u W %3u k %3u: expected uplink %2u kind %u, design uplink %2u kind %u\n", name,
             i < item.targets.size() ? item.targets[i].label.c_str() : "?", dividend_of(record.h1), record.total,
             record.total ? dividend_of(record.h1) % record.total : 0, record.uplink, record.kind, record.seen_uplink,
             record.seen_kind);
    }
  }
  printf("%s: W = 960 needs 64 live members, but a remap has its slot member down, so the largest W reached is 945\n",
         name);

  predictor.up_mask = ~0ull;
  predictor.drain();
  return predictor.finish(name);
}

// -------------------------------------------------------------- weight_writes
namespace {

// A random WEIGHT write that touches at least one member of the group.
RegWrite random_weight_write(Env& env, const WeightedGroup& group, bool zeros) {
  RegWrite write;
  uint8_t member = group.members[env.rand_below(static_cast<uint32_t>(group.members.size()))];
  int index      = member / kPerReg;
  write.addr     = weight_addr(index);
  for (int i = 0; i < kPerReg; i++) {
    uint32_t field = zeros && env.chance(0.2) ? 0 : 1 + env.rand_below(kWeightMax);
    write.data |= field << (4 * i);
  }
  write.strb = static_cast<uint8_t>(env.chance(0.5) ? 0xF : 1 + env.rand_below(15));
  write.strb |= static_cast<uint8_t>(1u << ((member % kPerReg) / 2));
  return write;
}

Weights after_write(const Weights& weights, const RegWrite& write) {
  return merge(weights, weight_index(write.addr), write.data, write.strb);
}

}  // namespace

bool test_weight_writes(Env& env) {
  const char* name = "weight_writes";
  start_block(env);
  Predictor predictor(env, name);
  KeySource keys = fresh_keys(env);

  const WeightedGroup group{60, {1, 6, 11, 12, 27, 38, 44, 49, 55, 62}, {4, 1, 7, 2, 15, 3, 9, 5, 1, 12}};
  const Slots slots = weighted_slots(env, group.members, group.weights);
  const uint8_t down_member = 27;
  const uint64_t live       = group.mask() & ~bit(down_member);
  predictor.commit_now(group.id, slots);
  predictor.set_weights(with_group(all_weights(1), group));
  predictor.up_mask = ~bit(down_member);
  env.wait_commit_idle();
  predictor.check_weight_regs("after setup");
  auto is_down   = [&](uint8_t m) { return m == down_member; };
  auto down_slot = [&](uint32_t h1) { return slots[slot_of(h1)] == down_member; };

  // random writes in the middle of a run
  {
    int64_t end      = env.cycle() + 6000;
    int writes       = 0;
    predictor.source = [&](Env& e, CycleIn&, std::array<std::optional<Desc>, kLanes>& lanes) {
      if (e.cycle() >= end) return;
      for (int lane = 0; lane < kLanes; lane++) {
        if (!e.chance(0.7)) continue;
        bool down   = e.chance(0.85);
        lanes[lane] = Desc{lane, keys.draw(lane, [&](uint32_t h1) { return down_slot(h1) == down; }), group.id,
                           static_cast<uint16_t>(e.rand_below(64))};
      }
      if (!e.apb_busy() && !predictor.writes_planned() && e.chance(0.04)) {
        RegWrite write = random_weight_write(e, group, true);
        predictor.plan_write(e.cycle() + 1, write.addr, write.data, write.strb);
        writes++;
      }
    };
    while (env.cycle() < end) env.tick();
    predictor.drain();
    predictor.source = nullptr;
    std::vector<Record> log = predictor.take_log();
    uint64_t remaps = 0;
    for (const Record& record : log) remaps += record.seen_kind == asl::kRemap;
    printf("%s: mid-run, %d writes, %zu decisions, %llu remaps\n", name, writes, log.size(),
           static_cast<unsigned long long>(remaps));
    predictor.check_weight_regs("after the mid-run writes");
  }

  // Single writes whose access ends in t+e of a descriptor that remaps, each
  // chosen so that the new weights give another member. Ends up to t+6 are
  // taken by the descriptor, later ones are not.
  {
    std::vector<Start> starts;
    std::vector<std::pair<int, uint8_t>> probes;  // offset, member under the new weights
    std::vector<uint8_t> before_members;
    Weights weights = predictor.weights.last();
    int64_t t       = env.cycle() + 20;
    for (int round = 0; round < 6; round++) {
      for (int offset = 4; offset <= 9; offset++) {
        RegWrite write;
        Weights next;
        Key key;
        int lane = static_cast<int>((round * 6 + offset) % kLanes);
        for (int attempt = 0;; attempt++) {
          write = random_weight_write(env, group, false);
          next  = after_write(weights, write);
          if (live_total(live, next) == live_total(live, weights) && attempt < 50) continue;
          bool found = false;
          for (int k = 0; k < 200 && !found; k++) {
            Key candidate = keys.peek(lane, down_slot);
            uint32_t d    = dividend_of(h1_of(candidate));
            if (weighted_remap(live, weights, d) != weighted_remap(live, next, d)) {
              key   = candidate;
              found = true;
            }
          }
          if (found) break;
        }
        keys.claim(lane, key);
        Start start;
        start.t     = t;
        start.lane  = lane;
        start.group = group.id;
        start.key   = key;
        starts.push_back(start);
        uint32_t d = dividend_of(h1_of(key));
        probes.push_back({offset, static_cast<uint8_t>(weighted_remap(live, next, d))});
        before_members.push_back(static_cast<uint8_t>(weighted_remap(live, weights, d)));
        predictor.plan_write(t + offset - 1, write.addr, write.data, write.strb);
        weights = next;
        t += 30;
      }
    }
    play(env, predictor, starts);
    std::vector<Record> log = predictor.take_log();
    for (size_t i = 0; i < starts.size(); i++) {
      for (const Record& record : log) {
        if (record.t != starts[i].t || record.lane != starts[i].lane) continue;
        bool taken = probes[i].first <= kSnapCycle - 1;
        printf("%s: write ends t+%d: old weights give %2u, new %2u, expected %2u (%s), design %2u kind %u\n", name,
               probes[i].first, before_members[i], probes[i].second, record.uplink, taken ? "new" : "old",
               record.seen_uplink, record.seen_kind);
        uint8_t want = taken ? probes[i].second : before_members[i];
        if (record.uplink != want)
          predictor.fail("probe table and own check disagree for the write ending in t+" +
                         std::to_string(probes[i].first));
      }
    }
  }

  // Four writes ending in t+8, t+10, t+12 and t+14, or three in t+9, t+11 and
  // t+13, between the remap steps of a descriptor, with every other lane busy
  // on remapped flows in every cycle.
  {
    struct Probe {
      int64_t t;
      int     lane;
      int     first;
      uint8_t before;
      int     moved;  // later vectors that would give another member
    };
    std::vector<Start> starts;
    std::vector<Probe> probes;
    Weights weights = predictor.weights.last();
    int64_t t       = env.cycle() + 20;
    for (int round = 0; round < 16; round++) {
      int first = round % 2 ? 9 : 8;
      int lane  = round % kLanes;
      std::vector<RegWrite> writes;
      std::vector<Weights> steps;
      Key key;
      for (int attempt = 0;; attempt++) {
        writes.clear();
        steps.clear();
        Weights running = weights;
        for (int end = first; end <= 14; end += 2) {
          writes.push_back(random_weight_write(env, group, attempt % 2 == 1));
          running = after_write(running, writes.back());
          steps.push_back(running);
        }
        bool found = false;
        for (int k = 0; k < 200 && !found; k++) {
          Key candidate = keys.peek(lane, down_slot);
          uint32_t d    = dividend_of(h1_of(candidate));
          int old       = weighted_remap(live, weights, d);
          bool all      = true;
          for (const Weights& step : steps) all = all && weighted_remap(live, step, d) != old;
          if (all) {
            key   = candidate;
            found = true;
          }
        }
        if (found || attempt > 400) break;
      }
      keys.claim(lane, key);
      Start probe;
      probe.t     = t;
      probe.lane  = lane;
      probe.group = group.id;
      probe.key   = key;
      starts.push_back(probe);
      const uint32_t dividend = dividend_of(h1_of(key));
      const int before        = weighted_remap(live, weights, dividend);
      int moved               = 0;
      for (const Weights& step : steps) moved += weighted_remap(live, step, dividend) != before;
      probes.push_back({probe.t, lane, first, static_cast<uint8_t>(before), moved});
      for (size_t i = 0; i < writes.size(); i++)
        predictor.plan_write(t + first - 1 + 2 * static_cast<int64_t>(i), writes[i].addr, writes[i].data, writes[i].strb);
      for (int64_t c = t - 8; c <= t + 16; c++) {
        for (int other = 0; other < kLanes; other++) {
          if (c == t && other == lane) continue;
          Start fill;
          fill.t     = c;
          fill.lane  = other;
          fill.group = group.id;
          fill.key   = keys.draw(other, down_slot);
          starts.push_back(fill);
        }
      }
      weights = steps.back();
      t += 60;
    }
    play(env, predictor, starts);
    std::vector<Record> log = predictor.take_log();
    for (const Probe& probe : probes) {
      for (const Record& record : log) {
        if (record.t != probe.t || record.lane != probe.lane) continue;
        printf("%s: writes end t+%d to t+14, %d of them move the member: weights of t+7 give %2u, expected %2u, "
               "design %2u kind %u\n",
               name, probe.first, probe.moved, probe.before, record.uplink, record.seen_uplink, record.seen_kind);
        if (record.uplink != probe.before)
          predictor.fail("probe table and own check disagree for writes from t+" + std::to_string(probe.first));
      }
    }
    uint64_t remaps = 0;
    for (const Record& record : log) remaps += record.seen_kind == asl::kRemap;
    printf("%s: writes between remap steps, %zu decisions, %llu remaps\n", name, log.size(),
           static_cast<unsigned long long>(remaps));
  }

  // back-to-back writes, each changing W of the live members
  {
    std::vector<Start> starts;
    Weights weights = predictor.weights.last();
    int64_t t       = env.cycle() + 20;
    std::set<uint32_t> totals{live_total(live, weights)};
    for (int i = 0; i < 24; i++) {
      RegWrite write;
      Weights next;
      do {
        write = random_weight_write(env, group, i % 3 == 0);
        next  = after_write(weights, write);
      } while (live_total(live, next) == live_total(live, weights));
      predictor.plan_write(t + 2 * i, write.addr, write.data, write.strb);
      weights = next;
      totals.insert(live_total(live, weights));
    }
    for (int64_t c = t - 8; c < t + 60; c++)
      for (int lane = 0; lane < kLanes; lane++) {
        Start fill;
        fill.t     = c;
        fill.lane  = lane;
        fill.group = group.id;
        fill.key   = keys.draw(lane, env.chance(0.9) ? std::function<bool(uint32_t)>(down_slot)
                                                     : [&](uint32_t h1) { return !down_slot(h1); });
        starts.push_back(fill);
      }
    play(env, predictor, starts);
    std::vector<Record> log = predictor.take_log();
    std::set<uint32_t> seen;
    for (const Record& record : log) seen.insert(record.total);
    printf("%s: back-to-back writes, %zu values of W written, %zu seen by descriptors\n", name, totals.size(),
           seen.size());
    predictor.check_weight_regs("after back-to-back writes");
  }

  // A field written as 0 reads back as 1, and PSTRB keeps the other bytes.
  {
    struct Fixed {
      int      index;
      uint32_t data;
      uint8_t  strb;
      uint32_t before;
      uint32_t after;
    };
    const std::vector<Fixed> fixed = {
        {0, 0x00000000, 0xF, 0x11111111, 0x11111111}, {1, 0x0F0F0F0F, 0xF, 0x11111111, 0x1F1F1F1F},
        {2, 0xABCDEF98, 0x2, 0x11111111, 0x1111EF11}, {2, 0xABCDEF98, 0x9, 0x1111EF11, 0xAB11EF98},
        {2, 0x00000000, 0x0, 0xAB11EF98, 0xAB11EF98}, {2, 0x00000000, 0x4, 0xAB11EF98, 0xAB11EF98},
        {2, 0x00300000, 0x4, 0xAB11EF98, 0xAB31EF98}, {3, 0x7F00E000, 0xA, 0x11111111, 0x7F11E111},
        {7, 0xF0000000, 0x8, 0x11111111, 0xF1111111},
    };
    for (const Fixed& item : fixed) {
      if (pack(predictor.weights.last(), item.index) != item.before)
        predictor.write_now(weight_addr(item.index), item.before);
      predictor.write_now(weight_addr(item.index), item.data, item.strb);
      bool err       = false;
      uint32_t value = env.apb_read(weight_addr(item.index), &err);
      printf("%s: WEIGHT%d %s, write %s strb %s, read %s (expected %s)\n", name, item.index, hex(item.before).c_str(),
             hex(item.data).c_str(), hex(item.strb).c_str(), hex(value).c_str(), hex(item.after).c_str());
      if (err || value != item.after)
        predictor.fail("WEIGHT" + std::to_string(item.index) + " read " + hex(value) + ", expected " + hex(item.after));
      if (pack(predictor.weights.last(), item.index) != item.after)
        predictor.fail("weight shadow disagrees with the fixed table for WEIGHT" + std::to_string(item.index));
    }
    // a zero field of a live member under traffic
    predictor.plan_write(env.cycle() + 30, weight_addr(group.members[0] / kPerReg), 0, 0xF);
    flow_burst(env, predictor, keys, group, slots, is_down, 200);
    std::vector<Record> log = predictor.take_log();
    printf("%s: zero fields under traffic, %zu decisions\n", name, log.size());
    predictor.check_weight_regs("at the end");
  }

  predictor.up_mask = ~0ull;
  predictor.drain();
  return predictor.finish(name);
}

// -------------------------------------------------------------- weight_commit
bool test_weight_commit(Env& env) {
  const char* name = "weight_commit";
  start_block(env);
  if (!env.cong()) {
    env.fail(std::string(name) + ": this test needs the full build");
    return env.finish(name);
  }
  Predictor predictor(env, name);
  KeySource keys = fresh_keys(env);

  WeightedGroup first{80, {4, 9, 17, 30, 33, 47, 58}, {3, 1, 7, 15, 2, 5, 9}};
  WeightedGroup second{81, {9, 17, 22, 40, 63}, {1, 7, 4, 12, 1}};
  Weights weights = with_group(with_group(all_weights(1), first), second);
  predictor.commit_now(first.id, weighted_slots(env, first.members, first.weights));
  predictor.commit_now(second.id, weighted_slots(env, second.members, second.weights));
  predictor.set_weights(weights);
  env.wait_commit_idle();
  enable_requests(env, predictor);

  // fresh flows of both groups at 80 % load, leaves in banks 0 to 3
  bool running     = true;
  predictor.source = [&](Env& e, CycleIn&, std::array<std::optional<Desc>, kLanes>& lanes) {
    if (!running) return;
    for (int lane = 0; lane < kLanes; lane++) {
      if (!e.chance(0.8)) continue;
      uint8_t id  = e.chance(0.5) ? first.id : second.id;
      lanes[lane] = Desc{lane, keys.any(lane), id, static_cast<uint16_t>(e.rand_below(4) + 8 * e.rand_below(4))};
    }
  };
  auto report = [&](const char* phase) {
    std::vector<Record> log = predictor.take_log();
    std::array<uint64_t, 8> kinds{};
    for (const Record& record : log) kinds[record.seen_kind & 7]++;
    printf("%s: %-40s %5zu decisions: congestion %llu hash %llu remap %llu no path %llu\n", name, phase, log.size(),
           static_cast<unsigned long long>(kinds[asl::kCong]), static_cast<unsigned long long>(kinds[asl::kHash]),
           static_cast<unsigned long long>(kinds[asl::kRemap]), static_cast<unsigned long long>(kinds[asl::kNoPath]));
  };

  env.run(400);
  report("steady");

  // new members for the first group, 47 replaced by 50
  first.members = {4, 9, 17, 30, 33, 50, 58};
  first.weights = {3, 1, 7, 15, 2, 6, 9};
  weights       = with_group(weights, first);
  predictor.set_weights(weights);
  predictor.commit_now(first.id, weighted_slots(env, first.members, first.weights));
  env.run(300);
  report("commit of group 80");

  // status change: uplink 30 down on the port, then a weight write
  predictor.up_mask = ~bit(30);
  env.run(200);
  weights[17] = 2;
  weights[9]  = 11;
  predictor.set_weights(weights);
  env.run(300);
  report("uplink 30 down, weights of 9 and 17 written");

  // a commit of the second group while 30 is down and 40 is admin down
  predictor.set_admin(bit(40));
  second.members = {9, 17, 22, 30, 40, 63};
  second.weights = {11, 2, 4, 13, 12, 1};
  weights        = with_group(weights, second);
  predictor.commit_now(second.id, weighted_slots(env, second.members, second.weights));
  predictor.set_weights(weights);
  env.run(300);
  report("commit of group 81, 30 and 40 down");

  // one live member left in the second group, then all back
  predictor.up_mask = ~(bit(9) | bit(17) | bit(22) | bit(30));
  env.run(200);
  report("group 81 with one live member");
  predictor.up_mask = ~0ull;
  predictor.set_admin(0);
  env.run(400);
  report("all up");

  running = false;
  predictor.drain();
  report("drain");
  return predictor.finish(name);
}

// -------------------------------------------------------------- weight_ones
bool test_weight_ones(Env& env) {
  const char* name = "weight_ones";
  start_block(env);
  Predictor predictor(env, name);
  KeySource keys = fresh_keys(env);

  WeightedGroup group{90, {}, {}};
  {
    std::vector<uint8_t> all(kUplinks);
    for (int m = 0; m < kUplinks; m++) all[m] = static_cast<uint8_t>(m);
    std::shuffle(all.begin(), all.end(), env.rng);
    all.resize(12);
    std::sort(all.begin(), all.end());
    group.members = all;
    group.weights.assign(all.size(), 1);
  }
  const Slots slots = weighted_slots(env, group.members, group.weights);
  predictor.commit_now(group.id, slots);
  env.wait_commit_idle();
  predictor.check_weight_regs("after reset");
  const uint8_t down_a = group.members[3];
  const uint8_t down_b = group.members[8];
  const uint64_t live  = group.mask() & ~bit(down_a) & ~bit(down_b);
  auto is_down         = [&](uint8_t m) { return m == down_a || m == down_b; };

  // remaps against the k-th set bit of L
  auto unweighted = [&](const char* phase) {
    std::vector<Record> log = predictor.take_log();
    uint64_t remaps = 0, hashed = 0, wrong = 0;
    std::map<uint8_t, uint64_t> count;
    for (const Record& record : log) {
      if (record.seen_kind == asl::kHash) {
        hashed++;
        if (record.seen_uplink != record.slot_member) wrong++;
      }
      if (record.seen_kind != asl::kRemap) continue;
      remaps++;
      count[record.seen_uplink]++;
      int want = kth_live(record.live, dividend_of(record.h1));
      if (record.total != static_cast<uint32_t>(__builtin_popcountll(record.live)))
        predictor.fail(std::string(phase) + ": W " + std::to_string(record.total) + " is not popcount(L)");
      if (record.seen_uplink != want) {
        wrong++;
        predictor.fail(std::string(phase) + ": t=" + std::to_string(record.t) + " lane " + std::to_string(record.lane) +
                       " dividend " + std::to_string(dividend_of(record.h1)) + " L=" + hex(record.live) +
                       ": k-th live member " + std::to_string(want) + ", design " + std::to_string(record.seen_uplink));
      }
    }
    printf("%s: %s, %llu remap and %llu hash decisions against the k-th set bit, %llu wrong\n", name, phase,
           static_cast<unsigned long long>(remaps), static_cast<unsigned long long>(hashed),
           static_cast<unsigned long long>(wrong));
    for (const auto& entry : count)
      printf("%s:   %s\n", name,
             share_line(entry.first, 1, entry.second, remaps, static_cast<uint32_t>(__builtin_popcountll(live))).c_str());
  };

  predictor.up_mask = ~bit(down_a);
  predictor.set_admin(bit(down_b));
  env.run(20);
  flow_burst(env, predictor, keys, group, slots, is_down, 400);
  unweighted("reset weights");

  // other weights
  Weights mixed;
  for (auto& w : mixed) w = static_cast<uint8_t>(1 + env.rand_below(kWeightMax));
  predictor.set_weights(mixed);
  predictor.check_weight_regs("mixed weights");
  flow_burst(env, predictor, keys, group, slots, is_down, 300);
  std::vector<Record> log = predictor.take_log();
  printf("%s: mixed weights, %zu decisions checked by own computation of section 6.3\n", name, log.size());

  // back to 1, half of the registers through fields written as 0
  for (int r = 0; r < kWeightRegs; r++) predictor.write_now(weight_addr(r), r < kWeightRegs / 2 ? 0x11111111u : 0u);
  if (predictor.check_weight_regs("weights written back to 1") == 0)
    printf("%s: every WEIGHT register reads 0x11111111 again\n", name);
  flow_burst(env, predictor, keys, group, slots, is_down, 400);
  unweighted("weights written back to 1");

  // With every weight 1 the tied members are taken in turn.
  if (env.cong()) {
    enable_requests(env, predictor);
    std::vector<Start> starts;
    int64_t t = env.cycle() + 20;
    for (int i = 0; i < 400; i++) {
      Start start;
      start.t     = t + i;
      start.lane  = i % kLanes;
      start.group = group.id;
      start.leaf  = 3;
      start.key   = keys.any(start.lane);
      starts.push_back(start);
    }
    play(env, predictor, starts);
    log = predictor.take_log();
    int previous = -1, out_of_turn = 0;
    std::map<uint8_t, uint64_t> count;
    for (const Record& record : log) {
      if (record.seen_kind != asl::kCong) continue;
      count[record.seen_uplink]++;
      if (previous >= 0) {
        int next = previous;
        do next = (next + 1) % kUplinks;
        while (!((live >> next) & 1));
        if (record.seen_uplink != next) out_of_turn++;
      }
      previous = record.seen_uplink;
    }
    printf("%s: ties with every weight 1, %zu decisions, %d out of turn\n", name, log.size(), out_of_turn);
    for (const auto& entry : count)
      printf("%s:   %s\n", name,
             share_line(entry.first, 1, entry.second, log.size(), static_cast<uint32_t>(__builtin_popcountll(live))).c_str());
    if (out_of_turn) predictor.fail(std::to_string(out_of_turn) + " ties not taken in turn with every weight 1");
  }

  predictor.up_mask = ~0ull;
  predictor.set_admin(0);
  predictor.drain();
  return predictor.finish(name);
}

}  // namespace tb
