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
#include "tb_irq.h"
#include "verilated_vpi.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kLatency;

namespace {

constexpr uint32_t kBitWbDrop = 1u << asl::kIrqWbDrop;
constexpr uint8_t  kGroup     = 1;
constexpr uint32_t kGap       = 2000;
constexpr int      kBanks     = 8;

uint16_t counter_addr(int index) { return static_cast<uint16_t>(reg::kCounters + 4 * index); }

std::vector<uint8_t> spread(Env& env, const std::vector<uint8_t>& members) {
  std::vector<uint8_t> slots(asl::kSlots);
  for (int s = 0; s < asl::kSlots; s++) slots[s] = members[s % members.size()];
  std::shuffle(slots.begin(), slots.end(), env.rng);
  return slots;
}

// Drops of a burst of new flows on one bank of an idle lane, one a cycle.
// The bank is read in cycles a+3 to a+length+2, so nothing drains before
// a+length+3, the slots are full from the push of a+31, and every push up
// to a+length+3 is dropped.
int burst_drops(int length) {
  const int64_t first = asl::kPushCycle + asl::kWbufDepth;
  const int64_t last  = length + asl::kLookupCycle;
  return static_cast<int>(std::max<int64_t>(0, last - first + 1));
}

// -------------------------------------------------------------- flows
struct FlowInfo {
  Key      key;
  int      lane  = 0;
  uint32_t index = 0;
  uint32_t tag   = 0;
};

struct Figures {
  int      packets    = 0;
  int      drops      = 0;
  int      after_drop = 0;  // packets of a flow whose previous write was dropped
  int      restarts   = 0;  // of those, starts
  int      moved      = 0;  // of those, on another uplink than the flow's last
  uint64_t merges     = 0;
};

class WbufBench {
 public:
  explicit WbufBench(Env& e) : env(e) {}

  Env& env;
  IrqPin irq;
  std::vector<FlowInfo> flows;
  std::array<std::set<uint32_t>, kLanes> used;
  Figures total;
  Figures phase;
  std::map<int64_t, uint32_t> drops_by_cycle;  // model drops counted in each cycle
  int64_t quiet_from = 0;                      // irq must stay low from here to the next drop

  // flows
  int new_flow(int lane, int bank) {
    const uint32_t seed = env.model().active_seed(0);
    for (int i = 0; i < (1 << 22); i++) {
      Key key        = env.random_key();
      uint32_t h0    = asl::hash_h0(seed, key);
      uint32_t index = h0 & 0x3FFF;
      if (static_cast<int>(h0 & 7) != bank || used[lane].count(index)) continue;
      used[lane].insert(index);
      flows.push_back(FlowInfo{key, lane, index, (h0 >> 14) & 0x1FFFF});
      return static_cast<int>(flows.size()) - 1;
    }
    env.fail("no key found in bank " + std::to_string(bank));
    return -1;
  }

  // another flow on the owner's entry with a different tag
  int partner_flow(int owner) {
    const uint32_t seed = env.model().active_seed(0);
    const FlowInfo first = flows[owner];
    for (int i = 0; i < (1 << 24); i++) {
      Key key     = env.random_key();
      uint32_t h0 = asl::hash_h0(seed, key);
      if ((h0 & 0x3FFF) != first.index || ((h0 >> 14) & 0x1FFFF) == first.tag) continue;
      flows.push_back(FlowInfo{key, first.lane, first.index, (h0 >> 14) & 0x1FFFF});
      return static_cast<int>(flows.size()) - 1;
    }
    env.fail("no key found sharing entry " + std::to_string(first.index));
    return -1;
  }

  // stimulus
  void send(int64_t c, int flow) {
    if (flow < 0) return;
    const int lane = flows[flow].lane;
    if (c <= env.cycle()) env.fail("packet of flow " + std::to_string(flow) + " planned in the past");
    if (!plan_.emplace(std::make_pair(c, lane), flow).second)
      env.fail("two packets planned on lane " + std::to_string(lane) + " in cycle " + std::to_string(c));
    last_planned_ = std::max(last_planned_, c);
  }

  // one new flow of the bank in every cycle from c
  std::vector<int> burst(int lane, int bank, int64_t c, int length) {
    std::vector<int> made;
    for (int i = 0; i < length; i++) {
      made.push_back(new_flow(lane, bank));
      send(c + i, made.back());
    }
    return made;
  }

  void attach() {
    irq.attach(env);
    env.traffic = [this](Env& e, CycleIn& in) {
      const int64_t c = e.cycle();
      irq.sample(c);
      uint32_t count = e.model().counter(asl::kCntWbDrop);
      if (c > 0 && count != last_count_) drops_by_cycle[c - 1] = count - last_count_;
      last_count_ = count;
      for (int lane = 0; lane < kLanes; lane++) {
        auto it = plan_.find({c, lane});
        if (it == plan_.end()) continue;
        asl::DescIn& desc = in.desc[lane];
        desc.valid = true;
        desc.key   = flows[it->second].key;
        desc.group = kGroup;
        desc.leaf  = static_cast<uint16_t>(e.rand_below(asl::kLeaves));
        desc.len   = static_cast<uint16_t>(64 + e.rand_below(1500));
        phase.packets++;
      }
    };
    env.on_decision = [this](Env& e, int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t) {
      auto it = plan_.find({trace.t, lane});
      if (it == plan_.end()) return;
      decided_[it->first] = trace.cls;
      if (trace.wrote) wrote_.insert(it->first);
      const int flow      = it->second;
      auto last      = last_t_.find(flow);
      if (last != last_t_.end() && e.model().write_dropped(last->second, lane)) {
        phase.after_drop++;
        if (trace.cls == asl::kClassStart) phase.restarts++;
        if (uplink != last_uplink_[flow]) phase.moved++;
      }
      last_t_[flow]      = trace.t;
      last_uplink_[flow] = uplink;
    };
    last_count_ = env.model().counter(asl::kCntWbDrop);
  }

  void detach() {
    env.traffic     = nullptr;
    env.on_decision = nullptr;
  }

  void run_until(int64_t c) {
    while (env.cycle() < c) env.tick();
  }

  // run until every planned packet has its decision and the events have settled
  void settle() {
    run_until(last_planned_ + kLatency + 48);
    for (const auto& entry : plan_) {
      if (entry.first.first < checked_upto_ || decided_.count(entry.first)) continue;
      env.fail("no decision seen for flow " + std::to_string(entry.second) + " at t=" +
               std::to_string(entry.first.first) + " lane " + std::to_string(entry.first.second));
    }
    checked_upto_ = env.cycle() - kLatency - 1;
  }

  // A read set up in cycle s takes its data in t = s+1 (section 9.1) and
  // shows every event up to t-4 and none after t (section 9.2).
  uint32_t read_count(const std::string& what, int64_t* taken = nullptr) {
    while (env.apb_busy()) env.tick();
    const int64_t t = env.cycle() + 1;
    uint32_t value  = env.apb_read(counter_addr(asl::kCntWbDrop));
    if (taken) *taken = t;
    uint32_t due = 0, latest = 0;
    if (!env.model().counter_after(asl::kCntWbDrop, t - asl::kCountSeen, &due) ||
        !env.model().counter_after(asl::kCntWbDrop, t, &latest)) {
      env.fail(what + ": no model history of WB_DROP around cycle " + std::to_string(t));
      return value;
    }
    if (value < due || value > latest) {
      std::string range = due == latest ? std::to_string(due) : std::to_string(due) + " to " + std::to_string(latest);
      env.fail(what + ": WB_DROP read taking its data in cycle " + std::to_string(t) + " is " +
               std::to_string(value) + ", model " + range);
    }
    return value;
  }

  // Ends a phase: drop count and interrupt against the model, then a W1C of
  // the bit with the pin followed through it. A phase worked out from the
  // rules alone gives its drop count in planned.
  Figures close_phase(const std::string& name, bool want_drops, int planned = -1) {
    settle();
    phase.drops = static_cast<int>(env.model().counter(asl::kCntWbDrop)) - phase_start_;
    if (want_drops && phase.drops == 0) env.fail(name + ": the model predicts no drop, so the plan missed its case");
    if (planned >= 0 && phase.drops != planned)
      env.fail(name + ": the model counts " + std::to_string(phase.drops) + " drops, the plan " +
               std::to_string(planned));

    // settled, so every value the read may show is the count after t-4
    int64_t taken  = 0;
    uint32_t count = read_count(name, &taken);
    uint32_t due   = 0;
    if (env.model().counter_after(asl::kCntWbDrop, taken - asl::kCountSeen, &due) && count != due)
      env.fail(name + ": WB_DROP " + std::to_string(count) + " after the phase, model " + std::to_string(due) +
               " after cycle " + std::to_string(taken - asl::kCountSeen));

    // irq in cycle t+1 follows IRQ_STATUS as read in its data cycle t
    while (env.apb_busy()) env.tick();
    const int64_t s = env.cycle();
    const int64_t t = s + 1;
    uint32_t status = env.apb_read(reg::kIrqStatus);
    const bool want_bit = phase.drops > 0;
    if (((status & kBitWbDrop) != 0) != want_bit)
      env.fail(name + ": IRQ_STATUS " + hex(status) + ", WB_DROP bit expected " + std::to_string(want_bit));
    run_until(t + 3);
    if (irq.at(t + 1) != ((status & kBitWbDrop) ? 1 : 0))
      env.fail(name + ": irq " + std::to_string(irq.at(t + 1)) + " in cycle " + std::to_string(t + 1) +
               " against IRQ_STATUS " + hex(status) + " read in cycle " + std::to_string(t));

    // pin low until the first drop of the phase can have set the bit
    int64_t first = -1;
    for (const auto& drop : drops_by_cycle)
      if (drop.first >= quiet_from) {
        first = drop.first;
        break;
      }
    const int64_t low_to = first >= 0 ? first + 1 : s - 1;
    for (int64_t c = quiet_from; c <= low_to; c++)
      if (irq.at(c) != 0) {
        env.fail(name + ": irq " + std::to_string(irq.at(c)) + " in cycle " + std::to_string(c) +
                 (first >= 0 ? " before the first drop in cycle " + std::to_string(first) : " with no drop"));
        break;
      }
    int64_t rise = -1;
    for (int64_t c = first; first >= 0 && c <= s; c++)
      if (irq.at(c) == 1) {
        rise = c;
        break;
      }
    if (first >= 0 && rise != first + 2)
      env.fail(name + ": irq rose in cycle " + std::to_string(rise) + " after the first drop in cycle " +
               std::to_string(first) + ", expected two cycles later (sections 9.3 and 5.10)");

    env.apb_write(reg::kIrqStatus, kBitWbDrop);
    const int64_t w = env.cycle() - 1;
    run_until(w + 4);
    if (irq.at(w + 2) != 0)
      env.fail(name + ": irq " + std::to_string(irq.at(w + 2)) + " two cycles after the W1C in cycle " +
               std::to_string(w));
    quiet_from = w + 2;

    uint64_t merges = 0;
    for (int lane = 0; lane < kLanes; lane++) merges += env.model().wbuf_merges(lane);
    phase.merges = merges - total.merges;
    printf("%s: %d packets, %d drops (WB_DROP %u), %llu merges, irq rise %lld cycles after the first drop, "
           "%d packets after a dropped write of their flow, %d of them starts, %d on another uplink\n",
           name.c_str(), phase.packets, phase.drops, count, static_cast<unsigned long long>(phase.merges),
           static_cast<long long>(first >= 0 && rise >= 0 ? rise - first : -1), phase.after_drop, phase.restarts,
           phase.moved);
    total.merges = merges;
    total.moved += phase.moved;
    total.packets += phase.packets;
    total.drops += phase.drops;
    total.restarts += phase.restarts;
    total.after_drop += phase.after_drop;
    Figures done = phase;
    phase        = Figures();
    phase_start_ = static_cast<int>(env.model().counter(asl::kCntWbDrop));
    return done;
  }

  void open_phase() { phase_start_ = static_cast<int>(env.model().counter(asl::kCntWbDrop)); }
  int phase_base() const { return phase_start_; }

  int class_of(int64_t t, int lane) const {
    auto it = decided_.find({t, lane});
    return it == decided_.end() ? -1 : it->second;
  }

  bool wrote(int64_t t, int lane) const { return wrote_.count({t, lane}) != 0; }

  int64_t next_cycle() const { return std::max(env.cycle(), last_planned_) + 8; }

 private:
  std::map<std::pair<int64_t, int>, int> plan_;
  std::map<std::pair<int64_t, int>, uint8_t> decided_;  // class of each decision
  std::set<std::pair<int64_t, int>> wrote_;
  std::map<int, int64_t> last_t_;
  std::map<int, uint8_t> last_uplink_;
  int64_t last_planned_ = 0;
  int64_t checked_upto_ = 0;
  uint32_t last_count_  = 0;
  int phase_start_      = 0;
};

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
  env.run(2);
  env.program_group(kGroup, spread(env, {2, 9, 17, 26, 33, 41, 50, 58}));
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
