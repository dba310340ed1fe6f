// ============================================================================
// tb_wedge.cpp : weighted group edge-case tests
// ============================================================================
#include "tb_wedge.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <limits>
#include <map>
#include <optional>
#include <string>
#include <utility>
#include <vector>

#include "asl_shim.h"
#include "tb_env.h"
#include "tb_weight_util.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kSlots;
using asl::kUplinks;

namespace {

// -------------------------------------------------------------- sizes
constexpr int  kSnap     = asl::kWeightCycle;  // status and weights of t+7
constexpr int  kTiles    = asl::kTiles;
constexpr long kKeyTries = 20000000;

using namespace weighted;

// Members take equal shares of the slots in a shuffled order.
Slots spread(Env& env, const std::vector<uint8_t>& members) {
  std::vector<uint8_t> list;
  for (size_t i = 0; list.size() < kSlots; i = (i + 1) % members.size()) list.push_back(members[i]);
  std::shuffle(list.begin(), list.end(), env.rng);
  Slots slots;
  std::copy(list.begin(), list.end(), slots.begin());
  return slots;
}

// -------------------------------------------------------------- hash path
struct Outcome {
  uint8_t uplink = 0;
  uint8_t kind   = asl::kNoPath;
  bool operator==(const Outcome& other) const { return uplink == other.uplink && kind == other.kind; }
  bool operator!=(const Outcome& other) const { return !(*this == other); }
};

// section 6.3 with the weighted remap
Outcome hash_path(const Group& group, uint64_t snap, const Weights& weights, uint32_t h1) {
  if (!group.committed) return Outcome{};
  const uint64_t live = snap & members_of(group.slots);
  if (live == 0) return Outcome{};
  const uint8_t member = group.slots[slot_of(h1)];
  if ((snap >> member) & 1) return Outcome{member, asl::kHash};
  const int remap = weighted_remap(live, weights, dividend_of(h1));
  if (remap < 0) return Outcome{};
  return Outcome{static_cast<uint8_t>(remap), asl::kRemap};
}

std::string text(const Outcome& outcome) {
  return "uplink " + std::to_string(outcome.uplink) + " kind " + std::to_string(outcome.kind);
}

// -------------------------------------------------------------- bench
struct Desc {
  Key      key;
  uint8_t  group     = 0;
  uint16_t leaf      = 0;
  bool     request   = false;  // a start that requests a tile when requests are on
  bool     collision = false;  // classified as a collision (section 5.3)
};

struct Record {
  int64_t  t     = 0;
  int      lane  = 0;
  Desc     desc;
  uint32_t h1    = 0;
  uint64_t live  = 0;
  uint64_t tied  = 0;
  int      tile  = -1;
  int      choice = -1;
  Tie      before;
  Tie      after;
  uint8_t  weight_u = 0;
  Outcome  want;
  Outcome  seen;
  bool     done  = false;
};

// Drives planned descriptors, register transfers and uplink status, and
// works out every decision from the specification with the values that the
// test drove. Unless tied_of is set, metrics stay at zero and every live
// member ties in a tile.
class Bench {
 public:
  Bench(Env& env, const char* name)
      : env_(env),
        name_(name),
        keys_(env, kKeyTries, [this](long tries) { fail("no key found within " + std::to_string(tries) + " tries"); }) {
    env_.traffic     = [this](Env& e, CycleIn& in) { drive(e, in); };
    env_.on_decision = [this](Env&, int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
      check(lane, trace, uplink, kind);
    };
  }

  ~Bench() {
    env_.traffic     = nullptr;
    env_.on_decision = nullptr;
  }

  History<Weights>  weights{all_weights(1)};
  History<uint64_t> up{~0ull};
  History<uint64_t> admin{0};
  History<bool>     requests{false};
  bool              keep_flows = false;  // repeated flows are hits (section 5.3)

  // called for every tile choice as it is settled, with the state before it
  std::function<void(const Record&, const Tie& state)> on_choice;

  // tied set M of a granted descriptor, and more inputs for each cycle
  std::function<uint64_t(const Desc&, int64_t t, uint64_t live)> tied_of;
  std::function<void(Env&, CycleIn&)> extra;

  // ------------------------------------------------ keys
  Key fresh(int lane, const KeySource::Accept& accept = nullptr) { return keys_.draw(lane, accept); }

  // ------------------------------------------------ stimulus
  void at(int64_t t, int lane, const Desc& desc) {
    auto& row = plan_[t];
    if (row[lane]) fail("two descriptors planned for t=" + std::to_string(t) + " lane " + std::to_string(lane));
    row[lane] = desc;
  }

  void transfer(int64_t setup, uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    for (int64_t c = setup - 1; c <= setup + 1; c++)
      if (transfers_.count(c)) fail("planned transfers overlap at setup cycle " + std::to_string(setup));
    transfers_[setup] = RegWrite{addr, data, strb};
  }

  void status(int64_t c, uint64_t mask) { up_plan_[c] = mask; }

  void set_up(uint64_t mask) {
    up_now_ = mask;
    up.set(env_.cycle(), mask);
  }

  int64_t last_planned() const {
    int64_t last = env_.cycle();
    if (!plan_.empty()) last = std::max(last, plan_.rbegin()->first);
    if (!transfers_.empty()) last = std::max(last, transfers_.rbegin()->first + 2);
    if (!up_plan_.empty()) last = std::max(last, up_plan_.rbegin()->first);
    return last;
  }

  // Runs the plan and waits for every decision.
  void play() {
    const int64_t last = last_planned();
    while (env_.cycle() <= last) env_.tick();
    while (env_.cycle() <= last + asl::kLatency + 2) env_.tick();
    settle_through(env_.cycle() - asl::kLatency - 1);
  }

  bool write_now(uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    while (env_.apb_busy()) env_.tick();
    const int64_t setup = env_.cycle();
    note(addr, data, strb, setup + 1);
    bool ok = env_.apb_write(addr, data, strb);
    if (!ok) fail("write to " + hex(addr) + " raised PSLVERR");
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

  void shadow_now(int group, const Slots& slots) {
    env_.write_group_shadow(group, std::vector<uint8_t>(slots.begin(), slots.end()));
    shadow_[group] = slots;
  }

  void commit_now(int group, const Slots& slots) {
    shadow_now(group, slots);
    env_.wait_commit_idle();
    write_now(reg::kCommit, static_cast<uint32_t>(group) | (ASL_COMMIT_OP_COMMIT << ASL_COMMIT_OP_SHIFT));
  }

  void disable_now(int group) {
    env_.wait_commit_idle();
    write_now(reg::kCommit, static_cast<uint32_t>(group) | (ASL_COMMIT_OP_DISABLE << ASL_COMMIT_OP_SHIFT));
  }

  // Congestion requests need CONG_EN, a finished init and a clear window.
  void enable_requests() {
    write_now(reg::kCtrl, ASL_CTRL_CONG_EN_MASK);
    wait_window();
  }

  void wait_window() {
    if (!weighted::wait_window(env_)) fail("STATUS.WINDOW stayed set");
    requests.set(env_.cycle(), env_.cong());
  }

  // flush, with no request counted on until the window has cleared again
  void flush_now() {
    requests.set(env_.cycle(), false);
    write_now(reg::kCmd, 1);
    wait_window();
  }

  // ------------------------------------------------ expected values
  Group group_at(int group, int64_t t) const {
    auto found = groups_.find(group);
    return found == groups_.end() ? Group() : found->second.at(t);
  }

  uint64_t snap_at(int64_t c) const { return up.at(c) & ~admin.at(c); }

  Outcome hash_at(int group, int64_t t, uint32_t h1) const {
    return hash_path(group_at(group, t), snap_at(t + kSnap), weights.at(t + kSnap), h1);
  }

  const Tie& tie(int tile, int group) const { return tie_[tile][group]; }

  std::vector<Record> take() {
    std::vector<Record> taken;
    for (const Record& record : log_)
      if (!record.done) fail("t=" + std::to_string(record.t) + " lane " + std::to_string(record.lane) + " got no decision");
    taken.swap(log_);
    index_.clear();
    return taken;
  }

  int  mismatches() const { return mismatches_; }
  uint64_t checked() const { return checked_; }
  uint64_t grants() const { return arbiter_.grants(); }
  uint64_t overflows() const { return arbiter_.overflows(); }

  void fail(const std::string& what) { env_.fail(std::string(name_) + ": " + what); }

  bool finish() {
    while (env_.apb_busy()) env_.tick();
    env_.run(asl::kLatency + 4);
    settle_through(std::numeric_limits<int64_t>::max());
    take();
    printf("%s: %llu decisions checked by own computation, %d mismatched\n", name_,
           static_cast<unsigned long long>(checked_), mismatches_);
    set_up(~0ull);
    return env_.finish(name_);
  }

 private:
  void note(uint16_t addr, uint32_t data, uint8_t strb, int64_t end) {
    const int64_t from = end + 1;
    if (is_weight_addr(addr)) {
      weights.set(from, merge(weights.last(), weight_index(addr), data, strb));
    } else if (addr == reg::kAdminLo || addr == reg::kAdminHi) {
      admin.set(from, admin_after(admin.last(), addr, data, strb));
    } else if (addr == reg::kCommit) {
      int group = static_cast<int>(data & 0xFF);
      int op    = static_cast<int>((data >> ASL_COMMIT_OP_SHIFT) & 3);
      auto found = groups_.find(group);
      if (found == groups_.end()) found = groups_.emplace(group, History<Group>(Group())).first;
      if (op == ASL_COMMIT_OP_COMMIT) found->second.set(from, Group{true, shadow_[group]});
      if (op == ASL_COMMIT_OP_DISABLE) found->second.set(from, Group{false, found->second.last().slots});
    }
  }

  void drive(Env& e, CycleIn& in) {
    const int64_t c = e.cycle();
    auto status = up_plan_.find(c);
    if (status != up_plan_.end()) {
      up_now_ = status->second;
      up.set(c, up_now_);
      up_plan_.erase(status);
    }
    in.uplink_up = up_now_;
    e.uplink_up  = up_now_;
    if (extra) extra(e, in);

    auto planned = transfers_.find(c);
    if (planned != transfers_.end()) {
      if (e.apb_busy()) {
        fail("planned transfer to " + hex(planned->second.addr) + " in cycle " + std::to_string(c) + " met a busy APB");
      } else {
        e.apb_start(true, planned->second.addr, planned->second.data, planned->second.strb);
        note(planned->second.addr, planned->second.data, planned->second.strb, c + 1);
      }
      transfers_.erase(planned);
    }

    auto row = plan_.find(c);
    if (row == plan_.end()) return;
    for (int lane = 0; lane < kLanes; lane++) {
      if (!row->second[lane]) continue;
      put_desc(in.desc[lane], row->second[lane]->key, row->second[lane]->group, row->second[lane]->leaf);
    }
    sent_[c] = row->second;
    plan_.erase(row);
  }

  // tile arbitration of section 8.1 for the requests of cycle t
  std::array<int, kLanes> arbitrate(int64_t t, const std::array<std::optional<Desc>, kLanes>& row) {
    std::array<int, kLanes> bank{-1, -1, -1, -1};
    for (int lane = 0; lane < kLanes; lane++)
      if (row[lane] && row[lane]->request) bank[lane] = row[lane]->leaf & 7;
    return arbiter_.arbitrate(t, bank);
  }

  void settle_through(int64_t t) {
    while (!sent_.empty() && sent_.begin()->first <= t) {
      settle(sent_.begin()->first, sent_.begin()->second);
      sent_.erase(sent_.begin());
    }
  }

  void settle(int64_t t, const std::array<std::optional<Desc>, kLanes>& row) {
    const uint64_t snap = snap_at(t + kSnap);
    const Weights& w    = weights.at(t + kSnap);
    std::array<int, kLanes> tile{-1, -1, -1, -1};
    if (requests.at(t)) tile = arbitrate(t, row);

    for (int lane = 0; lane < kLanes; lane++) {
      if (!row[lane]) continue;
      const Desc& desc = *row[lane];
      const Group group = group_at(desc.group, t);
      Record record;
      record.t    = t;
      record.lane = lane;
      record.desc = desc;
      record.h1   = h1_of(desc.key);
      record.tile = tile[lane];
      record.live = group.committed ? snap & members_of(group.slots) : 0;
      const Outcome hash = hash_path(group, snap, w, record.h1);

      if (record.tile >= 0 && record.live != 0) {
        Tie& state      = tie_[record.tile][desc.group];
        record.tied     = tied_of ? tied_of(desc, t, record.live) : record.live;
        record.before   = state;
        record.choice   = tie_choice(state, record.tied);
        record.weight_u = w[record.choice];
        state           = tie_next(state, record.tied, record.choice, record.weight_u);
        record.after    = state;
        if (on_choice) on_choice(record, record.before);
      }

      // flowlet of a repeated flow, for the tests that send flows again
      FlowKey flow{lane, desc.key};
      auto known = flows_.find(flow);
      bool keep  = false;
      if (keep_flows && env_.flowlet() && known != flows_.end() && group.committed &&
          t - known->second.first < kKeepSpan && ((snap >> known->second.second) & 1) &&
          ((members_of(group.slots) >> known->second.second) & 1))
        keep = true;

      if (!group.committed)
        record.want = Outcome{};
      else if (keep)
        record.want = Outcome{known->second.second, asl::kKeep};
      else if (desc.collision)
        record.want = hash;
      else if (record.choice >= 0)
        record.want = Outcome{static_cast<uint8_t>(record.choice), asl::kCong};
      else
        record.want = hash;

      if (keep_flows && record.want.kind != asl::kNoPath) {
        if (keep)
          known->second.first = t;
        else
          flows_[flow] = {t, record.want.uplink};
      }
      index_[{t, lane}] = log_.size();
      log_.push_back(record);
    }
  }

  void check(int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
    settle_through(trace.t);
    auto found = index_.find({trace.t, lane});
    if (found == index_.end()) {
      fail("decision for t=" + std::to_string(trace.t) + " lane " + std::to_string(lane) + " that the test did not drive");
      return;
    }
    Record& record = log_[found->second];
    record.done    = true;
    record.seen    = Outcome{uplink, kind};
    checked_++;
    if (!(record.desc.key == trace.key)) fail("trace key differs from the driven key");
    if (tied_of && record.tile >= 0 && record.live != 0 && trace.tied != record.tied)
      fail("t=" + std::to_string(record.t) + " lane " + std::to_string(lane) + ": the test's M " +
           hex(record.tied) + " and the model's " + hex(trace.tied) + " differ");
    if (record.seen == record.want) return;
    mismatches_++;
    fail("own check: t=" + std::to_string(record.t) + " lane " + std::to_string(lane) + " group " +
         std::to_string(record.desc.group) + " slot " + std::to_string(slot_of(record.h1)) + " dividend " +
         std::to_string(dividend_of(record.h1)) + " L=" + hex(record.live) + " tile " + std::to_string(record.tile) +
         " P=" + std::to_string(record.before.pointer) + " C=" + std::to_string(record.before.count) +
         ": expected " + text(record.want) + ", design " + text(record.seen));
  }

  // a repeated flow within this many cycles is inside the gap of 16 quanta
  static constexpr int64_t kKeepSpan = 300;

  Env& env_;
  const char* name_;
  KeySource keys_;
  std::map<int, History<Group>> groups_;
  std::map<int, Slots> shadow_;
  std::map<int64_t, std::array<std::optional<Desc>, kLanes>> plan_;
  std::map<int64_t, std::array<std::optional<Desc>, kLanes>> sent_;
  std::map<int64_t, RegWrite> transfers_;
  std::map<int64_t, uint64_t> up_plan_;
  uint64_t up_now_ = ~0ull;
  std::map<FlowKey, std::pair<int64_t, uint8_t>> flows_;
  std::vector<Record> log_;
  std::map<std::pair<int64_t, int>, size_t> index_;
  std::array<std::array<Tie, asl::kGroups>, kTiles> tie_{};
  TileArbiter arbiter_;
  int mismatches_ = 0;
  uint64_t checked_ = 0;
};

bool need_full(Env& env, const char* name) {
  if (env.cong()) return true;
  env.fail(std::string(name) + ": this test needs the full build");
  return false;
}

// the stimulus must have reached the case that the test is for
void need(Bench& bench, bool met, const std::string& what) {
  if (!met) bench.fail("stimulus short of its goal, " + what);
}

// random fields 1 to 15, about one in ten written as 0
uint32_t random_word(Env& env) {
  uint32_t word = 0;
  for (int i = 0; i < kPerReg; i++) word |= (env.chance(0.1) ? 0u : 1u + env.rand_below(15)) << (4 * i);
  return word;
}

}  // namespace

// -------------------------------------------------------------- wedge_commit
// WEIGHT writes ending a few cycles before or after a COMMIT, a disable or a
// flush of the group whose members they weight (sections 3.2, 6.2 and 6.5).
bool test_wedge_commit(Env& env) {
  const char* name = "wedge_commit";
  start_block(env);
  Bench bench(env, name);

  const uint8_t id = 40;
  const std::vector<uint8_t> first_members{8, 9, 10, 13, 20, 21};
  const std::vector<uint8_t> second_members{8, 10, 11, 13, 15, 20, 22};
  const std::array<Slots, 2> sets{spread(env, first_members), spread(env, second_members)};
  bench.commit_now(id, sets[0]);
  Weights start = bench.weights.last();
  for (int m = 8; m < 24; m++) start[m] = static_cast<uint8_t>(1 + env.rand_below(15));
  bench.set_weights(start);
  bench.set_up(~(bit(13) | bit(11)));
  env.wait_commit_idle();

  struct Round {
    int  offset;  // end of the weight write minus end of the COMMIT
    int  op;      // 1 commit, 2 disable, 3 flush and commit
  };
  std::vector<Round> rounds;
  for (int offset : {-12, -9, -7, -6, -5, -4, -3, -2, 2, 3, 4, 5, 6, 7, 8, 9, 12})
    rounds.push_back(Round{offset, 1});
  for (int offset : {-7, -4, 2, 5}) rounds.push_back(Round{offset, 2});
  for (int offset : {-6, 4}) rounds.push_back(Round{offset, 3});

  int set_now = 0;
  uint64_t at_commit = 0, at_weight = 0, boundary = 0;
  for (size_t r = 0; r < rounds.size(); r++) {
    const Round& round = rounds[r];
    const bool disable = round.op == 2;
    const int next_set = disable ? set_now : 1 - set_now;
    if (!disable) bench.shadow_now(id, sets[next_set]);
    env.wait_commit_idle();
    while (env.apb_busy()) env.tick();

    // access ends: C for the COMMIT, W for the weights, C-2 for a flush
    const int64_t commit_end = env.cycle() + 40;
    const int64_t weight_end = commit_end + round.offset;
    // the write changes a member that is live in both sets
    const int index       = 1 + static_cast<int>(r % 2);
    const Weights current = bench.weights.last();
    uint32_t word         = 0;
    uint8_t strb          = 0xF;
    for (;;) {
      word         = random_word(env);
      strb         = r % 3 == 2 ? static_cast<uint8_t>(1 + env.rand_below(15)) : 0xF;
      Weights next = merge(current, index, word, strb);
      if (next[8] != current[8] || next[10] != current[10] || next[20] != current[20]) break;
    }
    const uint32_t op        = disable ? ASL_COMMIT_OP_DISABLE : ASL_COMMIT_OP_COMMIT;
    bench.transfer(commit_end - 1, reg::kCommit, id | (op << ASL_COMMIT_OP_SHIFT));
    bench.transfer(weight_end - 1, weight_addr(index), word, strb);
    if (round.op == 3) {
      int64_t flush_end = round.offset == -2 ? commit_end + 2 : commit_end - 2;
      if (flush_end == weight_end) flush_end = commit_end + 2;
      bench.transfer(flush_end - 1, reg::kCmd, 1);
    }

    // the states on both sides of each boundary
    const Group before{true, sets[set_now]};
    const Group after = disable ? Group{false, sets[set_now]} : Group{true, sets[next_set]};
    const Weights old_weights = bench.weights.last();
    const Weights new_weights = merge(old_weights, index, word, strb);
    const uint64_t snap       = bench.snap_at(env.cycle());
    auto outcome = [&](int64_t t, uint32_t h1) {
      const Group& group     = t >= commit_end + 1 ? after : before;
      const Weights& weights = t + kSnap >= weight_end + 1 ? new_weights : old_weights;
      return hash_path(group, snap, weights, h1);
    };

    const int64_t low  = std::min(commit_end, weight_end - kSnap) - 4;
    const int64_t high = std::max(commit_end, weight_end - kSnap) + 4;
    for (int64_t t = low; t <= high; t++) {
      for (int lane = 0; lane < kLanes; lane++) {
        Desc desc;
        desc.group = id;
        desc.leaf  = static_cast<uint16_t>(env.rand_below(64));
        // Keys at an edge give another decision on each side of it. C and
        // W-7 are the last cycles of the old members and the old weights.
        if (t == commit_end || t == commit_end + 1) {
          desc.key = bench.fresh(lane, [&](uint32_t h1) {
            return hash_path(before, snap, t + kSnap >= weight_end + 1 ? new_weights : old_weights, h1) !=
                   hash_path(after, snap, t + kSnap >= weight_end + 1 ? new_weights : old_weights, h1);
          });
          at_commit++;
        } else if (t == weight_end - kSnap || t == weight_end - kSnap + 1) {
          const Group& group = t >= commit_end + 1 ? after : before;
          if (!group.committed) {
            desc.key = bench.fresh(lane);
          } else {
            desc.key = bench.fresh(lane, [&](uint32_t h1) {
              return hash_path(group, snap, old_weights, h1) != hash_path(group, snap, new_weights, h1);
            });
            at_weight++;
          }
        } else {
          bool down = env.chance(0.7);
          desc.key  = bench.fresh(lane, [&](uint32_t h1) {
            Outcome result = outcome(t, h1);
            return (result.kind == asl::kRemap) == down || result.kind == asl::kNoPath;
          });
        }
        bench.at(t, lane, desc);
      }
    }
    bench.play();
    std::vector<Record> log = bench.take();
    for (const Record& record : log) {
      if (record.want != outcome(record.t, record.h1))
        bench.fail("round table and own check disagree at t=" + std::to_string(record.t));
      bool edge = record.t == commit_end || record.t == commit_end + 1 || record.t == weight_end - kSnap ||
                  record.t == weight_end - kSnap + 1;
      boundary += edge && record.seen == record.want;
    }
    printf("%s: round %2zu, %s, weight write ends C%+d, WEIGHT%d %s strb %s, %zu decisions\n", name, r,
           round.op == 1 ? "commit" : round.op == 2 ? "disable" : "commit and flush", round.offset, index,
           hex(word).c_str(), hex(strb).c_str(), log.size());
    set_now = next_set;
    if (disable) {
      // the next round needs the group committed again
      bench.commit_now(id, sets[set_now]);
    }
    if (round.op == 3) env.wait_init_done();
  }
  printf("%s: %llu boundary descriptors aimed at a commit edge, %llu at a weight edge, %llu of the edge "
         "descriptors right\n",
         name, static_cast<unsigned long long>(at_commit), static_cast<unsigned long long>(at_weight),
         static_cast<unsigned long long>(boundary));
  need(bench, at_commit >= 150 && at_weight >= 150, "boundary descriptors");
  return bench.finish();
}

// -------------------------------------------------------------- wedge_flows
// Repeated flows while the weights of non-members, of down members and of
// live members are written (sections 6.4 and 6.5), and SPEED codes that
// disagree with the weights.
bool test_wedge_flows(Env& env) {
  const char* name = "wedge_flows";
  start_block(env);
  Bench bench(env, name);
  bench.keep_flows = true;

  // reg 3 holds members 24, 25, 26, 28 and 30 and non-members 27, 29 and 31
  const uint8_t id = 45;
  const std::vector<uint8_t> members{24, 25, 26, 28, 30, 33, 34};
  const uint8_t port_down  = 26;
  const uint8_t admin_down = 33;
  const Slots slots        = spread(env, members);
  bench.commit_now(id, slots);
  Weights start = bench.weights.last();
  for (uint8_t m : members) start[m] = static_cast<uint8_t>(1 + env.rand_below(15));
  bench.set_weights(start);

  // SPEED codes against the weights: 100G on heavy uplinks, 800G on light ones
  for (int r = 0; r < 4; r++) {
    uint32_t word = 0;
    for (int i = 0; i < 16; i++) word |= (start[16 * r + i] >= 8 ? 3u : 0u) << (2 * i);
    bench.write_now(static_cast<uint16_t>(ASL_REG_SPEED(r)), word);
  }
  bench.set_up(~bit(port_down));
  bench.set_admin(bit(admin_down));
  env.wait_commit_idle();
  env.wait_init_done();

  // 12 flows a lane, half on a down slot member
  std::array<std::vector<Key>, kLanes> flows;
  for (int lane = 0; lane < kLanes; lane++)
    for (int i = 0; i < 12; i++)
      flows[lane].push_back(bench.fresh(lane, [&](uint32_t h1) {
        uint8_t member = slots[slot_of(h1)];
        return (member == port_down || member == admin_down) == (i % 2 == 0);
      }));

  enum Kind { kNonMember, kDownMember, kLiveMember };
  const std::array<const char*, 3> labels{"non-member fields", "down-member fields", "live-member fields"};
  std::array<uint64_t, 3> pairs{}, moved{}, remap_pairs{};
  std::map<FlowKey, Outcome> last;

  for (int round = 0; round < 36; round++) {
    const Kind kind = static_cast<Kind>(round % 3);
    // a write between two sends of every flow
    uint16_t addr = 0;
    uint32_t data = random_word(env);
    uint8_t strb  = 0xF;
    if (kind == kNonMember) {
      // fields 3, 5 and 7 of WEIGHT3, and WEIGHT0 whole
      addr = round % 2 ? weight_addr(3) : weight_addr(0);
      if (addr == weight_addr(3)) {
        Weights next = bench.weights.last();
        next[27] = static_cast<uint8_t>(1 + env.rand_below(15));
        next[29] = static_cast<uint8_t>(1 + env.rand_below(15));
        next[31] = static_cast<uint8_t>(1 + env.rand_below(15));
        data     = pack(next, 3);
      }
    } else if (kind == kDownMember) {
      addr = round % 2 ? weight_addr(3) : weight_addr(4);
      Weights next = bench.weights.last();
      next[port_down]  = static_cast<uint8_t>(1 + env.rand_below(15));
      next[admin_down] = static_cast<uint8_t>(1 + env.rand_below(15));
      data             = pack(next, addr == weight_addr(3) ? 3 : 4);
    } else {
      addr = round % 2 ? weight_addr(3) : weight_addr(4);
      strb = round % 4 == 2 ? 0x3 : 0xF;
    }
    const int64_t base = env.cycle() + 10;
    for (int lane = 0; lane < kLanes; lane++)
      for (int i = 0; i < 12; i++) bench.at(base + i, lane, Desc{flows[lane][i], id, 7, false, false});
    // after the last snapshot of this round, so that one write lies between
    // two sends of every flow
    bench.transfer(base + 12 + kSnap, addr, data, strb);
    bench.play();
    std::vector<Record> log = bench.take();

    // each flow against its previous send
    for (const Record& record : log) {
      FlowKey flow{record.lane, record.desc.key};
      auto found = last.find(flow);
      if (found != last.end() && round > 0) {
        const Kind before = static_cast<Kind>((round - 1) % 3);
        const Outcome& prev = found->second;
        pairs[before]++;
        if (prev.kind == asl::kRemap || (env.flowlet() && prev.kind == asl::kKeep)) remap_pairs[before]++;
        bool same = record.seen.uplink == prev.uplink;
        if (!same) moved[before]++;
        bool slot_live = prev.kind == asl::kHash || record.seen.kind == asl::kHash;
        if (!same && (before != kLiveMember || env.flowlet() || slot_live))
          bench.fail(std::string(labels[before]) + " written: flow on lane " + std::to_string(record.lane) +
                     " moved from " + text(prev) + " to " + text(record.seen));
      }
      last[flow] = record.seen;
    }
  }
  for (int k = 0; k < 3; k++)
    printf("%s: after %s, %llu flow pairs (%llu on a remap or flowlet path), %llu moved\n", name, labels[k],
           static_cast<unsigned long long>(pairs[k]), static_cast<unsigned long long>(remap_pairs[k]),
           static_cast<unsigned long long>(moved[k]));
  if (!env.flowlet()) need(bench, moved[kLiveMember] > 0, "a remapped flow moved by a live member's weight");
  need(bench, pairs[kNonMember] > 0 && pairs[kDownMember] > 0 && pairs[kLiveMember] > 0, "flow pairs of each kind");
  bench.set_admin(0);
  for (int r = 0; r < 4; r++) bench.write_now(static_cast<uint16_t>(ASL_REG_SPEED(r)), 0);
  return bench.finish();
}

// -------------------------------------------------------------- wedge_tie_writes
// WEIGHT writes and status changes while tie runs are in progress, and the
// largest total weight with an uplink down (sections 3.2 and 8.2).
bool test_wedge_tie_writes(Env& env) {
  const char* name = "wedge_tie_writes";
  start_block(env);
  if (!need_full(env, name)) return env.finish(name);
  Bench bench(env, name);

  const uint8_t id = 60;
  const std::vector<uint8_t> members{16, 17, 19, 22};
  bench.commit_now(id, spread(env, members));
  Weights start = bench.weights.last();
  start[16] = 5;
  start[17] = 9;
  start[19] = 15;
  start[22] = 3;
  bench.set_weights(start);
  env.wait_commit_idle();
  bench.enable_requests();

  // a choice whose run update differs under the vector of another cycle
  uint64_t choices = 0, late_differs = 0, early_differs = 0, single = 0, broken = 0, lowered = 0;
  bench.on_choice = [&](const Record& record, const Tie& state) {
    choices++;
    if (__builtin_popcountll(record.live) < 2) {
      single++;
      return;
    }
    if (state.count > 0 && !((record.live >> state.pointer) & 1)) broken++;
    if (record.choice == state.pointer && state.count + 1 >= record.weight_u && state.count > 0) lowered++;
    const Tie own = tie_next(state, record.live, record.choice, record.weight_u);
    for (int k = 1; k <= 16; k++) {
      if (k == kSnap) continue;
      const Weights& other = bench.weights.at(record.t + k);
      const Tie moved      = tie_next(state, record.live, record.choice, other[record.choice]);
      if (moved.pointer != own.pointer || moved.count != own.count) {
        (k > kSnap ? late_differs : early_differs)++;
        break;
      }
    }
  };

  // writes to WEIGHT2 every 4 to 12 cycles under one start a cycle
  {
    const int64_t base = env.cycle() + 20;
    for (int i = 0; i < 2400; i++) bench.at(base + i, i % kLanes, Desc{bench.fresh(i % kLanes), id, 1, true, false});
    for (int64_t c = base; c < base + 2400; c += 4 + env.rand_below(9)) {
      uint8_t strb = env.chance(0.7) ? 0xF : static_cast<uint8_t>(1 + env.rand_below(15));
      bench.transfer(c, weight_addr(2), random_word(env), strb);
    }
    bench.play();
    std::vector<Record> log = bench.take();
    printf("%s: writes during runs, %zu decisions, %llu choices, %llu where a vector of t+8 to t+16 would change "
           "the run update, %llu where one of t+1 to t+6 would, %llu ending a run on a count at the weight\n",
           name, log.size(), static_cast<unsigned long long>(choices), static_cast<unsigned long long>(late_differs),
           static_cast<unsigned long long>(early_differs), static_cast<unsigned long long>(lowered));
    need(bench, late_differs >= 100 && early_differs >= 100, "choices that tell the vector of t+7 from others");
  }

  // members dropping out of the tied set, down to one and to none
  {
    const int64_t base = env.cycle() + 20;
    for (int i = 0; i < 2000; i++) bench.at(base + i, i % kLanes, Desc{bench.fresh(i % kLanes), id, 1, true, false});
    uint64_t group_mask = 0;
    for (uint8_t m : members) group_mask |= bit(m);
    for (int64_t c = base; c < base + 2000; c += 20 + env.rand_below(40)) {
      uint64_t down = 0;
      int how       = static_cast<int>(env.rand_below(6));
      if (how == 0) down = group_mask;
      if (how == 1) down = group_mask & ~bit(members[env.rand_below(4)]);
      for (int j = 0; j < how - 1 && how >= 2; j++) down |= bit(members[env.rand_below(4)]);
      bench.status(c, ~down);
    }
    for (int64_t c = base + 3; c < base + 2000; c += 20 + env.rand_below(60))
      bench.transfer(c, weight_addr(2), random_word(env));
    const uint64_t single_before = single, broken_before = broken;
    bench.play();
    std::vector<Record> log = bench.take();
    uint64_t empty = 0;
    for (const Record& record : log) empty += record.tile >= 0 && record.live == 0;
    printf("%s: status changes during runs, %zu decisions, %llu choices of a single tied uplink, %llu granted "
           "with no live member, %llu runs broken by their uplink leaving the tied set\n",
           name, log.size(), static_cast<unsigned long long>(single - single_before),
           static_cast<unsigned long long>(empty), static_cast<unsigned long long>(broken - broken_before));
    need(bench, single - single_before >= 50 && empty >= 50 && broken - broken_before >= 5,
         "single, empty and broken tied sets");
    bench.set_up(~0ull);
  }

  // all 64 uplinks at weight 15 with uplink 5 down: W = 945, two tiles
  {
    const uint8_t all = 61;
    std::vector<uint8_t> everyone(kUplinks);
    for (int m = 0; m < kUplinks; m++) everyone[m] = static_cast<uint8_t>(m);
    bench.commit_now(all, spread(env, everyone));
    bench.set_weights(all_weights(ASL_WEIGHT_MAX));
    bench.set_admin(bit(5));
    env.wait_commit_idle();
    env.run(20);
    const int64_t base = env.cycle() + 20;
    const int turn     = 63 * ASL_WEIGHT_MAX;
    for (int i = 0; i < 2 * turn; i++)
      for (int j = 0; j < 2; j++) {
        int lane = (i + 2 * j) % kLanes;
        bench.at(base + i, lane, Desc{bench.fresh(lane), all, static_cast<uint16_t>(lane), true, false});
      }
    bench.play();
    std::vector<Record> log = bench.take();
    std::array<std::map<int, uint64_t>, kTiles> count;
    std::array<uint64_t, kTiles> total{};
    for (const Record& record : log) {
      if (record.tile < 0 || record.seen.kind != asl::kCong) continue;
      count[record.tile][record.seen.uplink]++;
      total[record.tile]++;
    }
    for (int tile = 0; tile < kTiles; tile++) {
      int wrong = 0;
      for (int m = 0; m < kUplinks; m++) {
        uint64_t want = m == 5 ? 0 : total[tile] / turn * ASL_WEIGHT_MAX;
        if (count[tile][m] != want) wrong++;
      }
      printf("%s: W = 945, tile %d, %llu congestion decisions, %d uplinks off their exact share of %u a turn\n", name,
             tile, static_cast<unsigned long long>(total[tile]), wrong, ASL_WEIGHT_MAX);
      if (total[tile] % turn != 0 || wrong)
        bench.fail("W = 945: tile " + std::to_string(tile) + " shares are not whole turns of weight 15");
    }
    bench.set_admin(0);
  }
  return bench.finish();
}

// -------------------------------------------------------------- wedge_tie_state
// Tie state across a recommit, a new member set, a disable, a flush, a
// single and an empty tied set, and a granted collision (section 8.2).
bool test_wedge_tie_state(Env& env) {
  const char* name = "wedge_tie_state";
  start_block(env);
  if (!need_full(env, name)) return env.finish(name);
  Bench bench(env, name);

  const uint8_t id      = 70;
  const uint8_t pair    = 71;
  const uint8_t other   = 72;
  const Slots first     = spread(env, {4, 5, 6, 7});
  const Slots second    = spread(env, {5, 7, 9});
  bench.commit_now(id, first);
  bench.commit_now(pair, spread(env, {40, 41}));
  bench.commit_now(other, spread(env, {1, 2, 3}));
  Weights start = bench.weights.last();
  start[4] = 3;
  start[5] = 7;
  start[6] = 15;
  start[7] = 2;
  start[9] = 4;
  start[1] = 2;
  start[2] = 3;
  start[3] = 4;
  bench.set_weights(start);
  env.wait_commit_idle();
  bench.enable_requests();

  int lane_next = 0;
  auto starts = [&](uint8_t group, int count) {
    const int64_t base = env.cycle() + 10;
    for (int i = 0; i < count; i++) {
      int lane = lane_next++ % kLanes;
      bench.at(base + i, lane, Desc{bench.fresh(lane), group, 2, true, false});
    }
    bench.play();
    return bench.take();
  };
  // single starts until the state of the group meets the condition
  auto until = [&](uint8_t group, const std::function<bool(const Tie&)>& wanted) {
    for (int i = 0; i < 80 && !wanted(bench.tie(0, group)); i++) starts(group, 1);
    if (!wanted(bench.tie(0, group))) bench.fail("tie state of group " + std::to_string(group) + " not reached");
  };
  auto show = [&](const char* step) {
    const Tie& state = bench.tie(0, id);
    printf("%s: %-44s P[70]=%2d C[70]=%2d\n", name, step, state.pointer, state.count);
  };
  auto follow = [&](const char* step, int count) {
    std::vector<Record> log = starts(id, count);
    uint64_t cong = 0;
    for (const Record& record : log) cong += record.seen.kind == asl::kCong;
    printf("%s: %-44s %zu starts, %llu congestion decisions\n", name, step, log.size(),
           static_cast<unsigned long long>(cong));
    if (log.empty() || cong != log.size()) bench.fail(std::string(step) + ": not every start took the tile result");
  };

  // a run in progress, then the same slots committed again
  until(id, [](const Tie& s) { return s.count >= 2 && s.pointer != 0; });
  show("run in progress");
  bench.commit_now(id, first);
  env.wait_commit_idle();
  follow("after a commit of the same slots", 40);

  // the pointer on uplink 6, which the new member set leaves out
  until(id, [](const Tie& s) { return s.pointer == 6 && s.count >= 1; });
  show("run on uplink 6");
  bench.commit_now(id, second);
  env.wait_commit_idle();
  follow("after a commit without uplink 6", 40);

  // disable and commit again with no descriptor between
  until(id, [](const Tie& s) { return s.count >= 1; });
  show("before a disable");
  bench.disable_now(id);
  env.wait_commit_idle();
  env.run(30);
  bench.commit_now(id, first);
  env.wait_commit_idle();
  follow("after a disable and a commit", 40);

  // a flush leaves the tie state
  until(id, [](const Tie& s) { return s.count >= 2; });
  show("before a flush");
  bench.flush_now();
  follow("after a flush", 40);

  // one live member, then none, then all back
  until(id, [](const Tie& s) { return s.count >= 1 && s.pointer != 7; });
  show("before the members go down");
  const Tie kept = bench.tie(0, id);
  bench.set_admin(bit(4) | bit(5) | bit(6));
  env.run(10);
  std::vector<Record> log = starts(id, 20);
  for (const Record& record : log)
    if (record.seen != Outcome{7, asl::kCong}) bench.fail("single live member: " + text(record.seen) + ", expected 7");
  bench.set_admin(bit(4) | bit(5) | bit(6) | bit(7));
  env.run(10);
  log = starts(id, 20);
  for (const Record& record : log)
    if (record.seen != Outcome{}) bench.fail("no live member: " + text(record.seen) + ", expected no path");
  if (bench.tie(0, id).pointer != kept.pointer || bench.tie(0, id).count != kept.count)
    bench.fail("own replay moved the state on a single or empty tied set");
  bench.set_admin(0);
  env.run(10);
  follow("after one and then no live member", 40);

  // A flow of group 71 takes u, u goes down, and the flow comes back in
  // group 72 within its gap. Its request is granted and the choice moves the
  // state of group 72, but the decision is the hash path of a collision.
  uint64_t collisions = 0, moved = 0;
  for (int round = 0; round < 8; round++) {
    const int lane = round % kLanes;
    Key flow       = bench.fresh(lane);
    const Tie& pair_state = bench.tie(0, pair);
    const int u    = tie_choice(pair_state, bit(40) | bit(41));
    int64_t base   = env.cycle() + 10;
    bench.at(base, lane, Desc{flow, pair, 3, true, false});
    bench.status(base + 20, ~bit(u));
    const Tie before = bench.tie(0, other);
    bench.at(base + 40, lane, Desc{flow, other, 3, true, true});
    bench.at(base + 60, (lane + 1) % kLanes, Desc{bench.fresh((lane + 1) % kLanes), other, 3, true, false});
    bench.status(base + 80, ~0ull);
    bench.play();
    log = bench.take();
    for (const Record& record : log) {
      if (record.t == base && record.seen.uplink != u)
        bench.fail("collision setup: first packet on " + text(record.seen) + ", expected uplink " + std::to_string(u));
      if (record.t != base + 40) continue;
      collisions += record.tile >= 0 && record.seen.kind == asl::kHash;
      moved += record.tile >= 0 && (record.after.pointer != before.pointer || record.after.count != before.count);
    }
  }
  printf("%s: %llu granted collisions took the hash path, %llu of them moved the state of group 72\n", name,
         static_cast<unsigned long long>(collisions), static_cast<unsigned long long>(moved));
  need(bench, collisions == 8 && moved == 8, "granted collisions");
  return bench.finish();
}

// -------------------------------------------------------------- wedge_lanes
// Four, three and two lanes starting flows of one group in every cycle, so
// that both tiles choose for it in one cycle (sections 8.1 and 8.2).
bool test_wedge_lanes(Env& env) {
  const char* name = "wedge_lanes";
  start_block(env);
  if (!need_full(env, name)) return env.finish(name);
  Bench bench(env, name);

  const uint8_t id = 80;
  const std::vector<uint8_t> members{32, 33, 35, 38, 39};
  const std::vector<uint8_t> shares{1, 4, 15, 6, 2};
  bench.commit_now(id, spread(env, members));
  Weights start = bench.weights.last();
  for (size_t i = 0; i < members.size(); i++) start[members[i]] = shares[i];
  bench.set_weights(start);
  env.wait_commit_idle();
  bench.enable_requests();
  const uint32_t use_before = env.apb_read(ASL_REG_CNT_TILE_USE);
  const uint32_t ovf_before = env.apb_read(ASL_REG_CNT_TILE_OVF);
  const uint64_t grants_before = bench.grants(), overflows_before = bench.overflows();

  // each lane's leaf in its own bank, so tile 1 is never reserved
  auto phase = [&](const std::vector<int>& lanes, int cycles, int write_every) {
    const int64_t base = env.cycle() + 20;
    for (int i = 0; i < cycles; i++)
      for (int lane : lanes) bench.at(base + i, lane, Desc{bench.fresh(lane), id, static_cast<uint16_t>(lane), true, false});
    if (write_every)
      for (int64_t c = base - 8; c < base + cycles; c += write_every + env.rand_below(write_every))
        bench.transfer(c, weight_addr(4), random_word(env), env.chance(0.8) ? 0xF : 0x5);
    bench.play();
    return bench.take();
  };

  // whole turns of 28 in each tile from a fresh state
  std::vector<Record> log = phase({0, 1, 2, 3}, 280, 0);
  for (int tile = 0; tile < kTiles; tile++) {
    std::map<int, uint64_t> count;
    uint64_t total = 0, hashed = 0;
    for (const Record& record : log) {
      if (record.tile == tile && record.seen.kind == asl::kCong) {
        count[record.seen.uplink]++;
        total++;
      }
    }
    for (const Record& record : log) hashed += record.tile < 0 && record.seen.kind == asl::kHash;
    printf("%s: four lanes, tile %d, %llu congestion decisions, %llu starts without a tile on the hash path\n", name,
           tile, static_cast<unsigned long long>(total), static_cast<unsigned long long>(hashed));
    for (size_t i = 0; i < members.size(); i++) {
      uint64_t want = total / 28 * shares[i];
      printf("%s:   uplink %2u w %2u  %4llu, exact share %4llu\n", name, members[i], shares[i],
             static_cast<unsigned long long>(count[members[i]]), static_cast<unsigned long long>(want));
      if (count[members[i]] != want || total % 28)
        bench.fail("four lanes: tile " + std::to_string(tile) + " uplink " + std::to_string(members[i]) +
                   " off its exact share");
    }
  }

  // the same under weight writes, then three lanes and two
  log = phase({0, 1, 2, 3}, 600, 6);
  printf("%s: four lanes under weight writes, %zu decisions\n", name, log.size());
  log = phase({1, 2, 3}, 300, 8);
  printf("%s: lanes 1 to 3, %zu decisions\n", name, log.size());
  log = phase({0, 2}, 200, 8);
  printf("%s: lanes 0 and 2, %zu decisions\n", name, log.size());

  env.run(10);
  const uint32_t use_after = env.apb_read(ASL_REG_CNT_TILE_USE);
  const uint32_t ovf_after = env.apb_read(ASL_REG_CNT_TILE_OVF);
  const uint64_t grants = bench.grants() - grants_before, overflows = bench.overflows() - overflows_before;
  printf("%s: TILE_USE grew by %u and TILE_OVF by %u, own arbitration %llu grants and %llu without a tile\n", name,
         use_after - use_before, ovf_after - ovf_before, static_cast<unsigned long long>(grants),
         static_cast<unsigned long long>(overflows));
  if (use_after - use_before != grants || ovf_after - ovf_before != overflows)
    bench.fail("tile counters disagree with the own arbitration");
  return bench.finish();
}

// -------------------------------------------------------------- wedge_cong
namespace {

constexpr int      kReadCycle     = asl::kRemoteReadCycle;  // local and remote values of t+9
constexpr int64_t  kSettle        = 12;
constexpr int      kThresholds    = ASL_DRE_THR_COUNT;
constexpr uint32_t kThresholdStep = 0x9C40;  // DRE_THRi resets to (i+1) x 0x9C40
constexpr uint32_t kDreShift      = 4;

// a good arrival from a leaf with one feedback pair
uint32_t feedback_shim(Env& env, uint16_t leaf, int uplink, int metric) {
  uint8_t path_tag  = static_cast<uint8_t>(env.rand_below(64));
  uint8_t path_cong = static_cast<uint8_t>(env.rand_below(8));
  return asl::shim_pair(leaf, path_tag, path_cong, static_cast<uint8_t>(uplink), static_cast<uint8_t>(metric));
}

// Values v of section 8.2 as the test works them out. The local metrics come
// from the test's own estimators of section 8.3, fed with the transmit load
// it drives, and the remote metrics from the feedback it sends. AGE_PERIOD is
// 0, so the epoch holds and a remote metric reads as written (section 8.4).
class Congestion {
 public:
  using Metrics = std::array<uint8_t, kUplinks>;

  Congestion(Env& env, Bench& bench) : env_(env), bench_(bench) {
    for (int i = 0; i < kThresholds; i++) thresholds_[i] = static_cast<uint32_t>(i + 1) * kThresholdStep;
  }

  // ------------------------------------------------ stimulus
  void feedback(uint16_t leaf, int uplink, int metric) { queue_.push_back({leaf, uplink, metric}); }
  bool feeding() const { return !queue_.empty(); }
  void load(int uplink, uint16_t bytes) { load_[uplink] = bytes; }
  void unload() { load_.clear(); }

  // The write starts on an idle APB, so the new shift holds from two cycles
  // after its setup cycle.
  void set_shift(uint32_t value) {
    while (env_.apb_busy()) env_.tick();
    shift_.set(env_.cycle() + 2, value);
    bench_.write_now(reg::kDreCfg, value);
  }

  // ------------------------------------------------ per cycle
  void drive(Env& env, CycleIn& in) {
    const int64_t c = env.cycle();
    if (c < 0) return;

    // One arrival every other cycle leaves at most one write waiting in a
    // from-leaf queue, so a row read from a+4 on sees it. Rows are read only
    // outside a+3 to a+11.
    if (!queue_.empty() && c % 2 == 0) {
      const Pending& next = queue_.front();
      in.arr[0]           = asl::ArrIn{true, feedback_shim(env, next.leaf, next.uplink, next.metric)};
      auto found = remote_.find(next.leaf);
      if (found == remote_.end()) found = remote_.emplace(next.leaf, History<Metrics>(Metrics{})).first;
      Metrics row        = found->second.last();
      row[next.uplink]   = static_cast<uint8_t>(next.metric);
      found->second.set(c + kSettle, row);
      arrivals_[next.leaf].push_back(c);
      sent_++;
      queue_.pop_front();
    }

    // transmit load, one uplink a lane from lane 3 down
    int lane = kLanes - 1;
    for (const auto& entry : load_) {
      if (lane < 0) break;
      in.tx[lane] = asl::TxIn{true, static_cast<uint8_t>(entry.first), entry.second};
      lane--;
    }

    // metrics held in cycle c, against the model's estimators
    if (metric_ != local_.last()) local_.set(c, metric_);
    for (int p = 0; p < kUplinks; p++) {
      if (env.model().local_metric(p) == metric_[p]) continue;
      if (estimator_reports_++ < 5)
        bench_.fail("cycle " + std::to_string(c) + ": own estimator of uplink " + std::to_string(p) + " holds " +
                    std::to_string(metric_[p]) + ", the model " + std::to_string(env.model().local_metric(p)));
    }

    // section 8.3 step of cycle c, with the events of cycle c-1
    const int port       = static_cast<int>(c % kUplinks);
    const uint32_t decay = bytes_[port] >> shift_.at(c);
    const uint64_t level_of = static_cast<uint64_t>(bytes_[port] - decay);  // SPEED 800G, k = 0
    uint8_t level = 0;
    for (uint32_t threshold : thresholds_) level += threshold <= level_of;
    for (int p = 0; p < kUplinks; p++) {
      const uint64_t next = static_cast<uint64_t>(bytes_[p]) - (p == port ? decay : 0) + added_[p];
      bytes_[p]           = static_cast<uint32_t>(std::min<uint64_t>(next, 0xFFFFFF));
    }
    metric_[port] = level;
    added_.fill(0);
    for (const asl::TxIn& tx : in.tx)
      if (tx.valid) added_[tx.uplink & 0x3F] += tx.bytes & 0x3FFF;
  }

  // ------------------------------------------------ tied set
  // M of a descriptor to leaf D whose row and metrics are taken in cycle r
  uint64_t tied(uint16_t leaf, int64_t r, uint64_t live) {
    for (int64_t a : arrivals_[leaf])
      if (a + 3 <= r && r < a + kSettle)
        bench_.fail("stimulus: a row of leaf " + std::to_string(leaf) + " read in cycle " + std::to_string(r) +
                    " while the arrival of cycle " + std::to_string(a) + " may be on its way");
    Metrics remote{};
    auto found = remote_.find(leaf);
    if (found != remote_.end()) remote = found->second.at(r);
    const Metrics& local = local_.at(r);
    uint64_t tied = 0, remote_only = 0;
    int best = 8, best_remote = 8;
    for (int m = 0; m < kUplinks; m++) {
      if (!((live >> m) & 1)) continue;
      const int v = std::max(local[m], remote[m]);
      if (v < best) {
        tied = 0;
        best = v;
      }
      if (v == best) tied |= bit(m);
      if (remote[m] < best_remote) {
        remote_only = 0;
        best_remote = remote[m];
      }
      if (remote[m] == best_remote) remote_only |= bit(m);
    }
    if (tied != remote_only) narrowed_by_local_++;
    return tied;
  }

  uint64_t narrowed_by_local() const { return narrowed_by_local_; }
  uint64_t sent() const { return sent_; }

 private:
  struct Pending {
    uint16_t leaf;
    int      uplink;
    int      metric;
  };

  Env& env_;
  Bench& bench_;
  std::deque<Pending> queue_;
  std::map<int, uint16_t> load_;
  std::map<uint16_t, History<Metrics>> remote_;
  std::map<uint16_t, std::vector<int64_t>> arrivals_;
  History<uint32_t> shift_{kDreShift};
  std::array<uint32_t, kThresholds> thresholds_{};
  std::array<uint32_t, kUplinks> bytes_{};
  std::array<uint32_t, kUplinks> added_{};
  Metrics metric_{};
  History<Metrics> local_{Metrics{}};
  uint64_t narrowed_by_local_ = 0, sent_ = 0;
  int estimator_reports_ = 0;
};

// explicit checks on the choices of one tile and group, in grant order
class TieWatch {
 public:
  void choose(Bench& bench, const Record& record, const Weights& weights) {
    const uint64_t tied = record.tied;
    const int seen      = record.seen.uplink;
    const std::string where = "t=" + std::to_string(record.t) + " tile " + std::to_string(record.tile) + " group " +
                              std::to_string(record.desc.group) + " M=" + hex(tied);
    if (record.seen.kind != asl::kCong) {
      bench.fail(where + ": granted start with a live member took " + text(record.seen));
      return;
    }
    if (!((tied >> seen) & 1)) {
      bench.fail(where + ": congestion choice " + std::to_string(seen) + " lies outside M");
      return;
    }
    in_m++;

    // A single minimum leaves P and C, so the next tied choice carries on
    // from the state before it. alt is the state had it moved them.
    if (__builtin_popcountll(tied) == 1) {
      singles++;
      if (!pending_) {
        pending_ = record.before;
        alt_     = record.before;
      }
      const uint8_t w = weights[seen];
      const int count = seen == alt_.pointer ? alt_.count + 1 : 1;
      alt_            = count >= w ? Tie{(seen + 1) % kUplinks, 0} : Tie{seen, count};
      return;
    }
    if (pending_) {
      const int want = tie_choice(*pending_, tied);
      if (seen != want)
        bench.fail(where + ": after a single minimum the tied choice is " + std::to_string(seen) + ", expected " +
                   std::to_string(want) + " from P=" + std::to_string(pending_->pointer) +
                   " C=" + std::to_string(pending_->count));
      continued++;
      if (pending_->count > 0 && ((tied >> pending_->pointer) & 1)) in_run++;
      if (tie_choice(alt_, tied) != want) telling++;
      pending_.reset();
    }

    // whole turns of P while M and its weights hold
    uint64_t key_weights = 0;
    for (int m = 0; m < kUplinks; m++)
      if ((tied >> m) & 1) key_weights = key_weights * 16 + weights[m];
    if (tied != segment_tied_ || key_weights != segment_weights_) {
      close(bench);
      segment_tied_    = tied;
      segment_weights_ = key_weights;
      segment_strict_  = tied != record.live;
      segment_started_ = false;
      segment_.clear();
      turn_ = 0;
      for (int m = 0; m < kUplinks; m++) {
        share_[m] = (tied >> m) & 1 ? weights[m] : 0;
        turn_ += share_[m];
      }
    }
    if (!segment_started_)
      segment_started_ = record.before.count == 0 || !((tied >> record.before.pointer) & 1);
    if (segment_started_) segment_.push_back(seen);
  }

  // shares over the whole turns of the segment that is open
  void close(Bench& bench) {
    if (segment_.empty() || turn_ == 0) return;
    const size_t turns = segment_.size() / turn_;
    if (turns == 0) return;
    std::array<uint64_t, kUplinks> count{};
    for (size_t i = 0; i < turns * turn_; i++) count[segment_[i]]++;
    for (int m = 0; m < kUplinks; m++) {
      if (count[m] == turns * share_[m]) continue;
      bench.fail("M=" + hex(segment_tied_) + ": uplink " + std::to_string(m) + " took " + std::to_string(count[m]) +
                 " of " + std::to_string(turns) + " whole turns, exact share " + std::to_string(turns * share_[m]));
    }
    whole_turns += turns;
    if (segment_strict_ && __builtin_popcountll(segment_tied_) >= 2) strict_sets[segment_tied_] += turns;
    segment_.clear();
  }

  uint64_t in_m = 0, singles = 0, continued = 0, in_run = 0, telling = 0, whole_turns = 0;
  std::map<uint64_t, uint64_t> strict_sets;  // M, a strict subset of L, and its whole turns

 private:
  std::optional<Tie> pending_;
  Tie alt_;
  uint64_t segment_tied_ = 0, segment_weights_ = 0;
  bool segment_strict_ = false, segment_started_ = false;
  std::vector<int> segment_;
  std::array<uint32_t, kUplinks> share_{};
  uint32_t turn_ = 0;
};

struct CongGroup {
  uint8_t id;
  std::vector<uint8_t> members;
  std::vector<uint8_t> first_weights;
  std::vector<uint8_t> second_weights;
  uint16_t tied_leaf;
  uint16_t single_leaf;
};

}  // namespace

// Two weighted groups interleaved in one tile while feedback and transmit
// load narrow their tied sets (sections 8.2 to 8.4).
bool test_wedge_cong(Env& env) {
  const char* name = "wedge_cong";
  start_block(env);
  if (!need_full(env, name)) return env.finish(name);
  Bench bench(env, name);
  Congestion cong(env, bench);
  bench.extra   = [&](Env& e, CycleIn& in) { cong.drive(e, in); };
  bench.tied_of = [&](const Desc& desc, int64_t t, uint64_t live) { return cong.tied(desc.leaf, t + kReadCycle, live); };

  // leaves in four banks, so tile 1 is never reserved
  const std::array<CongGroup, 2> groups{{
      {90, {8, 9, 10, 11, 12}, {3, 2, 5, 2, 4}, {4, 3, 2, 6, 2}, 100, 107},
      {91, {40, 41, 42, 43, 45}, {2, 6, 3, 4, 7}, {5, 2, 6, 3, 2}, 210, 217},
  }};
  Weights start = bench.weights.last();
  for (const CongGroup& group : groups) {
    bench.commit_now(group.id, spread(env, group.members));
    for (size_t i = 0; i < group.members.size(); i++) start[group.members[i]] = group.first_weights[i];
  }
  bench.set_weights(start);
  bench.write_now(reg::kAgePeriod, 0);
  env.wait_commit_idle();
  bench.enable_requests();

  std::array<std::array<TieWatch, 2>, kTiles> watch;
  std::array<uint64_t, 2> previous{};
  constexpr int kPhases = 10;
  constexpr int kBurst  = 480;
  for (int phase = 0; phase < kPhases; phase++) {
    // new weights half way through
    if (phase == kPhases / 2) {
      Weights next = bench.weights.last();
      for (const CongGroup& group : groups)
        for (size_t i = 0; i < group.members.size(); i++) next[group.members[i]] = group.second_weights[i];
      bench.set_weights(next);
    }

    // Remote metrics: the tied leaf gives a planned M the least value, the
    // single leaf one member. A loaded member of M leaves it once its local
    // metric rises above the others.
    int loaded = -1, down = -1;
    std::string plan;
    for (size_t g = 0; g < groups.size(); g++) {
      const CongGroup& group = groups[g];
      const int n            = static_cast<int>(group.members.size());
      const bool to_load     = static_cast<int>(g) == (phase / 2) % 2 && phase % 2 == 1;
      const bool to_down     = g == 0 && phase == 7;
      const int smallest     = to_load || to_down ? 3 : 2;
      uint64_t planned = 0;
      std::vector<uint8_t> inside;
      do {
        planned = 0;
        inside.clear();
        const int size = smallest + static_cast<int>(env.rand_below(static_cast<uint32_t>(n - smallest)));
        std::vector<uint8_t> order = group.members;
        std::shuffle(order.begin(), order.end(), env.rng);
        for (int i = 0; i < size; i++) {
          planned |= bit(order[i]);
          inside.push_back(order[i]);
        }
      } while (planned == previous[g]);
      previous[g]     = planned;
      const int base  = static_cast<int>(env.rand_below(3));
      const int least = group.members[env.rand_below(static_cast<uint32_t>(n))];
      const int floor = static_cast<int>(env.rand_below(3));
      for (uint8_t m : group.members) {
        const bool in_m = (planned >> m) & 1;
        cong.feedback(group.tied_leaf, m, in_m ? base : base + 1 + static_cast<int>(env.rand_below(7 - base - 1)));
        cong.feedback(group.single_leaf, m, m == least ? floor : floor + 1 + static_cast<int>(env.rand_below(7 - floor - 1)));
      }
      if (to_load) loaded = inside[0];
      if (to_down) down = inside[1];
      plan += " group " + std::to_string(group.id) + " M " + hex(planned) + " single " + std::to_string(least);
    }
    while (cong.feeding()) env.tick();
    env.run(kSettle + 4);
    if (loaded >= 0) cong.load(loaded, 6000);
    if (down >= 0) bench.set_up(~bit(down));

    // one start a cycle, a second in about a third of the cycles
    const int64_t base = env.cycle() + 10;
    for (int i = 0; i < kBurst; i++) {
      const int lane     = i % kLanes;
      const size_t first = env.rand_below(2);
      for (size_t k = 0; k < (env.chance(0.3) ? 2u : 1u); k++) {
        const CongGroup& group = groups[(first + k) % 2];
        const int use          = (lane + 2 * static_cast<int>(k)) % kLanes;
        const uint16_t leaf    = env.chance(0.25) ? group.single_leaf : group.tied_leaf;
        bench.at(base + i, use, Desc{bench.fresh(use), group.id, leaf, true, false});
      }
    }
    bench.play();
    std::vector<Record> log = bench.take();
    for (const Record& record : log) {
      if (record.tile < 0 || record.live == 0) continue;
      const size_t g = record.desc.group == groups[0].id ? 0 : 1;
      watch[record.tile][g].choose(bench, record, bench.weights.at(record.t + kSnap));
    }
    printf("%s: phase %d,%s, loaded %d, down %d, %zu decisions\n", name, phase, plan.c_str(), loaded, down,
           log.size());

    // a decay shift of 0 empties every estimator within 64 cycles
    if (loaded >= 0) {
      cong.unload();
      cong.set_shift(0);
      env.run(2 * kUplinks);
      cong.set_shift(kDreShift);
    }
    if (down >= 0) bench.set_up(~0ull);
  }

  for (auto& tile : watch)
    for (TieWatch& one : tile) one.close(bench);
  for (int tile = 0; tile < kTiles; tile++) {
    for (size_t g = 0; g < groups.size(); g++) {
      const TieWatch& one = watch[tile][g];
      std::string sets;
      for (const auto& entry : one.strict_sets)
        sets += " " + hex(entry.first) + " (" + std::to_string(entry.second) + ")";
      printf("%s: tile %d group %u, %llu choices in M, %llu whole turns, %llu single minima, %llu tied choices "
             "after one (%llu in a run, %llu where a moved state would choose otherwise), strict M with whole "
             "turns:%s\n",
             name, tile, groups[g].id, static_cast<unsigned long long>(one.in_m),
             static_cast<unsigned long long>(one.whole_turns), static_cast<unsigned long long>(one.singles),
             static_cast<unsigned long long>(one.continued), static_cast<unsigned long long>(one.in_run),
             static_cast<unsigned long long>(one.telling), sets.c_str());
      if (tile != 0) continue;
      const std::string group = "group " + std::to_string(groups[g].id) + " in tile 0";
      need(bench, one.strict_sets.size() >= 3, group + ", three strict tied sets with whole turns");
      need(bench, one.whole_turns >= 40, group + ", 40 whole turns");
      need(bench, one.singles >= 150, group + ", 150 single minima");
      need(bench, one.continued >= 60 && one.in_run >= 20 && one.telling >= 20,
           group + ", tied choices after single minima");
    }
  }
  printf("%s: %llu feedback arrivals, %llu choices whose M the local estimate narrowed\n", name,
         static_cast<unsigned long long>(cong.sent()), static_cast<unsigned long long>(cong.narrowed_by_local()));
  need(bench, cong.narrowed_by_local() >= 50, "50 choices narrowed by a local estimate");
  return bench.finish();
}

}  // namespace tb
