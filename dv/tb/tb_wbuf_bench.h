// ============================================================================
// tb_wbuf_bench.h : planned flows and drop checks for write buffer tests
// ============================================================================
#pragma once

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"
#include "tb_irq.h"

namespace tb {
namespace wbuf {

using asl::kLanes;
using asl::kLatency;
namespace reg = asl::reg;

constexpr uint32_t kBitWbDrop = 1u << asl::kIrqWbDrop;
constexpr uint8_t  kGroup     = 1;

inline uint16_t counter_addr(int index) { return static_cast<uint16_t>(reg::kCounters + 4 * index); }

// Drops of a burst of new flows on one bank of an idle lane, one a cycle.
// The bank is read in cycles a+3 to a+length+2, so nothing drains before
// a+length+3, the slots are full from the push of a+31, and every push up
// to a+length+3 is dropped.
inline int burst_drops(int length) {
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
  uint8_t group = kGroup;
  int leaf      = -1;  // drawn at random when negative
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
        desc.group = group;
        desc.leaf  = static_cast<uint16_t>(leaf >= 0 ? leaf : e.rand_below(asl::kLeaves));
        desc.len   = static_cast<uint16_t>(64 + e.rand_below(1500));
        phase.packets++;
      }
    };
    env.on_decision = [this](Env& e, int lane, const asl::DescTrace& trace, uint8_t uplink, uint8_t kind) {
      auto it = plan_.find({trace.t, lane});
      if (it == plan_.end()) return;
      decided_[it->first] = trace.cls;
      seen_[it->first]    = Seen{uplink, kind, trace};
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

  // the design's decision and the model's trace of a planned packet
  struct Seen {
    uint8_t uplink = 0;
    uint8_t kind   = 0;
    asl::DescTrace trace;
  };
  const Seen* seen(int64_t t, int lane) const {
    auto it = seen_.find({t, lane});
    return it == seen_.end() ? nullptr : &it->second;
  }

  int64_t next_cycle() const { return std::max(env.cycle(), last_planned_) + 8; }

 private:
  std::map<std::pair<int64_t, int>, int> plan_;
  std::map<std::pair<int64_t, int>, uint8_t> decided_;  // class of each decision
  std::map<std::pair<int64_t, int>, Seen> seen_;
  std::set<std::pair<int64_t, int>> wrote_;
  std::map<int, int64_t> last_t_;
  std::map<int, uint8_t> last_uplink_;
  int64_t last_planned_ = 0;
  int64_t checked_upto_ = 0;
  uint32_t last_count_  = 0;
  int phase_start_      = 0;
};

}  // namespace wbuf
}  // namespace tb
