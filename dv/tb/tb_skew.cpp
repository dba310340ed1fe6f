// ============================================================================
// tb_skew.cpp : directed top-level tests of the adaptive gap
// ============================================================================
#include "tb_skew.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <utility>
#include <vector>

#include "asl_shim.h"
#include "tb_env.h"
#include "tb_plan.h"

namespace tb {

namespace {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kUplinks;

// ---------------------------------------------------------------- timing
// A whole number of nanoseconds a cycle keeps the timebase free of fractions,
// so that stamps, timestamps and age ticks of later cycles can be planned.
constexpr uint32_t kPeriodNs   = 8;
constexpr uint32_t kClkPeriod  = kPeriodNs << ASL_CLK_PERIOD_FRAC_BITS;
constexpr int64_t  kQuantum    = 64 / kPeriodNs;    // cycles a quantum at q = 6
constexpr int64_t  kTickCycles = 1024 / kPeriodNs;  // cycles between age ticks

constexpr uint8_t  kGroup          = 7;
constexpr int      kMembers        = 16;
constexpr uint16_t kBackgroundLeaf = 512;  // directed leaves lie below
constexpr int      kPoolFlows      = 48;

constexpr uint32_t kCtrlCong  = ASL_CTRL_CONG_EN_MASK;
constexpr uint32_t kCtrlSkew  = ASL_CTRL_SKEW_EN_MASK;
constexpr uint32_t kCtrlAdapt = ASL_CTRL_ADAPT_EN_MASK;
constexpr uint32_t kCtrlAll   = kCtrlCong | kCtrlSkew | kCtrlAdapt;

uint16_t counter_addr(int index) { return static_cast<uint16_t>(reg::kCounters + 4 * index); }

std::string num(int64_t value) { return std::to_string(value); }

uint32_t flow_index(uint32_t h0) { return h0 & 0x3FFF; }
uint32_t flow_tag(uint32_t h0) { return (h0 >> 14) & 0x1FFFF; }

// ---------------------------------------------------------------- expected values
// G of a descriptor with a fresh report (section 12.6)
uint32_t adaptive_gap(uint32_t gap, uint32_t report, uint32_t shift, uint32_t gap_min, uint32_t margin) {
  uint32_t skew = std::min<uint32_t>(4095, report << shift);
  return std::min(gap, std::max(gap_min, skew + margin));
}

int signed9(uint32_t value) {
  value &= 0x1FF;
  return value >= 256 ? static_cast<int>(value) - 512 : static_cast<int>(value);
}

// one stamp arrival: path tag and sample x
struct Sample {
  uint8_t  tag = 0;
  uint16_t x   = 0;
};

// result of a window that holds these samples in order (section 12.4)
uint8_t window_result(const std::vector<Sample>& samples) {
  int lo = 0, hi = 0;
  for (const Sample& sample : samples) {
    int d = signed9(static_cast<uint32_t>(sample.x - samples.front().x));
    lo    = std::min(lo, d);
    hi    = std::max(hi, d);
  }
  return static_cast<uint8_t>(std::min(255, hi - lo));
}

// samples of n path classes (tags 0..7 are classes 0..7 after reset) spread over r
std::vector<Sample> spread_samples(int classes, uint16_t base, int spread) {
  std::vector<Sample> samples;
  samples.push_back({1, base});
  samples.push_back({static_cast<uint8_t>(classes >= 2 ? 2 : 1), static_cast<uint16_t>((base + spread) & 0x1FF)});
  for (int k = 3; k <= classes; k++)
    samples.push_back({static_cast<uint8_t>(k), static_cast<uint16_t>((base + spread / 2) & 0x1FF)});
  return samples;
}

// ---------------------------------------------------------------- records
struct Packet {
  int      lane  = 0;
  Key      key;
  uint16_t leaf  = 0;
  uint8_t  group = kGroup;
};

struct StampPlan {
  int      lane = 0;
  uint16_t leaf = 0;
  Sample   sample;
};

struct PickPlan {
  int      lane  = 0;
  uint16_t leaf  = 0;
  uint16_t stamp = 0;
};

struct Seen {
  uint8_t        uplink = 0;
  uint8_t        kind   = 0;
  asl::DescTrace trace;
};

struct Answer {
  bool     seen     = false;
  int64_t  accepted = 0;
  uint32_t word     = 0;
  uint16_t stamp    = 0;  // pick_stamp of the request
  int      count    = 0;  // K of the request, as the bench counts it
  uint8_t  kind() const { return asl::shim_kind(word); }
  uint16_t payload() const { return asl::shim_payload(word); }
};

struct Info {
  uint8_t  report = 0;
  uint8_t  age    = 0;
  uint32_t gap    = 0;
};

std::string text(const Answer& answer) {
  if (!answer.seen) return "no response";
  return "kind " + num(answer.kind()) + " payload " + num(answer.payload()) + " (" + hex(answer.word) + ")";
}

std::string text(const Info& info) {
  return "report " + num(info.report) + " age " + num(info.age) + " gap " + num(info.gap);
}

// ---------------------------------------------------------------- configuration
struct Setup {
  uint32_t ctrl        = kCtrlAll;
  uint32_t gap         = ASL_GAP_RESET;
  uint32_t gap_min     = ASL_GAP_MIN_RESET;
  uint32_t gap_margin  = ASL_GAP_MARGIN_RESET;
  uint32_t skew_window = 1;
  uint32_t skew_age    = ASL_SKEW_AGE_RESET;
  uint32_t stamp_every = ASL_STAMP_EVERY_RESET;
  uint32_t classes     = ASL_SKEW_CLASSES_RESET;
  uint32_t shift       = ASL_STAMP_SHIFT_RESET;
  uint32_t age_period  = ASL_AGE_PERIOD_RESET;
};

// ---------------------------------------------------------------- bench
struct SkewBench {
  explicit SkewBench(Env& e) : env(e) {}
  Env& env;

  bool   background   = true;
  double load         = 0.3;
  double arrival_rate = 0.1;
  double tx_rate      = 0.2;
  uint32_t every      = ASL_STAMP_EVERY_RESET;  // STAMP_EVERY as written

  std::map<int64_t, std::vector<Packet>> packets;
  std::map<int64_t, std::vector<std::pair<int, uint32_t>>> shims;
  std::map<int64_t, std::vector<StampPlan>> stamps;
  std::map<int64_t, std::vector<PickPlan>> picks;
  std::set<std::pair<int64_t, int>> watched;
  std::map<std::pair<int64_t, int>, Seen> seen;
  std::map<std::pair<int64_t, int>, Answer> answers;
  std::map<std::pair<int64_t, int>, Answer> sent;
  std::array<std::set<uint32_t>, kLanes> reserved;
  std::array<std::vector<Key>, kLanes> pool;
  std::array<std::vector<uint16_t>, kLanes> pool_leaf;
  LeafPool leaves;
  std::map<uint16_t, int> counts;  // K of each leaf from the picks sent

  void attach() {
    leaves.fill(env, kBackgroundLeaf);
    for (int lane = 0; lane < kLanes; lane++) {
      for (int i = 0; i < kPoolFlows; i++) {
        pool[lane].push_back(env.random_key());
        pool_leaf[lane].push_back(static_cast<uint16_t>(kBackgroundLeaf + env.rand_below(kBackgroundLeaf)));
      }
    }
    env.traffic     = [this](Env& e, CycleIn& in) { drive(e, in); };
    env.on_decision = [this](Env&, int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
      auto key = std::make_pair(trace.t, lane);
      if (watched.count(key)) seen[key] = Seen{uplink, kind, trace};
    };
    env.on_response = [this](Env& e, int lane, uint32_t word, const asl::PickTrace*) {
      auto key      = std::make_pair(e.cycle() - asl::kPickLatency, lane);
      Answer answer = sent.count(key) ? sent[key] : Answer();
      answer.seen   = true;
      answer.word   = word;
      answers[key]  = answer;
    };
  }

  // plans and records made before a reset name cycles that no longer exist
  void forget() {
    packets.clear();
    shims.clear();
    stamps.clear();
    picks.clear();
    counts.clear();
    watched.clear();
    seen.clear();
    answers.clear();
    sent.clear();
  }

  void drive(Env& e, CycleIn& in) {
    const int64_t c = e.cycle();
    if (c < 0) return;
    std::array<bool, kLanes> desc_used{}, arr_used{};

    // directed stimulus
    auto packet = packets.find(c);
    if (packet != packets.end()) {
      for (const Packet& p : packet->second) {
        in.desc[p.lane] = asl::DescIn{true, p.key, p.group, p.leaf, static_cast<uint16_t>(64 + e.rand_below(1400))};
        desc_used[p.lane] = true;
      }
      packets.erase(packet);
    }
    auto shim = shims.find(c);
    if (shim != shims.end()) {
      for (const auto& one : shim->second) {
        in.arr[one.first] = asl::ArrIn{true, one.second};
        arr_used[one.first] = true;
      }
      shims.erase(shim);
    }
    auto stamp = stamps.find(c);
    if (stamp != stamps.end()) {
      const uint16_t own = e.model().stamp_now();
      for (const StampPlan& plan : stamp->second) {
        uint16_t sent_stamp = static_cast<uint16_t>((own - plan.sample.x) & 0x1FF);
        in.arr[plan.lane]   = asl::ArrIn{true, asl::shim_stamp(plan.leaf, plan.sample.tag, 0, sent_stamp)};
        arr_used[plan.lane] = true;
      }
      stamps.erase(stamp);
    }
    auto pick = picks.find(c);
    if (pick != picks.end()) {
      for (const PickPlan& plan : pick->second) {
        in.pick[plan.lane].valid  = true;
        in.pick[plan.lane].leaf   = plan.leaf;
        in.pick[plan.lane].uplink = static_cast<uint8_t>(e.rand_below(kUplinks));
        in.pick[plan.lane].stamp  = static_cast<int16_t>(plan.stamp);
      }
      picks.erase(pick);
    }

    // background load on the lanes left free
    if (!background) return;
    const uint32_t seed = e.model().active_seed(0);
    for (int lane = 0; lane < kLanes; lane++) {
      if (!desc_used[lane] && e.chance(load)) {
        size_t i = e.rand_below(kPoolFlows);
        if (!reserved[lane].count(flow_index(asl::hash_h0(seed, pool[lane][i]))))
          in.desc[lane] = asl::DescIn{true, pool[lane][i], kGroup, pool_leaf[lane][i],
                                      static_cast<uint16_t>(64 + e.rand_below(9000))};
      }
      if (!arr_used[lane] && e.chance(arrival_rate)) {
        uint16_t leaf = static_cast<uint16_t>(kBackgroundLeaf + e.rand_below(kBackgroundLeaf));
        in.arr[lane]  = asl::ArrIn{true, asl::shim_pair(leaf, static_cast<uint8_t>(e.rand_below(kUplinks)),
                                                        static_cast<uint8_t>(e.rand_below(8)),
                                                        static_cast<uint8_t>(e.rand_below(kMembers)),
                                                        static_cast<uint8_t>(e.rand_below(8)))};
      }
      if (e.chance(tx_rate))
        in.tx[lane] = asl::TxIn{true, static_cast<uint8_t>(e.rand_below(kMembers)),
                                static_cast<uint16_t>(64 + e.rand_below(9000))};
    }
  }

  // ---------------------------------------------------------------- planning
  void run_until(int64_t c) {
    while (env.cycle() < c) env.tick();
  }

  uint16_t fresh_leaf(int bank = -1) { return leaves.take(env, bank); }

  // a flow key whose flowlet index no other directed or background flow of the lane uses
  Key flow_key(int lane) {
    const uint32_t seed = env.model().active_seed(0);
    for (;;) {
      Key key        = env.random_key();
      uint32_t index = flow_index(asl::hash_h0(seed, key));
      if (reserved[lane].count(index)) continue;
      bool taken = false;
      for (const Key& other : pool[lane])
        if (flow_index(asl::hash_h0(seed, other)) == index) taken = true;
      if (taken) continue;
      reserved[lane].insert(index);
      return key;
    }
  }

  // two flows of one lane on one flowlet index with different tags
  std::pair<Key, Key> colliding_keys(int lane) {
    const uint32_t seed = env.model().active_seed(0);
    std::unordered_map<uint32_t, Key> seen_index;
    for (;;) {
      Key key        = env.random_key();
      uint32_t h0    = asl::hash_h0(seed, key);
      uint32_t index = flow_index(h0);
      if (reserved[lane].count(index)) continue;
      auto found = seen_index.find(index);
      if (found != seen_index.end() && flow_tag(asl::hash_h0(seed, found->second)) != flow_tag(h0)) {
        bool taken = false;
        for (const Key& other : pool[lane])
          if (flow_index(asl::hash_h0(seed, other)) == index) taken = true;
        if (taken) continue;
        reserved[lane].insert(index);
        return {found->second, key};
      }
      seen_index[index] = key;
    }
  }

  void send(int64_t t, int lane, const Key& key, uint16_t leaf) {
    packets[t].push_back(Packet{lane, key, leaf, kGroup});
    watched.insert({t, lane});
  }

  void report(int64_t a, int lane, uint16_t leaf, uint16_t value) {
    shims[a].push_back({lane, asl::shim_report(leaf, static_cast<uint8_t>(env.rand_below(kUplinks)),
                                               static_cast<uint8_t>(env.rand_below(8)), value)});
  }

  void stamp(int64_t a, int lane, uint16_t leaf, const Sample& sample) {
    stamps[a].push_back(StampPlan{lane, leaf, sample});
  }

  void pick(int64_t a, int lane, uint16_t leaf) {
    uint16_t stamp_value = static_cast<uint16_t>(env.rand_below(512));
    picks[a].push_back(PickPlan{lane, leaf, stamp_value});
    Answer& answer  = sent[{a, lane}];
    answer.accepted = a;
    answer.stamp    = stamp_value;
    answer.count   = counts[leaf];
    counts[leaf]   = (counts[leaf] + 1) & 15;
  }

  // samples of one leaf in consecutive cycles from cycle first, all in one window
  void sample_window(uint16_t leaf, const std::vector<Sample>& samples, int64_t first, int lane = 1) {
    for (size_t i = 0; i < samples.size(); i++) stamp(first + static_cast<int64_t>(i), lane, leaf, samples[i]);
    const int64_t boundary = env.model().last_window_boundary();
    run_until(first + static_cast<int64_t>(samples.size()) + 4);
    if (env.model().last_window_boundary() != boundary)
      env.fail("samples of leaf " + num(leaf) + " from cycle " + num(first) + " crossed a window boundary");
  }

  // first cycle of the next window
  int64_t wait_window() {
    const int64_t boundary = env.model().last_window_boundary();
    int guard              = 0;
    while (env.model().last_window_boundary() == boundary) {
      env.tick();
      if (++guard > 200000) {
        env.fail("no window boundary within 200000 cycles");
        break;
      }
    }
    return env.cycle();
  }

  // cycle of the next age tick at or after cycle from
  int64_t next_tick(int64_t from) const {
    const int64_t now = env.cycle();
    const uint64_t ns = env.model().now_ns();
    for (int64_t c = std::max(from, now);; c++) {
      uint64_t here = ns + static_cast<uint64_t>(c - now) * kPeriodNs;
      if ((here >> 10) != ((here + kPeriodNs) >> 10)) return c;
    }
  }

  Answer probe(uint16_t leaf, int lane = 0) {
    while (env.apb_busy()) env.tick();
    const int64_t a = env.cycle() + 2;
    pick(a, lane, leaf);
    run_until(a + asl::kPickLatency + 2);
    return answer(a, lane);
  }

  Answer answer(int64_t a, int lane) {
    auto found = answers.find({a, lane});
    if (found == answers.end()) {
      env.fail("no response to the pick of cycle " + num(a) + " on lane " + num(lane));
      return Answer();
    }
    return found->second;
  }

  const Seen* decision(int64_t t, int lane) {
    auto found = seen.find({t, lane});
    if (found == seen.end()) {
      env.fail("no decision for the descriptor of cycle " + num(t) + " on lane " + num(lane));
      return nullptr;
    }
    return &found->second;
  }

  // ---------------------------------------------------------------- checks
  // the descriptor of cycle t on lane found its own flowlet (hit) or not
  void expect_hit(int64_t t, int lane, bool hit, int64_t previous, const std::string& what) {
    const Seen* now    = decision(t, lane);
    const Seen* before = decision(previous, lane);
    if (!now || !before) return;
    bool kept = now->kind == asl::kKeep;
    if (kept != hit || (hit && now->uplink != before->uplink))
      env.fail(what + ": descriptor of cycle " + num(t) + " lane " + num(lane) + " gave uplink " + num(now->uplink) +
               " kind " + num(now->kind) + " after uplink " + num(before->uplink) + " in cycle " + num(previous) +
               ", expected " + (hit ? "a hit on its flowlet" : "no hit") + " | " + asl::describe(now->trace));
  }

  void expect_collision(int64_t t, int lane, const std::string& what) {
    const Seen* now = decision(t, lane);
    if (!now) return;
    if (now->kind != asl::kHash && now->kind != asl::kRemap)
      env.fail(what + ": descriptor of cycle " + num(t) + " lane " + num(lane) + " gave kind " + num(now->kind) +
               ", expected the hash path of a collision | " + asl::describe(now->trace));
  }

  void expect_answer(const Answer& answer, uint8_t kind, int payload, const std::string& what) {
    if (!answer.seen) {
      env.fail(what + ": no response");
      return;
    }
    if (answer.kind() != kind || (payload >= 0 && answer.payload() != payload))
      env.fail(what + ": response " + text(answer) + " to the pick of cycle " + num(answer.accepted) + " (count " +
               num(answer.count) + "), expected kind " +
               num(kind) + (payload >= 0 ? " payload " + num(payload) : std::string()));
  }

  // kind of a lone pick of a leaf: a stamp on its count, else the pending report, else a pair
  void expect_lone(const Answer& answer, int report, const std::string& what) {
    if (answer.count % static_cast<int>(every) == 0)
      expect_answer(answer, asl::kShimStamp, answer.stamp, what);
    else if (report >= 0)
      expect_answer(answer, asl::kShimReport, report, what);
    else
      expect_answer(answer, asl::kShimPair, -1, what);
  }

  Info info(uint16_t leaf) {
    env.apb_write(reg::kSkewLeaf, leaf);
    uint32_t value = env.apb_read(reg::kSkewInfo);
    Info result;
    result.report = static_cast<uint8_t>((value & ASL_SKEW_INFO_REPORT_MASK) >> ASL_SKEW_INFO_REPORT_SHIFT);
    result.age    = static_cast<uint8_t>((value & ASL_SKEW_INFO_AGE_MASK) >> ASL_SKEW_INFO_AGE_SHIFT);
    result.gap    = (value & ASL_SKEW_INFO_GAP_MASK) >> ASL_SKEW_INFO_GAP_SHIFT;
    return result;
  }

  void expect_info(uint16_t leaf, int report, int age, int gap, const std::string& what) {
    // The report field reads 0 while the age counter is 0 (section 9.1).
    if (age == 0) report = 0;
    Info seen_info = info(leaf);
    if ((report >= 0 && seen_info.report != report) || (age >= 0 && seen_info.age != age) ||
        (gap >= 0 && static_cast<int>(seen_info.gap) != gap))
      env.fail(what + ": SKEW_INFO of leaf " + num(leaf) + " reads " + text(seen_info) + ", expected report " +
               num(report) + " age " + num(age) + " gap " + num(gap) + " (-1 not checked)");
  }

  uint32_t counter(int index) { return env.apb_read(counter_addr(index)); }

  void expect_delta(int index, uint32_t before, uint32_t delta, const std::string& what) {
    uint32_t now = counter(index);
    if (now - before != delta)
      env.fail(what + ": " + asl::counter_name(index) + " grew by " + num(now - before) + ", expected " + num(delta));
  }

  // an interrupt bit is set, then cleared
  void expect_irq(int bit, bool set, const std::string& what) {
    uint32_t status = env.apb_read(reg::kIrqStatus);
    if (((status >> bit) & 1) != (set ? 1u : 0u))
      env.fail(what + ": IRQ_STATUS " + hex(status) + ", bit " + num(bit) + (set ? " not set" : " set"));
    if (status & (1u << bit)) env.apb_write(reg::kIrqStatus, 1u << bit);
  }

  bool write(uint16_t addr, uint32_t value, const std::string& what) {
    bool ok = env.apb_write(addr, value);
    if (!ok) env.fail(what + ": write of " + hex(value) + " to " + hex(addr) + " refused");
    return ok;
  }

  // an APB write whose access phase ends in the returned cycle W, started in cycle W-1
  int64_t write_at(int64_t w, uint16_t addr, uint32_t value) {
    while (env.apb_busy()) env.tick();
    if (env.cycle() > w - 1) env.fail("write to " + hex(addr) + " planned for cycle " + num(w) + " is late");
    run_until(w - 1);
    env.apb_start(true, addr, value);
    env.tick();
    env.tick();
    return w;
  }
};

// ---------------------------------------------------------------- fault injection
// The stored word is compared with the model before its bit is flipped, so
// that a flip always lands on the entry of the leaf. The window entry has the
// layout of section 12.4, and bit 63 is its parity. Bit 11 is bit 0 of the
// result in the pointer word.
bool flip_window_entry(Env& env, uint16_t leaf) {
  uint64_t word = 0;
  if (!env.read_skew_entry(leaf, word)) {
    env.fail("no VPI access to the window entry of leaf " + num(leaf));
    return false;
  }
  if (word != env.model().skew_entry_word(leaf)) {
    env.fail("window entry of leaf " + num(leaf) + " holds " + hex(word) + ", model " +
             hex(env.model().skew_entry_word(leaf)));
    return false;
  }
  return env.inject_skew_entry_error(leaf, 63);
}

bool flip_result(Env& env, uint16_t leaf) {
  uint64_t word = 0;
  if (!env.read_pointer_word(leaf, word)) {
    env.fail("no VPI access to the pointer word of leaf " + num(leaf));
    return false;
  }
  const uint32_t want = env.model().pointer_word(leaf);
  if ((word & 0x7FFFFF) != want) {
    env.fail("pointer word of leaf " + num(leaf) + " holds " + hex(word) + ", model " + hex(want));
    return false;
  }
  return env.inject_skew_result_error(leaf, 11);
}

// ---------------------------------------------------------------- start
void wait_window_clear(Env& env) {
  for (int i = 0; i < 2000; i++) {
    if (!(env.apb_read(reg::kStatus) & ASL_STATUS_WINDOW_MASK)) return;
    env.run(20);
  }
  env.fail("STATUS.WINDOW stayed set");
}

// The model applies STAMP_SHIFT to its stamps only with congestion, which
// these tests need in any case.
void start(Env& env, SkewBench& bench, const Setup& setup) {
  if (!env.cong()) env.fail("the adaptive gap tests need a congestion build");
  env.reset(3 + static_cast<int>(env.rand_below(4)));
  env.run_release();
  bench.every = setup.stamp_every;
  const std::vector<std::pair<uint16_t, uint32_t>> writes = {
      {reg::kClkPeriod, kClkPeriod},          {reg::kLeafId, env.rand_below(1024)},
      {reg::kGap, setup.gap},                 {reg::kGapMin, setup.gap_min},
      {reg::kGapMargin, setup.gap_margin},    {reg::kSkewWindow, setup.skew_window},
      {reg::kSkewAge, setup.skew_age},        {reg::kStampEvery, setup.stamp_every},
      {reg::kSkewClasses, setup.classes},     {reg::kStampShift, setup.shift},
      {reg::kAgePeriod, setup.age_period},    {reg::kCtrl, setup.ctrl}};
  for (const auto& one : writes) bench.write(one.first, one.second, "setup");

  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = static_cast<uint8_t>(s % kMembers);
  std::shuffle(slots.begin(), slots.end(), env.rng);
  env.program_group(kGroup, slots);
  env.wait_init_done();
  bench.attach();
  wait_window_clear(env);

  // from the first tick after SKEW_WINDOW is written, every window is whole
  bench.wait_window();
}

}  // namespace

// ============================================================================
// skew_collide
// ============================================================================
// Two flows of one lane share a flowlet index, one to a leaf with a fresh
// report and a short gap, one to a leaf without a report. An entry of another
// flow is judged against GAP, so the long-gap flow keeps its path inside GAP
// although the short gap has passed, and the short-gap flow collides. A flow's
// own entry is judged against its own gap, at and one past the gap.
bool test_skew_collide(Env& env) {
  SkewBench bench(env);
  Setup setup;
  setup.gap         = 64;
  setup.gap_min     = 4;
  setup.gap_margin  = 2;
  setup.skew_window = 64;
  setup.skew_age    = 7;
  start(env, bench, setup);

  const uint16_t short_leaf = bench.fresh_leaf();
  const uint16_t long_leaf  = bench.fresh_leaf();
  const uint32_t report     = 3;
  const uint32_t short_gap  = adaptive_gap(setup.gap, report, 0, setup.gap_min, setup.gap_margin);
  bench.wait_window();
  bench.report(env.cycle() + 2, 0, short_leaf, static_cast<uint16_t>(report));
  bench.run_until(env.cycle() + 12);
  bench.expect_info(short_leaf, static_cast<int>(report), static_cast<int>(setup.skew_age), static_cast<int>(short_gap),
                    "report written");
  bench.expect_info(long_leaf, 0, 0, static_cast<int>(setup.gap), "no report");

  uint32_t collisions = bench.counter(asl::kCntCollisions);
  int expected_collisions = 0;
  for (int round = 0; round < 8; round++) {
    const int lane = round % kLanes;
    auto keys      = bench.colliding_keys(lane);
    const Key& mine   = keys.first;   // long gap
    const Key& theirs = keys.second;  // short gap
    std::string what  = "round " + num(round);
    const int64_t t0  = env.cycle() + 8;

    if (round % 2 == 0) {
      // long-gap owner, short-gap intruder after its own gap, owner back inside GAP
      const int64_t t1 = t0 + (short_gap + 1 + round) * kQuantum;
      const int64_t t2 = t0 + (setup.gap - 4) * kQuantum;
      const int64_t t3 = t0 + (setup.gap - 2) * kQuantum;
      bench.send(t0, lane, mine, long_leaf);
      bench.send(t1, lane, theirs, short_leaf);
      bench.send(t2, lane, theirs, short_leaf);
      bench.send(t3, lane, mine, long_leaf);
      bench.run_until(t3 + 24);
      expected_collisions += 2;
      bench.expect_collision(t1, lane, what + ", short-gap flow on a held entry");
      bench.expect_collision(t2, lane, what + ", short-gap flow again");
      bench.expect_hit(t3, lane, true, t0, what + ", long-gap owner inside GAP");
    } else {
      // short-gap owner: its own entry at the gap and two past it, and the
      // long-gap flow colliding with the short-gap entry inside GAP
      const int64_t t1 = t0 + short_gap * kQuantum;
      const int64_t t2 = t1 + (short_gap + 2) * kQuantum;
      const int64_t t3 = t2 + (short_gap + 3) * kQuantum;
      bench.send(t0, lane, theirs, short_leaf);
      bench.send(t1, lane, theirs, short_leaf);
      bench.send(t2, lane, theirs, short_leaf);
      bench.send(t3, lane, mine, long_leaf);
      bench.run_until(t3 + 24);
      expected_collisions += 1;
      bench.expect_hit(t1, lane, true, t0, what + ", short-gap flow at its gap");
      bench.expect_hit(t2, lane, false, t1, what + ", short-gap flow two quanta past its gap");
      bench.expect_collision(t3, lane, what + ", long-gap flow on the short-gap flow's entry");
    }
  }
  env.run(20);
  uint32_t now = bench.counter(asl::kCntCollisions);
  if (now - collisions < static_cast<uint32_t>(expected_collisions))
    env.fail("COLLISIONS grew by " + num(now - collisions) + ", at least " + num(expected_collisions) + " expected");
  bench.expect_info(short_leaf, static_cast<int>(report), -1, static_cast<int>(short_gap), "at end");
  return env.finish("skew_collide");
}

// ============================================================================
// skew_windows
// ============================================================================
// Window rules of section 12.4: one path class gives no result, windows below
// and at SKEW_CLASSES, a window two back, a window entry with a parity error,
// and a flush in mid-traffic after which no report of skew 0 is made. Last, a
// result kept in its slot by pointer writes of another leaf of its bank until
// cycle F+8 of an init is discarded and never reported.
bool test_skew_windows(Env& env) {
  SkewBench bench(env);
  Setup setup;
  setup.skew_window = 2;
  start(env, bench, setup);

  // one spine: every sample on class 3
  {
    uint16_t leaf = bench.fresh_leaf();
    bench.probe(leaf);
    uint32_t results = bench.counter(asl::kCntSkewResults);
    std::vector<Sample> one_class = {{3, 40}, {11, 60}, {19, 35}, {27, 50}};
    bench.sample_window(leaf, one_class, bench.wait_window() + 2);
    bench.sample_window(leaf, {{3, 45}}, bench.wait_window() + 2);
    env.run(8);
    bench.expect_delta(asl::kCntSkewResults, results, 0, "one path class");
    bench.expect_lone(bench.probe(leaf), -1, "one path class, no report");
  }

  // below and at SKEW_CLASSES = 3
  bench.write(reg::kSkewClasses, 3, "SKEW_CLASSES");
  {
    uint16_t leaf = bench.fresh_leaf();
    bench.probe(leaf);
    uint32_t results = bench.counter(asl::kCntSkewResults);
    std::vector<Sample> two = {{1, 100}, {2, 130}, {1, 90}};
    std::vector<Sample> three = {{1, 200}, {2, 250}, {5, 180}, {1, 220}};
    bench.sample_window(leaf, two, bench.wait_window() + 2);
    bench.sample_window(leaf, three, bench.wait_window() + 2);
    env.run(8);
    bench.expect_delta(asl::kCntSkewResults, results, 0, "two classes of three");
    bench.expect_lone(bench.probe(leaf), -1, "two classes of three, no report");
    bench.sample_window(leaf, {{1, 200}}, bench.wait_window() + 2);
    env.run(8);
    bench.expect_delta(asl::kCntSkewResults, results, 1, "three classes of three");
    bench.expect_lone(bench.probe(leaf), window_result(three), "three classes of three");
  }

  // a window that is not the one just before
  {
    uint16_t leaf = bench.fresh_leaf();
    bench.probe(leaf);
    uint32_t results = bench.counter(asl::kCntSkewResults);
    bench.sample_window(leaf, spread_samples(3, 300, 25), bench.wait_window() + 2);
    bench.wait_window();
    bench.sample_window(leaf, {{1, 300}}, bench.wait_window() + 2);
    env.run(8);
    bench.expect_delta(asl::kCntSkewResults, results, 0, "window two back");
    bench.expect_lone(bench.probe(leaf), -1, "window two back, no report");
  }

  // window entry with a parity error
  {
    uint16_t leaf = bench.fresh_leaf();
    bench.probe(leaf);
    uint32_t results = bench.counter(asl::kCntSkewResults);
    uint32_t perr    = bench.counter(asl::kCntSkewPerr);
    bench.expect_irq(asl::kIrqSkewPerr, false, "before the entry error");
    std::vector<Sample> lost  = spread_samples(3, 50, 33);
    std::vector<Sample> fresh = spread_samples(3, 410, 21);
    bench.sample_window(leaf, lost, bench.wait_window() + 2);
    env.run(6);
    flip_window_entry(env, leaf);
    bench.sample_window(leaf, fresh, bench.wait_window() + 2);
    env.run(8);
    bench.expect_delta(asl::kCntSkewPerr, perr, 1, "window entry parity error");
    bench.expect_delta(asl::kCntSkewResults, results, 0, "window entry parity error");
    bench.expect_irq(asl::kIrqSkewPerr, true, "window entry parity error");
    bench.expect_lone(bench.probe(leaf), -1, "window entry parity error, no report");
    bench.sample_window(leaf, {{1, 410}}, bench.wait_window() + 2);
    env.run(8);
    bench.expect_delta(asl::kCntSkewResults, results, 1, "window after the parity error");
    bench.expect_lone(bench.probe(leaf), window_result(fresh), "window after the parity error");
  }

  // flush with a result pending and a window open
  {
    uint16_t leaf = bench.fresh_leaf();
    bench.probe(leaf);
    std::vector<Sample> before = spread_samples(3, 100, 44);
    bench.sample_window(leaf, before, bench.wait_window() + 2);
    bench.sample_window(leaf, spread_samples(3, 120, 12), bench.wait_window() + 2);
    env.run(8);
    uint32_t skip = bench.counter(asl::kCntSkewSkip);

    // flush written in C, so the init starts in F = C+1, and a stamp in its skip span
    const int64_t c = env.cycle() + 20;
    bench.stamp(c + 45, 1, leaf, Sample{1, 7});
    bench.write_at(c, reg::kCmd, ASL_CMD_FLUSH_MASK);
    env.wait_init_done();
    wait_window_clear(env);
    bench.counts.clear();
    bench.expect_delta(asl::kCntSkewSkip, skip, 1, "stamp in the init");

    const int64_t after = env.cycle();
    bench.expect_lone(bench.probe(leaf), -1, "first pick after the flush");
    bench.expect_lone(bench.probe(leaf), -1, "second pick after the flush");
    std::vector<Sample> later = spread_samples(3, 222, 17);
    bench.sample_window(leaf, {{1, 5}}, bench.wait_window() + 2);
    bench.expect_lone(bench.probe(leaf), -1, "first window after the flush");
    bench.sample_window(leaf, later, bench.wait_window() + 2);
    bench.sample_window(leaf, {{2, 222}}, bench.wait_window() + 2);
    env.run(8);
    bench.expect_lone(bench.probe(leaf), window_result(later), "window after the flush");
    for (const auto& one : bench.answers)
      if (one.first.first >= after && one.second.kind() == asl::kShimReport &&
          one.second.payload() != window_result(later))
        env.fail("report " + text(one.second) + " of the pick of cycle " + num(one.first.first) +
                 " after the flush");
  }

  // result in its slot at the start of F+8
  // The stamp of cycle F-1 is measured in F and finishes a window, so its
  // result is presented in F+2. Picks of another leaf of the bank accepted in
  // F-1 to F+3 write their pointers in F+3 to F+7 and keep it in the slot.
  {
    const uint16_t leaf  = bench.fresh_leaf();
    const uint16_t other = bench.fresh_leaf(leaf & 7);
    bench.probe(leaf);
    bench.probe(other);
    std::vector<Sample> held = spread_samples(3, 60, 29);
    bench.sample_window(leaf, held, bench.wait_window() + 2);
    const int64_t c = bench.wait_window() + 20;
    bench.stamp(c, 1, leaf, Sample{1, 60});
    for (int64_t a = c; a <= c + 4; a++) bench.pick(a, 0, other);
    bench.write_at(c, reg::kCmd, ASL_CMD_FLUSH_MASK);
    env.wait_init_done();
    if (env.model().last_init() != c + 1)
      env.fail("init started in cycle " + num(env.model().last_init()) + ", planned " + num(c + 1));
    for (int64_t a = c; a <= c + 4; a++)
      if (bench.answer(a, 0).kind() == asl::kShimNone)
        env.fail("pick of leaf " + num(other) + " in cycle " + num(a) + " had no valid read");
    wait_window_clear(env);
    bench.counts.clear();
    bench.expect_lone(bench.probe(leaf), -1, "first pick after the discarded result");
    bench.expect_lone(bench.probe(leaf), -1, "second pick after the discarded result");
  }
  return env.finish("skew_windows");
}

// ============================================================================
// skew_every
// ============================================================================
// One lane alternates picks of two leaves of one bank in every cycle at each
// STAMP_EVERY value. Each leaf's own count decides its stamps, so each takes
// a stamp on every STAMP_EVERY-th of its responses and pairs otherwise.
bool test_skew_every(Env& env) {
  SkewBench bench(env);
  Setup setup;
  start(env, bench, setup);
  const int lane = 2;
  const uint16_t first  = bench.fresh_leaf();
  const uint16_t second = bench.fresh_leaf(first & 7);
  const int per_leaf    = 32;

  for (uint32_t every : {2u, 4u, 8u, 16u}) {
    bench.write(reg::kStampEvery, every, "STAMP_EVERY");
    bench.every = every;
    uint32_t sent_before = bench.counter(asl::kCntStampsSent);
    const int64_t a0     = env.cycle() + 4;
    for (int i = 0; i < 2 * per_leaf; i++) bench.pick(a0 + i, lane, i % 2 ? second : first);
    bench.run_until(a0 + 2 * per_leaf + asl::kPickLatency + 4);

    std::map<uint16_t, std::pair<int, int>> tally;  // stamps and pairs
    for (int i = 0; i < 2 * per_leaf; i++) {
      uint16_t leaf = i % 2 ? second : first;
      Answer got    = bench.answer(a0 + i, lane);
      std::string what = "STAMP_EVERY " + num(every) + ", pick " + num(i) + " of leaf " + num(leaf);
      bench.expect_lone(got, -1, what);
      if (got.kind() == asl::kShimStamp) tally[leaf].first++;
      if (got.kind() == asl::kShimPair) tally[leaf].second++;
    }
    for (const auto& one : tally) {
      int stamps = per_leaf / static_cast<int>(every);
      if (one.second.first != stamps || one.second.second != per_leaf - stamps)
        env.fail("STAMP_EVERY " + num(every) + ": leaf " + num(one.first) + " took " + num(one.second.first) +
                 " stamps and " + num(one.second.second) + " pairs, expected " + num(stamps) + " and " +
                 num(per_leaf - stamps));
    }
    env.run(4);
    bench.expect_delta(asl::kCntStampsSent, sent_before, static_cast<uint32_t>(2 * per_leaf / every),
                       "STAMP_EVERY " + num(every));
  }
  return env.finish("skew_every");
}

// ============================================================================
// skew_shift
// ============================================================================
// A STAMP_SHIFT write and then an init under traffic. Each clears the report
// freshness and empties the report queue at the end of its cycle, so reports
// written or waiting then are no longer used and one arriving in that cycle
// is. A result and a window measured with the old shift are not used.
bool test_skew_shift(Env& env) {
  SkewBench bench(env);
  Setup setup;
  setup.gap         = 48;
  setup.gap_min     = 4;
  setup.gap_margin  = 0;
  setup.skew_age    = 7;
  setup.stamp_every = 16;
  start(env, bench, setup);

  // a pending result measured with shift 0
  const uint16_t source = bench.fresh_leaf();
  bench.probe(source);
  bench.sample_window(source, spread_samples(2, 10, 30), bench.wait_window() + 2);
  bench.sample_window(source, spread_samples(2, 90, 12), bench.wait_window() + 2);
  env.run(8);
  uint32_t results = bench.counter(asl::kCntSkewResults);

  // reports around the write: written, waiting, entering in W and arriving in W
  std::vector<uint16_t> leaves;
  for (int i = 0; i < 11; i++) leaves.push_back(bench.fresh_leaf());
  const uint16_t used = leaves[0];
  bench.wait_window();
  bench.report(env.cycle() + 2, 0, used, 6);
  bench.run_until(env.cycle() + 8);
  bench.expect_info(used, 6, static_cast<int>(setup.skew_age), 6, "report before the shift write");

  auto flow_used  = bench.flow_key(0);
  auto flow_after = bench.flow_key(1);
  const int64_t w = bench.wait_window() + 2 * kTickCycles + 20;
  bench.report(w - 3, 0, leaves[1], 21);
  for (int lane = 0; lane < kLanes; lane++) bench.report(w - 2, lane, leaves[2 + lane], 30 + lane);
  for (int lane = 0; lane < kLanes; lane++) bench.report(w - 1, lane, leaves[6 + lane], 40 + lane);
  bench.report(w, 2, leaves[10], 5);
  bench.send(w - 20 * kQuantum - 40, 0, flow_used, used);
  bench.send(w - 40, 0, flow_used, used);
  bench.send(w + 4 - 20 * kQuantum, 1, flow_after, used);
  bench.send(w + 4, 1, flow_after, used);
  bench.write_at(w, reg::kStampShift, 1);
  bench.run_until(w + 40);

  bench.expect_info(leaves[10], 5, static_cast<int>(setup.skew_age),
                    static_cast<int>(adaptive_gap(setup.gap, 5, 1, setup.gap_min, setup.gap_margin)),
                    "report arriving in W");
  bench.expect_hit(w - 40, 0, false, w - 20 * kQuantum - 40, "idle 20 quanta before the shift write, G 6");
  bench.expect_hit(w + 4, 1, true, w + 4 - 20 * kQuantum, "idle 20 quanta after the shift write, G = GAP");
  bench.expect_info(used, 6, 0, static_cast<int>(setup.gap), "report written before the shift write");
  bench.expect_info(leaves[1], 21, 0, static_cast<int>(setup.gap), "report written in W-1");
  for (int i = 2; i < 10; i++)
    bench.expect_info(leaves[i], 0, 0, static_cast<int>(setup.gap), "report waiting or entering in W");

  // the old-shift result and window are not used
  bench.expect_lone(bench.probe(source), -1, "result measured with the old shift");
  bench.sample_window(source, spread_samples(2, 200, 19), bench.wait_window() + 2);
  env.run(8);
  bench.expect_delta(asl::kCntSkewResults, results, 0, "window measured with the old shift");
  std::vector<Sample> measured = spread_samples(2, 300, 27);
  bench.sample_window(source, measured, bench.wait_window() + 2);
  bench.sample_window(source, {{1, 300}}, bench.wait_window() + 2);
  env.run(8);
  bench.expect_delta(asl::kCntSkewResults, results, 2, "windows measured with the new shift");
  bench.expect_lone(bench.probe(source), window_result(measured), "result measured with the new shift");

  // init: a report written before it, one entering in F and one arriving in F
  const uint16_t kept    = bench.fresh_leaf();
  const uint16_t lost    = bench.fresh_leaf();
  const uint16_t entered = bench.fresh_leaf();
  bench.sample_window(source, spread_samples(2, 30, 40), bench.wait_window() + 2);
  const int64_t b = bench.wait_window();
  bench.report(b + 2, 3, kept, 9);
  bench.run_until(b + 10);
  bench.expect_info(kept, 9, static_cast<int>(setup.skew_age), -1, "report before the flush");
  const int64_t c = b + 40;  // flush written in C, init from F = C+1
  bench.report(c, 1, lost, 11);
  bench.report(c + 1, 2, entered, 12);
  bench.write_at(c, reg::kCmd, ASL_CMD_FLUSH_MASK);
  bench.run_until(c + 8);
  bench.expect_info(entered, 12, static_cast<int>(setup.skew_age),
                    static_cast<int>(adaptive_gap(setup.gap, 12, 1, setup.gap_min, setup.gap_margin)),
                    "report arriving in F");
  bench.expect_info(kept, 9, 0, static_cast<int>(setup.gap), "report written before the init");
  bench.expect_info(lost, 0, 0, static_cast<int>(setup.gap), "report entering the queue in F");
  env.wait_init_done();
  wait_window_clear(env);
  bench.counts.clear();
  bench.expect_lone(bench.probe(source), -1, "pick after the init");
  bench.expect_lone(bench.probe(source), -1, "second pick after the init");
  return env.finish("skew_shift");
}

// ============================================================================
// skew_saturate
// ============================================================================
// The largest skews at the largest shift. The shifted report saturates at
// 4095 before the margin is added and G never exceeds GAP, so no skew wraps
// to a small gap, and a measured spread above 255 is stored as 255.
bool test_skew_saturate(Env& env) {
  SkewBench bench(env);
  Setup setup;
  setup.gap_min     = 16;
  setup.gap_margin  = 0;
  setup.skew_window = 8;
  setup.skew_age    = 7;
  setup.shift       = 7;
  start(env, bench, setup);

  // GAP goes up after the post-init window, which would otherwise last 3072 quanta
  setup.gap = 3072;
  bench.write(reg::kGap, setup.gap, "GAP");

  struct Case {
    uint16_t payload;
    uint32_t report;
  };
  const std::vector<Case> cases = {{32, 32}, {255, 255}, {0x1FF, 255}, {0x100, 255}, {3, 3}};
  std::vector<uint16_t> leaves;
  bench.wait_window();
  for (size_t i = 0; i < cases.size(); i++) {
    leaves.push_back(bench.fresh_leaf());
    bench.report(env.cycle() + 2 + static_cast<int64_t>(i), static_cast<int>(i % kLanes), leaves[i], cases[i].payload);
  }
  env.run(16);
  for (size_t i = 0; i < cases.size(); i++)
    bench.expect_info(leaves[i], static_cast<int>(cases[i].report), static_cast<int>(setup.skew_age),
                      static_cast<int>(adaptive_gap(setup.gap, cases[i].report, 7, setup.gap_min, 0)),
                      "report payload " + num(cases[i].payload) + " at shift 7");

  // the largest margin on top of a saturated skew
  bench.write(reg::kGapMargin, 3072, "GAP_MARGIN");
  bench.expect_info(leaves[0], 32, -1, 3072, "skew 4096 with margin 3072");
  bench.expect_info(leaves[4], 3, -1, static_cast<int>(adaptive_gap(3072, 3, 7, 16, 3072)), "skew 384 with margin 3072");
  bench.write(reg::kGapMargin, 0, "GAP_MARGIN");

  // a flow of a saturated leaf keeps its path 400 quanta on, one of G 384 does not
  auto held  = bench.flow_key(0);
  auto moved = bench.flow_key(1);
  const int64_t t0 = env.cycle() + 8;
  const int64_t t1 = t0 + 400 * kQuantum;
  bench.send(t0, 0, held, leaves[0]);
  bench.send(t1, 0, held, leaves[0]);
  bench.send(t0, 1, moved, leaves[4]);
  bench.send(t1, 1, moved, leaves[4]);
  bench.run_until(t1 + 24);
  bench.expect_hit(t1, 0, true, t0, "idle 400 quanta, report 32 at shift 7");
  bench.expect_hit(t1, 1, false, t0, "idle 400 quanta, report 3 at shift 7");

  // measured spreads of 400 and 511 are stored as 255
  const uint16_t source = bench.fresh_leaf();
  bench.probe(source);
  std::vector<Sample> wide = {{1, 300}, {2, 100}, {1, 500}};
  std::vector<Sample> widest = {{1, 256}, {2, 0}, {3, 511}};
  bench.sample_window(source, wide, bench.wait_window() + 2);
  bench.sample_window(source, widest, bench.wait_window() + 2);
  env.run(8);
  bench.expect_lone(bench.probe(source), 255, "spread 400");
  bench.sample_window(source, {{1, 0}}, bench.wait_window() + 2);
  env.run(8);
  bench.expect_lone(bench.probe(source), 255, "spread 511");
  if (window_result(wide) != 255 || window_result(widest) != 255)
    env.fail("sample plan: spreads " + num(window_result(wide)) + " and " + num(window_result(widest)));
  return env.finish("skew_saturate");
}

// ============================================================================
// skew_age0
// ============================================================================
// With AGE_PERIOD 0 the from-leaf epoch holds, but the window count still
// advances at every age tick, so windows close and reports go stale. The
// window number then runs through its 15-bit wrap, where window 32767 is the
// one just before window 0 and window 32766 is two back.
bool test_skew_age0(Env& env) {
  SkewBench bench(env);
  Setup setup;
  setup.gap        = 40;
  setup.gap_min    = 4;
  setup.gap_margin = 0;
  setup.skew_window = 4;
  setup.skew_age   = 2;
  setup.age_period = 0;
  start(env, bench, setup);

  const uint16_t leaf = bench.fresh_leaf();
  const uint32_t g    = adaptive_gap(setup.gap, 6, 0, setup.gap_min, 0);
  int64_t b = bench.wait_window();
  bench.report(b + 2, 0, leaf, 6);
  bench.run_until(b + 10);
  bench.expect_info(leaf, 6, 2, static_cast<int>(g), "report written");

  // a flow idle 10 quanta while the report is fresh and after it is stale
  auto fresh_flow = bench.flow_key(0);
  auto stale_flow = bench.flow_key(1);
  const int64_t t0 = env.cycle() + 4;
  bench.send(t0, 0, fresh_flow, leaf);
  bench.send(t0 + 10 * kQuantum, 0, fresh_flow, leaf);
  bench.run_until(t0 + 10 * kQuantum + 24);
  bench.expect_hit(t0 + 10 * kQuantum, 0, false, t0, "idle 10 quanta with G 6");

  bench.wait_window();
  env.run(4);
  bench.expect_info(leaf, 6, 1, static_cast<int>(g), "one window after the report");
  bench.wait_window();
  env.run(4);
  bench.expect_info(leaf, 6, 0, static_cast<int>(setup.gap), "two windows after the report");
  const int64_t t1 = env.cycle() + 4;
  bench.send(t1, 1, stale_flow, leaf);
  bench.send(t1 + 10 * kQuantum, 1, stale_flow, leaf);
  bench.run_until(t1 + 10 * kQuantum + 24);
  bench.expect_hit(t1 + 10 * kQuantum, 1, true, t1, "idle 10 quanta with a stale report");

  // windows close and give a result
  const uint16_t source = bench.fresh_leaf();
  bench.probe(source);
  uint32_t results = bench.counter(asl::kCntSkewResults);
  std::vector<Sample> samples = spread_samples(2, 70, 14);
  bench.sample_window(source, samples, bench.wait_window() + 2);
  bench.sample_window(source, {{1, 70}}, bench.wait_window() + 2);
  env.run(8);
  bench.expect_delta(asl::kCntSkewResults, results, 1, "window with AGE_PERIOD 0");
  bench.expect_lone(bench.probe(source), window_result(samples), "window with AGE_PERIOD 0");

  // window number wrap
  // A period of 255 ns gives an age tick about every four cycles, so 32,768
  // one-tick windows pass in some 131,000 cycles. The lanes stay idle, and
  // the period returns to 8 ns about 100 windows before the wrap.
  const uint32_t last_window = asl::kWindowMask;
  bench.background = false;
  bench.write(reg::kSkewWindow, 1, "SKEW_WINDOW");
  bench.write(reg::kClkPeriod, 255u << ASL_CLK_PERIOD_FRAC_BITS, "CLK_PERIOD");
  while (env.model().window_number() < last_window - 100) env.run(64);
  bench.write(reg::kClkPeriod, kClkPeriod, "CLK_PERIOD");
  bench.background = true;

  const uint16_t two_back = bench.fresh_leaf();
  const uint16_t just_before = bench.fresh_leaf();
  bench.probe(two_back);
  bench.probe(just_before);
  while (env.model().window_number() != last_window - 2) bench.wait_window();
  const uint32_t wrap_results = bench.counter(asl::kCntSkewResults);
  std::vector<Sample> early = spread_samples(3, 480, 30);
  std::vector<Sample> late  = spread_samples(3, 500, 27);
  bench.sample_window(two_back, early, bench.wait_window() + 2);
  bench.sample_window(just_before, late, bench.wait_window() + 2);
  int64_t zero = bench.wait_window();
  if (env.model().window_number() != 0)
    env.fail("window number " + num(env.model().window_number()) + " after window " + num(last_window) +
             ", expected 0");
  bench.sample_window(two_back, {{1, 480}}, zero + 2);
  bench.sample_window(just_before, {{1, 500}}, zero + 8);
  env.run(8);
  bench.expect_delta(asl::kCntSkewResults, wrap_results, 1, "windows 32766 and 32767 finished in window 0");
  bench.expect_lone(bench.probe(just_before), window_result(late), "window 32767 finished in window 0");
  bench.expect_lone(bench.probe(two_back), -1, "window 32766 finished in window 0, no report");
  return env.finish("skew_age0");
}

// ============================================================================
// skew_result_race
// ============================================================================
// A result of a leaf written while a pick of that leaf that carries the
// older report is in flight, at a+j for j = 0 to 4. From j = 1 the pick's
// clear of the pending bit is cancelled and a later pick reports the newer
// result, and at j = 0 the pick reports the newer result itself. Then a
// result lost in its slot and a result with a parity error.
bool test_skew_result_race(Env& env) {
  SkewBench bench(env);
  Setup setup;
  setup.stamp_every = 16;
  setup.skew_window = 2;
  start(env, bench, setup);

  for (int j = 0; j <= 4; j++) {
    std::string what    = "result in a+" + num(j);
    const uint16_t leaf = bench.fresh_leaf();
    bench.probe(leaf);
    std::vector<Sample> older = spread_samples(2, 20, 20 + j);
    std::vector<Sample> newer = spread_samples(2, 140, 60 + j);
    bench.sample_window(leaf, older, bench.wait_window() + 2);
    bench.sample_window(leaf, newer, bench.wait_window() + 2);
    env.run(8);

    const int64_t b = bench.wait_window();
    const int64_t a = b + 12;
    bench.stamp(a + j - 4, 1, leaf, Sample{1, 140});
    bench.pick(a, 0, leaf);
    bench.run_until(a + 20);
    Answer first = bench.answer(a, 0);
    bench.expect_lone(first, j == 0 ? window_result(newer) : window_result(older), what + ", pick in flight");
    Answer later = bench.probe(leaf);
    bench.expect_lone(later, j == 0 ? -1 : window_result(newer), what + ", later pick");
    bench.expect_lone(bench.probe(leaf), -1, what + ", pick after the report");
  }

  // two results of one bank while pointer writes of a third leaf hold the port
  {
    const uint16_t busy  = bench.fresh_leaf();
    const uint16_t first = bench.fresh_leaf(busy & 7);
    const uint16_t kept  = bench.fresh_leaf(busy & 7);
    uint32_t results = bench.counter(asl::kCntSkewResults);
    uint32_t lost    = bench.counter(asl::kCntSkewLost);
    bench.expect_irq(asl::kIrqSkewLost, false, "before the lost result");
    std::vector<Sample> first_samples = spread_samples(2, 10, 30);
    std::vector<Sample> kept_samples  = spread_samples(2, 60, 40);
    int64_t b = bench.wait_window();
    for (size_t i = 0; i < first_samples.size(); i++) bench.stamp(b + 2 + static_cast<int64_t>(i), 1, first, first_samples[i]);
    for (size_t i = 0; i < kept_samples.size(); i++) bench.stamp(b + 6 + static_cast<int64_t>(i), 2, kept, kept_samples[i]);
    bench.run_until(b + 16);

    b = bench.wait_window();
    for (int i = 2; i < 40; i++) bench.pick(b + i, 0, busy);
    bench.stamp(b + 10, 1, first, Sample{1, 10});
    bench.stamp(b + 11, 2, kept, Sample{1, 60});
    bench.run_until(b + 60);
    bench.expect_delta(asl::kCntSkewResults, results, 2, "two results of one bank");
    bench.expect_delta(asl::kCntSkewLost, lost, 1, "result replaced in its slot");
    bench.expect_irq(asl::kIrqSkewLost, true, "result replaced in its slot");
    bench.probe(kept);
    bench.expect_lone(bench.probe(kept), window_result(kept_samples), "result that replaced another");
    bench.probe(first);
    bench.expect_lone(bench.probe(first), -1, "result lost in its slot");
  }

  // a stored result with a parity error
  {
    const uint16_t leaf = bench.fresh_leaf();
    bench.probe(leaf);
    std::vector<Sample> flipped = spread_samples(2, 100, 50);
    bench.sample_window(leaf, flipped, bench.wait_window() + 2);
    std::vector<Sample> clean = spread_samples(2, 400, 23);
    bench.sample_window(leaf, clean, bench.wait_window() + 2);
    env.run(12);
    uint32_t perr = bench.counter(asl::kCntSkewPerr);
    bench.expect_irq(asl::kIrqSkewPerr, false, "before the result error");
    if (flip_result(env, leaf)) {
      bench.expect_lone(bench.probe(leaf), -1, "result with a parity error");
      bench.expect_lone(bench.probe(leaf), -1, "result with a parity error, second pick");
      env.run(6);
      bench.expect_delta(asl::kCntSkewPerr, perr, 2, "result with a parity error");
      bench.expect_irq(asl::kIrqSkewPerr, true, "result with a parity error");
    }
    bench.sample_window(leaf, {{1, 400}}, bench.wait_window() + 2);
    env.run(8);
    bench.expect_lone(bench.probe(leaf), window_result(clean), "result rewritten after the error");
  }
  return env.finish("skew_result_race");
}

// ============================================================================
// skew_reports
// ============================================================================
// Four skew reports in one cycle, then a full report queue: the queue writes
// one report a cycle, a report for a waiting leaf replaces it in place, and
// any other report beyond four waiting is dropped into GAP_DROP.
bool test_skew_reports(Env& env) {
  SkewBench bench(env);
  Setup setup;
  setup.gap         = 200;
  setup.gap_min     = 4;
  setup.gap_margin  = 0;
  setup.skew_window = 64;
  setup.skew_age    = 7;
  start(env, bench, setup);
  const int age = static_cast<int>(setup.skew_age);
  auto gap_for  = [&](uint32_t r) { return static_cast<int>(adaptive_gap(setup.gap, r, 0, 4, 0)); };

  std::vector<uint16_t> leaf;
  for (int i = 0; i < 14; i++) leaf.push_back(bench.fresh_leaf());
  uint32_t drops  = bench.counter(asl::kCntGapDrop);
  uint32_t recv   = bench.counter(asl::kCntReportsRecv);
  bench.expect_irq(asl::kIrqGapDrop, false, "before the reports");

  // four in one cycle
  int64_t a = bench.wait_window() + 4;
  for (int lane = 0; lane < kLanes; lane++) bench.report(a, lane, leaf[lane], static_cast<uint16_t>(10 + lane));
  bench.run_until(a + 12);
  for (int lane = 0; lane < kLanes; lane++)
    bench.expect_info(leaf[lane], 10 + lane, age, gap_for(10 + lane), "four reports in one cycle");
  bench.expect_delta(asl::kCntGapDrop, drops, 0, "four reports in one cycle");

  // queue [4 5 6 7] after a+1, then 8 taken and 9 10 11 dropped in a+2,
  // 5 written and 5' taken and 12 dropped in a+3, 6 written and 7' in place of 7 in a+4
  a = bench.wait_window() + 4;
  for (int lane = 0; lane < kLanes; lane++) bench.report(a, lane, leaf[4 + lane], static_cast<uint16_t>(20 + lane));
  for (int lane = 0; lane < kLanes; lane++) bench.report(a + 1, lane, leaf[8 + lane], static_cast<uint16_t>(30 + lane));
  bench.report(a + 2, 0, leaf[5], 41);
  bench.report(a + 2, 1, leaf[12], 42);
  bench.report(a + 3, 3, leaf[7], 43);
  bench.run_until(a + 16);
  bench.expect_delta(asl::kCntGapDrop, drops, 4, "full report queue");
  bench.expect_delta(asl::kCntReportsRecv, recv, 15, "report arrivals");
  bench.expect_irq(asl::kIrqGapDrop, true, "full report queue");
  bench.expect_info(leaf[4], 20, age, gap_for(20), "first of the full queue");
  bench.expect_info(leaf[5], 41, age, gap_for(41), "report written, then again");
  bench.expect_info(leaf[6], 22, age, gap_for(22), "waiting report");
  bench.expect_info(leaf[7], 43, age, gap_for(43), "report replaced while waiting");
  bench.expect_info(leaf[8], 30, age, gap_for(30), "report taken into the last place");
  for (int i : {9, 10, 11, 12})
    bench.expect_info(leaf[i], 0, 0, static_cast<int>(setup.gap), "dropped report");

  // the next report of a dropped leaf is used
  bench.report(bench.wait_window() + 2, 2, leaf[9], 50);
  env.run(10);
  bench.expect_info(leaf[9], 50, age, gap_for(50), "report after a drop");
  bench.expect_delta(asl::kCntGapDrop, drops, 4, "report after a drop");
  return env.finish("skew_reports");
}

// ============================================================================
// skew_writes
// ============================================================================
// ADAPT_EN and GAP written under traffic. ADAPT_EN is taken in t+1 and GAP in
// t (section 3.2), and GAP written below a fresh adaptive gap gives G = GAP.
bool test_skew_writes(Env& env) {
  SkewBench bench(env);
  Setup setup;
  setup.gap         = 48;
  setup.gap_min     = 4;
  setup.gap_margin  = 0;
  setup.skew_window = 64;
  setup.skew_age    = 7;
  start(env, bench, setup);
  const uint16_t leaf = bench.fresh_leaf();
  bench.report(bench.wait_window() + 2, 0, leaf, 8);
  env.run(10);
  bench.expect_info(leaf, 8, 7, 8, "report of 8");

  // flows whose second packet lands in the cycles around a write in W
  struct Probe {
    int64_t t;
    int     lane;
    bool    hit;
    int64_t idle;
  };
  auto around = [&](int64_t w, uint16_t addr, uint32_t value, const std::vector<Probe>& probes,
                    const std::string& what) {
    for (const Probe& p : probes) {
      Key key = bench.flow_key(p.lane);
      bench.send(w + p.t - p.idle * kQuantum, p.lane, key, leaf);
      bench.send(w + p.t, p.lane, key, leaf);
    }
    bench.write_at(w, addr, value);
    bench.run_until(w + 40);
    for (const Probe& p : probes)
      bench.expect_hit(w + p.t, p.lane, p.hit, w + p.t - p.idle * kQuantum,
                       what + ", packet in W" + (p.t < 0 ? "" : "+") + num(p.t) + " idle " + num(p.idle));
  };

  int64_t w = env.cycle() + 200;
  around(w, reg::kCtrl, kCtrlCong | kCtrlSkew,
         {{-2, 0, false, 16}, {-1, 1, false, 16}, {0, 2, true, 16}, {1, 3, true, 16}}, "ADAPT_EN cleared");
  bench.expect_info(leaf, 8, -1, 48, "ADAPT_EN clear");

  w = env.cycle() + 200;
  around(w, reg::kCtrl, kCtrlAll, {{-1, 0, true, 16}, {0, 1, false, 16}, {1, 2, false, 16}}, "ADAPT_EN set");
  bench.expect_info(leaf, 8, -1, 8, "ADAPT_EN set");

  w = env.cycle() + 200;
  around(w, reg::kGap, 4, {{-1, 0, true, 6}, {0, 1, true, 6}, {1, 2, false, 6}, {2, 3, false, 6}},
         "GAP written below the adaptive gap");
  bench.expect_info(leaf, 8, -1, 4, "GAP below the adaptive gap");

  w = env.cycle() + 200;
  around(w, reg::kGap, 48, {{1, 0, true, 3}, {3, 2, false, 10}}, "GAP raised");
  bench.expect_info(leaf, 8, -1, 8, "GAP raised");
  return env.finish("skew_writes");
}

// ============================================================================
// skew_fresh
// ============================================================================
// A report stays fresh until the SKEW_AGE-th window boundary after its
// write. A write in a boundary cycle is not stepped down by it. SKEW_INFO
// reads, with two wait states, of fresh and stale leaves.
bool test_skew_fresh(Env& env) {
  SkewBench bench(env);
  Setup setup;
  setup.gap        = 40;
  setup.gap_min    = 4;
  setup.gap_margin  = 1;
  setup.skew_window = 4;
  setup.skew_age    = 3;
  start(env, bench, setup);
  const int g = static_cast<int>(adaptive_gap(40, 5, 0, 4, 1));

  // read timing against a one-wait-state register
  while (env.apb_busy()) env.tick();
  int64_t from = env.cycle();
  env.apb_read(reg::kCtrl);
  const int64_t plain = env.cycle() - from;
  from = env.cycle();
  env.apb_read(reg::kSkewInfo);
  const int64_t info = env.cycle() - from;
  if (info != plain + 1)
    env.fail("SKEW_INFO read took " + num(info) + " cycles, CTRL " + num(plain) + ", expected one more wait state");

  // ageing over SKEW_AGE windows
  const uint16_t leaf  = bench.fresh_leaf();
  const uint16_t never = bench.fresh_leaf();
  int64_t b = bench.wait_window();
  bench.report(b + 4, 0, leaf, 5);
  bench.run_until(b + 12);
  auto flows = std::vector<Key>{bench.flow_key(0), bench.flow_key(0), bench.flow_key(0), bench.flow_key(0)};
  for (int age = 3; age >= 0; age--) {
    std::string what = "age " + num(age);
    bench.expect_info(leaf, 5, age, age ? g : 40, what);
    bench.expect_info(never, 0, 0, 40, what + ", leaf never reported");
    const int64_t t0 = env.cycle() + 4;
    bench.send(t0, 0, flows[age], leaf);
    bench.send(t0 + 10 * kQuantum, 0, flows[age], leaf);
    bench.run_until(t0 + 10 * kQuantum + 24);
    bench.expect_hit(t0 + 10 * kQuantum, 0, age == 0, t0, what + ", idle 10 quanta");
    if (age) bench.wait_window();
    env.run(4);
  }

  // writes in the cycle before a boundary and in the boundary cycle
  const uint16_t on_boundary = bench.fresh_leaf();
  const uint16_t before      = bench.fresh_leaf();
  bench.write(reg::kSkewWindow, 1, "SKEW_WINDOW");
  bench.wait_window();
  const int64_t tick = bench.next_tick(env.cycle() + 20);
  bench.report(tick - 2, 1, on_boundary, 7);
  bench.report(tick - 3, 2, before, 9);
  bench.run_until(tick + 4);
  if (env.model().last_window_boundary() != tick)
    env.fail("planned boundary in cycle " + num(tick) + ", model " + num(env.model().last_window_boundary()));
  bench.expect_info(on_boundary, 7, 3, -1, "report written in a boundary cycle");
  bench.expect_info(before, 9, 2, -1, "report written in the cycle before a boundary");

  // SKEW_AGE is taken in the write cycle
  bench.write(reg::kSkewAge, 1, "SKEW_AGE");
  const uint16_t short_lived = bench.fresh_leaf();
  bench.report(env.cycle() + 2, 3, short_lived, 4);
  env.run(8);
  bench.expect_info(short_lived, 4, 1, static_cast<int>(adaptive_gap(40, 4, 0, 4, 1)), "SKEW_AGE 1");
  bench.wait_window();
  env.run(4);
  bench.expect_info(short_lived, 4, 0, 40, "SKEW_AGE 1, one window on");

  // back-to-back SKEW_LEAF writes and SKEW_INFO reads while reports arrive
  for (int i = 0; i < 12; i++) {
    uint16_t target = i % 3 == 0 ? never : i % 3 == 1 ? on_boundary : short_lived;
    if (i % 4 == 0) bench.report(env.cycle() + 3, 0, short_lived, static_cast<uint16_t>(i));
    bench.info(target);
  }
  return env.finish("skew_fresh");
}

// ============================================================================
// skew_unpicked
// ============================================================================
// A leaf whose reports are used but which is never picked, and a source
// leaf whose stamps are measured but which never receives picks while
// another leaf of its bank is picked.
bool test_skew_unpicked(Env& env) {
  SkewBench bench(env);
  Setup setup;
  setup.gap         = 40;
  setup.gap_min     = 4;
  setup.gap_margin  = 0;
  setup.skew_window = 4;
  setup.skew_age    = 7;
  start(env, bench, setup);

  const uint16_t reported = bench.fresh_leaf();
  const uint16_t source   = bench.fresh_leaf();
  const uint16_t other    = bench.fresh_leaf(source & 7);
  uint32_t results = bench.counter(asl::kCntSkewResults);
  uint32_t samples = bench.counter(asl::kCntSkewSamples);
  uint32_t skip    = bench.counter(asl::kCntSkewSkip);
  uint32_t lost    = bench.counter(asl::kCntSkewLost);

  int measured = 0;
  for (int window = 0; window < 5; window++) {
    int64_t b = bench.wait_window();
    bench.report(b + 1, 0, reported, static_cast<uint16_t>(6 + window));
    for (int i = 2; i < 100; i += 5) bench.pick(b + i, 3, other);
    std::vector<Sample> plan = spread_samples(2, static_cast<uint16_t>(40 * window), 10 + window);
    bench.sample_window(source, plan, b + 3);
    measured += static_cast<int>(plan.size());

    Key key = bench.flow_key(2);
    const int64_t t0 = env.cycle() + 4;
    const uint32_t g = adaptive_gap(40, static_cast<uint32_t>(6 + window), 0, 4, 0);
    bench.send(t0, 2, key, reported);
    bench.send(t0 + g * kQuantum, 2, key, reported);
    bench.send(t0 + (2 * g + 2) * kQuantum, 2, key, reported);
    bench.run_until(t0 + (2 * g + 2) * kQuantum + 24);
    bench.expect_hit(t0 + g * kQuantum, 2, true, t0, "window " + num(window) + ", idle G");
    bench.expect_hit(t0 + (2 * g + 2) * kQuantum, 2, false, t0 + g * kQuantum,
                     "window " + num(window) + ", idle G+2");
    bench.expect_info(reported, 6 + window, 7, static_cast<int>(g), "window " + num(window));
  }
  env.run(100);
  bench.expect_delta(asl::kCntSkewSamples, samples, static_cast<uint32_t>(measured), "stamps of a leaf never picked");
  bench.expect_delta(asl::kCntSkewResults, results, 4, "stamps of a leaf never picked");
  bench.expect_delta(asl::kCntSkewSkip, skip, 0, "stamps of a leaf never picked");
  bench.expect_delta(asl::kCntSkewLost, lost, 0, "stamps of a leaf never picked");
  for (const auto& one : bench.answers)
    if (one.second.kind() == asl::kShimReport)
      env.fail("pick of leaf " + num(other) + " in cycle " + num(one.first.first) + " carried a report " +
               text(one.second));
  return env.finish("skew_unpicked");
}

// ============================================================================
// skew_reset
// ============================================================================
// A reset in mid-traffic with the function on, then an APB write, a stamp
// and a report in cycle 0, the first cycle after reset. The stamp is ignored
// because SKEW_EN is clear in cycle 1, a stamp in cycle 1 falls in the init
// and is skipped, and the report enters the queue after the init emptied it.
bool test_skew_reset(Env& env) {
  SkewBench bench(env);
  Setup setup;
  setup.skew_age = 7;
  start(env, bench, setup);

  // traffic with reports, stamps and picks
  const uint16_t leaf   = bench.fresh_leaf();
  const uint16_t source = bench.fresh_leaf();
  bench.report(env.cycle() + 2, 1, leaf, 9);
  bench.sample_window(source, spread_samples(2, 30, 20), bench.wait_window() + 2);
  for (int i = 0; i < 40; i++) bench.pick(env.cycle() + 2 + i, i % kLanes, i % 2 ? leaf : source);
  bench.sample_window(source, spread_samples(2, 60, 10), bench.wait_window() + 2);
  env.run(static_cast<int64_t>(env.rand_below(20)));

  bench.forget();
  env.reset(4);
  bench.stamp(0, 1, source, Sample{1, 3});
  bench.stamp(1, 2, source, Sample{2, 4});
  bench.report(0, 3, leaf, 12);
  env.run_release();
  if (env.cycle() != 0) env.fail("reset left the bench in cycle " + num(env.cycle()));
  env.apb_start(true, reg::kCtrl, kCtrlAll);
  env.tick();
  env.tick();
  if (env.apb_busy()) env.fail("CTRL write set up in cycle 0 did not complete in cycle 1");

  // reset values
  const std::vector<std::pair<uint16_t, uint32_t>> resets = {
      {reg::kStampShift, ASL_STAMP_SHIFT_RESET}, {reg::kStampEvery, ASL_STAMP_EVERY_RESET},
      {reg::kSkewWindow, ASL_SKEW_WINDOW_RESET}, {reg::kSkewClasses, ASL_SKEW_CLASSES_RESET},
      {reg::kSkewAge, ASL_SKEW_AGE_RESET},       {reg::kGapMin, ASL_GAP_MIN_RESET},
      {reg::kGapMargin, ASL_GAP_MARGIN_RESET},   {reg::kSkewLeaf, 0},
      {reg::kPathClass0, ASL_PATH_CLASS_RESET},  {reg::kCtrl, kCtrlAll}};
  for (const auto& one : resets) {
    uint32_t value = env.apb_read(one.first);
    if (value != one.second)
      env.fail("register " + hex(one.first) + " reads " + hex(value) + " after reset, expected " + hex(one.second));
  }
  bench.expect_info(leaf, 12, ASL_SKEW_AGE_RESET, -1, "report in cycle 0");
  bench.expect_info(source, 0, 0, ASL_GAP_RESET, "leaf without a report after reset");
  if (bench.counter(asl::kCntSkewSamples) != 0) env.fail("SKEW_SAMPLES not 0 after the stamps of cycles 0 and 1");
  if (bench.counter(asl::kCntSkewSkip) != 1) env.fail("SKEW_SKIP not 1 after the stamp of cycle 1");
  if (bench.counter(asl::kCntReportsRecv) != 1) env.fail("REPORTS_RECV not 1 after the report of cycle 0");

  // the function runs on after the reset
  env.wait_init_done();
  bench.write(reg::kClkPeriod, kClkPeriod, "CLK_PERIOD");
  bench.write(reg::kSkewWindow, 1, "SKEW_WINDOW");
  wait_window_clear(env);
  bench.wait_window();
  bench.probe(source);
  std::vector<Sample> samples = spread_samples(2, 80, 31);
  bench.sample_window(source, samples, bench.wait_window() + 2);
  bench.sample_window(source, {{1, 80}}, bench.wait_window() + 2);
  env.run(8);
  bench.expect_lone(bench.probe(source), window_result(samples), "result after reset");
  return env.finish("skew_reset");
}

}  // namespace tb
